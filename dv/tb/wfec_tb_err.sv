module wfec_tb_err
  import wfec_pkg::*;
  import wfec_tb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_irq,
    wfec_tb_apb_if apb
);

  localparam logic [31:0] DESC_BASE = 32'h1000_0000;
  localparam logic [31:0] CPL_BASE = 32'h1010_0000;
  localparam logic [31:0] OUTPUT_AREA = 32'h3000_0000;
  localparam longint unsigned RECOVERY_LIMIT = 2000;
  localparam longint unsigned WAIT_LIMIT = 400_000;
  localparam int unsigned POLL_LIMIT = 4000;

  // jobs of the catalogue case err_jobs, by position
  localparam int unsigned SMALL = 0;
  localparam int unsigned MEDIUM = 1;
  localparam int unsigned LONG_LOAD = 2;
  localparam int unsigned LONG_EXEC = 3;
  localparam int unsigned PARITY = 4;
  localparam int unsigned SHORT = 5;
  localparam int unsigned CATALOG_JOBS = 6;

  localparam int unsigned ST_BUSY = 1;
  localparam int unsigned ST_HALTED = 2;

  localparam int unsigned STEP_WAITING = 0;
  localparam int unsigned STEP_LOAD = 1;
  localparam int unsigned STEP_EXECUTE = 2;
  localparam int unsigned STEP_WRITE_BACK = 3;

  class wfec_tb_catalog_job;
    logic [31:0] words[8];
    logic [31:0] w0;
    logic [31:0] w1;
    logic [31:0] w3;
    wfec_tb_record outs[$];
  endclass

  wfec_tb_catalog_job catalog[$];
  wfec_tb_record preloads[longint unsigned];
  wfec_tb_scoreboard board = new;

  // firmware view of the rings
  int unsigned ring_log2 = 3;
  logic [PTR_W-1:0] desc_tail = '0;
  logic [PTR_W-1:0] cpl_head = '0;
  logic [31:0] posted_words[int][8];
  int posted_job[int];
  string figures[$];

  localparam int unsigned TESTS = 14;
  localparam string TEST_NAMES[TESTS] = '{
      "builtin_err_bus",
      "builtin_err_illegal",
      "builtin_err_parity",
      "builtin_err_wdog",
      "builtin_err_wdog_pause",
      "builtin_err_abort",
      "builtin_err_abort_full",
      "builtin_err_abort_miss",
      "builtin_err_small_ring",
      "builtin_err_hang",
      "builtin_err_fatal",
      "builtin_err_held_parity",
      "builtin_err_inject_reads",
      "builtin_err_slow_fetch"
  };

  int selected = -1;
  bit finished = 1'b0;

  task automatic run(string name);
    int index;
    index = -1;
    foreach (TEST_NAMES[i]) if (TEST_NAMES[i] == name) index = i;
    if (index < 0) begin
      fail($sformatf("unknown test %s", name));
      return;
    end
    load_catalog();
    if (errors > 0) return;
    selected = index;
    wait (finished);
    foreach (figures[i]) note(figures[i]);
  endtask

  // Each test runs in its own process, and APB accesses go through one server process. This
  // keeps the functions that Verilator generates small enough to compile in minutes.
  initial begin
    wait (selected == 0);
    test_bus();
    finished = 1'b1;
  end

  initial begin
    wait (selected == 13);
    test_slow_fetch();
    finished = 1'b1;
  end

  initial begin
    wait (selected == 12);
    test_inject_reads();
    finished = 1'b1;
  end

  initial begin
    wait (selected == 11);
    test_held_parity();
    finished = 1'b1;
  end

  initial begin
    wait (selected == 1);
    test_illegal();
    finished = 1'b1;
  end

  initial begin
    wait (selected == 2);
    test_parity();
    finished = 1'b1;
  end

  initial begin
    wait (selected == 3);
    test_wdog();
    finished = 1'b1;
  end

  initial begin
    wait (selected == 4);
    test_wdog_pause();
    finished = 1'b1;
  end

  initial begin
    wait (selected == 5);
    test_abort();
    finished = 1'b1;
  end

  initial begin
    wait (selected == 6);
    test_abort_full();
    finished = 1'b1;
  end

  initial begin
    wait (selected == 7);
    test_abort_miss();
    finished = 1'b1;
  end

  initial begin
    wait (selected == 8);
    test_small_ring();
    finished = 1'b1;
  end

  initial begin
    wait (selected == 9);
    test_hang();
    finished = 1'b1;
  end

  initial begin
    wait (selected == 10);
    test_fatal();
    finished = 1'b1;
  end

  // job catalogue from a generated scenario that posts every job at once
  task automatic load_catalog();
    string path;
    wfec_tb_scenario scenario;
    logic [31:0] desc_area;
    int unsigned records;
    if (!$value$plusargs("scn=%s", path)) begin
      fail("+scn=FILE naming the job catalogue is missing");
      return;
    end
    scenario = new;
    if (!scenario.load(path)) return;
    desc_area = '0;
    records   = 0;
    foreach (scenario.records[i]) begin
      wfec_tb_record record;
      record = scenario.records[i];
      case (record.kind)
        "cfg": desc_area = record.num[1];
        "mem": begin
          if (desc_area != '0 && record.num[0] >= desc_area &&
              record.num[0] < desc_area + DESC_BYTES * (1 << RING_MAX_LOG2)) begin
            int unsigned index;
            index = int'((record.num[0] - desc_area) / DESC_BYTES);
            while (catalog.size() <= index) begin
              wfec_tb_catalog_job job;
              job = new;
              catalog.push_back(job);
            end
            for (int w = 0; w < 8; w++)
            for (int b = 0; b < 4; b++) catalog[index].words[w][8*b+:8] = record.bytes[4*w+b];
          end else begin
            foreach (record.bytes[b])
            wfec_tb_top.u_axi.write_byte(record.num[0] + b, record.bytes[b]);
            if (record.num[0] >= OUTPUT_AREA) preloads[record.num[0]] = record;
          end
        end
        "cpl": begin
          if (records < catalog.size()) begin
            catalog[records].w0 = record.num[1];
            catalog[records].w1 = record.num[2];
            catalog[records].w3 = record.num[3];
          end
          records++;
        end
        "out":
        if (records > 0 && records <= catalog.size()) catalog[records-1].outs.push_back(record);
        default: ;
      endcase
    end
    if (catalog.size() != CATALOG_JOBS || records != CATALOG_JOBS)
      fail($sformatf(
           "catalogue %s: %0d descriptors and %0d records, %0d jobs expected",
           path,
           catalog.size(),
           records,
           CATALOG_JOBS
           ));
  endtask

  // apb server
  bit apb_request = 1'b0;
  bit apb_write;
  logic [APB_AW-1:0] apb_addr;
  logic [31:0] apb_wdata;
  logic [31:0] apb_rdata;
  bit apb_err;

  initial
    forever begin
      wait (apb_request);
      apb.access(apb_write, apb_addr, apb_wdata, 4'b1111, apb_rdata, apb_err);
      apb_request = 1'b0;
    end

  task automatic reg_access(bit write, logic [APB_AW-1:0] addr, logic [31:0] wdata,
                            output logic [31:0] rdata, output bit err);
    apb_write = write;
    apb_addr = addr;
    apb_wdata = wdata;
    apb_request = 1'b1;
    wait (!apb_request);
    rdata = apb_rdata;
    err   = apb_err;
  endtask

  task automatic reg_write(logic [APB_AW-1:0] addr, logic [31:0] data);
    logic [31:0] unused;
    bit err;
    reg_access(1'b1, addr, data, unused, err);
    check(!err, $sformatf("apb write %h = %h: unexpected o_pslverr", addr, data));
  endtask

  task automatic reg_read(logic [APB_AW-1:0] addr, output logic [31:0] data);
    bit err;
    reg_access(1'b0, addr, '0, data, err);
    check(!err, $sformatf("apb read %h: unexpected o_pslverr", addr));
  endtask

  task automatic reg_expect(logic [APB_AW-1:0] addr, logic [31:0] expected, string what,
                            logic [31:0] mask = '1);
    logic [31:0] data;
    reg_read(addr, data);
    check_eq(data & mask, expected & mask, $sformatf("%s (apb %h)", what, addr));
  endtask

  // ring arithmetic
  function automatic int unsigned ring_size();
    return 1 << ring_log2;
  endfunction

  function automatic logic [PTR_W-1:0] ptr_mask();
    return PTR_W'((1 << (ring_log2 + 1)) - 1);
  endfunction

  function automatic logic [PTR_W-1:0] ptr_add(logic [PTR_W-1:0] ptr, int n);
    return (ptr + PTR_W'(n)) & ptr_mask();
  endfunction

  function automatic int unsigned slot_of(logic [PTR_W-1:0] ptr);
    return int'(ptr) & (ring_size() - 1);
  endfunction

  function automatic logic [31:0] record_addr(logic [PTR_W-1:0] ptr);
    return CPL_BASE + CPL_BYTES * slot_of(ptr);
  endfunction

  // buffers of a catalogue job
  function automatic logic [31:0] source_of(int unsigned job);
    return catalog[job].words[5];
  endfunction

  function automatic logic [31:0] source_end(int unsigned job);
    return catalog[job].words[5] + ((catalog[job].words[1][28:13] + 32'd7) & ~32'd7);
  endfunction

  function automatic logic [31:0] output_of(int unsigned job);
    return catalog[job].words[6];
  endfunction

  function automatic logic [31:0] output_end(int unsigned job);
    return catalog[job].words[6] + ((catalog[job].words[1][12:0] + 32'd63) / 64) * 8 + 8;
  endfunction

  // bus log
  function automatic longint unsigned first_event(string channel, logic [31:0] low,
                                                  logic [31:0] high, longint unsigned after,
                                                  bit errors_only = 1'b0);
    return wfec_tb_top.u_axi.first_event(channel, low, high, after, errors_only);
  endfunction

  task automatic wait_event(string channel, logic [31:0] low, logic [31:0] high,
                            longint unsigned after, output longint unsigned at, input string what,
                            input bit errors_only = 1'b0);
    longint unsigned start;
    start = cycle;
    forever begin
      at = first_event(channel, low, high, after, errors_only);
      if (at != 0) return;
      if (cycle - start > WAIT_LIMIT) begin
        fail(
            $sformatf(
            "%s: no %s handshake in [%h, %h) after %0d cycles", what, channel, low, high, WAIT_LIMIT
            ));
        give_up();
      end
      repeat (4) @(posedge i_clk);
    end
  endtask

  function automatic longint unsigned record_cycle(logic [PTR_W-1:0] ptr);
    return wfec_tb_top.u_axi.last_okay(record_addr(ptr), record_addr(ptr) + CPL_BYTES);
  endfunction

  task automatic give_up();
    string names[7] = '{
        "STATUS",
        "DESC_HEAD",
        "DESC_TAIL",
        "CPL_HEAD",
        "CPL_TAIL",
        "IRQ_STATUS",
        "FATAL_INFO"
    };
    logic [APB_AW-1:0] addrs[7] = '{
        REG_STATUS,
        REG_DESC_HEAD,
        REG_DESC_TAIL,
        REG_CPL_HEAD,
        REG_CPL_TAIL,
        REG_IRQ_STATUS,
        REG_FATAL_INFO
    };
    string text;
    text = "";
    foreach (names[i]) begin
      logic [31:0] value;
      bit err;
      reg_access(1'b0, addrs[i], '0, value, err);
      text = {text, $sformatf(" %s %h", names[i], value)};
    end
    note($sformatf("engine:%s", text));
    note($sformatf(
         "memory model: %0d reads and %0d writes outstanding",
         wfec_tb_top.u_axi.read_queue.size(),
         wfec_tb_top.u_axi.writes_open
         ));
    foreach (figures[i]) note(figures[i]);
    $finish;
  endtask

  // firmware
  task automatic wait_idle(string what);
    logic [31:0] status;
    for (int i = 0; i < POLL_LIMIT; i++) begin
      reg_read(REG_STATUS, status);
      if (!status[ST_BUSY]) return;
      repeat (8) @(posedge i_clk);
    end
    fail($sformatf("%s: STATUS %h stays busy", what, status));
    give_up();
  endtask

  task automatic setup(int unsigned log2, logic [31:0] wdog, logic [31:0] irq_enable = '0);
    reg_write(REG_CTRL, 32'h0);
    wait_idle("setup");
    ring_log2 = log2;
    wfec_tb_top.u_axi.fill(CPL_BASE, CPL_BYTES * ring_size(), 8'h00);
    wfec_tb_top.u_axi.clear_errors();
    wfec_tb_top.u_axi.clear_hangs();
    wfec_tb_top.u_axi.set_hold_b(1'b0);
    wfec_tb_top.u_axi.start_log();
    reg_write(REG_DESC_BASE, DESC_BASE);
    reg_write(REG_CPL_BASE, CPL_BASE);
    reg_write(REG_RING_SIZE, log2);
    reg_write(REG_WDOG_LIMIT, wdog);
    reg_write(REG_ERR_INJECT, 32'h0);
    reg_write(REG_IRQ_STATUS, 32'h6);
    reg_write(REG_IRQ_ENABLE, irq_enable);
    desc_tail = '0;
    cpl_head  = '0;
    posted_job.delete();
    posted_words.delete();
    reg_write(REG_CTRL, 32'h1);
  endtask

  // writes the descriptor of a catalogue job, optionally changed, into the next slot
  function automatic logic [PTR_W-1:0] place(int unsigned job, logic [31:0] word0_and = '1);
    logic [PTR_W-1:0] ptr;
    logic [31:0] base;
    ptr  = desc_tail;
    base = DESC_BASE + DESC_BYTES * slot_of(ptr);
    foreach (catalog[job].outs[i]) begin
      wfec_tb_record preload;
      if (!preloads.exists(catalog[job].outs[i].num[0])) continue;
      preload = preloads[catalog[job].outs[i].num[0]];
      foreach (preload.bytes[b]) wfec_tb_top.u_axi.write_byte(preload.num[0] + b, preload.bytes[b]);
    end
    for (int w = 0; w < 8; w++) begin
      posted_words[int'(ptr)][w] = (w == 0) ? catalog[job].words[0] & word0_and : catalog[job].words[w];
      wfec_tb_top.u_axi.write_word(base + 4 * w, posted_words[int'(ptr)][w]);
    end
    posted_job[int'(ptr)] = job;
    desc_tail = ptr_add(desc_tail, 1);
    return ptr;
  endfunction

  task automatic doorbell(output longint unsigned at);
    reg_write(REG_DESC_TAIL, 32'(desc_tail));
    at = apb.last_cycle;
  endtask

  task automatic post(int unsigned job, output logic [PTR_W-1:0] ptr);
    longint unsigned unused;
    ptr = place(job);
    doorbell(unused);
  endtask

  task automatic abort(logic [PTR_W-1:0] ptr, output longint unsigned at);
    reg_write(REG_ABORT, 32'(slot_of(ptr)));
    at = apb.last_cycle;
  endtask

  // waits until the record at ptr has been written
  task automatic wait_record(logic [PTR_W-1:0] ptr, string what);
    logic [31:0] tail;
    longint unsigned start;
    start = cycle;
    forever begin
      reg_read(REG_CPL_TAIL, tail);
      if (((PTR_W'(tail) - cpl_head) & ptr_mask()) > ((ptr - cpl_head) & ptr_mask())) return;
      if (cycle - start > WAIT_LIMIT) begin
        fail($sformatf("%s: no record at pointer %h after %0d cycles", what, ptr, WAIT_LIMIT));
        give_up();
      end
      repeat (8) @(posedge i_clk);
    end
  endtask

  task automatic consume(logic [PTR_W-1:0] ptr);
    cpl_head = ptr_add(ptr, 1);
    reg_write(REG_CPL_HEAD, 32'(cpl_head));
  endtask

  // record checks
  task automatic check_clean(logic [PTR_W-1:0] ptr, string what);
    wfec_tb_catalog_job job;
    logic [31:0] base;
    logic [31:0] w0;
    logic [31:0] w1;
    logic [31:0] expected;
    job = catalog[posted_job[int'(ptr)]];
    base = record_addr(ptr);
    w0 = wfec_tb_top.u_axi.read_word(base);
    w1 = wfec_tb_top.u_axi.read_word(base + 4);
    expected = job.w0;
    expected[7:0] = 8'(slot_of(ptr));
    expected[31] = !ptr[ring_log2];
    checks++;
    if (w0 !== expected || w1 !== job.w1)
      fail($sformatf(
           "%s: record %h\n    expected %s\n    got      %s",
           what,
           ptr,
           cpl_fields(
               expected, job.w1
           ),
           cpl_fields(
               w0, w1
           )
           ));
    check_eq(wfec_tb_top.u_axi.read_word(base + 12), job.w3, $sformatf(
             "%s: record %h word 3", what, ptr));
    foreach (job.outs[i]) begin
      byte unsigned got[$];
      foreach (job.outs[i].bytes[b])
      got.push_back(wfec_tb_top.u_axi.read_byte(job.outs[i].num[0] + b));
      board.compare_bytes(job.outs[i].line, job.outs[i].num[0], job.outs[i].bytes, got);
    end
  endtask

  // an error record, with err_detail anywhere in [low, high]; returns the detail
  task automatic check_error(logic [PTR_W-1:0] ptr, err_code_e code, int unsigned low,
                             int unsigned high, string what, output int unsigned detail);
    logic [31:0] base;
    logic [31:0] w0;
    logic [31:0] w1;
    logic [31:0] expected;
    base = record_addr(ptr);
    w0 = wfec_tb_top.u_axi.read_word(base);
    w1 = wfec_tb_top.u_axi.read_word(base + 4);
    expected = '0;
    expected[7:0] = 8'(slot_of(ptr));
    expected[10:8] = posted_words[int'(ptr)][0][2:0];
    expected[15:12] = code;
    expected[31] = !ptr[ring_log2];
    detail = int'(w1[7:0]);
    checks++;
    if (w0 !== expected || w1[31:8] != '0 || detail < low || detail > high)
      fail($sformatf(
           "%s: record %h\n    expected %s, detail %0d to %0d\n    got      %s",
           what,
           ptr,
           cpl_fields(
               expected, 32'(low)
           ),
           low,
           high,
           cpl_fields(
               w0, w1
           )
           ));
    check_eq(wfec_tb_top.u_axi.read_word(base + 12), 32'h0, $sformatf(
             "%s: record %h word 3", what, ptr));
  endtask

  task automatic expect_error(logic [PTR_W-1:0] ptr, err_code_e code, int unsigned detail,
                              string what);
    int unsigned unused;
    check_error(ptr, code, detail, detail, what, unused);
  endtask

  // a clean job after an error must decode as on a fresh engine
  task automatic recover(int unsigned job, string what);
    logic [PTR_W-1:0] ptr;
    post(job, ptr);
    wait_record(ptr, {what, ", recovery job"});
    check_clean(ptr, {what, ", recovery job"});
    consume(ptr);
  endtask

  // Counts from the later of the event and the record write of the job ahead to the B
  // handshake of this job's record. Callers that hold responses pass the release as the event.
  task automatic recovery_figure(string what, logic [PTR_W-1:0] ptr, longint unsigned event_cycle,
                                 bit oldest);
    longint unsigned ahead;
    longint unsigned start;
    longint unsigned done;
    string position;
    string origin;
    ahead = oldest ? 0 : record_cycle(ptr_add(ptr, -1));
    start = (ahead > event_cycle) ? ahead : event_cycle;
    done  = record_cycle(ptr);
    checks++;
    if (done <= start) begin
      fail($sformatf("%s: record at %0d is not after the event at %0d", what, done, start));
      return;
    end
    position = oldest ? "oldest" : "younger";
    origin   = (ahead > event_cycle) ? "the record ahead" : "the event";
    figures.push_back(
        $sformatf("recovery %s (%s job): %0d cycles from %s", what, position, done - start, origin
        ));
    check(done - start <= RECOVERY_LIMIT, $sformatf(
          "recovery %s: %0d cycles, limit %0d", what, done - start, RECOVERY_LIMIT));
  endtask

  task automatic expect_no_irq_event(string what);
    logic [31:0] status;
    reg_read(REG_IRQ_STATUS, status);
    check(status[2:1] == 2'b00, $sformatf("%s: IRQ_STATUS %h, no event expected", what, status));
    reg_read(REG_STATUS, status);
    check(!status[ST_HALTED], $sformatf("%s: STATUS %h halted", what, status));
  endtask

  task automatic test_bus();
    logic [PTR_W-1:0] ahead;
    logic [PTR_W-1:0] ptr;
    longint unsigned start;
    longint unsigned at;
    logic [31:0] low;
    logic [1:0] resp;

    // descriptor, load and output, each as the oldest job and behind a long one
    for (int client = 0; client < 3; client++) begin
      for (int younger = 0; younger < 2; younger++) begin
        string what;
        string client_name;
        bit write;
        resp = (younger != 0) ? 2'd3 : 2'd2;
        case (client)
          0: client_name = "descriptor";
          1: client_name = "load";
          default: client_name = "output";
        endcase
        what = $sformatf("%s bus error resp %0d", client_name, resp);
        setup(3, 32'h0);
        start = cycle;
        if (younger != 0) ahead = place(MEDIUM);
        ptr   = place(SMALL);
        write = (client == 2);
        case (client)
          0: begin
            low = DESC_BASE + DESC_BYTES * slot_of(ptr);
            wfec_tb_top.u_axi.add_error(1'b0, low, low + DESC_BYTES, resp);
          end
          1: wfec_tb_top.u_axi.add_error(1'b0, source_of(SMALL), source_end(SMALL), resp);
          default: wfec_tb_top.u_axi.add_error(1'b1, output_of(SMALL), output_end(SMALL), resp);
        endcase
        doorbell(at);
        if (younger != 0) begin
          wait_record(ahead, what);
          check_clean(ahead, {what, ", job ahead"});
        end
        wait_record(ptr, what);
        expect_error(ptr, ERR_BUS,
                     (client == 0) ? {2'(resp), 4'(CLI_DESC)} : (client == 1) ? {
                     2'(resp), 4'(CLI_LOAD)} : {2'(resp), 4'(CLI_OUT)},
                     what);
        if (client == 2) begin
          wait_event("b", output_of(SMALL), output_end(SMALL), start, at, what, 1'b1);
        end else begin
          low = (client == 0) ? DESC_BASE + DESC_BYTES * slot_of(ptr) : source_of(SMALL);
          wait_event("r", low, low + 32'h1000, start, at, what, 1'b1);
        end
        recovery_figure(what, ptr, at, younger == 0);
        consume(ptr);
        wfec_tb_top.u_axi.clear_errors();
        expect_no_irq_event(what);
        recover(SMALL, what);
        if (write) recover(LONG_EXEC, what);
      end
    end
  endtask

  task automatic test_illegal();
    logic [PTR_W-1:0] ahead;
    logic [PTR_W-1:0] ptr;
    longint unsigned start;
    longint unsigned at;

    // max_iter 0 fails check 6 and nothing else
    for (int younger = 0; younger < 2; younger++) begin
      setup(3, 32'h0);
      start = cycle;
      if (younger != 0) ahead = place(MEDIUM);
      ptr = place(SMALL, 32'hFFFF_FF0F);
      doorbell(at);
      if (younger != 0) begin
        wait_record(ahead, "illegal");
        check_clean(ahead, "illegal, job ahead");
      end
      wait_record(ptr, "illegal");
      expect_error(ptr, ERR_ILLEGAL, 6, "illegal max_iter");
      check(first_event("ar", source_of(SMALL), source_end(SMALL), start) == 0,
            "rejected job read its source");
      check(first_event("aw", output_of(SMALL), output_end(SMALL), start) == 0,
            "rejected job wrote its output");
      consume(ptr);
      recover(SMALL, "illegal");
      recover(PARITY, "illegal");
    end
  endtask

  task automatic test_parity();
    int unsigned hits[7];
    logic [PTR_W-1:0] ptr;
    logic [31:0] value;
    logic [31:0] w0;
    longint unsigned at;
    longint unsigned span;

    for (int group = GRP_LLR_SYS; group <= GRP_HARD; group++) begin
      string what;
      what = $sformatf("parity group %0d", group);
      hits[group] = 0;

      // armed before the post, so the group's first write in the job takes it
      setup(3, 32'h0);
      reg_write(REG_ERR_INJECT, 32'(group));
      reg_expect(REG_ERR_INJECT, 32'(group), {what, ", ERR_INJECT armed"});
      post(PARITY, ptr);
      wait_record(ptr, what);
      reg_expect(REG_ERR_INJECT, 32'h0, {what, ", ERR_INJECT after the job"});
      w0 = wfec_tb_top.u_axi.read_word(record_addr(ptr));

      // Groups 5 and 6 can be rewritten later in the job, so a clean decode is allowed here
      // and the arming time is swept below.
      if (group < GRP_BOUNDARY || w0[15:12] == ERR_PARITY) begin
        expect_error(ptr, ERR_PARITY, group, what);
        hits[group]++;
        figures.push_back($sformatf("%s: parity error with ERR_INJECT armed before the post", what
                          ));
      end else begin
        check_clean(ptr, {what, ", injection overwritten"});
      end
      consume(ptr);
      expect_no_irq_event(what);
      recover(PARITY, what);
      recover(SMALL, what);
      if (hits[group] > 0) continue;

      // length of the sweep job
      post(SHORT, ptr);
      at = apb.last_cycle;
      wait_record(ptr, what);
      span = record_cycle(ptr) - at;
      check_clean(ptr, what);
      consume(ptr);

      for (longint unsigned delay = 0; delay < span; delay += 12) begin
        longint unsigned posted;
        int unsigned detail;
        ptr = place(SHORT);
        doorbell(posted);
        while (cycle < posted + delay) @(posedge i_clk);
        reg_write(REG_ERR_INJECT, 32'(group));
        wait_record(ptr, what);
        reg_read(REG_ERR_INJECT, value);
        if (value != 0) reg_write(REG_ERR_INJECT, 32'h0);
        w0 = wfec_tb_top.u_axi.read_word(record_addr(ptr));
        if (w0[15:12] == ERR_NONE) begin
          check_clean(ptr, $sformatf("%s, armed %0d cycles after the post", what, delay));
        end else begin
          expect_error(ptr, ERR_PARITY, group, $sformatf(
                       "%s, armed %0d cycles after the post", what, delay));
          hits[group]++;
        end
        consume(ptr);
        if (verbose > 0)
          note($sformatf("%s armed at %0d: err %0d, taken %0d", what, delay, w0[15:12], value == 0
               ));
      end
      recover(PARITY, what);
      figures.push_back(
          $sformatf(
          "%s: %0d parity errors over %0d arming times", what, hits[group], (span + 11) / 12));
      check(hits[group] > 0, $sformatf("%s: no arming time gave a parity error", what));
    end
  endtask

  // a soft error in the held hard decisions after the final CRC pass, which ERR_INJECT
  // cannot reach, is planted through the RAM model and must end the write-back
  task automatic flip_held(int unsigned words);
    int unsigned held;
    held = int'(wfec_tb_top.u_dut.u_iter.held_r);
    for (int unsigned word = 0; word < words; word++) begin
      for (int unsigned unit = 0; unit < WORD_ENTRIES; unit++) begin
        unique case (held)
          0: wfec_tb_top.u_dut.u_iter.g_hd[0].u_hd_ram.g_flops.mem[word][unit][LANES] ^= 1'b1;
          1: wfec_tb_top.u_dut.u_iter.g_hd[1].u_hd_ram.g_flops.mem[word][unit][LANES] ^= 1'b1;
          default: wfec_tb_top.u_dut.u_iter.g_hd[2].u_hd_ram.g_flops.mem[word][unit][LANES] ^= 1'b1;
        endcase
      end
    end
  endtask

  task automatic test_held_parity();
    logic [PTR_W-1:0] ptr;
    string what;
    what = "held hard decisions";
    setup(3, 32'h0);
    post(PARITY, ptr);
    @(posedge i_clk iff wfec_tb_top.u_dut.u_iter.o_done);
    flip_held(7);
    wait_record(ptr, what);
    expect_error(ptr, ERR_PARITY, GRP_HARD, what);
    consume(ptr);
    recover(PARITY, what);
    recover(SMALL, what);
  endtask

  // reads while ERR_INJECT is armed must leave it armed for the next write
  task automatic test_inject_reads();
    logic [PTR_W-1:0] ptr;
    string what;
    what = "injection armed during reads";
    setup(3, 32'h0);
    post(LONG_EXEC, ptr);
    @(posedge i_clk iff wfec_tb_top.u_dut.u_iter.o_hi_start);
    reg_write(REG_ERR_INJECT, 32'(GRP_LLR_SYS));
    wait_record(ptr, what);
    check_clean(ptr, {what, ", reading job"});
    consume(ptr);
    reg_expect(REG_ERR_INJECT, 32'(GRP_LLR_SYS), {what, ", still armed"});
    post(PARITY, ptr);
    wait_record(ptr, what);
    expect_error(ptr, ERR_PARITY, GRP_LLR_SYS, {what, ", next writing job"});
    consume(ptr);
    recover(SMALL, what);
  endtask

  // the drain limit of an aborted, still unfilled descriptor counts from the abort, so a
  // fetch slower than WDOG_LIMIT that answers within WDOG_LIMIT of the abort must not halt
  task automatic test_slow_fetch();
    logic [PTR_W-1:0] ptr;
    logic [31:0] value;
    longint unsigned at;
    string what;
    what = "abort of a slow descriptor fetch";
    setup(3, 32'd200);
    wfec_tb_top.u_axi.configure(300, 4, 0, 0, 0, 0, 0, 1);
    post(SMALL, ptr);
    repeat (150) @(posedge i_clk);
    abort(ptr, at);
    wait_record(ptr, what);
    expect_error(ptr, ERR_ABORT, STEP_WAITING, what);
    reg_read(REG_STATUS, value);
    check(value[ST_HALTED] == 1'b0, {what, ": engine halted"});
    reg_read(REG_IRQ_STATUS, value);
    check(value[IRQ_FATAL] == 1'b0, {what, ": fatal event raised"});
    consume(ptr);
    wfec_tb_top.u_axi.configure(20, 4, 0, 0, 0, 0, 0, 1);
    reg_write(REG_WDOG_LIMIT, 32'h0);
    recover(SMALL, what);
  endtask

  task automatic test_wdog();
    logic [PTR_W-1:0] ptr;
    longint unsigned start;
    longint unsigned fetched;
    longint unsigned written;
    longint unsigned release_cycle;
    logic [31:0] status;

    // load: 2,304 beats cannot finish in 400 cycles
    setup(3, 32'd400);
    start = cycle;
    post(LONG_LOAD, ptr);
    wait_record(ptr, "watchdog in load");
    expect_error(ptr, ERR_WATCHDOG, STEP_LOAD, "watchdog in load");
    wait_event("r", DESC_BASE, DESC_BASE + 32'h1000, start, fetched, "watchdog in load");
    recovery_figure("watchdog in load", ptr, fetched + 400, 1'b1);
    consume(ptr);
    expect_no_irq_event("watchdog in load");
    reg_write(REG_WDOG_LIMIT, 32'd1_000_000);
    recover(SMALL, "watchdog in load");
    recover(LONG_LOAD, "watchdog in load");

    // execute: about 450 cycles of load, then 16 half-iterations of M = 256
    setup(3, 32'd1500);
    start = cycle;
    post(MEDIUM, ptr);
    wait_record(ptr, "watchdog in execute");
    expect_error(ptr, ERR_WATCHDOG, STEP_EXECUTE, "watchdog in execute");
    wait_event("r", DESC_BASE, DESC_BASE + 32'h1000, start, fetched, "watchdog in execute");
    recovery_figure("watchdog in execute", ptr, fetched + 1500, 1'b1);
    consume(ptr);
    expect_no_irq_event("watchdog in execute");
    reg_write(REG_WDOG_LIMIT, 32'd1_000_000);
    recover(MEDIUM, "watchdog in execute");

    // Write-back is held by withholding B. The responses are released 200 cycles after the
    // latest possible expiry, well inside the drain limit of 1,500 cycles.
    setup(3, 32'd1500);
    start = cycle;
    wfec_tb_top.u_axi.set_hold_b(1'b1);
    post(SMALL, ptr);
    wait_event("r", DESC_BASE, DESC_BASE + 32'h1000, start, fetched, "watchdog in write-back");
    wait_event("aw", output_of(SMALL), output_end(SMALL), start, written, "watchdog in write-back");
    check(written < fetched + 1500, "write-back started after the watchdog limit");
    while (cycle < fetched + 1700) @(posedge i_clk);
    reg_read(REG_CPL_TAIL, status);
    check_eq(status, 32'h0, "CPL_TAIL while the write-back responses are held");
    @(negedge i_clk);
    wfec_tb_top.u_axi.set_hold_b(1'b0);
    release_cycle = cycle;
    wait_record(ptr, "watchdog in write-back");
    expect_error(ptr, ERR_WATCHDOG, STEP_WRITE_BACK, "watchdog in write-back");
    recovery_figure("watchdog in write-back", ptr, release_cycle, 1'b1);
    consume(ptr);
    expect_no_irq_event("watchdog in write-back");
    reg_write(REG_WDOG_LIMIT, 32'd1_000_000);
    recover(SMALL, "watchdog in write-back");
  endtask

  // Two medium jobs, with a limit above one job's time but below two. The second job's
  // count must pause while it waits for the execute step.
  task automatic test_wdog_pause();
    logic [PTR_W-1:0] first;
    logic [PTR_W-1:0] second;
    longint unsigned start;
    longint unsigned fetched;
    longint unsigned single;
    longint unsigned limit;
    longint unsigned loaded;

    setup(3, 32'h0);
    start = cycle;
    post(MEDIUM, first);
    wait_record(first, "single medium job");
    check_clean(first, "single medium job");
    wait_event("r", DESC_BASE, DESC_BASE + 32'h1000, start, fetched, "single medium job");
    single = record_cycle(first) - fetched;
    consume(first);
    limit = single + single / 4;
    note($sformatf("watchdog pause: one job takes %0d cycles, limit %0d", single, limit));

    setup(3, 32'(limit));
    start  = cycle;
    first  = place(MEDIUM);
    second = place(MEDIUM);
    doorbell(fetched);
    wait_record(second, "watchdog pause");
    check_clean(first, "watchdog pause, first job");
    check_clean(second, "watchdog pause, second job");
    consume(second);
    expect_no_irq_event("watchdog pause");

    // the second job's load starts with the first one's execute
    wait_event("r", source_end(MEDIUM) - 8, source_end(MEDIUM), start, loaded, "watchdog pause");
    note($sformatf(
         "watchdog pause: second job ended %0d cycles after its load began",
         record_cycle(
             second
         ) - loaded
         ));
    check(record_cycle(second) - loaded > limit, $sformatf(
          "watchdog pause: the second job took %0d cycles, under the limit %0d, so the test proves nothing",
          record_cycle(
              second
          ) - loaded,
          limit
          ));
  endtask

  task automatic test_abort();
    logic [PTR_W-1:0] first;
    logic [PTR_W-1:0] second;
    logic [PTR_W-1:0] ptr;
    longint unsigned start;
    longint unsigned at;
    longint unsigned release_cycle;
    int unsigned detail;
    logic [31:0] value;

    // waiting: behind two medium jobs the third cannot get an input half
    setup(3, 32'h0);
    first = place(MEDIUM);
    second = place(MEDIUM);
    ptr = place(SMALL);
    doorbell(at);
    repeat (300) @(posedge i_clk);
    reg_expect(REG_DESC_HEAD, 32'(desc_tail), "abort waiting: every job fetched");
    abort(ptr, at);
    wait_record(ptr, "abort waiting");
    check_clean(first, "abort waiting, first job");
    check_clean(second, "abort waiting, second job");
    expect_error(ptr, ERR_ABORT, STEP_WAITING, "abort waiting");
    recovery_figure("abort waiting", ptr, at, 1'b0);
    consume(ptr);
    expect_no_irq_event("abort waiting");
    recover(SMALL, "abort waiting");

    // load, oldest and behind a medium job
    for (int younger = 0; younger < 2; younger++) begin
      setup(3, 32'h0);
      start = cycle;
      if (younger != 0) first = place(MEDIUM);
      ptr = place(LONG_LOAD);
      doorbell(at);
      wait_event("ar", source_of(LONG_LOAD), source_end(LONG_LOAD), start, at, "abort in load");
      while (cycle < at + 100) @(posedge i_clk);
      abort(ptr, at);
      wait_record(ptr, "abort in load");
      if (younger != 0) check_clean(first, "abort in load, job ahead");
      expect_error(ptr, ERR_ABORT, STEP_LOAD, "abort in load");
      recovery_figure("abort in load", ptr, at, younger == 0);
      consume(ptr);
      expect_no_irq_event("abort in load");
      recover(SMALL, "abort in load");
    end

    // execute, oldest
    setup(3, 32'h0);
    start = cycle;
    post(MEDIUM, ptr);
    wait_event("r", source_end(MEDIUM) - 8, source_end(MEDIUM), start, at, "abort in execute");
    while (cycle < at + 300) @(posedge i_clk);
    abort(ptr, at);
    wait_record(ptr, "abort in execute");
    expect_error(ptr, ERR_ABORT, STEP_EXECUTE, "abort in execute");
    recovery_figure("abort in execute", ptr, at, 1'b1);
    consume(ptr);
    recover(MEDIUM, "abort in execute");

    // loaded and waiting for the execute step, which may count as load or as waiting
    setup(3, 32'h0);
    start = cycle;
    first = place(MEDIUM);
    ptr   = place(MEDIUM);
    doorbell(at);
    wait_event("r", source_end(MEDIUM) - 8, source_end(MEDIUM), start, at, "abort after load");
    wait_event("r", source_end(MEDIUM) - 8, source_end(MEDIUM), at + 1, at, "abort after load");
    while (cycle < at + 200) @(posedge i_clk);
    reg_expect(REG_CPL_TAIL, 32'h0, "abort after load: first job still running");
    abort(ptr, at);
    wait_record(ptr, "abort after load");
    check_clean(first, "abort after load, job ahead");
    check_error(ptr, ERR_ABORT, STEP_WAITING, STEP_LOAD, "abort after load", detail);
    note($sformatf("abort of a loaded job waiting for execute: step %0d", detail));
    recovery_figure("abort after load", ptr, at, 1'b0);
    consume(ptr);
    recover(SMALL, "abort after load");

    // execute, behind a job that has just completed
    setup(3, 32'h0);
    first = place(MEDIUM);
    ptr   = place(MEDIUM);
    doorbell(at);
    wait_record(first, "abort in execute behind a job");
    check_clean(first, "abort in execute behind a job, job ahead");
    repeat (300) @(posedge i_clk);
    abort(ptr, at);
    wait_record(ptr, "abort in execute behind a job");
    expect_error(ptr, ERR_ABORT, STEP_EXECUTE, "abort in execute behind a job");
    recovery_figure("abort in execute behind a job", ptr, at, 1'b0);
    consume(ptr);
    recover(SMALL, "abort in execute behind a job");

    // write-back, with B held so that the step cannot end before the abort
    setup(3, 32'h0);
    start = cycle;
    wfec_tb_top.u_axi.set_hold_b(1'b1);
    post(LONG_EXEC, ptr);
    wait_event("aw", output_of(LONG_EXEC), output_end(LONG_EXEC), start, at, "abort in write-back");
    abort(ptr, at);
    repeat (200) @(posedge i_clk);
    reg_expect(REG_CPL_TAIL, 32'h0, "abort in write-back: record before the responses");
    @(negedge i_clk);
    wfec_tb_top.u_axi.set_hold_b(1'b0);
    release_cycle = cycle;
    wait_record(ptr, "abort in write-back");
    expect_error(ptr, ERR_ABORT, STEP_WRITE_BACK, "abort in write-back");
    recovery_figure("abort in write-back", ptr, release_cycle, 1'b1);
    consume(ptr);
    reg_read(REG_IRQ_STATUS, value);
    check(value[2:1] == 2'b00, $sformatf("abort in write-back: IRQ_STATUS %h", value));
    recover(LONG_EXEC, "abort in write-back");
    recover(SMALL, "abort in write-back");
  endtask

  // An abort lands in the last half-iteration of one job while the job ahead has its output
  // write in flight (B held) and the completion ring is full.
  task automatic test_abort_full();
    logic [PTR_W-1:0] fill[4];
    logic [PTR_W-1:0] ahead;
    logic [PTR_W-1:0] ptr;
    logic [PTR_W-1:0] behind;
    longint unsigned start;
    longint unsigned loaded;
    longint unsigned at;

    setup(2, 32'h0);
    foreach (fill[i]) fill[i] = place(SMALL);
    doorbell(at);
    wait_record(fill[3], "abort with a full ring");
    foreach (fill[i]) check_clean(fill[i], "abort with a full ring, filling job");

    start = cycle;
    wfec_tb_top.u_axi.set_hold_b(1'b1);
    ahead = place(SMALL);
    ptr = place(LONG_EXEC);
    behind = place(SMALL);
    doorbell(at);
    wait_event("aw", output_of(SMALL), output_end(SMALL), start, at, "abort with a full ring");

    // The execute step begins after the last source beat. Half-iteration 1 ends by
    // M + 48 = 1,584 cycles and the last one lasts at least M = 1,536 more.
    wait_event("r", source_end(LONG_EXEC) - 8, source_end(LONG_EXEC), start, loaded,
               "abort with a full ring");
    while (cycle < loaded + 1584 + 700) @(posedge i_clk);
    reg_expect(REG_CPL_TAIL, 32'h4, "abort with a full ring: records before the abort");
    abort(ptr, at);
    repeat (500) @(posedge i_clk);
    reg_expect(REG_CPL_TAIL, 32'h4, "abort with a full ring: records while B is held");
    reg_expect(REG_STATUS, 32'h0000_0303, "abort with a full ring: STATUS while B is held");
    @(negedge i_clk);
    wfec_tb_top.u_axi.set_hold_b(1'b0);
    repeat (500) @(posedge i_clk);
    reg_expect(REG_CPL_TAIL, 32'h4, "abort with a full ring: records while the ring is full");

    // the consumer frees the ring, then every record follows in order
    consume(fill[3]);
    at = apb.last_cycle;
    wait_record(behind, "abort with a full ring");
    check_clean(ahead, "abort with a full ring, job ahead");
    expect_error(ptr, ERR_ABORT, STEP_EXECUTE, "abort with a full ring");
    check_clean(behind, "abort with a full ring, job behind");
    recovery_figure("abort with a full ring", ptr, at, 1'b0);
    consume(behind);
    expect_no_irq_event("abort with a full ring");
    recover(LONG_EXEC, "abort with a full ring");
  endtask

  task automatic expect_abort_miss(string what);
    logic [31:0] value;
    for (int i = 0; i < 20; i++) begin
      reg_read(REG_IRQ_STATUS, value);
      if (value[IRQ_ABORT_MISS]) break;
    end
    check(value[IRQ_ABORT_MISS], $sformatf("%s: IRQ_STATUS %h, abort miss expected", what, value));
    reg_write(REG_IRQ_STATUS, 32'h1 << IRQ_ABORT_MISS);
    reg_expect(REG_IRQ_STATUS, 32'h0, {what, ": IRQ_STATUS after the clear"}, 32'h6);
  endtask

  task automatic test_abort_miss();
    logic [PTR_W-1:0] fill[2];
    logic [PTR_W-1:0] ptr;
    logic [PTR_W-1:0] running;
    longint unsigned start;
    longint unsigned at;

    // posted while fetching is off
    setup(3, 32'h0);
    reg_write(REG_CTRL, 32'h0);
    ptr = place(SMALL);
    doorbell(at);
    abort(ptr, at);
    expect_abort_miss("abort of a job not fetched");
    reg_expect(REG_DESC_HEAD, 32'h0, "abort of a job not fetched: DESC_HEAD");
    reg_write(REG_CTRL, 32'h1);
    wait_record(ptr, "abort of a job not fetched");
    check_clean(ptr, "abort of a job not fetched");
    consume(ptr);

    // an index beyond the jobs in flight
    start   = cycle;
    running = place(MEDIUM);
    doorbell(at);
    wait_event("ar", source_of(MEDIUM), source_end(MEDIUM), start, at, "abort of an unused index");
    abort(ptr_add(running, 1), at);
    expect_abort_miss("abort of an unused index");
    wait_record(running, "abort of an unused index");
    check_clean(running, "abort of an unused index, running job");
    consume(running);

    // a record already written
    abort(running, at);
    expect_abort_miss("abort of a completed job");
    repeat (200) @(posedge i_clk);
    reg_expect(REG_CPL_TAIL, 32'(cpl_head), "abort of a completed job: CPL_TAIL");
    check_clean(running, "abort of a completed job, record after the abort");

    // a record formed and waiting for ring space
    setup(1, 32'h0);
    foreach (fill[i]) fill[i] = place(SMALL);
    doorbell(at);
    wait_record(fill[1], "abort of a formed record");
    start = cycle;
    ptr   = place(SMALL);
    doorbell(at);
    wait_event("b", output_of(SMALL), output_end(SMALL), start, at, "abort of a formed record");
    repeat (300) @(posedge i_clk);
    reg_expect(REG_CPL_TAIL, 32'h2, "abort of a formed record: ring full");
    abort(ptr, at);
    expect_abort_miss("abort of a formed record");
    foreach (fill[i]) check_clean(fill[i], "abort of a formed record, filling job");
    consume(fill[1]);
    wait_record(ptr, "abort of a formed record");
    check_clean(ptr, "abort of a formed record");
    consume(ptr);
    expect_no_irq_event("abort of a formed record");
  endtask

  // Ring of two with three jobs. The third reuses index 0 once the first has completed, and
  // the abort must stop only the third.
  task automatic test_small_ring();
    logic [PTR_W-1:0] first;
    logic [PTR_W-1:0] second;
    logic [PTR_W-1:0] third;
    longint unsigned start;
    longint unsigned at;

    setup(1, 32'h0);
    start  = cycle;
    first  = place(SMALL);
    second = place(MEDIUM);
    doorbell(at);

    // slot 0 is written again only after its job has completed
    wait_record(first, "small ring");
    check_clean(first, "small ring, first job");
    consume(first);
    third = place(LONG_LOAD);
    doorbell(at);
    wait_event("ar", source_of(LONG_LOAD), source_end(LONG_LOAD), start, at, "small ring");
    repeat (100) @(posedge i_clk);
    abort(third, at);
    wait_record(third, "small ring");
    check_clean(second, "small ring, second job");
    expect_error(third, ERR_ABORT, STEP_LOAD, "small ring, third job");
    recovery_figure("abort in load, ring of two", third, at, 1'b0);
    consume(third);
    expect_no_irq_event("small ring");
    recover(SMALL, "small ring");
  endtask

  // A read that is never answered stops a job's load. The drain limit must halt the engine
  // WDOG_LIMIT cycles after the stop, and only a reset of the engine and the memory model
  // together recovers it. The stop is an abort first, then the watchdog.
  localparam longint unsigned HANG_LIMIT = 1000;

  task automatic test_hang();
    logic [PTR_W-1:0] ptr;
    logic [31:0] low;
    longint unsigned start;
    longint unsigned at;
    longint unsigned loaded;

    for (int by_watchdog = 0; by_watchdog < 2; by_watchdog++) begin
      string what;
      what = (by_watchdog != 0) ? "hang stopped by the watchdog" : "hang stopped by an abort";
      setup(3, 32'(HANG_LIMIT), 32'h2);
      start = cycle;
      low   = source_of(LONG_LOAD) + 32'h800;
      wfec_tb_top.u_axi.add_hang(low, low + 32'h80);
      post(LONG_LOAD, ptr);
      wait_event("ar", source_of(LONG_LOAD), source_end(LONG_LOAD), start, loaded, what);
      wait_event("ar", low, low + 32'h80, start, at, what);
      if (by_watchdog != 0) begin
        at = loaded + HANG_LIMIT;
      end else begin
        repeat (50) @(posedge i_clk);
        abort(ptr, at);
      end
      expect_halt(what, at);
      reg_expect(REG_CPL_TAIL, 32'h0, {what, ": CPL_TAIL"});
      check_eq(wfec_tb_top.u_axi.read_word(record_addr(ptr)), 32'h0, {what, ": record slot"});

      // a halted engine fetches nothing
      ptr = place(SMALL);
      doorbell(at);
      repeat (300) @(posedge i_clk);
      reg_expect(REG_DESC_HEAD, 32'h1, {what, ": DESC_HEAD while halted"});

      wfec_tb_top.reset_engine(4, 1'b0);
      wfec_tb_top.u_axi.clear_hangs();
      reg_expect(REG_STATUS, 32'h0, {what, ": STATUS after reset"});
      reg_expect(REG_FATAL_INFO, 32'h0, {what, ": FATAL_INFO after reset"});
      setup(3, 32'd1_000_000);
      recover(SMALL, what);
      recover(LONG_LOAD, what);
    end
  endtask

  // The watchdog stop is placed at the first source read plus the limit, which can be a few
  // cycles early, so the lower bound has some slack.
  task automatic expect_halt(string what, longint unsigned stop);
    longint unsigned halted_at;
    logic [31:0] value;
    halted_at = 0;
    while (cycle < stop + 10 * HANG_LIMIT) begin
      @(posedge i_clk);
      if (i_irq) begin
        halted_at = cycle;
        break;
      end
    end
    if (halted_at == 0) begin
      fail($sformatf("%s: no o_irq within %0d cycles of the stop", what, 10 * HANG_LIMIT));
      figures.push_back($sformatf("%s: no halt within %0d cycles", what, 10 * HANG_LIMIT));
    end else begin
      figures.push_back(
          $sformatf(
          "%s: o_irq %0d cycles after the stop, WDOG_LIMIT %0d", what, halted_at - stop, HANG_LIMIT
          ));
      check(halted_at + 16 >= stop + HANG_LIMIT && halted_at <= stop + HANG_LIMIT + 128, $sformatf(
            "%s: halt %0d cycles after the stop, WDOG_LIMIT %0d expected",
            what,
            halted_at - stop,
            HANG_LIMIT
            ));
    end
    reg_expect(REG_IRQ_STATUS, 32'h2, {what, ": IRQ_STATUS"}, 32'h6);
    reg_expect(REG_FATAL_INFO, 32'(FATAL_BUS_HANG), {what, ": FATAL_INFO"});
    reg_read(REG_STATUS, value);
    check(value[ST_HALTED] && value[ST_BUSY], $sformatf(
          "%s: STATUS %h, halted and busy expected", what, value));
  endtask

  // a failing completion write, with younger jobs in flight
  task automatic test_fatal();
    logic [PTR_W-1:0] ptr;
    logic [PTR_W-1:0] failing;
    logic [PTR_W-1:0] later[2];
    longint unsigned at;
    logic [31:0] value;

    setup(3, 32'h0, 32'h2);
    for (int i = 0; i < 2; i++) recover(SMALL, "fatal");
    failing = place(MEDIUM);
    foreach (later[i]) later[i] = place(LONG_EXEC);
    wfec_tb_top.u_axi.add_error(1'b1, record_addr(failing), record_addr(failing) + CPL_BYTES, 2'd2);
    doorbell(at);
    for (int i = 0; i < WAIT_LIMIT && !i_irq; i++) @(posedge i_clk);
    check_eq(i_irq, 1'b1, "fatal: o_irq after the failed completion write");
    for (int i = 0; i < POLL_LIMIT; i++) begin
      reg_read(REG_STATUS, value);
      if (value[ST_HALTED] && !value[ST_BUSY]) break;
      repeat (8) @(posedge i_clk);
    end
    check(value[ST_HALTED] && !value[ST_BUSY], $sformatf(
          "fatal: STATUS %h, halted and drained expected", value));
    reg_expect(REG_IRQ_STATUS, 32'h2, "fatal: IRQ_STATUS", 32'h6);
    reg_expect(REG_FATAL_INFO, (32'(failing) << 8) | FATAL_CPL_WRITE, "fatal: FATAL_INFO");
    reg_expect(REG_FATAL_ADDR, record_addr(failing), "fatal: FATAL_ADDR");
    reg_expect(REG_CPL_TAIL, 32'(failing), "fatal: CPL_TAIL");
    foreach (later[i])
      check_eq(wfec_tb_top.u_axi.read_word(record_addr(later[i])), 32'h0, $sformatf(
               "fatal: record slot of the younger job %0d", i));

    // data writes come before the record, so the failing job's output is complete
    foreach (catalog[MEDIUM].outs[i]) begin
      byte unsigned got[$];
      foreach (catalog[MEDIUM].outs[i].bytes[b])
      got.push_back(wfec_tb_top.u_axi.read_byte(catalog[MEDIUM].outs[i].num[0] + b));
      board.compare_bytes(catalog[MEDIUM].outs[i].line, catalog[MEDIUM].outs[i].num[0],
                          catalog[MEDIUM].outs[i].bytes, got);
    end

    // RING_SIZE restarts it
    reg_write(REG_IRQ_STATUS, 32'h2);
    setup(3, 32'h0);
    reg_expect(REG_STATUS, 32'h1, "fatal: STATUS after the restart");
    recover(MEDIUM, "fatal");
    recover(LONG_EXEC, "fatal");
    post(SMALL, ptr);
    wait_record(ptr, "fatal");
    check_clean(ptr, "fatal, job after the restart");
  endtask

endmodule

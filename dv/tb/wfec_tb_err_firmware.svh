class wfec_tb_err_firmware;
  wfec_tb_apb bus;

  function new();
    bus = new(apb);
  endfunction

  // job catalogue from a generated scenario that posts every job at once
  task load_catalog(int unsigned jobs = CATALOG_JOBS);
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
            record.num[0] < desc_area + DESCRIPTOR_BYTES * (1 << RING_MAX_LOG2)) begin
            int unsigned index;
            index = int'((record.num[0] - desc_area) / DESCRIPTOR_BYTES);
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
    if (catalog.size() != jobs || records != jobs)
      fail($sformatf(
           "catalogue %s: %0d descriptors and %0d records, %0d jobs expected",
           path,
           catalog.size(),
           records,
           jobs
           ));
  endtask

  task reg_access(bit write, logic [APB_AW-1:0] addr, logic [31:0] wdata, output logic [31:0] rdata,
                  output bit err);
    bus.access(write, addr, wdata, 4'b1111, rdata, err);
  endtask

  task reg_write(logic [APB_AW-1:0] addr, logic [31:0] data);
    logic [31:0] unused;
    bit err;
    reg_access(1'b1, addr, data, unused, err);
    check(!err, $sformatf("apb write %h = %h: unexpected o_pslverr", addr, data));
  endtask

  task reg_read(logic [APB_AW-1:0] addr, output logic [31:0] data);
    bit err;
    reg_access(1'b0, addr, '0, data, err);
    check(!err, $sformatf("apb read %h: unexpected o_pslverr", addr));
  endtask

  task reg_expect(logic [APB_AW-1:0] addr, logic [31:0] expected, string what,
                  logic [31:0] mask = '1);
    logic [31:0] data;
    reg_read(addr, data);
    check_eq(data & mask, expected & mask, $sformatf("%s (apb %h)", what, addr));
  endtask

  // ring arithmetic
  function int unsigned ring_size();
    return 1 << ring_log2;
  endfunction

  function logic [PTR_W-1:0] ptr_mask();
    return PTR_W'((1 << (ring_log2 + 1)) - 1);
  endfunction

  function logic [PTR_W-1:0] ptr_add(logic [PTR_W-1:0] ptr, int n);
    return (ptr + PTR_W'(n)) & ptr_mask();
  endfunction

  function int unsigned slot_of(logic [PTR_W-1:0] ptr);
    return int'(ptr) & (ring_size() - 1);
  endfunction

  function logic [31:0] record_addr(logic [PTR_W-1:0] ptr);
    return CPL_BASE + RECORD_BYTES * slot_of(ptr);
  endfunction

  // buffers of a catalogue job
  function logic [31:0] source_of(int unsigned job);
    return catalog[job].words[5];
  endfunction

  function logic [31:0] source_end(int unsigned job);
    return catalog[job].words[5] + ((catalog[job].words[1][28:13] + 32'd7) & ~32'd7);
  endfunction

  function logic [31:0] output_of(int unsigned job);
    return catalog[job].words[6];
  endfunction

  function logic [31:0] output_end(int unsigned job);
    return catalog[job].words[6] + ((catalog[job].words[1][12:0] + 32'd63) / 64) * 8 + 8;
  endfunction

  // bus log
  function longint unsigned first_event(string channel, logic [31:0] low, logic [31:0] high,
                                        longint unsigned after, bit errors_only = 1'b0);
    return wfec_tb_top.u_axi.first_event(channel, low, high, after, errors_only);
  endfunction

  task wait_event(string channel, logic [31:0] low, logic [31:0] high, longint unsigned after,
                  output longint unsigned at, input string what, input bit errors_only = 1'b0);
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

  function longint unsigned record_cycle(logic [PTR_W-1:0] ptr);
    return wfec_tb_top.u_axi.last_okay(record_addr(ptr), record_addr(ptr) + RECORD_BYTES);
  endfunction

  task give_up();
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
  task wait_idle(string what);
    logic [31:0] status;
    for (int i = 0; i < POLL_LIMIT; i++) begin
      reg_read(REG_STATUS, status);
      if (!status[ST_BUSY]) return;
      repeat (8) @(posedge i_clk);
    end
    fail($sformatf("%s: STATUS %h stays busy", what, status));
    give_up();
  endtask

  task setup(int unsigned log2, logic [31:0] wdog, logic [31:0] irq_enable = '0);
    reg_write(REG_CTRL, 32'h0);
    wait_idle("setup");
    ring_log2 = log2;
    wfec_tb_top.u_axi.fill(CPL_BASE, RECORD_BYTES * ring_size(), 8'h00);
    wfec_tb_top.u_axi.clear_errors();
    wfec_tb_top.u_axi.clear_hangs();
    wfec_tb_top.u_axi.set_hold_b(1'b0);
    wfec_tb_top.u_axi.set_hold_writes(1'b0);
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
  function logic [PTR_W-1:0] place(int unsigned job, logic [31:0] word0_and = '1);
    logic [PTR_W-1:0] ptr;
    logic [31:0] base;
    ptr  = desc_tail;
    base = DESC_BASE + DESCRIPTOR_BYTES * slot_of(ptr);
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

  task doorbell(output longint unsigned at);
    reg_write(REG_DESC_TAIL, 32'(desc_tail));
    at = apb.last_cycle;
  endtask

  // The catalogue job with harq_en and harq_first and its HARQ buffer at HARQ_AREA. With
  // harq_first every combined value starts at zero, so the job decodes as in the catalogue.
  function logic [PTR_W-1:0] place_harq(int unsigned job);
    logic [PTR_W-1:0] ptr;
    logic [31:0] base;
    ptr = place(job);
    base = DESC_BASE + DESCRIPTOR_BYTES * slot_of(ptr);
    posted_words[int'(ptr)][0][3] = 1'b1;
    posted_words[int'(ptr)][2][29] = 1'b1;
    posted_words[int'(ptr)][7] = HARQ_AREA;
    for (int w = 0; w < 8; w++)
      wfec_tb_top.u_axi.write_word(base + 4 * w, posted_words[int'(ptr)][w]);
    return ptr;
  endfunction

  task post(int unsigned job, output logic [PTR_W-1:0] ptr);
    longint unsigned unused;
    ptr = place(job);
    doorbell(unused);
  endtask

  task abort(logic [PTR_W-1:0] ptr, output longint unsigned at);
    reg_write(REG_ABORT, 32'(slot_of(ptr)));
    at = apb.last_cycle;
  endtask

  // waits until the record at ptr has been written
  task wait_record(logic [PTR_W-1:0] ptr, string what);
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

  task consume(logic [PTR_W-1:0] ptr);
    cpl_head = ptr_add(ptr, 1);
    reg_write(REG_CPL_HEAD, 32'(cpl_head));
  endtask

  // record checks
  task check_clean(logic [PTR_W-1:0] ptr, string what, input logic [1:0] harq_written = 2'd0);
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
    expected[20:19] = harq_written;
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
      int unsigned errors_ahead;
      errors_ahead = errors;
      foreach (job.outs[i].bytes[b])
      got.push_back(wfec_tb_top.u_axi.read_byte(job.outs[i].num[0] + b));
      board.compare_bytes(job.outs[i].line, job.outs[i].num[0], job.outs[i].bytes, got);
      if (errors != errors_ahead) note($sformatf("%s: output of record %h differs", what, ptr));
    end
  endtask

  // an error record, with err_detail anywhere in [low, high]; returns the detail
  task check_error(logic [PTR_W-1:0] ptr, logic [3:0] code, int unsigned low, int unsigned high,
                   string what, output int unsigned detail, input logic [1:0] harq_written = 2'd0);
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
    expected[20:19] = harq_written;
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

  task expect_error(logic [PTR_W-1:0] ptr, logic [3:0] code, int unsigned detail, string what);
    int unsigned unused;
    check_error(ptr, code, detail, detail, what, unused);
  endtask

  // a clean job after an error must decode as on a fresh engine
  task recover(int unsigned job, string what);
    logic [PTR_W-1:0] ptr;
    post(job, ptr);
    wait_record(ptr, {what, ", recovery job"});
    check_clean(ptr, {what, ", recovery job"});
    consume(ptr);
  endtask

  // Counts from the later of the event and the record write of the job ahead to the B
  // handshake of this job's record. Callers that hold responses pass the release as the event.
  task recovery_figure(string what, logic [PTR_W-1:0] ptr, longint unsigned event_cycle,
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

  // a soft error in the held hard decisions after the final CRC pass, which ERR_INJECT
  // cannot reach, is planted through the RAM model and must end the write-back
  task flip_held(int unsigned words);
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

  task expect_no_irq_event(string what);
    logic [31:0] status;
    reg_read(REG_IRQ_STATUS, status);
    check(status[2:1] == 2'b00, $sformatf("%s: IRQ_STATUS %h, no event expected", what, status));
    reg_read(REG_STATUS, status);
    check(!status[ST_HALTED], $sformatf("%s: STATUS %h halted", what, status));
  endtask
endclass

module wfec_tb_runner
  import wfec_pkg::*;
  import wfec_tb_pkg::*;
  import wfec_tb_apb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_irq,
    wfec_tb_apb_if apb
);

  // the generator puts every buffer that a job may write at or above this address
  localparam logic [31:0] OUTPUT_AREA = 32'h3000_0000;

  // reads of IRQ_STATUS after an ABORT write that must miss
  localparam int unsigned MISS_READS = 20;

  wfec_tb_scenario scenario;
  wfec_tb_scoreboard board = new;

  // firmware view of the rings
  int unsigned ring_log2 = RING_MAX_LOG2;
  logic [31:0] desc_base = '0;
  logic [31:0] cpl_base = '0;
  logic [31:0] irq_enable = '0;
  bit irq_mode = 1'b0;
  bit enabled = 1'b0;
  logic [PTR_W-1:0] cpl_head = '0;
  logic [PTR_W-1:0] desc_tail = '0;

  // run state
  bit posted = 1'b0;
  longint unsigned first_post_cycle = 0;
  longint unsigned last_post_cycle = 0;
  longint unsigned progress_cycle = 0;
  longint unsigned throughput_limit = 0;
  longint unsigned throughput_end = 0;
  bit throughput_seen = 1'b0;
  bit halted = 1'b0;
  bit hung = 1'b0;
  bit halt_expected = 1'b0;
  bit halt_checked = 1'b0;
  bit fatal_held = 1'b0;
  bit miss_expected = 1'b0;
  int unsigned open_aborts = 0;
  bit consumer_stop = 1'b0;
  bit consumer_running = 1'b0;
  int unsigned spurious = 0;

  // Race cases print their records, register events and bus handshakes for an outside
  // checker, because their outcome depends on timing.
  bit race_mode = 1'b0;
  longint unsigned race_start = 0;

  // limits, changed by plusargs
  int unsigned wait_limit = 300_000;
  int unsigned poll_interval = 40;
  int unsigned reset_at = 0;
  int unsigned reset_cycles = 6;

  initial begin
    void'($value$plusargs("wait_limit=%d", wait_limit));
    void'($value$plusargs("poll=%d", poll_interval));
    void'($value$plusargs("reset_at=%d", reset_at));
  end

  class wfec_tb_runner_tests;
    wfec_tb_apb bus;

    function new();
      bus = new(apb);
    endfunction

    function logic [PTR_W-1:0] ptr_mask();
      return PTR_W'((1 << (ring_log2 + 1)) - 1);
    endfunction

    function int unsigned ring_size();
      return 1 << ring_log2;
    endfunction

    // Runs the scenario, or with +reset_at=N resets the engine at the first cycle, N or more
    // cycles after the first post, with a burst outstanding (or 1000 cycles later without one),
    // and then runs the whole scenario again from its first record.
    task run_file(string path);
      bit finished;
      scenario = new;
      if (!scenario.load(path)) return;
      if (reset_at == 0) begin
        execute();
        return;
      end

      finished = 1'b0;
      fork
        begin
          execute();
          finished = 1'b1;
        end
        begin
          wait (posted);
          while (cycle < first_post_cycle + reset_at) @(posedge i_clk);
          for (
              int i = 0;
              i < 1000 && wfec_tb_top.u_axi.read_queue.size() == 0 &&
               wfec_tb_top.u_axi.writes_open == 0;
              i++
          )
          @(posedge i_clk);
        end
      join_any
      disable fork;
      consumer_running = 1'b0;
      if (finished) begin
        fail($sformatf(
             "scenario ended before the reset at %0d cycles after the first post", reset_at));
        return;
      end
      note($sformatf(
           "reset with %0d read and %0d write bursts outstanding",
           wfec_tb_top.u_axi.read_queue.size(),
           wfec_tb_top.u_axi.writes_open
           ));
      wfec_tb_top.reset_engine(reset_cycles, 1'b1);
      bus.expect_reg(REG_STATUS, 32'h0, "STATUS after reset");
      bus.expect_reg(REG_CTRL, 32'h0, "CTRL after reset");
      bus.expect_reg(REG_DESC_HEAD, 32'h0, "DESC_HEAD after reset");
      bus.expect_reg(REG_CPL_TAIL, 32'h0, "CPL_TAIL after reset");
      bus.expect_reg(REG_RING_SIZE, 32'h8, "RING_SIZE after reset");
      execute();
    endtask

    task execute();
      race_mode = 1'b0;
      foreach (scenario.records[i]) if (scenario.records[i].kind == "settle") race_mode = 1'b1;
      if (race_mode) begin
        execute_race();
        return;
      end
      board.clear();
      wfec_tb_top.u_axi.clear_errors();
      wfec_tb_top.u_axi.clear_allowed();
      wfec_tb_top.u_axi.set_hold_b(1'b0);
      wfec_tb_top.u_axi.set_watch('0, '0);
      ring_log2 = RING_MAX_LOG2;
      irq_mode = 1'b0;
      enabled = 1'b0;
      cpl_head = '0;
      desc_tail = '0;
      posted = 1'b0;
      halted = 1'b0;
      hung = 1'b0;
      halt_expected = 1'b0;
      halt_checked = 1'b0;
      fatal_held = 1'b0;
      miss_expected = 1'b0;
      open_aborts = 0;
      throughput_limit = 0;
      throughput_seen = 1'b0;
      consumer_stop = 1'b0;
      foreach (scenario.records[i]) begin
        wfec_tb_record record;
        record = scenario.records[i];
        if (record.kind == "cpl")
          board.add(record.line, int'(record.num[0]), record.num[1], record.num[2], record.num[3]);
        if (record.kind == "halt") halt_expected = 1'b1;
      end

      fork
        consumer();
        throughput_monitor();
      join_none

      foreach (scenario.records[i]) begin
        do_record(scenario.records[i]);
        if (hung || halted) break;
      end

      // let stray traffic show itself, then take what is left in the ring
      if (!hung) repeat (200) @(posedge i_clk);
      consumer_stop = 1'b1;
      while (consumer_running) @(posedge i_clk);
      disable fork;
      finish_checks();
    endtask

    task do_record(wfec_tb_record record);
      case (record.kind)
        "cfg": do_cfg(record);
        "axi":
        wfec_tb_top.u_axi.configure(int'(record.num[0]), int'(record.num[1]), int'(record.num[2]),
                                    int'(record.num[3]), int'(record.num[4]), int'(record.num[5]),
                                    int'(record.num[6]), record.num[7]);
        "err":
        wfec_tb_top.u_axi.add_error(record.word == "write", record.num[0], record.num[1],
                                    record.num[2]);
        "mem": begin
          foreach (record.bytes[i])
          wfec_tb_top.u_axi.write_byte(record.num[0] + i, record.bytes[i]);
          if (record.num[0] >= OUTPUT_AREA)
            wfec_tb_top.u_axi.allow_writes(record.num[0], record.num[0] + record.bytes.size());
        end
        "post": do_post(record);
        "wait": do_wait(record);
        "out": do_out(record);
        "bits2llr": bits_to_llr(record.num[0], record.num[1], record.num[2]);
        "throughput": throughput_limit = record.num[0];
        "inject": bus.write_ok(REG_ERR_INJECT, record.num[0]);
        "abort": do_abort(record);
        "halt": do_halt(record);
        default: ;
      endcase
    endtask

    task execute_race();
      bit started;
      board.clear();
      wfec_tb_top.u_axi.clear_errors();
      wfec_tb_top.u_axi.clear_allowed();
      wfec_tb_top.u_axi.set_hold_b(1'b0);
      wfec_tb_top.u_axi.set_watch('0, '0);
      ring_log2 = RING_MAX_LOG2;
      irq_mode = 1'b0;
      enabled = 1'b0;
      cpl_head = '0;
      desc_tail = '0;
      posted = 1'b0;
      halted = 1'b0;
      hung = 1'b0;
      fatal_held = 1'b0;
      miss_expected = 1'b0;
      consumer_stop = 1'b0;
      started = 1'b0;

      fork
        consumer();
      join_none

      // event times count from the first race record
      foreach (scenario.records[i]) begin
        wfec_tb_record record;
        record = scenario.records[i];
        case (record.kind)
          "race": begin
            if (!started) begin
              race_start = cycle;
              wfec_tb_top.u_axi.start_log();
              started = 1'b1;
            end
            while (cycle < race_start + record.num[0]) @(posedge i_clk);
            race_event(int'(record.num[1]), record.num[2]);
          end
          "settle": race_settle(record.num[0]);
          "dump":   race_dump(record.num[0], int'(record.num[1]));
          default:  do_record(record);
        endcase
      end

      consumer_stop = 1'b1;
      while (consumer_running) @(posedge i_clk);
      disable fork;
      race_report();
    endtask

    task race_event(int unsigned action, logic [31:0] value);
      logic [APB_AW-1:0] addr;
      logic [31:0] unused;
      bit err;
      case (action)
        0: addr = REG_DESC_TAIL;
        1: addr = REG_ABORT;
        2: addr = REG_ERR_INJECT;
        3: addr = REG_WDOG_LIMIT;
        default: begin
          fail($sformatf("race action %0d is unknown", action));
          return;
        end
      endcase
      if (action == 0 && !enabled) begin
        bus.write_ok(REG_CTRL, 32'h1);
        enabled = 1'b1;
      end
      bus.access(1'b1, addr, value, 4'b1111, unused, err);
      if (action == 0 && !err) desc_tail = PTR_W'(value);
      $display("RACE apb %0d %0h %0d %0d", action, value, err, apb.last_cycle - race_start);
    endtask

    // idle with every record taken, or halted and drained
    task race_settle(longint unsigned limit);
      logic [31:0] status;
      logic [31:0] tail;
      longint unsigned start;
      start = cycle;
      forever begin
        repeat (32) @(posedge i_clk);
        bus.read_ok(REG_STATUS, status);
        bus.read_ok(REG_CPL_TAIL, tail);
        if (!status[ST_BUSY] && (PTR_W'(tail) == cpl_head || status[ST_HALTED])) break;
        if (cycle - start > limit) begin
          $display("RACE timeout %0d", cycle - race_start);
          report_state();
          break;
        end
      end
      repeat (64) @(posedge i_clk);
      drain();
    endtask

    task race_dump(longint unsigned addr, int unsigned count);
      string text;
      text = "";
      for (int unsigned i = 0; i < count; i++)
        text = {text, $sformatf("%02h", wfec_tb_top.u_axi.read_byte(addr + i))};
      $display("RACE mem %0h %s", addr, text);
    endtask

    task race_report();
      logic [31:0] values[6];
      logic [APB_AW-1:0] addrs[6] = '{
          REG_STATUS,
          REG_DESC_HEAD,
          REG_CPL_TAIL,
          REG_IRQ_STATUS,
          REG_FATAL_INFO,
          REG_FATAL_ADDR
      };
      foreach (addrs[i]) bus.read_ok(addrs[i], values[i]);
      $display("RACE regs %0h %0h %0h %0h %0h %0h", values[0], values[1], values[2], values[3],
               values[4], values[5]);
      foreach (wfec_tb_top.u_axi.ar_log[i])
        $display(
            "RACE ar %0d %0d %0h",
            wfec_tb_top.u_axi.ar_req_log[i].cycle - race_start,
            wfec_tb_top.u_axi.ar_log[i].cycle - race_start,
            wfec_tb_top.u_axi.ar_log[i].addr
        );
      foreach (wfec_tb_top.u_axi.aw_log[i])
        $display(
            "RACE aw %0d %0d %0h",
            wfec_tb_top.u_axi.aw_req_log[i].cycle - race_start,
            wfec_tb_top.u_axi.aw_log[i].cycle - race_start,
            wfec_tb_top.u_axi.aw_log[i].addr
        );
      foreach (wfec_tb_top.u_axi.b_log[i])
        $display(
            "RACE b %0d %0h %0d",
            wfec_tb_top.u_axi.b_log[i].cycle - race_start,
            wfec_tb_top.u_axi.b_log[i].addr,
            wfec_tb_top.u_axi.b_log[i].resp
        );
      foreach (wfec_tb_top.u_axi.r_log[i])
        if (wfec_tb_top.u_axi.r_log[i].resp != 2'b00)
          $display(
              "RACE r %0d %0h %0d",
              wfec_tb_top.u_axi.r_log[i].cycle - race_start,
              wfec_tb_top.u_axi.r_log[i].addr,
              wfec_tb_top.u_axi.r_log[i].resp
          );
      foreach (wfec_tb_top.u_axi.w0_log[i])
        $display(
            "RACE w0 %0d %0h",
            wfec_tb_top.u_axi.w0_log[i].cycle - race_start,
            wfec_tb_top.u_axi.w0_log[i].addr
        );
      $display("RACE end %0d", cycle - race_start);
      checks++;
    endtask

    task do_cfg(wfec_tb_record record);
      logic [31:0] status;
      if (enabled) begin
        bus.write_ok(REG_CTRL, 32'h0);
        enabled = 1'b0;
        for (int i = 0; i < 10000; i++) begin
          bus.read_ok(REG_STATUS, status);
          if (!status[1]) break;
        end
      end
      ring_log2  = int'(record.num[0]);
      desc_base  = record.num[1];
      cpl_base   = record.num[2];
      irq_enable = record.num[4];

      // completion ring is cleared before the rings are set up
      wfec_tb_top.u_axi.fill(cpl_base, RECORD_BYTES * ring_size(), 8'h00);
      wfec_tb_top.u_axi.set_watch(cpl_base, cpl_base + RECORD_BYTES * ring_size());
      wfec_tb_top.u_axi.allow_writes(cpl_base, cpl_base + RECORD_BYTES * ring_size());

      bus.write_ok(REG_DESC_BASE, desc_base);
      bus.write_ok(REG_CPL_BASE, cpl_base);
      bus.write_ok(REG_RING_SIZE, ring_log2);
      bus.write_ok(REG_WDOG_LIMIT, record.num[3]);
      bus.write_ok(REG_IRQ_ENABLE, irq_enable);
      cpl_head  = '0;
      desc_tail = '0;
      irq_mode  = irq_enable[IRQ_BIT_PENDING];
    endtask

    task do_post(wfec_tb_record record);
      if (!enabled) begin
        bus.write_ok(REG_CTRL, 32'h1);
        enabled = 1'b1;
      end
      bus.write_ok(REG_DESC_TAIL, record.num[0]);
      desc_tail = PTR_W'(record.num[0]);
      last_post_cycle = apb.last_cycle;
      if (!posted) first_post_cycle = last_post_cycle;
      posted = 1'b1;
    endtask

    task do_wait(wfec_tb_record record);
      progress_cycle = cycle;
      while (board.compared < record.num[0] && !halted) begin
        @(posedge i_clk);
        if (cycle - progress_cycle > wait_limit) begin
          fail($sformatf(
               "no completion for %0d cycles while waiting for %0d (scenario line %0d)",
               wait_limit,
               record.num[0],
               record.line
               ));
          report_state();
          hung = 1'b1;
          break;
        end
      end
    endtask

    // Only a job from CPL_TAIL up to DESC_TAIL can still be stopped, so an index that none of
    // them has must miss. For any other index the outcome depends on timing and the records
    // decide, so a miss is then let pass.
    task do_abort(wfec_tb_record record);
      logic [31:0] tail;
      logic [31:0] status;
      logic [PTR_W-1:0] pending;
      int unsigned index;
      bit live;
      bit seen;
      index = int'(record.num[0]);
      while (cycle < last_post_cycle + record.num[1]) @(posedge i_clk);
      bus.read_ok(REG_CPL_TAIL, tail);
      live = 1'b0;
      for (
          pending = PTR_W'(tail) & ptr_mask();
          pending != desc_tail;
          pending = (pending + 1) & ptr_mask()
      )
        if ((int'(pending) & (ring_size() - 1)) == index) live = 1'b1;
      if (live) begin
        open_aborts++;
        bus.write_ok(REG_ABORT, record.num[0]);
        return;
      end

      miss_expected = 1'b1;
      bus.write_ok(REG_ABORT, record.num[0]);
      seen = 1'b0;
      for (int i = 0; i < MISS_READS && !seen; i++) begin
        bus.read_ok(REG_IRQ_STATUS, status);
        seen = status[IRQ_BIT_MISS];
      end
      check(seen, $sformatf(
            "abort of index %0d (scenario line %0d) with CPL_TAIL %h, DESC_TAIL %h: IRQ_STATUS %h after %0d reads, abort miss expected",
            index,
            record.line,
            tail,
            desc_tail,
            status,
            MISS_READS
            ));
      if (seen) begin
        bus.write_ok(REG_IRQ_STATUS, 32'h1 << IRQ_BIT_MISS);
        bus.read_ok(REG_IRQ_STATUS, status);
        check(!status[IRQ_BIT_MISS], $sformatf(
              "IRQ_STATUS %h after writing 1 to the abort miss bit", status));
        note($sformatf("abort of index %0d missed and was cleared", index));
      end
      miss_expected = 1'b0;
    endtask

    task do_halt(wfec_tb_record record);
      logic [31:0] status;
      logic [31:0] value;
      logic [PTR_W-1:0] pointer;
      longint unsigned start;
      pointer = PTR_W'(record.num[1]);

      // halted, then drained
      start   = cycle;
      forever begin
        bus.read_ok(REG_STATUS, status);
        if (status[ST_HALTED] && !status[ST_BUSY]) break;
        if (cycle - start > wait_limit) begin
          fail($sformatf(
               "STATUS %h %0d cycles into the wait for the halt (scenario line %0d), halted and idle expected",
               status,
               wait_limit,
               record.line
               ));
          report_state();
          hung = 1'b1;
          return;
        end
        repeat (16) @(posedge i_clk);
      end

      bus.read_ok(REG_CPL_TAIL, value);
      check_eq(value, 32'(pointer), "CPL_TAIL after the halt");
      check_eq(cpl_head, pointer, "records consumed before the halt");
      bus.read_ok(REG_FATAL_INFO, value);
      check_eq(value, (32'(pointer) << 8) | 32'(record.num[0]), "FATAL_INFO after the halt");
      bus.read_ok(REG_FATAL_ADDR, value);
      check_eq(value, record.num[2], "FATAL_ADDR after the halt");
      bus.read_ok(REG_IRQ_STATUS, value);
      check(value[IRQ_BIT_FATAL], $sformatf("IRQ_STATUS %h after the halt, fatal expected", value));
      @(posedge i_clk);
      check_eq(i_irq, |(value[2:0] & irq_enable[2:0]), $sformatf(
               "o_irq with IRQ_STATUS %h and IRQ_ENABLE %h", value, irq_enable));

      bus.write_ok(REG_IRQ_STATUS, 32'h1 << IRQ_BIT_FATAL);
      bus.read_ok(REG_IRQ_STATUS, value);
      check(!value[IRQ_BIT_FATAL], $sformatf("IRQ_STATUS %h after writing 1 to the fatal bit", value
            ));
      @(posedge i_clk);
      check_eq(i_irq, |(value[2:0] & irq_enable[2:0]), $sformatf(
               "o_irq after the fatal clear, IRQ_STATUS %h and IRQ_ENABLE %h", value, irq_enable));
      bus.read_ok(REG_STATUS, status);
      check(status[ST_HALTED] && !status[ST_BUSY], $sformatf(
            "STATUS %h after the fatal clear, halted and idle expected", status));
      note($sformatf(
           "halt checked: cause %0d, pointer %h, address %h", record.num[0], pointer, record.num[2]
           ));
      fatal_held   = 1'b0;
      halt_checked = 1'b1;
    endtask

    task do_out(wfec_tb_record record);
      byte unsigned got[$];
      foreach (record.bytes[i]) got.push_back(wfec_tb_top.u_axi.read_byte(record.num[0] + i));
      board.compare_bytes(record.line, record.num[0], record.bytes, got);
    endtask

    // encoder output to saturated LLR bytes, a 0 bit as +31 and a 1 bit as -31
    function void bits_to_llr(longint unsigned source, longint unsigned destination,
                              longint unsigned count);
      for (longint unsigned i = 0; i < count; i++) begin
        byte unsigned packed_bits;
        packed_bits = wfec_tb_top.u_axi.read_byte(source + i / 8);
        wfec_tb_top.u_axi.write_byte(destination + i, packed_bits[i%8] ? 8'hE1 : 8'h1F);
      end
    endfunction

    task report_state();
      string names[6] = '{
          "STATUS",
          "DESC_HEAD",
          "DESC_TAIL",
          "CPL_TAIL",
          "IRQ_STATUS",
          "FATAL_INFO"
      };
      logic [APB_AW-1:0] addrs[6] = '{
          REG_STATUS,
          REG_DESC_HEAD,
          REG_DESC_TAIL,
          REG_CPL_TAIL,
          REG_IRQ_STATUS,
          REG_FATAL_INFO
      };
      string text;
      text = "";
      foreach (names[i]) begin
        logic [31:0] value;
        bit err;
        bus.read(addrs[i], value, err);
        text = {text, $sformatf(" %s %h", names[i], value)};
      end
      note($sformatf("engine:%s CPL_HEAD %h", text, cpl_head));
      note($sformatf(
           "memory model: %0d reads and %0d writes outstanding, %0d B responses queued",
           wfec_tb_top.u_axi.read_queue.size(),
           wfec_tb_top.u_axi.writes_open,
           wfec_tb_top.u_axi.resp_queue.size()
           ));
    endtask

    // firmware side of the completion ring
    task consumer();
      consumer_running = 1'b1;
      while (!consumer_stop) begin
        if (irq_mode) begin
          @(posedge i_clk);
          if (!i_irq || fatal_held || miss_expected) continue;
        end else begin
          repeat (poll_interval) @(posedge i_clk);
        end
        if (consumer_stop) break;
        drain();
      end
      consumer_running = 1'b0;
    endtask

    task drain();
      logic [31:0] tail;
      logic [31:0] status;
      logic [31:0] info;
      logic [31:0] addr;
      logic [PTR_W-1:0] distance;
      bus.read_ok(REG_CPL_TAIL, tail);
      check(tail[31:PTR_W] == '0 && (tail & ~32'(ptr_mask())) == 0, $sformatf(
            "CPL_TAIL %h has bits above the pointer", tail));
      distance = (PTR_W'(tail) - cpl_head) & ptr_mask();
      if (distance > ring_size()) begin
        fail($sformatf(
             "CPL_TAIL %h is %0d ahead of CPL_HEAD %h, more than the ring", tail, distance, cpl_head
             ));
        hung = 1'b1;
        return;
      end

      if (distance == 0) begin
        // the race checker reads the halt and the abort miss from the final registers
        if (!irq_mode || race_mode) return;
        bus.read_ok(REG_IRQ_STATUS, status);
        if (status[IRQ_BIT_FATAL] && halt_expected && !halt_checked) begin
          // the halt record checks and clears it
          fatal_held = 1'b1;
        end else if (status[IRQ_BIT_FATAL]) begin
          bus.read_ok(REG_FATAL_INFO, info);
          bus.read_ok(REG_FATAL_ADDR, addr);
          fail($sformatf(
               "engine halted: cause %0d, pointer %h, address %h", info[3:0], info[16:8], addr));
          bus.write_ok(REG_IRQ_STATUS, 32'h1 << IRQ_BIT_FATAL);
          halted = 1'b1;
        end else if (status[IRQ_BIT_MISS]) begin
          if (!miss_expected) claim_miss(status);
        end else if (!status[IRQ_BIT_PENDING]) begin
          spurious++;
          if (spurious == 1000) fail($sformatf("o_irq stays high with IRQ_STATUS %h", status));
        end
        return;
      end

      spurious = 0;
      for (int n = 0; n < int'(distance); n++) begin
        int unsigned slot;
        logic [31:0] base;
        slot = int'(cpl_head) & (ring_size() - 1);
        base = cpl_base + RECORD_BYTES * slot;
        if (race_mode) begin
          $display("RACE cpl %0h %0h %0h %0h %0h %0d", slot, wfec_tb_top.u_axi.read_word(base),
                   wfec_tb_top.u_axi.read_word(base + 4), wfec_tb_top.u_axi.read_word(base + 8),
                   wfec_tb_top.u_axi.read_word(base + 12), cycle - race_start);
          cpl_head = (cpl_head + 1) & ptr_mask();
          continue;
        end
        board.compare_cpl(slot, wfec_tb_top.u_axi.read_word(base), wfec_tb_top.u_axi.read_word(
                          base + 4), wfec_tb_top.u_axi.read_word(base + 8),
                          wfec_tb_top.u_axi.read_word(base + 12));
        cpl_head = (cpl_head + 1) & ptr_mask();
      end
      progress_cycle = cycle;
      bus.write_ok(REG_CPL_HEAD, 32'(cpl_head));

      // o_irq is registered, so it still shows the old level in the next cycle
      if (irq_mode) repeat (2) @(posedge i_clk);
    endtask

    // a miss that no ABORT write of the scenario can explain fails
    task claim_miss(logic [31:0] status);
      if (open_aborts > 0)
        note($sformatf("abort miss after an abort of a job in flight, IRQ_STATUS %h", status));
      else fail($sformatf("IRQ_STATUS %h: abort miss with no abort that may miss", status));
      bus.write_ok(REG_IRQ_STATUS, 32'h1 << IRQ_BIT_MISS);
    endtask

    task throughput_monitor();
      wait (posted);
      while (wfec_tb_top.u_axi.watch_ok < board.expected.size()) @(posedge i_clk);
      while (!i_irq) @(posedge i_clk);
      throughput_end  = cycle;
      throughput_seen = 1'b1;
    endtask

    task finish_checks();
      logic [31:0] tail;
      logic [31:0] status;
      if (hung || halted) begin
        fail($sformatf(
             "scenario stopped early, %0d of %0d completions checked",
             board.compared,
             board.expected.size()
             ));
        return;
      end

      drain();
      check(board.compared == board.expected.size(), $sformatf(
            "%0d of %0d expected completions were checked", board.compared, board.expected.size()));
      check(board.matched == board.expected.size(), $sformatf(
            "%0d of %0d completions matched", board.matched, board.expected.size()));
      bus.read_ok(REG_CPL_TAIL, tail);
      check_eq(tail, 32'(cpl_head), "CPL_TAIL at the end (extra completions?)");
      bus.read_ok(REG_STATUS, status);
      check(!status[ST_BUSY], $sformatf("STATUS %h: still busy at the end", status));
      if (halt_expected)
        check(status[ST_HALTED] && halt_checked, $sformatf(
              "STATUS %h: the expected halt was not checked", status));
      else check(!status[ST_HALTED], $sformatf("STATUS %h: halted at the end", status));
      bus.read_ok(REG_IRQ_STATUS, status);
      check(!status[IRQ_BIT_FATAL], $sformatf("IRQ_STATUS %h: fatal event at the end", status));
      if (status[IRQ_BIT_MISS]) claim_miss(status);
      note($sformatf(
           "%0d completions and %0d output regions checked", board.compared, board.out_regions));

      if (throughput_limit > 0) begin
        check(throughput_seen, "throughput: no interrupt after the last completion");
        if (throughput_seen) begin
          longint unsigned used;
          used = throughput_end - first_post_cycle;
          note($sformatf(
               "throughput: %0d cycles from first post to the last interrupt, limit %0d",
               used,
               throughput_limit
               ));
          check(used <= throughput_limit, $sformatf(
                "throughput: %0d cycles exceed the limit %0d", used, throughput_limit));
        end
      end
    endtask

  endclass

  task automatic run_file(string path);
    wfec_tb_runner_tests tests;
    tests = new;
    tests.run_file(path);
  endtask

endmodule

class wfec_tb_err_faults extends wfec_tb_err_firmware;

  task test_bus();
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
            low = DESC_BASE + DESCRIPTOR_BYTES * slot_of(ptr);
            wfec_tb_top.u_axi.add_error(1'b0, low, low + DESCRIPTOR_BYTES, resp);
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
        expect_error(ptr, CODE_BUS,
                     (client == 0) ? {2'(resp), 4'(CLIENT_DESCRIPTOR)} : (client == 1) ? {
                   2'(resp), 4'(CLIENT_LOAD)} : {2'(resp), 4'(CLIENT_OUTPUT)},
                     what);
        if (client == 2) begin
          wait_event("b", output_of(SMALL), output_end(SMALL), start, at, what, 1'b1);
        end else begin
          low = (client == 0) ? DESC_BASE + DESCRIPTOR_BYTES * slot_of(ptr) : source_of(SMALL);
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

  task test_illegal();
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
      expect_error(ptr, CODE_ILLEGAL, 6, "illegal max_iter");
      check(first_event("ar", source_of(SMALL), source_end(SMALL), start) == 0,
            "rejected job read its source");
      check(first_event("aw", output_of(SMALL), output_end(SMALL), start) == 0,
            "rejected job wrote its output");
      consume(ptr);
      recover(SMALL, "illegal");
      recover(PARITY, "illegal");
    end
  endtask

  task test_parity();
    int unsigned hits[GROUP_DMA_READ+1];
    logic [PTR_W-1:0] ptr;
    logic [31:0] value;
    logic [31:0] w0;
    longint unsigned at;
    longint unsigned span;

    for (int group = GROUP_LLR_SYSTEMATIC; group <= GROUP_DMA_READ; group++) begin
      string what;
      // survivors belong to convolutional jobs, checked by the Viterbi unit testbench
      if (group == GROUP_SURVIVORS) continue;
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
      if (group < GROUP_BOUNDARY || group == GROUP_DMA_READ || w0[15:12] == CODE_PARITY) begin
        expect_error(ptr, CODE_PARITY, group, what);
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
        if (w0[15:12] == CODE_NONE) begin
          check_clean(ptr, $sformatf("%s, armed %0d cycles after the post", what, delay));
        end else begin
          expect_error(ptr, CODE_PARITY, group, $sformatf(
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

  task test_held_parity();
    logic [PTR_W-1:0] ptr;
    string what;
    what = "held hard decisions";
    setup(3, 32'h0);
    post(PARITY, ptr);
    @(posedge i_clk iff wfec_tb_top.u_dut.u_iter.o_done);
    flip_held(7);
    wait_record(ptr, what);
    expect_error(ptr, CODE_PARITY, GROUP_HARD_DECISIONS, what);
    consume(ptr);
    recover(PARITY, what);
    recover(SMALL, what);
  endtask

  // reads while ERR_INJECT is armed must leave it armed for the next write
  task test_inject_reads();
    logic [PTR_W-1:0] ptr;
    string what;
    what = "injection armed during reads";
    setup(3, 32'h0);
    post(LONG_EXEC, ptr);
    @(posedge i_clk iff wfec_tb_top.u_dut.u_iter.o_hi_start);
    reg_write(REG_ERR_INJECT, 32'(GROUP_LLR_SYSTEMATIC));
    wait_record(ptr, what);
    check_clean(ptr, {what, ", reading job"});
    consume(ptr);
    reg_expect(REG_ERR_INJECT, 32'(GROUP_LLR_SYSTEMATIC), {what, ", still armed"});
    post(PARITY, ptr);
    wait_record(ptr, what);
    expect_error(ptr, CODE_PARITY, GROUP_LLR_SYSTEMATIC, {what, ", next writing job"});
    consume(ptr);
    recover(SMALL, what);
  endtask

  // the drain limit of an aborted, still unfilled descriptor counts from the abort, so a
  // fetch slower than WDOG_LIMIT that answers within WDOG_LIMIT of the abort must not halt
  task test_slow_fetch();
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
    expect_error(ptr, CODE_ABORT, STEP_WAITING, what);
    reg_read(REG_STATUS, value);
    check(value[ST_HALTED] == 1'b0, {what, ": engine halted"});
    reg_read(REG_IRQ_STATUS, value);
    check(value[IRQ_BIT_FATAL] == 1'b0, {what, ": fatal event raised"});
    consume(ptr);
    wfec_tb_top.u_axi.configure(20, 4, 0, 0, 0, 0, 0, 1);
    reg_write(REG_WDOG_LIMIT, 32'h0);
    recover(SMALL, what);
  endtask
endclass

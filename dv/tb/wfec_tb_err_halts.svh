class wfec_tb_err_halts extends wfec_tb_err_firmware;

  task test_wdog();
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
    expect_error(ptr, CODE_WATCHDOG, STEP_LOAD, "watchdog in load");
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
    expect_error(ptr, CODE_WATCHDOG, STEP_EXECUTE, "watchdog in execute");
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
    expect_error(ptr, CODE_WATCHDOG, STEP_WRITE_BACK, "watchdog in write-back");
    recovery_figure("watchdog in write-back", ptr, release_cycle, 1'b1);
    consume(ptr);
    expect_no_irq_event("watchdog in write-back");
    reg_write(REG_WDOG_LIMIT, 32'd1_000_000);
    recover(SMALL, "watchdog in write-back");
  endtask

  // Two medium jobs, with a limit above one job's time but below two. The second job's
  // count must pause while it waits for the execute step.
  task test_wdog_pause();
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

  // A read that is never answered stops a job's load. The drain limit must halt the engine
  // WDOG_LIMIT cycles after the stop, and only a reset of the engine and the memory model
  // together recovers it. The stop is an abort first, then the watchdog.
  task test_hang();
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
    hang_fetch();
  endtask

  // A descriptor read that is never answered, with the job aborted. The drain limit expires
  // while the fetch is still outstanding, so the engine halts and writes no record.
  task hang_fetch();
    logic [PTR_W-1:0] ptr;
    logic [31:0] low;
    longint unsigned start;
    longint unsigned at;
    string what;
    what = "hang of a descriptor read";
    setup(3, 32'(HANG_LIMIT), 32'h2);
    start = cycle;
    low   = DESC_BASE + DESCRIPTOR_BYTES * slot_of(desc_tail);
    wfec_tb_top.u_axi.add_hang(low, low + DESCRIPTOR_BYTES);
    post(SMALL, ptr);
    wait_event("ar", low, low + DESCRIPTOR_BYTES, start, at, what);
    repeat (50) @(posedge i_clk);
    reg_expect(REG_DESC_HEAD, 32'h1, {what, ": DESC_HEAD with the read outstanding"});
    abort(ptr, at);
    expect_halt(what, at);
    reg_expect(REG_CPL_TAIL, 32'h0, {what, ": CPL_TAIL"});
    check_eq(wfec_tb_top.u_axi.read_word(record_addr(ptr)), 32'h0, {what, ": record slot"});
    check(first_event("ar", source_of(SMALL), source_end(SMALL), start) == 0, {
          what, ": source read without a descriptor"});

    wfec_tb_top.reset_engine(4, 1'b0);
    wfec_tb_top.u_axi.clear_hangs();
    reg_expect(REG_STATUS, 32'h0, {what, ": STATUS after reset"});
    reg_expect(REG_FATAL_INFO, 32'h0, {what, ": FATAL_INFO after reset"});
    setup(3, 32'd1_000_000);
    recover(SMALL, what);
    recover(MEDIUM, what);
  endtask

  // The watchdog stop is placed at the first source read plus the limit, which can be a few
  // cycles early, so the lower bound has some slack.
  task expect_halt(string what, longint unsigned stop);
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
    reg_expect(REG_FATAL_INFO, 32'(CAUSE_BUS_HANG), {what, ": FATAL_INFO"});
    reg_read(REG_STATUS, value);
    check(value[ST_HALTED] && value[ST_BUSY], $sformatf(
          "%s: STATUS %h, halted and busy expected", what, value));
  endtask

  // a failing completion write, with younger jobs in flight
  task test_fatal();
    logic [PTR_W-1:0] ptr;
    logic [PTR_W-1:0] failing;
    logic [PTR_W-1:0] later[2];
    longint unsigned at;
    logic [31:0] value;

    setup(3, 32'h0, 32'h2);
    for (int i = 0; i < 2; i++) recover(SMALL, "fatal");
    failing = place(MEDIUM);
    foreach (later[i]) later[i] = place(LONG_EXEC);
    wfec_tb_top.u_axi.add_error(1'b1, record_addr(failing), record_addr(failing) + RECORD_BYTES,
                                2'd2);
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
    reg_expect(REG_FATAL_INFO, (32'(failing) << 8) | CAUSE_CPL_WRITE, "fatal: FATAL_INFO");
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

  // a completion record whose buffer word has bad parity is never written, so the engine halts
  task test_inject_cpl();
    logic [PTR_W-1:0] ptr;
    logic [PTR_W-1:0] failing;
    longint unsigned at;
    logic [31:0] value;
    string what;
    what = "completion buffer parity";

    setup(3, 32'h0, 32'h2);
    recover(SMALL, what);
    reg_write(REG_ERR_INJECT, 32'(GROUP_COMPLETION));
    failing = place(MEDIUM);
    doorbell(at);
    for (int i = 0; i < WAIT_LIMIT && !i_irq; i++) @(posedge i_clk);
    check_eq(i_irq, 1'b1, {what, ": o_irq after the dropped record"});
    for (int i = 0; i < POLL_LIMIT; i++) begin
      reg_read(REG_STATUS, value);
      if (value[ST_HALTED] && !value[ST_BUSY]) break;
      repeat (8) @(posedge i_clk);
    end
    check(value[ST_HALTED] && !value[ST_BUSY], $sformatf(
          "%s: STATUS %h, halted and drained expected", what, value));
    reg_expect(REG_ERR_INJECT, 32'h0, {what, ": ERR_INJECT after the injection"});
    reg_expect(REG_IRQ_STATUS, 32'h2, {what, ": IRQ_STATUS"}, 32'h6);
    reg_expect(REG_FATAL_INFO, (32'(failing) << 8) | CAUSE_CPL_WRITE, {what, ": FATAL_INFO"});
    reg_expect(REG_FATAL_ADDR, record_addr(failing), {what, ": FATAL_ADDR"});
    reg_expect(REG_CPL_TAIL, 32'(failing), {what, ": CPL_TAIL"});
    check_eq(wfec_tb_top.u_axi.read_word(record_addr(failing)), 32'h0, {
             what, ": record slot of the failing job"});

    // the output is written before the record
    foreach (catalog[MEDIUM].outs[i]) begin
      byte unsigned got[$];
      foreach (catalog[MEDIUM].outs[i].bytes[b])
      got.push_back(wfec_tb_top.u_axi.read_byte(catalog[MEDIUM].outs[i].num[0] + b));
      board.compare_bytes(catalog[MEDIUM].outs[i].line, catalog[MEDIUM].outs[i].num[0],
                          catalog[MEDIUM].outs[i].bytes, got);
    end

    // RING_SIZE restarts it, and the next jobs decode bit-exactly
    reg_write(REG_IRQ_STATUS, 32'h2);
    setup(3, 32'h0);
    reg_expect(REG_STATUS, 32'h1, {what, ": STATUS after the restart"});
    recover(MEDIUM, what);
    post(SMALL, ptr);
    wait_record(ptr, what);
    check_clean(ptr, {what, ", job after the restart"});
  endtask
endclass

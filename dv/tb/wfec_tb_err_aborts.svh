class wfec_tb_err_aborts extends wfec_tb_err_firmware;

  task test_abort();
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
    expect_error(ptr, CODE_ABORT, STEP_WAITING, "abort waiting");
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
      expect_error(ptr, CODE_ABORT, STEP_LOAD, "abort in load");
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
    expect_error(ptr, CODE_ABORT, STEP_EXECUTE, "abort in execute");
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
    check_error(ptr, CODE_ABORT, STEP_WAITING, STEP_LOAD, "abort after load", detail);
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
    expect_error(ptr, CODE_ABORT, STEP_EXECUTE, "abort in execute behind a job");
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
    expect_error(ptr, CODE_ABORT, STEP_WRITE_BACK, "abort in write-back");
    recovery_figure("abort in write-back", ptr, release_cycle, 1'b1);
    consume(ptr);
    reg_read(REG_IRQ_STATUS, value);
    check(value[2:1] == 2'b00, $sformatf("abort in write-back: IRQ_STATUS %h", value));
    recover(LONG_EXEC, "abort in write-back");
    recover(SMALL, "abort in write-back");

    abort_admission(SMALL, "abort in admission, K = 40");
    abort_admission(LONG_LOAD, "abort in admission, K = 6144");
  endtask

  // The ABORT write is swept over every cycle from just before the last descriptor beat to
  // just after the first source read, so some writes meet the job while it is being admitted.
  task abort_admission(int unsigned job, string what);
    logic [PTR_W-1:0] ptr;
    logic [31:0] low;
    longint unsigned posted;
    longint unsigned fetched;
    longint unsigned loading;
    longint unsigned at;
    longint unsigned start;
    longint first;
    longint last;
    longint earliest;
    longint latest;
    int unsigned detail;
    int unsigned steps[2];
    string outcomes;

    // timing of an undisturbed run
    setup(3, 32'h0);
    low = DESC_BASE + DESCRIPTOR_BYTES * slot_of(desc_tail);
    ptr = place(job);
    doorbell(start);
    wait_event("r", low + DESCRIPTOR_BYTES - 8, low + DESCRIPTOR_BYTES, start, fetched, what);
    wait_event("ar", source_of(job), source_end(job), start, loading, what);
    wait_record(ptr, what);
    check_clean(ptr, {what, ", undisturbed run"});
    consume(ptr);

    // an APB write completes about three cycles after it is started
    first = longint'(fetched - start) - 6;
    last = longint'(loading - start) + 2;
    steps = '{0, 0};
    outcomes = "";
    for (longint delay = first; delay <= last; delay++) begin
      setup(3, 32'h0);
      ptr = place(job);
      doorbell(posted);
      while (cycle < posted + longint'(delay)) @(posedge i_clk);
      abort(ptr, at);
      if (delay == first) earliest = longint'(at) - longint'(posted) - longint'(fetched - start);
      latest = longint'(at) - longint'(posted) - longint'(fetched - start);
      wait_record(ptr, what);
      check_error(ptr, CODE_ABORT, STEP_WAITING, STEP_LOAD, $sformatf(
                  "%s, ABORT %0d cycles after the last descriptor beat", what, latest), detail);
      if (detail < 2) steps[detail]++;
      outcomes = {outcomes, $sformatf(" %0d", detail)};
      consume(ptr);
      expect_no_irq_event(what);
    end
    figures.push_back($sformatf(
                      "%s: ABORT %0d to %0d cycles after the last descriptor beat, source read at %0d, steps%s",
                      what,
                      earliest,
                      latest,
                      longint'(loading) - longint'(fetched),
                      outcomes
                      ));
    check(steps[STEP_WAITING] > 0, $sformatf("%s: no abort met the job before its load", what));
    recover(job, what);
    recover(SMALL, what);
  endtask

  // A HARQ job is stopped by an ABORT write or by the watchdog, swept cycle by cycle from 40
  // cycles before the first write burst of an undisturbed run to just after its first HARQ
  // burst. harq_written must be 1 when a HARQ burst was issued and 0 when none was.
  task test_harq_stop();
    localparam longint unsigned LATE = 3;
    logic [PTR_W-1:0] ptr;
    logic [31:0] harq_end;
    logic [31:0] w0;
    longint unsigned start;
    longint unsigned posted;
    longint unsigned at;
    longint unsigned loaded;
    longint unsigned output_aw;
    longint unsigned harq_aw;
    longint unsigned first_write;
    longint last;
    logic [1:0] harq_written;
    int unsigned detail;
    int unsigned before_harq;
    string outcomes;
    string what;
    harq_end = HARQ_AREA + 32'h1_0000;

    // timing of an undisturbed run, which writes the whole HARQ buffer
    what = "HARQ job stopped around its first HARQ write";
    setup(3, 32'h0);
    ptr = place_harq(SMALL);
    doorbell(start);
    wait_record(ptr, what);
    check_clean(ptr, {what, ", undisturbed run"}, 2'd2);
    consume(ptr);
    loaded = first_event("ar", source_of(SMALL), source_end(SMALL), start);
    output_aw = first_event("aw", output_of(SMALL), output_end(SMALL), start);
    harq_aw = first_event("aw", HARQ_AREA, harq_end, start);
    check(harq_aw != 0 && output_aw != 0, {what, ": undisturbed run wrote no HARQ or no output"});
    first_write = (harq_aw < output_aw) ? harq_aw : output_aw;
    last = longint'(harq_aw) - longint'(first_write) + 2;

    for (int by_watchdog = 0; by_watchdog < 2; by_watchdog++) begin
      what = (by_watchdog != 0) ? "watchdog around the first HARQ write" :
          "abort around the first HARQ write";
      before_harq = 0;
      outcomes = "";
      for (longint offset = -40; offset <= last; offset++) begin
        string step;
        step = $sformatf("%s, stop %0d cycles from the first write burst of the undisturbed run",
                         what, offset);
        if (by_watchdog != 0) setup(3, 32'(longint'(first_write - loaded) + offset));
        else setup(3, 32'h0);
        ptr = place_harq(SMALL);
        doorbell(posted);

        // an APB write completes about three cycles after it is started
        if (by_watchdog == 0) begin
          while (cycle + 3 < posted + longint'(first_write - start) + offset) @(posedge i_clk);
          abort(ptr, at);
        end
        wait_record(ptr, what);
        harq_aw = first_event("aw", HARQ_AREA, harq_end, posted);
        if (by_watchdog == 0)
          check(harq_aw == 0 || harq_aw <= at + LATE, {step, ": HARQ burst issued after the abort"});
        harq_written = (harq_aw != 0) ? 2'd1 : 2'd0;
        check_error(ptr, (by_watchdog != 0) ? CODE_WATCHDOG : CODE_ABORT, STEP_EXECUTE,
                    STEP_WRITE_BACK, step, detail, harq_written);
        w0 = wfec_tb_top.u_axi.read_word(record_addr(ptr));
        if (verbose > 0)
          note($sformatf(
               "%s: first AW %0d, first HARQ AW %0d, record w0 %h",
               step,
               first_event("aw", '0, '1, posted) - posted,
               (harq_aw == 0) ? 0 : harq_aw - posted,
               w0
               ));
        if (detail == STEP_WRITE_BACK && w0[20:19] == 2'd0) before_harq++;
        outcomes = {outcomes, $sformatf(" %0d/%0d", detail, w0[20:19])};
        consume(ptr);
        expect_no_irq_event(what);
      end
      figures.push_back($sformatf(
                        "%s: step/harq_written%s, %0d stops in write-back with harq_written 0",
                        what,
                        outcomes,
                        before_harq
                        ));
    end
    setup(3, 32'h0);
    recover(SMALL, what);
    recover(LONG_EXEC, what);
  endtask

  // An abort lands in the last half-iteration of one job while the job ahead has its output
  // write in flight (B held) and the completion ring is full.
  task test_abort_full();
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
    expect_error(ptr, CODE_ABORT, STEP_EXECUTE, "abort with a full ring");
    check_clean(behind, "abort with a full ring, job behind");
    recovery_figure("abort with a full ring", ptr, at, 1'b0);
    consume(behind);
    expect_no_irq_event("abort with a full ring");
    recover(LONG_EXEC, "abort with a full ring");
  endtask

  task expect_abort_miss(string what);
    logic [31:0] value;
    for (int i = 0; i < 20; i++) begin
      reg_read(REG_IRQ_STATUS, value);
      if (value[IRQ_BIT_MISS]) break;
    end
    check(value[IRQ_BIT_MISS], $sformatf("%s: IRQ_STATUS %h, abort miss expected", what, value));
    reg_write(REG_IRQ_STATUS, 32'h1 << IRQ_BIT_MISS);
    reg_expect(REG_IRQ_STATUS, 32'h0, {what, ": IRQ_STATUS after the clear"}, 32'h6);
  endtask

  task test_abort_miss();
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
  task test_small_ring();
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
    expect_error(third, CODE_ABORT, STEP_LOAD, "small ring, third job");
    recovery_figure("abort in load, ring of two", third, at, 1'b0);
    consume(third);
    expect_no_irq_event("small ring");
    recover(SMALL, "small ring");
  endtask

  // Armed once the output request has ended, the injection can only reach the HARQ write buffer,
  // and it lands on a word in the middle of the write-back.
  task test_inject_hwr();
    logic [PTR_W-1:0] ptr;
    longint unsigned posted;
    int unsigned detail;
    bit harq_done;
    string what;
    what = "HARQ write buffer parity";

    setup(3, 32'h0);
    ptr = place_harq(MEDIUM);
    doorbell(posted);
    harq_done = 1'b0;
    for (int i = 0; i < WAIT_LIMIT; i++) begin
      @(posedge i_clk);
      harq_done |= wfec_tb_top.u_dut.u_dma.o_hwr_done;
      if (wfec_tb_top.u_dut.u_dma.o_out_done) break;
    end
    reg_write(REG_ERR_INJECT, 32'(GROUP_DMA_WRITE));
    harq_done |= wfec_tb_top.u_dut.u_dma.o_hwr_done;
    check(!harq_done, {what, ": the HARQ write-back ended before the injection was armed"});
    wait_record(ptr, what);
    check_error(ptr, CODE_PARITY, GROUP_DMA_WRITE, GROUP_DMA_WRITE, what, detail, 2'd1);
    reg_expect(REG_ERR_INJECT, 32'h0, {what, ": ERR_INJECT after the injection"});

    // the output request ended before the injection, so its bytes are complete
    foreach (catalog[MEDIUM].outs[i]) begin
      byte unsigned got[$];
      foreach (catalog[MEDIUM].outs[i].bytes[b])
      got.push_back(wfec_tb_top.u_axi.read_byte(catalog[MEDIUM].outs[i].num[0] + b));
      board.compare_bytes(catalog[MEDIUM].outs[i].line, catalog[MEDIUM].outs[i].num[0],
                          catalog[MEDIUM].outs[i].bytes, got);
    end
    consume(ptr);
    recover(SMALL, what);
    recover(MEDIUM, what);
  endtask
  // A turbo job that has ended its execute step and waits for the write-back of the job ahead is
  // aborted. The job behind it executes while the older write-back still reads its hard
  // decisions, held back by AWREADY and WREADY or by the write responses.
  task test_abort_wb_wait();
    logic [PTR_W-1:0] ahead;
    logic [PTR_W-1:0] ptr;
    logic [PTR_W-1:0] behind;
    logic [PTR_W-1:0] last;
    longint unsigned start;
    longint unsigned loaded;
    longint unsigned at;
    int unsigned dones;
    string what;

    wfec_tb_top.u_axi.configure(20, 10, 0, 0, 0, 0, 0, 1);
    for (int hold_writes = 1; hold_writes >= 0; hold_writes--) begin
      what = (hold_writes != 0) ? "abort while waiting for write-back, AWREADY and WREADY held" :
          "abort while waiting for write-back, B held";
      setup(3, 32'h0);
      start  = cycle;
      ahead  = place(LONG_LOAD);
      ptr    = place(PARITY);
      behind = place(MEDIUM);
      last   = place(LONG_EXEC);
      doorbell(at);
      wait_event("r", source_end(LONG_LOAD) - 8, source_end(LONG_LOAD), start, loaded, what);
      if (hold_writes != 0) wfec_tb_top.u_axi.set_hold_writes(1'b1);
      else wfec_tb_top.u_axi.set_hold_b(1'b1);

      // the job ahead and the aborted job end their execute steps
      dones = 0;
      for (int i = 0; i < WAIT_LIMIT && dones < 2; i++) begin
        @(posedge i_clk);
        if (wfec_tb_top.u_dut.u_iter.o_done) dones++;
      end
      check(dones == 2, {what, ": execute steps of the first two jobs did not end"});
      repeat (300) @(posedge i_clk);
      reg_expect(REG_CPL_TAIL, 32'h0, {what, ": no record before the abort"});
      abort(ptr, at);

      // the job behind executes while the write-back ahead is held
      dones = 0;
      for (int i = 0; i < WAIT_LIMIT && dones < 1; i++) begin
        @(posedge i_clk);
        if (wfec_tb_top.u_dut.u_iter.o_done) dones++;
      end
      check(dones == 1, {what, ": execute step of the job behind did not end"});
      reg_expect(REG_CPL_TAIL, 32'h0, {what, ": no record while the write-back is held"});
      @(negedge i_clk);
      wfec_tb_top.u_axi.set_hold_writes(1'b0);
      wfec_tb_top.u_axi.set_hold_b(1'b0);

      wait_record(ahead, what);
      check_clean(ahead, {what, ", job ahead"});
      wait_record(last, what);
      expect_error(ptr, CODE_ABORT, STEP_EXECUTE, what);
      check_clean(behind, {what, ", job behind"});
      check_clean(last, {what, ", last job"});
      consume(last);
      expect_no_irq_event(what);
    end
    recover(SMALL, what);
  endtask

  // The ABORT write is swept cycle by cycle over the end of the load step, so that some stops
  // meet the load's last cycle.
  task test_abort_load_end();
    logic [PTR_W-1:0] ptr;
    longint unsigned start;
    longint unsigned posted;
    longint unsigned loaded;
    longint unsigned at;
    int unsigned detail;
    int unsigned steps[3];
    string what;
    string outcomes;

    int unsigned jobs[2] = '{SMALL, PARITY};

    foreach (steps[i]) steps[i] = 0;
    foreach (jobs[j]) begin
      int unsigned job;
      job  = jobs[j];
      what = $sformatf("abort at the end of the load of job %0d", job);

      // timing of an undisturbed run
      setup(3, 32'h0);
      start = cycle;
      ptr   = place(job);
      doorbell(posted);
      wait_record(ptr, what);
      check_clean(ptr, {what, ", undisturbed run"});
      consume(ptr);
      loaded = first_event("r", source_end(job) - 8, source_end(job), start);
      check(loaded != 0, {what, ": no last source beat"});

      outcomes = "";
      for (longint offset = -8; offset <= 24; offset++) begin
        setup(3, 32'h0);
        ptr = place(job);
        doorbell(at);
        // an APB write completes about three cycles after it is started
        while (longint'(cycle) + 3 < longint'(at + loaded - posted) + offset) @(posedge i_clk);
        abort(ptr, at);
        wait_record(ptr, what);
        check_error(ptr, CODE_ABORT, STEP_LOAD, STEP_EXECUTE, $sformatf(
                    "%s, %0d cycles after the last source beat", what, offset), detail);
        if (detail < 3) steps[detail]++;
        outcomes = {outcomes, $sformatf(" %0d", detail)};
        consume(ptr);
        expect_no_irq_event(what);
      end
      figures.push_back($sformatf("%s: steps%s", what, outcomes));
      recover(job, what);
    end
    check(steps[STEP_LOAD] > 0 && steps[STEP_EXECUTE] > 0,
          "abort at the end of the load: the sweep did not cross the end of the load");
  endtask
endclass

class wfec_tb_err_first extends wfec_tb_err_firmware;

  // bus timing of the cases below
  task slow_bus();
    wfec_tb_top.u_axi.configure(20, 10, 0, 0, 0, 0, 0, 1);
  endtask

  task fast_bus();
    wfec_tb_top.u_axi.configure(1, 1, 0, 0, 0, 0, 0, 1);
  endtask

  // address of the first read burst in [low, high) after a cycle
  function logic [31:0] first_read(logic [31:0] low, logic [31:0] high, longint unsigned after);
    foreach (wfec_tb_top.u_axi.ar_log[i]) begin
      if (wfec_tb_top.u_axi.ar_log[i].cycle >= after && wfec_tb_top.u_axi.ar_log[i].addr >= low &&
          wfec_tb_top.u_axi.ar_log[i].addr < high)
        return wfec_tb_top.u_axi.ar_log[i].addr;
    end
    return '0;
  endfunction

  function logic [7:0] bus_detail(logic [3:0] client, logic [1:0] resp);
    return {2'b00, resp, client};
  endfunction

  // The first error of a job decides its code, whatever stops it later
  task test_first();
    first_load();
    first_harq_read();
    first_output();
    first_output_parity();
    first_harq_then_output();
    first_watchdog();
    fast_bus();
    first_exec_parity();
  endtask

  // A window store fails its parity check early in the first half-iteration, and the turbo
  // unit then runs that half-iteration's address stream to its end. ABORT is written while it
  // does. ERR_INJECT is armed once the stream runs, so the failed word is read soon after.
  task first_exec_parity();
    string what;
    logic [PTR_W-1:0] ptr;
    longint unsigned start;
    longint unsigned found;
    longint unsigned at;
    what = "boundary parity error in Execute, then abort";
    setup(3, 32'h0);
    start = cycle;
    post(LONG_EXEC, ptr);
    while (wfec_tb_top.u_dut.u_iter.state_r != IT_RUN && cycle < start + WAIT_LIMIT)
      @(posedge i_clk);
    reg_write(REG_ERR_INJECT, 32'(GROUP_BOUNDARY));
    found = 0;
    while (found == 0 && cycle < start + WAIT_LIMIT) begin
      @(posedge i_clk);
      if (wfec_tb_top.u_dut.u_iter.state_r == IT_DRAIN &&
          wfec_tb_top.u_dut.u_iter.err_group_r != '0)
        found = cycle;
    end
    if (found == 0) begin
      fail({what, ": no parity error found in Execute"});
      return;
    end
    while (cycle < found + 200) @(posedge i_clk);
    abort(ptr, at);
    check(wfec_tb_top.u_dut.u_iter.state_r == IT_DRAIN, {
          what, ": the turbo unit had ended its stream before the abort"});
    figures.push_back($sformatf("%s: ABORT written %0d cycles after the error was found", what,
                                at - found));
    while (wfec_tb_top.u_dut.u_iter.state_r == IT_DRAIN) @(posedge i_clk);
    figures.push_back($sformatf("%s: stream drained %0d cycles after the error was found", what,
                                cycle - found));
    wait_record(ptr, what);
    expect_error(ptr, CODE_PARITY, GROUP_BOUNDARY, what);
    consume(ptr);
    recover(SMALL, what);
  endtask

  // error on beat 0 of the first load burst, the other bursts answered late, then ABORT
  task first_load();
    string what;
    logic [PTR_W-1:0] ptr;
    logic [31:0] low;
    longint unsigned start;
    longint unsigned at;
    logic [31:0] next;
    what = "load error, then abort";
    setup(3, 32'h0);
    slow_bus();
    start = cycle;
    post(MEDIUM, ptr);
    wait_record(ptr, what);
    check_clean(ptr, {what, ", undisturbed run"});
    consume(ptr);
    low = first_read(source_of(MEDIUM), source_end(MEDIUM), start);
    next = first_read(low + 8, source_end(MEDIUM), start);
    setup(3, 32'h0);
    wfec_tb_top.u_axi.add_error(1'b0, low, low + 8, SLVERR);
    wfec_tb_top.u_axi.add_hang(next, source_end(MEDIUM));
    wfec_tb_top.u_axi.add_hang(source_of(MEDIUM), low);
    start = cycle;
    post(MEDIUM, ptr);
    wait_event("r", next - 8, next, start, at, what);
    while (cycle < at + 10) @(posedge i_clk);
    abort(ptr, at);
    while (cycle < at + 300) @(posedge i_clk);
    wfec_tb_top.u_axi.release_hangs();
    wait_record(ptr, what);
    expect_error(ptr, CODE_BUS, bus_detail(CLIENT_LOAD, SLVERR), what);
    consume(ptr);
    wfec_tb_top.u_axi.clear_errors();
    recover(SMALL, what);
  endtask

  // the same with the HARQ read of a combining job
  task first_harq_read();
    string what;
    logic [PTR_W-1:0] ptr;
    logic [31:0] base;
    logic [31:0] low;
    logic [31:0] next;
    longint unsigned start;
    longint unsigned at;
    what = "HARQ read error, then abort";
    for (int run = 0; run < 2; run++) begin
      setup(3, 32'h0);
      slow_bus();
      if (run != 0) begin
        wfec_tb_top.u_axi.add_error(1'b0, low, low + 8, SLVERR);
        wfec_tb_top.u_axi.add_hang(next, HARQ_AREA + 32'h10000);
        wfec_tb_top.u_axi.add_hang(HARQ_AREA, low);
      end
      ptr = place_harq(MEDIUM);
      base = DESC_BASE + DESCRIPTOR_BYTES * slot_of(ptr);
      posted_words[int'(ptr)][2][29] = 1'b0;
      wfec_tb_top.u_axi.write_word(base + 8, posted_words[int'(ptr)][2]);
      start = cycle;
      doorbell(at);
      if (run != 0) break;
      wait_record(ptr, what);
      consume(ptr);
      low = first_read(HARQ_AREA, HARQ_AREA + 32'h10000, start);
      next = first_read(low + 8, HARQ_AREA + 32'h10000, start);
      check(low != 0 && next != 0, {what, ": no HARQ read in the undisturbed run"});
    end
    wait_event("r", next - 8, next, start, at, what);
    while (cycle < at + 10) @(posedge i_clk);
    abort(ptr, at);
    while (cycle < at + 300) @(posedge i_clk);
    wfec_tb_top.u_axi.release_hangs();
    wait_record(ptr, what);
    expect_error(ptr, CODE_BUS, bus_detail(CLIENT_HARQ_READ, SLVERR), what);
    consume(ptr);
    wfec_tb_top.u_axi.clear_errors();
    recover(SMALL, what);
  endtask

  // error response on the first output burst of an encoder, ABORT 30 cycles after it
  task first_output();
    string what;
    logic [PTR_W-1:0] ptr;
    logic [31:0] low;
    longint unsigned start;
    longint unsigned at;
    what = "output write error, then abort";
    setup(3, 32'h0);
    slow_bus();
    low = output_of(ENCODE);
    wfec_tb_top.u_axi.add_error(1'b1, low, low + 8, SLVERR);
    start = cycle;
    post(ENCODE, ptr);
    wait_event("b", low, low + 8, start, at, what, 1'b1);
    while (cycle < at + 30) @(posedge i_clk);
    abort(ptr, at);
    wait_record(ptr, what);
    expect_error(ptr, CODE_BUS, bus_detail(CLIENT_OUTPUT, SLVERR), what);
    consume(ptr);
    wfec_tb_top.u_axi.clear_errors();
    recover(ENCODE, what);
  endtask

  // a failed write word in the encoder's output, ABORT soon after its first output burst
  task first_output_parity();
    string what;
    logic [PTR_W-1:0] ptr;
    logic [31:0] low;
    longint unsigned start;
    longint unsigned at;
    what = "failed output word, then abort";
    setup(3, 32'h0);
    slow_bus();
    low = output_of(ENCODE);
    start = cycle;
    post(ENCODE, ptr);
    reg_write(REG_ERR_INJECT, 32'(GROUP_DMA_WRITE));
    wait_event("b", low, low + 8, start, at, what);
    while (cycle < at + 10) @(posedge i_clk);
    abort(ptr, at);
    wait_record(ptr, what);
    expect_error(ptr, CODE_PARITY, GROUP_DMA_WRITE, what);
    consume(ptr);
    recover(ENCODE, what);
  endtask

  // An error response on the HARQ write, then a failed word in the output write, which is
  // another request. The output ends first, so its unit reports first.
  task first_harq_then_output();
    string what;
    logic [PTR_W-1:0] ptr;
    longint unsigned start;
    longint unsigned at;
    int unsigned detail;
    what = "HARQ write error, then a failed output word";
    setup(3, 32'h0);
    slow_bus();
    wfec_tb_top.u_axi.add_error(1'b1, HARQ_AREA, HARQ_AREA + 32'h10000, SLVERR);
    ptr = place_harq(LONG_EXEC);
    start = cycle;
    doorbell(at);
    wait_event("b", HARQ_AREA, HARQ_AREA + 32'h10000, start, at, what, 1'b1);
    check(first_event("aw", output_of(LONG_EXEC), output_end(LONG_EXEC), start) == 0 ||
          first_event("b", output_of(LONG_EXEC), output_end(LONG_EXEC), start) == 0, {
          what, ": the output had ended before the HARQ write error"});
    reg_write(REG_ERR_INJECT, 32'(GROUP_DMA_WRITE));
    wait_record(ptr, what);
    reg_write(REG_ERR_INJECT, 32'h0);
    check_error(ptr, CODE_BUS, bus_detail(CLIENT_HARQ_WRITE, SLVERR),
                bus_detail(CLIENT_HARQ_WRITE, SLVERR), what, detail, 2'd1);
    consume(ptr);
    wfec_tb_top.u_axi.clear_errors();
    recover(SMALL, what);
  endtask

  // The watchdog expires while the encoder writes on after an error response. The limit is
  // placed 150 cycles after the error response of an undisturbed run.
  task first_watchdog();
    string what;
    logic [PTR_W-1:0] ptr;
    logic [31:0] low;
    longint unsigned start;
    longint unsigned posted;
    longint unsigned at;
    longint unsigned limit;
    what = "output write error, then the watchdog";
    low  = output_of(ENCODE);
    setup(3, 32'h0);
    slow_bus();
    start = cycle;
    post(ENCODE, ptr);
    posted = apb.last_cycle;
    wait_event("b", low, low + 8, start, at, what);
    limit = at - posted + 150;
    wait_record(ptr, what);
    check_clean(ptr, {what, ", undisturbed run"});
    consume(ptr);

    setup(3, 32'(limit));
    wfec_tb_top.u_axi.add_error(1'b1, low, low + 8, SLVERR);
    start = cycle;
    post(ENCODE, ptr);
    wait_event("b", low, low + 8, start, at, what, 1'b1);
    wfec_tb_top.u_axi.set_hold_b(1'b1);
    while (cycle < at + 400) @(posedge i_clk);
    wfec_tb_top.u_axi.set_hold_b(1'b0);
    wait_record(ptr, what);
    expect_error(ptr, CODE_BUS, bus_detail(CLIENT_OUTPUT, SLVERR), what);
    expect_no_irq_event(what);
    consume(ptr);
    wfec_tb_top.u_axi.clear_errors();
    recover(SMALL, what);
  endtask

  // Every stop starts the drain timer: an error response on the first load burst and the
  // second burst never answered halt the engine WDOG_LIMIT cycles after the error.
  task test_drain_start();
    localparam longint unsigned LIMIT = 400;
    string what;
    logic [PTR_W-1:0] ptr;
    logic [31:0] low;
    longint unsigned start;
    longint unsigned at;
    longint unsigned halted_at;
    what = "drain timer from a load error";
    setup(3, 32'(LIMIT), 32'h2);
    slow_bus();
    low = source_of(MEDIUM);
    wfec_tb_top.u_axi.add_error(1'b0, low, low + 128, SLVERR);
    wfec_tb_top.u_axi.add_hang(low + 128, low + 256);
    start = cycle;
    post(MEDIUM, ptr);
    wait_event("r", low, low + 8, start, at, what, 1'b1);
    halted_at = 0;
    while (cycle < at + 10 * LIMIT) begin
      @(posedge i_clk);
      if (i_irq) begin
        halted_at = cycle;
        break;
      end
    end
    if (halted_at == 0) begin
      fail($sformatf("%s: no halt within %0d cycles of the error", what, 10 * LIMIT));
    end else begin
      figures.push_back($sformatf("%s: o_irq %0d cycles after the error response, WDOG_LIMIT %0d",
                                  what, halted_at - at, LIMIT));
      check(halted_at >= at + LIMIT && halted_at <= at + LIMIT + 64, $sformatf(
            "%s: halt %0d cycles after the error response, WDOG_LIMIT %0d expected",
            what, halted_at - at, LIMIT));
    end
    reg_expect(REG_FATAL_INFO, 32'(CAUSE_BUS_HANG), {what, ": FATAL_INFO"});
    reg_expect(REG_CPL_TAIL, 32'h0, {what, ": CPL_TAIL"});
    wfec_tb_top.reset_engine(4, 1'b0);
    wfec_tb_top.u_axi.clear_hangs();
    wfec_tb_top.u_axi.clear_errors();
    fast_bus();
    setup(3, 32'd1_000_000);
    recover(SMALL, what);
    recover(MEDIUM, what);
  endtask

  // An ABORT swept over the end of the first pass of a convolutional job whose best state
  // never bites, so that some aborts cut the best-state search
  task test_vit_stop();
    string what;
    logic [PTR_W-1:0] ptr;
    longint unsigned start;
    longint unsigned loaded;
    longint unsigned search;
    longint unsigned at;
    longint unsigned offset;
    int unsigned cuts;
    what = "abort at the end of a Viterbi pass";
    setup(3, 32'h0);
    slow_bus();
    start = cycle;
    search_starts.delete();
    post(CONV, ptr);
    wait_event("r", source_end(CONV) - 8, source_end(CONV), start, loaded, what);
    wait_record(ptr, what);
    check_clean(ptr, {what, ", undisturbed run"});
    consume(ptr);
    if (search_starts.size() == 0) begin
      fail({what, ": no best-state search seen"});
      return;
    end
    search = search_starts[0];
    offset = search - loaded;
    figures.push_back($sformatf("%s: first search %0d cycles after the last load beat", what,
                                offset));
    cuts = search_cuts;
    for (longint delay = longint'(offset) - 12; delay <= longint'(offset) + 6; delay++) begin
      start = cycle;
      post(CONV, ptr);
      wait_event("r", source_end(CONV) - 8, source_end(CONV), start, loaded, what);
      while (cycle < loaded + delay) @(posedge i_clk);
      abort(ptr, at);
      wait_record(ptr, what);
      expect_error(ptr, CODE_ABORT, STEP_EXECUTE, $sformatf(
                   "%s, ABORT written %0d cycles after the last load beat", what, delay));
      consume(ptr);
      recover(CONV, what);
    end
    check(search_cuts > cuts, {what, ": no abort cut a search"});
    figures.push_back($sformatf("%s: %0d searches cut", what, search_cuts - cuts));
    recover(SMALL, what);
    fast_bus();
  endtask

  // Five descriptors behind one doorbell, the fifth fetched once the prefetch has room.
  // DESC_TAIL = 4 is written in every cycle around that fetch. A write that meets a decided
  // fetch of slot 4 must get o_pslverr, and the ring must stay consistent.
  task test_tail_withdraw();
    string what;
    logic [PTR_W-1:0] ptrs[5];
    logic [31:0] fifth;
    logic [31:0] head;
    logic [31:0] unused;
    longint unsigned start;
    longint unsigned posted;
    longint unsigned fetch;
    longint unsigned decided;
    longint unsigned at;
    int unsigned refused;
    int unsigned accepted;
    bit err;
    what = "DESC_TAIL withdrawn around a fetch";
    setup(3, 32'h0);
    start = cycle;
    foreach (ptrs[i]) ptrs[i] = place(SMALL);
    fifth = DESC_BASE + DESCRIPTOR_BYTES * slot_of(ptrs[4]);
    doorbell(posted);
    wait_event("ar", fifth, fifth + DESCRIPTOR_BYTES, start, fetch, what);
    decided = fetch - posted;
    foreach (ptrs[i]) begin
      wait_record(ptrs[i], what);
      check_clean(ptrs[i], {what, ", undisturbed run"});
      consume(ptrs[i]);
    end
    refused  = 0;
    accepted = 0;
    for (longint delay = longint'(decided) - 8; delay <= longint'(decided) + 2; delay++) begin
      string point;
      setup(3, 32'h0);
      start = cycle;
      foreach (ptrs[i]) ptrs[i] = place(SMALL);
      doorbell(posted);
      while (cycle + 1 < posted + longint'(delay)) @(posedge i_clk);
      reg_access(1'b1, REG_DESC_TAIL, 32'h4, unused, err);
      at = apb.last_cycle;
      repeat (64) @(posedge i_clk);
      fetch = first_event("ar", fifth, fifth + DESCRIPTOR_BYTES, start);
      point = $sformatf("%s, write ending %0d cycles after the doorbell", what, at - posted);
      if (err) begin
        refused++;
        check(fetch != 0 && fetch <= at + 64, $sformatf(
              "%s: refused, but slot 4 read at %0d", point, fetch == 0 ? 0 : fetch - posted));
        desc_tail = ptr_add(ptrs[4], 1);
      end else begin
        accepted++;
        desc_tail = ptrs[4];
      end
      reg_read(REG_DESC_HEAD, head);
      check_eq(head, 32'(desc_tail), {point, ": DESC_HEAD"});
      reg_expect(REG_DESC_TAIL, 32'(desc_tail), {point, ": DESC_TAIL"});
      if (head != 32'(desc_tail)) give_up();
      for (int i = 0; i < 5; i++) begin
        if (i == 4 && !err) break;
        wait_record(ptrs[i], point);
        check_clean(ptrs[i], point);
        consume(ptrs[i]);
      end
      if (!err)
        check(first_event("ar", fifth, fifth + DESCRIPTOR_BYTES, start) == 0, {
              point, ": the withdrawn descriptor was read"});
      reg_expect(REG_CPL_TAIL, 32'(desc_tail), {point, ": CPL_TAIL"});
    end
    figures.push_back($sformatf("%s: %0d writes refused, %0d accepted", what, refused, accepted));
    check(refused > 0 && accepted > 0, {what, ": the sweep missed the fetch"});
  endtask
endclass

class wfec_tb_err_writes extends wfec_tb_err_firmware;

  // expected output bytes of a catalogue job, guard included
  function logic [31:0] out_low(int unsigned job);
    return 32'(catalog[job].outs[0].num[0]);
  endfunction

  function logic [31:0] out_high(int unsigned job);
    wfec_tb_record last;
    last = catalog[job].outs[catalog[job].outs.size()-1];
    return 32'(last.num[0]) + 32'(last.bytes.size());
  endfunction

  function byte unsigned clean_byte(int unsigned job, logic [31:0] addr);
    foreach (catalog[job].outs[i])
    if (addr >= catalog[job].outs[i].num[0] &&
        addr < catalog[job].outs[i].num[0] + catalog[job].outs[i].bytes.size())
      return catalog[job].outs[i].bytes[addr-catalog[job].outs[i].num[0]];
    return 8'h00;
  endfunction

  function byte unsigned preload_byte(logic [31:0] addr);
    foreach (preloads[base])
    if (addr >= base && addr < base + preloads[base].bytes.size())
      return preloads[base].bytes[addr-base];
    return 8'h00;
  endfunction

  // A write error or a failed write word ends the write-back: only the bursts already taken
  // can follow it, and the record comes within the recovery limit. The AW count starts in the
  // cycle after the event, so the bound is the outstanding limit less the failing burst.
  task check_write_stop(string what, logic [PTR_W-1:0] ptr, logic [31:0] low, logic [31:0] high,
                        longint unsigned at);
    longint unsigned done;
    int unsigned later;
    done  = record_cycle(ptr);
    later = wfec_tb_top.u_axi.count_events("aw", low, high, at + 1, done);
    figures.push_back($sformatf("%s: %0d bursts after the error", what, later));
    check(later <= AXI_MAX_WR - 1, $sformatf(
          "%s: %0d bursts issued after the error at %0d, at most %0d may follow",
          what,
          later,
          at,
          AXI_MAX_WR - 1
          ));
    recovery_figure(what, ptr, at, 1'b1);
  endtask

  // the output starts on a 128-byte line, so burst n covers line n
  task out_error(int unsigned job, int unsigned latency);
    logic [PTR_W-1:0] ptr;
    longint unsigned start;
    longint unsigned at;
    logic [31:0] low;
    int unsigned issued;
    int unsigned wrong;
    string what;
    what = $sformatf("output bus error, job %0d, write latency %0d", job, latency);
    setup(3, 32'h0);
    wfec_tb_top.u_axi.configure(20, latency, 0, 0, 0, 0, 0, 1);
    start = cycle;
    low   = out_low(job);
    wfec_tb_top.u_axi.add_error(1'b1, low, low + 32'd128, 2'd2);
    post(job, ptr);
    wait_record(ptr, what);
    expect_error(ptr, CODE_BUS, {2'd2, 4'(CLIENT_OUTPUT)}, what);
    wait_event("b", low, out_high(job), start, at, what, 1'b1);
    check_write_stop(what, ptr, low, out_high(job), at);

    // bursts after the failing one land whole, and nothing lands past them
    issued = wfec_tb_top.u_axi.count_events("aw", low, out_high(job), start, record_cycle(ptr));
    wrong  = 0;
    for (logic [31:0] addr = low + 32'd128; addr < out_high(job); addr++) begin
      byte unsigned expected;
      expected = (addr < low + 32'd128 * issued) ? clean_byte(job, addr) : preload_byte(addr);
      if (wfec_tb_top.u_axi.read_byte(addr) != expected) wrong++;
    end
    figures.push_back($sformatf("%s: %0d bursts in all", what, issued));
    check(wrong == 0, $sformatf("%s: %0d output bytes after the first burst wrong", what, wrong));
    consume(ptr);
    wfec_tb_top.u_axi.clear_errors();
    expect_no_irq_event(what);
    recover(SMALL, what);
  endtask

  task test_out_stop();
    out_error(ENC_LONG, 10);
  endtask

  // a long latency keeps a second burst in flight when the error comes back
  task test_out_stop_short();
    out_error(ENC_SHORT, 10);
    out_error(ENC_SHORT, 400);
  endtask

  task test_harq_write_stop();
    logic [PTR_W-1:0] ptr;
    longint unsigned start;
    longint unsigned at;
    int unsigned detail;
    string what;
    what = "HARQ write bus error, K = 6144";
    setup(3, 32'h0);
    wfec_tb_top.u_axi.configure(20, 10, 0, 0, 0, 0, 0, 1);
    start = cycle;
    wfec_tb_top.u_axi.add_error(1'b1, HARQ_AREA, HARQ_AREA + 32'd128, 2'd2);
    ptr = place_harq(LONG_LOAD);
    doorbell(at);
    wait_record(ptr, what);
    check_error(ptr, CODE_BUS, 32'h25, 32'h25, what, detail, 2'd1);
    wait_event("b", HARQ_AREA, HARQ_AREA + 32'h8000, start, at, what, 1'b1);
    check_write_stop(what, ptr, HARQ_AREA, HARQ_AREA + 32'h8000, at);
    consume(ptr);
    wfec_tb_top.u_axi.clear_errors();
    expect_no_irq_event(what);
    recover(SMALL, what);
  endtask

  // group 9 armed after the load, so the first output word takes it
  task test_out_inject_stop();
    logic [PTR_W-1:0] ptr;
    longint unsigned start;
    longint unsigned at;
    logic [31:0] low;
    logic [31:0] high;
    logic [31:0] dropped;
    string what;
    what = "output write buffer parity, K = 6144";
    setup(3, 32'h0);
    wfec_tb_top.u_axi.configure(20, 10, 0, 0, 0, 0, 0, 1);
    start = cycle;
    low   = out_low(ENC_LONG);
    high  = out_high(ENC_LONG);
    post(ENC_LONG, ptr);
    @(posedge i_clk iff wfec_tb_top.u_dut.load_stage_done);
    check(first_event("aw", low, high, start) == 0, {what, ": output written during the load"});
    reg_write(REG_ERR_INJECT, 32'(GROUP_DMA_WRITE));
    wait_record(ptr, what);
    expect_error(ptr, CODE_PARITY, GROUP_DMA_WRITE, what);
    reg_expect(REG_ERR_INJECT, 32'h0, {what, ": ERR_INJECT after the job"});
    wait_event("w0", low, high, start, at, what);

    // the failed word never reaches memory
    dropped = 32'(wfec_tb_top.u_axi.w0_log[0].addr);
    foreach (preloads[addr]) begin
      if (dropped < addr || dropped >= addr + preloads[addr].bytes.size()) continue;
      for (int b = 0; b < AXI_SW; b++)
      check_eq(32'(wfec_tb_top.u_axi.read_byte(dropped + b)),
               32'(preloads[addr].bytes[dropped+b-addr]), $sformatf(
               "%s: byte %h of the failed word", what, dropped + b));
    end
    check_write_stop(what, ptr, low, high, at);
    consume(ptr);
    expect_no_irq_event(what);
    recover(SMALL, what);
  endtask
endclass

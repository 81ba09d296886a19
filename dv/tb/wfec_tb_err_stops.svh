class wfec_tb_err_stops extends wfec_tb_err_firmware;

  // jobs of the catalogue case err_stops, by position
  localparam int unsigned BIG_A = 0;
  localparam int unsigned SHORT_B = 1;
  localparam int unsigned SHORT_C = 2;
  localparam int unsigned BIG_D = 3;
  localparam int unsigned PAIRS = 4;
  localparam int unsigned PAIR_ENC = 4;
  localparam int unsigned PAIR_DEC = 5;
  localparam int unsigned MIX_CC_DEC = 12;
  localparam int unsigned MIX_CC_ENC = 13;
  localparam int unsigned MIX_TC_DEC = 14;
  localparam int unsigned ENC_MEDIUM = 15;
  localparam int unsigned ENC_HUGE = 16;
  localparam int unsigned ENC_LONG = 17;
  localparam int unsigned ENC_SEVEN = 18;
  localparam int unsigned DEC_K2000 = 19;
  localparam int unsigned ENC_K500 = 20;
  localparam int unsigned DEC_K300 = 21;
  localparam int unsigned CC_NO_BITE = 22;
  localparam int unsigned TINY = 23;
  localparam int unsigned SHORT_E = 24;
  localparam int unsigned STOP_CATALOG_JOBS = 25;

  localparam logic [3:0] CLIENT_HARQ_READ = 4'd2;
  localparam logic [3:0] CLIENT_HARQ_WRITE = 4'd5;
  localparam logic [1:0] SLVERR = 2'd2;
  localparam logic [1:0] DECERR = 2'd3;
  localparam int unsigned BURST_BYTES = 128;

  // handshakes up to this many cycles after an error belong to bursts already issued
  localparam longint unsigned ISSUE_SLACK = 2;

  // +trial=N runs only trial N of the sweeps that name their trials
  int trial = -1;

  function new();
    super.new();
    void'($value$plusargs("trial=%d", trial));
  endfunction

  function bit skip(int index);
    return trial >= 0 && index != trial;
  endfunction

  // buffers of a catalogue job, by opcode
  function bit is_decoder(int unsigned job);
    return catalog[job].words[0][2:0] == 3'd0 || catalog[job].words[0][2:0] == 3'd1;
  endfunction

  function int unsigned source_bytes(int unsigned job);
    if (is_decoder(job)) return int'(catalog[job].words[1][28:13]);
    return (int'(catalog[job].words[1][12:0]) + 7) / 8;
  endfunction

  function int unsigned output_bytes(int unsigned job);
    if (is_decoder(job)) return (int'(catalog[job].words[1][12:0]) + 7) / 8;
    return (int'(catalog[job].words[1][28:13]) + 7) / 8;
  endfunction

  function logic [31:0] src_low(int unsigned job);
    return catalog[job].words[5];
  endfunction

  function logic [31:0] src_high(int unsigned job);
    return catalog[job].words[5] + 32'(source_bytes(job));
  endfunction

  function logic [31:0] out_low(int unsigned job);
    return catalog[job].words[6];
  endfunction

  function logic [31:0] out_high(int unsigned job);
    return catalog[job].words[6] + 32'(output_bytes(job));
  endfunction

  // bursts of a transfer, split at every 128-byte boundary
  function int unsigned bursts(logic [31:0] low, int unsigned bytes);
    return int'(((low + 32'(bytes) - 1) >> 7) - (low >> 7)) + 1;
  endfunction

  function logic [31:0] burst_low(logic [31:0] low, int unsigned index);
    if (index == 0) return low;
    return (low & ~32'(BURST_BYTES - 1)) + 32'(BURST_BYTES * index);
  endfunction

  function logic [31:0] burst_high(logic [31:0] low, int unsigned bytes, int unsigned index);
    logic [31:0] high;
    high = (low & ~32'(BURST_BYTES - 1)) + 32'(BURST_BYTES * (index + 1));
    return (high < low + 32'(bytes)) ? high : low + 32'(bytes);
  endfunction

  function int unsigned ncb_of(int unsigned job);
    int unsigned k;
    int unsigned kn;
    k  = int'(catalog[job].words[1][12:0]);
    kn = (k + 15) / 16 * 16;
    while (kn % 7 == 0) kn += 16;
    return 3 * kn - (kn - k);
  endfunction

  // the engine from reset, with the bus model's settings
  task fresh(int unsigned log2, logic [31:0] wdog, int unsigned rd_latency,
             int unsigned wr_latency);
    wfec_tb_top.reset_engine(4, 1'b0);
    wfec_tb_top.u_axi.configure(rd_latency, wr_latency, 0, 0, 0, 0, 0, 1);
    wfec_tb_top.u_axi.clear_read_delays();
    wfec_tb_top.u_axi.release_aw();
    setup(log2, wdog);
  endtask

  // a catalogue TC_DEC job with HARQ combining on, reading or storing at HARQ_AREA
  function logic [PTR_W-1:0] place_with_harq(int unsigned job, bit first);
    logic [PTR_W-1:0] ptr;
    logic [31:0] base;
    ptr  = place(job);
    base = DESC_BASE + DESCRIPTOR_BYTES * slot_of(ptr);
    posted_words[int'(ptr)][0][3] = 1'b1;
    posted_words[int'(ptr)][2][29] = first;
    posted_words[int'(ptr)][7] = HARQ_AREA;
    for (int w = 0; w < 8; w++)
    wfec_tb_top.u_axi.write_word(base + 4 * w, posted_words[int'(ptr)][w]);
    return ptr;
  endfunction

  // like wait_event, but looks in every cycle, so that a write can follow the event closely
  task wait_close(string channel, logic [31:0] low, logic [31:0] high, longint unsigned after,
                  output longint unsigned at, input string what, input bit errors_only = 1'b0);
    longint unsigned start;
    start = cycle;
    forever begin
      at = first_event(channel, low, high, after, errors_only);
      if (at != 0) return;
      if (cycle - start > WAIT_LIMIT) begin
        fail($sformatf("%s: no %s handshake in [%h, %h) after %0d cycles", what, channel, low,
                       high, WAIT_LIMIT));
        give_up();
      end
      @(posedge i_clk);
    end
  endtask

  // an APB write takes about three cycles, so it is started that much ahead of its target
  task wait_until(longint unsigned target);
    while (cycle + 3 < target) @(posedge i_clk);
  endtask

  // an ABORT write that may come after the record: the miss it raises is cleared
  task late_abort(logic [PTR_W-1:0] ptr, output longint unsigned at);
    logic [31:0] value;
    abort(ptr, at);
    reg_read(REG_IRQ_STATUS, value);
    if (value[IRQ_BIT_MISS]) begin
      note($sformatf("abort of pointer %h missed, the record was already formed", ptr));
      reg_write(REG_IRQ_STATUS, 32'h1 << IRQ_BIT_MISS);
    end
  endtask

  // a record with err_code 0 must be exact; otherwise the code and detail are checked
  task check_exact_or(logic [PTR_W-1:0] ptr, logic [3:0] code, int unsigned low, int unsigned high,
                      string what, output bit stopped);
    logic [31:0] w0;
    int unsigned detail;
    w0 = wfec_tb_top.u_axi.read_word(record_addr(ptr));
    stopped = (w0[15:12] != CODE_NONE);
    if (stopped) check_error(ptr, code, low, high, what, detail);
    else check_clean(ptr, what);
  endtask

  // the record within the requirement's 2,000 cycles of the error
  task record_within(logic [PTR_W-1:0] ptr, longint unsigned error_cycle, string what);
    longint unsigned done;
    done = record_cycle(ptr);
    checks++;
    figures.push_back($sformatf("%s: record %0d cycles after the error", what,
                                longint'(done) - longint'(error_cycle)));
    if (done == 0 || done < error_cycle || done - error_cycle > RECOVERY_LIMIT)
      fail($sformatf("%s: record written at %0d, error at %0d, limit %0d cycles", what, done,
                     error_cycle, RECOVERY_LIMIT));
  endtask

  // no write burst in [low, high) issued after the error, other than those already issued
  task no_burst_after(logic [31:0] low, logic [31:0] high, longint unsigned error_cycle,
                      string what);
    int unsigned later;
    later = wfec_tb_top.u_axi.writes_after(low, high, error_cycle + ISSUE_SLACK);
    checks++;
    if (later != 0)
      fail($sformatf("%s: %0d write bursts in [%h, %h) issued after the error at %0d", what,
                     later, low, high, error_cycle));
  endtask

  // Item: buffers after an abort of a job that waits for the write-back step. A's output
  // address is held on AW, so A stays in write-back while B is stopped and C runs.
  task test_stop_wb_stall();
    logic [PTR_W-1:0] a;
    logic [PTR_W-1:0] b;
    logic [PTR_W-1:0] c;
    logic [PTR_W-1:0] d;
    longint unsigned posted;
    longint unsigned loaded;
    longint unsigned held;
    longint unsigned at;
    int unsigned step;
    int offsets[6] = '{-1, 200, 600, 1000, 1500, 2500};
    string what;

    foreach (offsets[i]) begin
      if (skip(i)) continue;
      what = (offsets[i] < 0) ? "abort 1,500 cycles after the stopped job's load, AW held" :
          $sformatf("abort %0d cycles after the held output address", offsets[i]);
      fresh(3, 32'h0, 20, 10);
      a = place(BIG_A);
      b = place(SHORT_B);
      c = place(SHORT_C);
      d = place(BIG_D);
      wfec_tb_top.u_axi.hold_aw_at(out_low(BIG_A), out_high(BIG_A));
      doorbell(posted);
      wait_close("r", src_high(SHORT_B) - 8, src_high(SHORT_B), posted, loaded, what);
      if (verbose > 0) note($sformatf("%s: B's last load beat at %0d", what, loaded));
      if (offsets[i] < 0) begin
        wait_until(loaded + 1500);
      end else begin
        for (int n = 0; !wfec_tb_top.u_axi.aw_held; n++) begin
          if (n > WAIT_LIMIT) begin
            fail({what, ": A's output address never came"});
            give_up();
          end
          @(posedge i_clk);
        end
        wait_until(wfec_tb_top.u_axi.aw_held_cycle + longint'(offsets[i]));
      end
      abort(b, at);
      if (verbose > 0)
        note($sformatf("%s: ABORT at %0d, AW held %0d from %0d", what, at,
                       wfec_tb_top.u_axi.aw_held, wfec_tb_top.u_axi.aw_held_cycle));

      // B can leave Execute only once A has entered write-back
      step = wfec_tb_top.u_axi.aw_held ? STEP_EXECUTE : STEP_LOAD;
      for (int n = 0; !wfec_tb_top.u_axi.aw_held; n++) begin
        if (n > WAIT_LIMIT) begin
          fail({what, ": A's output address never came"});
          give_up();
        end
        @(posedge i_clk);
      end
      held = wfec_tb_top.u_axi.aw_held_cycle;
      while (cycle < at + 3000 || cycle < held + 3000) @(posedge i_clk);
      @(negedge i_clk);
      wfec_tb_top.u_axi.release_aw();
      if (verbose > 0) note($sformatf("%s: AW held from %0d, released", what, held));
      wait_record(d, what);
      check_clean(a, {what, ", A"});
      expect_error(b, CODE_ABORT, step, {what, ", B"});
      check_clean(c, {what, ", C"});
      check_clean(d, {what, ", D"});
      consume(d);
      expect_no_irq_event(what);
      figures.push_back($sformatf("%s: B loaded %0d cycles before A's output address, ABORT %0d after it",
                                  what, held - loaded, longint'(at) - longint'(held)));
    end
  endtask

  // The same without a stall: write responses 1,500 cycles late, the second of three jobs
  // aborted while the first writes its output.
  task test_stop_wb_late_b();
    logic [PTR_W-1:0] first;
    logic [PTR_W-1:0] second;
    logic [PTR_W-1:0] third;
    longint unsigned posted;
    longint unsigned written;
    longint unsigned at;
    int unsigned detail;
    string what;

    for (int offset = 700; offset <= 1000; offset += 100) begin
      if (skip((offset - 700) / 100)) continue;
      what = $sformatf("abort %0d cycles after the first job's output write, B 1,500 late", offset);
      fresh(3, 32'h0, 20, 1500);
      first  = place(SHORT_B);
      second = place(SHORT_C);
      third  = place(SHORT_E);
      doorbell(posted);
      wait_close("aw", out_low(SHORT_B), out_high(SHORT_B), posted, written, what);
      wait_until(written + longint'(offset));
      abort(second, at);
      wait_record(third, what);
      check_clean(first, {what, ", first job"});
      check_error(second, CODE_ABORT, STEP_EXECUTE, STEP_WRITE_BACK, {what, ", second job"},
                  detail);
      check_clean(third, {what, ", third job"});
      consume(third);
      expect_no_irq_event(what);
    end
  endtask

  // Item: a load stopped while the encoder ahead writes back must leave the encoder's output
  // alone. SLVERR on one source burst of the decoder behind, each burst in turn.
  task test_load_stop_bus();
    logic [PTR_W-1:0] ahead;
    logic [PTR_W-1:0] ptr;
    longint unsigned posted;
    int unsigned count;
    string what;

    for (int pair = 0; pair < PAIRS + 2; pair++) begin
      int unsigned lead;
      int unsigned job;
      int unsigned first_burst;
      // four information sets behind CC_ENC, then TC_ENC and CC_DEC ahead
      lead = (pair < PAIRS) ? PAIR_ENC + 2 * pair : (pair == PAIRS) ? ENC_MEDIUM : MIX_CC_DEC;
      job = (pair < PAIRS) ? PAIR_DEC + 2 * pair : PAIR_DEC;
      count = bursts(src_low(job), source_bytes(job));
      first_burst = (pair < PAIRS) ? 6 : 2;
      for (int unsigned index = first_burst; index <= 10 && index < count; index++) begin
        what = $sformatf("SLVERR on source burst %0d of job %0d behind job %0d", index, job, lead);
        fresh(3, 32'h0, 7, 2);
        ahead = place(lead);
        ptr   = place(job);
        wfec_tb_top.u_axi.add_error(1'b0, burst_low(src_low(job), index),
                                    burst_high(src_low(job), source_bytes(job), index), SLVERR);
        doorbell(posted);
        wait_record(ptr, what);
        check_clean(ahead, {what, ", job ahead"});
        expect_error(ptr, CODE_BUS, {2'(SLVERR), 4'(CLIENT_LOAD)}, what);
        consume(ptr);
        expect_no_irq_event(what);
      end
    end
  endtask

  // the same with the other sources of a load stop: a group 8 parity error, LLR RAM parity
  // errors and an ABORT, swept over the decoder's load
  task test_load_stop_other();
    logic [PTR_W-1:0] ahead;
    logic [PTR_W-1:0] ptr;
    logic [PTR_W-1:0] third;
    longint unsigned posted;
    longint unsigned loading;
    longint unsigned at;
    logic [31:0] value;
    int unsigned detail;
    int unsigned taken;
    bit stopped;
    string what;

    // group 8, then groups 1 to 3, armed during the decoder's load
    for (int group = 1; group <= 4; group++) begin
      int unsigned inject;
      inject = (group == 4) ? GROUP_DMA_READ : group;
      for (int pair = 0; pair < 2; pair++) begin
        taken = 0;
        for (int delay = 0; delay <= 180; delay += 12) begin
          what = $sformatf("group %0d armed %0d cycles into the load of job %0d", inject, delay,
                           PAIR_DEC + 2 * pair);
          fresh(3, 32'h0, 7, 2);
          ahead = place(PAIR_ENC + 2 * pair);
          ptr   = place(PAIR_DEC + 2 * pair);
          doorbell(posted);
          wait_close("ar", src_low(PAIR_DEC + 2 * pair), src_high(PAIR_DEC + 2 * pair), posted,
                     loading, what);
          wait_until(loading + longint'(delay));
          reg_write(REG_ERR_INJECT, 32'(inject));
          wait_record(ptr, what);
          check_exact_or(ahead, CODE_PARITY, inject, inject, {what, ", encoder ahead"}, stopped);
          check_exact_or(ptr, CODE_PARITY, inject, inject, what, stopped);
          if (stopped) taken++;
          consume(ptr);
          expect_no_irq_event(what);
        end
        figures.push_back($sformatf("group %0d during the load of job %0d: %0d parity stops",
                                    inject, PAIR_DEC + 2 * pair, taken));
        check(taken > 0, $sformatf("group %0d during the load of job %0d: no parity stop", inject,
                                   PAIR_DEC + 2 * pair));
      end
    end

    // group 3 taken by a turbo load while a convolutional encoder executes
    taken = 0;
    for (int delay = 2000; delay <= 2800; delay += 100) begin
      what = $sformatf("group 3 armed %0d cycles after the first load", delay);
      fresh(3, 32'h0, 7, 2);
      ahead = place(MIX_CC_DEC);
      ptr   = place(MIX_CC_ENC);
      third = place(MIX_TC_DEC);
      doorbell(posted);
      wait_close("ar", src_low(MIX_CC_DEC), src_high(MIX_CC_DEC), posted, loading, what);
      wait_until(loading + longint'(delay));
      reg_write(REG_ERR_INJECT, 32'(GROUP_LLR_SYSTEMATIC + 2));
      wait_record(third, what);
      check_exact_or(ahead, CODE_PARITY, 3, 3, {what, ", CC_DEC"}, stopped);
      check_exact_or(ptr, CODE_PARITY, 3, 3, {what, ", CC_ENC"}, stopped);
      check_exact_or(third, CODE_PARITY, 3, 3, {what, ", TC_DEC"}, stopped);
      if (stopped) taken++;
      consume(third);
      reg_read(REG_ERR_INJECT, value);
      if (value != 0) reg_write(REG_ERR_INJECT, 32'h0);
      expect_no_irq_event(what);
    end
    figures.push_back($sformatf("group 3 after the first load: %0d turbo parity stops", taken));
    check(taken > 0, "group 3 after the first load: the turbo job never took it");

    // ABORT over the decoder's load
    for (int pair = 0; pair < 2; pair++) begin
      for (int delay = 0; delay <= 180; delay += 15) begin
        what = $sformatf("abort %0d cycles into the load of job %0d", delay, PAIR_DEC + 2 * pair);
        fresh(3, 32'h0, 7, 2);
        ahead = place(PAIR_ENC + 2 * pair);
        ptr   = place(PAIR_DEC + 2 * pair);
        doorbell(posted);
        wait_close("ar", src_low(PAIR_DEC + 2 * pair), src_high(PAIR_DEC + 2 * pair), posted,
                   loading, what);
        wait_until(loading + longint'(delay));
        late_abort(ptr, at);
        wait_record(ptr, what);
        check_clean(ahead, {what, ", encoder ahead"});
        check_exact_or(ptr, CODE_ABORT, STEP_LOAD, STEP_EXECUTE, what, stopped);
        consume(ptr);
      end
    end
  endtask

  // Item: a write error ends the write-back. One output write error on an encoder job.
  task write_error_case(int unsigned job, int unsigned index, logic [1:0] resp);
    logic [PTR_W-1:0] ptr;
    longint unsigned posted;
    longint unsigned failed;
    string what;
    what = $sformatf("resp %0d on output burst %0d of %0d, job %0d", resp, index,
                     bursts(out_low(job), output_bytes(job)), job);
    fresh(3, 32'h0, 20, 10);
    ptr = place(job);
    wfec_tb_top.u_axi.add_error(1'b1, burst_low(out_low(job), index),
                                burst_high(out_low(job), output_bytes(job), index), resp);
    doorbell(posted);
    wait_record(ptr, what);
    expect_error(ptr, CODE_BUS, {2'(resp), 4'(CLIENT_OUTPUT)}, what);
    failed = first_event("b", out_low(job), out_high(job), posted, 1'b1);
    check(failed != 0, {what, ": no error response"});
    record_within(ptr, failed, what);
    no_burst_after(out_low(job), out_high(job), failed, what);
    consume(ptr);
    expect_no_irq_event(what);
    recover(TINY, what);
  endtask

  task test_write_stop_output();
    write_error_case(ENC_HUGE, 0, SLVERR);
    write_error_case(ENC_HUGE, 20, DECERR);
    write_error_case(ENC_SEVEN, 0, SLVERR);
    write_error_case(ENC_LONG, 5, SLVERR);
    write_error_case(ENC_MEDIUM, 0, DECERR);
    write_error_case(BIG_A, 0, SLVERR);
  endtask

  // HARQ write-back of a K = 6,144 decoder, 144 bursts
  task test_write_stop_harq();
    logic [PTR_W-1:0] ptr;
    longint unsigned posted;
    longint unsigned failed;
    int unsigned ncb;
    int unsigned indices[3] = '{0, 70, 142};
    int unsigned detail;
    string what;
    ncb = ncb_of(BIG_A);
    foreach (indices[i]) begin
      what = $sformatf("SLVERR on HARQ write burst %0d of %0d", indices[i], bursts(HARQ_AREA, ncb));
      fresh(3, 32'h0, 20, 10);
      ptr = place_with_harq(BIG_A, 1'b1);
      wfec_tb_top.u_axi.add_error(1'b1, burst_low(HARQ_AREA, indices[i]),
                                  burst_high(HARQ_AREA, ncb, indices[i]), SLVERR);
      doorbell(posted);
      wait_record(ptr, what);
      check_error(ptr, CODE_BUS, {2'(SLVERR), 4'(CLIENT_HARQ_WRITE)},
                  {2'(SLVERR), 4'(CLIENT_HARQ_WRITE)}, what, detail, 2'd1);
      failed = first_event("b", HARQ_AREA, HARQ_AREA + 32'(ncb), posted, 1'b1);
      check(failed != 0, {what, ": no error response"});
      record_within(ptr, failed, what);
      no_burst_after(HARQ_AREA, HARQ_AREA + 32'(ncb), failed, {what, ", HARQ"});
      no_burst_after(out_low(BIG_A), out_high(BIG_A), failed, {what, ", output"});
      consume(ptr);
      expect_no_irq_event(what);
      recover(TINY, what);
    end
  endtask

  // a failed word of the output or HARQ write buffer
  task test_write_stop_parity();
    logic [PTR_W-1:0] ptr;
    longint unsigned posted;
    longint unsigned loaded;
    longint unsigned dropped;
    longint unsigned harq_aw;
    int unsigned detail;
    int unsigned jobs[3] = '{ENC_HUGE, ENC_LONG, ENC_SEVEN};
    string what;

    foreach (jobs[i]) begin
      what = $sformatf("group 9 armed after the load of job %0d", jobs[i]);
      fresh(3, 32'h0, 20, 10);
      ptr = place(jobs[i]);
      doorbell(posted);
      wait_close("r", src_high(jobs[i]) - 8, src_high(jobs[i]), posted, loaded, what);
      reg_write(REG_ERR_INJECT, 32'(GROUP_DMA_WRITE));
      wait_record(ptr, what);
      expect_error(ptr, CODE_PARITY, GROUP_DMA_WRITE, what);
      dropped = first_event("w", out_low(jobs[i]), out_high(jobs[i]), posted, 1'b1);
      check(dropped != 0, {what, ": no beat without strobes"});
      record_within(ptr, dropped, what);
      no_burst_after(out_low(jobs[i]), out_high(jobs[i]), dropped, what);
      consume(ptr);
      expect_no_irq_event(what);
      recover(TINY, what);
    end

    // armed at the first HARQ burst, so a later word of either write buffer takes it
    what = "group 9 armed at the first HARQ write burst";
    fresh(3, 32'h0, 20, 10);
    ptr = place_with_harq(BIG_A, 1'b1);
    doorbell(posted);
    wait_close("aw", HARQ_AREA, HARQ_AREA + 32'(ncb_of(BIG_A)), posted, harq_aw, what);
    reg_write(REG_ERR_INJECT, 32'(GROUP_DMA_WRITE));
    wait_record(ptr, what);
    check_error(ptr, CODE_PARITY, GROUP_DMA_WRITE, GROUP_DMA_WRITE, what, detail, 2'd1);
    dropped = first_event("w", HARQ_AREA, HARQ_AREA + 32'(ncb_of(BIG_A)), posted, 1'b1);
    if (dropped == 0) dropped = first_event("w", out_low(BIG_A), out_high(BIG_A), posted, 1'b1);
    check(dropped != 0, {what, ": no beat without strobes"});
    record_within(ptr, dropped, what);
    no_burst_after(HARQ_AREA, HARQ_AREA + 32'(ncb_of(BIG_A)), dropped, what);
    consume(ptr);
    expect_no_irq_event(what);
    recover(TINY, what);
  endtask

  // A completion write error halts the engine while the job behind writes its output. The
  // record waits for ring space until that output has started. The halt stops the job behind,
  // so it issues no further burst, and the engine drains.
  task test_write_stop_cpl();
    logic [PTR_W-1:0] fill[2];
    logic [PTR_W-1:0] first;
    logic [PTR_W-1:0] behind;
    longint unsigned posted;
    longint unsigned written;
    longint unsigned failed;
    logic [31:0] status;
    string what;
    what = "completion write error while the next job writes its output";
    fresh(1, 32'h0, 20, 10);
    foreach (fill[i]) fill[i] = place(TINY);
    doorbell(posted);
    wait_record(fill[1], what);
    foreach (fill[i]) check_clean(fill[i], {what, ", filling job"});

    first  = place(TINY);
    behind = place(ENC_HUGE);
    wfec_tb_top.u_axi.add_error(1'b1, record_addr(first), record_addr(first) + RECORD_BYTES,
                                SLVERR);
    doorbell(posted);
    written = 0;
    for (int n = 0; n < 100_000 && written == 0; n++) begin
      written = first_event("aw", out_low(ENC_HUGE), out_high(ENC_HUGE), posted);
      @(posedge i_clk);
    end
    if (written == 0) begin
      fail({what, ": the job behind wrote no output while the ring was full"});
      return;
    end
    consume(fill[1]);
    wait_close("b", record_addr(first), record_addr(first) + RECORD_BYTES, posted, failed, what,
               1'b1);
    forever begin
      reg_read(REG_STATUS, status);
      if (status[ST_HALTED] && !status[ST_BUSY]) break;
      if (cycle - failed > 50_000) begin
        fail($sformatf("%s: STATUS %h 50,000 cycles after the error", what, status));
        break;
      end
    end
    checks++;
    figures.push_back($sformatf("%s: halted and drained %0d cycles after the error, %0d bursts after it",
                                what, cycle - failed, wfec_tb_top.u_axi.writes_after(
                                out_low(ENC_HUGE), out_high(ENC_HUGE), failed)));
    if (cycle - failed > RECOVERY_LIMIT)
      fail($sformatf("%s: halted and drained %0d cycles after the error, limit %0d", what,
                     cycle - failed, RECOVERY_LIMIT));
    no_burst_after(out_low(ENC_HUGE), out_high(ENC_HUGE), failed, what);
    reg_expect(REG_FATAL_INFO, (32'(first) << 8) | 32'(CAUSE_CPL_WRITE), {what, ": FATAL_INFO"});
    reg_expect(REG_FATAL_ADDR, record_addr(first), {what, ": FATAL_ADDR"});
    reg_expect(REG_CPL_TAIL, 32'(first), {what, ": CPL_TAIL"});
    fresh(3, 32'h0, 20, 10);
    recover(TINY, what);
  endtask

  // Item: the first error of a job decides its code. A load error, then a stop by ABORT or
  // by the watchdog while the other source bursts are still out.
  task test_first_load();
    logic [PTR_W-1:0] ptr;
    longint unsigned posted;
    longint unsigned failed;
    longint unsigned at;
    logic [31:0] first_high;
    int offsets[4] = '{10, 50, 150, 250};
    string what;
    first_high = burst_high(src_low(DEC_K2000), source_bytes(DEC_K2000), 0);

    foreach (offsets[i]) begin
      what = $sformatf("abort %0d cycles after a load error", offsets[i]);
      fresh(3, 32'h0, 20, 10);
      ptr = place(DEC_K2000);
      wfec_tb_top.u_axi.add_error(1'b0, src_low(DEC_K2000), src_low(DEC_K2000) + 8, SLVERR);
      wfec_tb_top.u_axi.add_read_delay(first_high, src_high(DEC_K2000), 300);
      doorbell(posted);
      wait_close("r", first_high - 8, first_high, posted, failed, what);
      wait_until(failed + longint'(offsets[i]));
      late_abort(ptr, at);
      wait_record(ptr, what);
      expect_error(ptr, CODE_BUS, {2'(SLVERR), 4'(CLIENT_LOAD)}, what);
      consume(ptr);
      expect_no_irq_event(what);
      recover(TINY, what);
    end
  endtask

  // an output error, then a second stop of the same job
  task test_first_write();
    logic [PTR_W-1:0] ptr;
    longint unsigned posted;
    longint unsigned loaded;
    longint unsigned failed;
    longint unsigned at;
    longint unsigned start;
    longint unsigned first_b;
    logic [31:0] value;
    string what;

    // output error, ABORT 30 cycles later
    what = "abort 30 cycles after an output error";
    fresh(3, 32'h0, 20, 10);
    ptr = place(ENC_LONG);
    wfec_tb_top.u_axi.add_error(1'b1, burst_low(out_low(ENC_LONG), 0),
                                burst_high(out_low(ENC_LONG), output_bytes(ENC_LONG), 0), SLVERR);
    doorbell(posted);
    wait_close("b", out_low(ENC_LONG), out_high(ENC_LONG), posted, failed, what, 1'b1);
    wait_until(failed + 30);
    late_abort(ptr, at);
    wait_record(ptr, what);
    expect_error(ptr, CODE_BUS, {2'(SLVERR), 4'(CLIENT_OUTPUT)}, what);
    consume(ptr);
    expect_no_irq_event(what);
    recover(TINY, what);

    // a failed output word, ABORT 30 cycles later
    what = "abort 30 cycles after a failed output word";
    fresh(3, 32'h0, 20, 10);
    ptr = place(ENC_LONG);
    doorbell(posted);
    wait_close("r", src_high(ENC_LONG) - 8, src_high(ENC_LONG), posted, loaded, what);
    reg_write(REG_ERR_INJECT, 32'(GROUP_DMA_WRITE));
    wait_close("w", out_low(ENC_LONG), out_high(ENC_LONG), posted, failed, what, 1'b1);
    wait_until(failed + 30);
    late_abort(ptr, at);
    wait_record(ptr, what);
    expect_error(ptr, CODE_PARITY, GROUP_DMA_WRITE, what);
    consume(ptr);
    expect_no_irq_event(what);
    recover(TINY, what);

    // an output error, then group 9 armed for a later word
    what = "group 9 armed after an output error";
    fresh(3, 32'h0, 20, 10);
    ptr = place(ENC_HUGE);
    wfec_tb_top.u_axi.add_error(1'b1, burst_low(out_low(ENC_HUGE), 0),
                                burst_high(out_low(ENC_HUGE), output_bytes(ENC_HUGE), 0), SLVERR);
    doorbell(posted);
    wait_close("b", out_low(ENC_HUGE), out_high(ENC_HUGE), posted, failed, what, 1'b1);
    reg_write(REG_ERR_INJECT, 32'(GROUP_DMA_WRITE));
    wait_record(ptr, what);
    expect_error(ptr, CODE_BUS, {2'(SLVERR), 4'(CLIENT_OUTPUT)}, what);
    consume(ptr);
    reg_read(REG_ERR_INJECT, value);
    if (value != 0) reg_write(REG_ERR_INJECT, 32'h0);
    expect_no_irq_event(what);
    recover(TINY, what);

    // an output error, then the watchdog about 200 cycles later
    what = "watchdog after an output error";
    fresh(3, 32'h0, 20, 10);
    ptr = place(ENC_HUGE);
    doorbell(posted);
    wait_record(ptr, {what, ", undisturbed run"});
    check_clean(ptr, {what, ", undisturbed run"});
    consume(ptr);
    start   = first_event("ar", src_low(ENC_HUGE), src_high(ENC_HUGE), posted);
    first_b = first_event("b", out_low(ENC_HUGE), out_high(ENC_HUGE), posted);
    fresh(3, 32'(first_b - start + 200), 20, 10);
    ptr = place(ENC_HUGE);
    wfec_tb_top.u_axi.add_error(1'b1, burst_low(out_low(ENC_HUGE), 0),
                                burst_high(out_low(ENC_HUGE), output_bytes(ENC_HUGE), 0), SLVERR);
    doorbell(posted);
    wait_record(ptr, what);
    expect_error(ptr, CODE_BUS, {2'(SLVERR), 4'(CLIENT_OUTPUT)}, what);
    consume(ptr);
    reg_write(REG_WDOG_LIMIT, 32'h0);
    expect_no_irq_event(what);
    recover(TINY, what);
  endtask

  // a HARQ read error, then an ABORT while the other HARQ bursts are out
  task test_first_harq_read();
    logic [PTR_W-1:0] ptr;
    longint unsigned posted;
    longint unsigned failed;
    longint unsigned at;
    logic [31:0] first_high;
    int unsigned ncb;
    int offsets[3] = '{10, 60, 200};
    string what;
    ncb = ncb_of(BIG_A);
    first_high = burst_high(HARQ_AREA, ncb, 0);
    foreach (offsets[i]) begin
      what = $sformatf("abort %0d cycles after a HARQ read error", offsets[i]);
      fresh(3, 32'h0, 20, 10);
      ptr = place_with_harq(BIG_A, 1'b0);
      wfec_tb_top.u_axi.add_error(1'b0, HARQ_AREA, HARQ_AREA + 8, SLVERR);
      wfec_tb_top.u_axi.add_read_delay(first_high, HARQ_AREA + 32'(ncb), 300);
      doorbell(posted);
      wait_close("r", first_high - 8, first_high, posted, failed, what);
      wait_until(failed + longint'(offsets[i]));
      late_abort(ptr, at);
      wait_record(ptr, what);
      expect_error(ptr, CODE_BUS, {2'(SLVERR), 4'(CLIENT_HARQ_READ)}, what);
      consume(ptr);
      expect_no_irq_event(what);
      recover(TINY, what);
    end
  endtask

  // Every stop starts the drain timer: a load error with a source burst that is never
  // answered halts the engine WDOG_LIMIT cycles after the error, as after an ABORT.
  task test_drain_timer();
    localparam longint unsigned LIMIT = 400;
    localparam longint unsigned SLACK = 40;
    logic [PTR_W-1:0] ptr;
    longint unsigned posted;
    longint unsigned loading;
    longint unsigned stop;
    longint unsigned halted;
    logic [31:0] status;
    logic [31:0] first_high;
    string what;
    first_high = burst_high(src_low(DEC_K2000), source_bytes(DEC_K2000), 0);

    for (int by_abort = 0; by_abort < 2; by_abort++) begin
      what = (by_abort != 0) ? "drain after an abort in load, a burst never answered" :
          "drain after a load error, a burst never answered";
      fresh(3, 32'(LIMIT), 20, 10);
      ptr = place(DEC_K2000);
      if (by_abort == 0)
        wfec_tb_top.u_axi.add_error(1'b0, src_low(DEC_K2000), first_high, SLVERR);
      wfec_tb_top.u_axi.add_hang(first_high, burst_high(src_low(DEC_K2000),
                                                        source_bytes(DEC_K2000), 1));
      doorbell(posted);
      if (by_abort != 0) begin
        wait_close("ar", src_low(DEC_K2000), src_high(DEC_K2000), posted, loading, what);
        wait_until(loading + 50);
        abort(ptr, stop);
      end else begin
        wait_close("r", src_low(DEC_K2000), first_high, posted, stop, what, 1'b1);
      end
      halted = 0;
      while (cycle - stop < 4 * LIMIT) begin
        reg_read(REG_STATUS, status);
        if (status[ST_HALTED]) begin
          halted = apb.last_cycle;
          break;
        end
      end
      checks++;
      if (halted == 0) fail($sformatf("%s: no halt within %0d cycles", what, 4 * LIMIT));
      else begin
        figures.push_back($sformatf("%s: halt seen %0d cycles after the stop", what,
                                    halted - stop));
        if (halted > stop + LIMIT + SLACK || halted + SLACK < stop + LIMIT)
          fail($sformatf("%s: halt seen %0d cycles after the stop, WDOG_LIMIT %0d", what,
                         halted - stop, LIMIT));
      end
      reg_expect(REG_FATAL_INFO, 32'(CAUSE_BUS_HANG), {what, ": FATAL_INFO"});
      fresh(3, 32'h0, 20, 10);
      recover(TINY, what);
    end
  endtask

  // Item: a DESC_TAIL write that withdraws the fifth descriptor, swept across its fetch.
  // An accepted write must keep that descriptor unread; a refused one leaves five jobs.
  task test_tail_race();
    logic [PTR_W-1:0] ptr;
    logic [31:0] slot4;
    longint unsigned posted;
    longint unsigned fetch4;
    longint unsigned fetch3;
    longint unsigned delta;
    logic [31:0] rdata;
    logic [31:0] value;
    bit err;
    int unsigned accepted;
    int unsigned refused;
    string what;
    string outcomes;

    // timing of an undisturbed run
    fresh(4, 32'h0, 20, 4);
    slot4 = DESC_BASE + DESCRIPTOR_BYTES * 4;
    void'(place(DEC_K2000));
    for (int i = 0; i < 4; i++) ptr = place(TINY);
    doorbell(posted);
    wait_record(ptr, "withdrawal sweep, undisturbed run");
    fetch3 = first_event("ar", slot4 - DESCRIPTOR_BYTES, slot4, posted);
    fetch4 = first_event("ar", slot4, slot4 + DESCRIPTOR_BYTES, posted);
    delta  = fetch4 - posted;
    figures.push_back($sformatf("withdrawal sweep: descriptor reads of slots 3 and 4 at %0d and %0d",
                                fetch3 - posted, fetch4 - posted));

    accepted = 0;
    refused  = 0;
    outcomes = "";
    for (longint offset = -12; offset <= 6; offset++) begin
      logic [PTR_W-1:0] last;
      what = $sformatf("DESC_TAIL = 4 ending %0d cycles from the fifth fetch of the undisturbed run",
                       offset);
      fresh(4, 32'h0, 20, 4);
      for (int i = 0; i < 5; i++) ptr = place(i == 0 ? DEC_K2000 : TINY);
      doorbell(posted);
      wait_until(posted + delta + longint'(offset));
      reg_access(1'b1, REG_DESC_TAIL, 32'h4, rdata, err);
      if (err) begin
        refused++;
        last = 4;
      end else begin
        accepted++;
        desc_tail = 4;
        last = 3;
      end
      outcomes = {outcomes, err ? " E" : " ok"};
      wait_record(last, what);
      repeat (400) @(posedge i_clk);
      for (int p = 0; p <= int'(last); p++) check_clean(PTR_W'(p), $sformatf("%s, job %0d", what, p));
      reg_read(REG_DESC_HEAD, value);
      check_eq(value, 32'(last) + 1, {what, ": DESC_HEAD"});
      reg_read(REG_DESC_TAIL, value);
      check_eq(value, 32'(last) + 1, {what, ": DESC_TAIL"});
      reg_read(REG_CPL_TAIL, value);
      check_eq(value, 32'(last) + 1, {what, ": CPL_TAIL"});
      if (!err)
        check(first_event("ar", slot4, slot4 + DESCRIPTOR_BYTES, posted) == 0,
              {what, ": accepted, but the withdrawn descriptor was read"});
      reg_read(REG_STATUS, value);
      check(!value[ST_BUSY], $sformatf("%s: STATUS %h", what, value));
      expect_no_irq_event(what);
    end
    figures.push_back($sformatf("withdrawal sweep, write ends -12 to 6 cycles from the fetch:%s",
                                outcomes));
    check(accepted > 0 && refused > 0, "withdrawal sweep: the writes were all accepted or all refused");
  endtask

  // Item: a stop as the rate de-matcher ends its drain. The watchdog limit and an ABORT are
  // swept over the end of the load.
  task test_drain_stop();
    logic [PTR_W-1:0] ptr;
    longint unsigned posted;
    longint unsigned loaded;
    longint unsigned at;
    bit stopped;
    int unsigned stops;
    string what;

    stops = 0;
    for (int limit = 70; limit <= 160; limit += 2) begin
      what = $sformatf("watchdog %0d on TC_ENC K 500", limit);
      fresh(3, 32'(limit), 30, 60);
      ptr = place(ENC_K500);
      doorbell(posted);
      wait_record(ptr, what);
      check_exact_or(ptr, CODE_WATCHDOG, STEP_LOAD, STEP_WRITE_BACK, what, stopped);
      if (stopped) stops++;
      consume(ptr);
      reg_write(REG_WDOG_LIMIT, 32'h0);
      recover(TINY, what);
    end
    check(stops > 0, "watchdog on TC_ENC K 500: no stop");

    for (int offset = -6; offset <= 20; offset++) begin
      what = $sformatf("abort %0d cycles after the last load beat of TC_DEC K 300", offset);
      fresh(3, 32'h0, 20, 10);
      ptr = place(DEC_K300);
      doorbell(posted);
      wait_close("r", src_high(DEC_K300) - 8, src_high(DEC_K300), posted, loaded, what);
      wait_until(loaded + longint'(offset));
      late_abort(ptr, at);
      wait_record(ptr, what);
      check_exact_or(ptr, CODE_ABORT, STEP_LOAD, STEP_EXECUTE, what, stopped);
      consume(ptr);
      recover(TINY, what);
    end
  endtask

  // Item: a stop that cuts the Viterbi best-state search at the end of a pass
  task test_search_stop();
    logic [PTR_W-1:0] ptr;
    longint unsigned posted;
    longint unsigned loading;
    longint unsigned loaded;
    longint unsigned at;
    string what;

    fresh(3, 32'h0, 20, 10);
    ptr = place(CC_NO_BITE);
    doorbell(posted);
    wait_record(ptr, "CC_DEC without a biting best state, undisturbed run");
    check_clean(ptr, "CC_DEC without a biting best state, undisturbed run");
    loading = first_event("ar", src_low(CC_NO_BITE), src_high(CC_NO_BITE), posted);
    loaded = first_event("r", src_high(CC_NO_BITE) - 8, src_high(CC_NO_BITE), posted);
    consume(ptr);

    for (int offset = 1150; offset <= 1270; offset++) begin
      what = $sformatf("abort %0d cycles after the last load beat of CC_DEC K 300", offset);
      fresh(3, 32'h0, 20, 10);
      ptr = place(CC_NO_BITE);
      doorbell(posted);
      wait_close("r", src_high(CC_NO_BITE) - 8, src_high(CC_NO_BITE), posted, at, what);
      wait_until(at + longint'(offset));
      abort(ptr, at);
      wait_record(ptr, what);
      expect_error(ptr, CODE_ABORT, STEP_EXECUTE, what);
      consume(ptr);
      recover(TINY, what);
    end

    for (int offset = 1150; offset <= 1270; offset++) begin
      what = $sformatf("watchdog %0d cycles after the last load beat of CC_DEC K 300", offset);
      fresh(3, 32'(loaded - loading + longint'(offset)), 20, 10);
      ptr = place(CC_NO_BITE);
      doorbell(posted);
      wait_record(ptr, what);
      expect_error(ptr, CODE_WATCHDOG, STEP_EXECUTE, what);
      consume(ptr);
      reg_write(REG_WDOG_LIMIT, 32'h0);
      recover(TINY, what);
    end
  endtask
endclass

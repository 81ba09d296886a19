module tb_wfec_dmd_acq;
  import wfec_dmd_pkg::*;

  localparam int READ_LATENCY = 3;
  localparam int ROUND_TIMEOUT = 20000;
  localparam int STOP_NONE = 0;
  localparam int STOP_WAITING = 1;
  localparam int STOP_RUNNING = 2;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic [CHANNELS-1:0] acq_req;
  dmd_burst_t [CHANNELS-1:0] acq_burst;
  logic [CHANNELS-1:0] acq_taken;
  logic [CHANNELS-1:0] stop;
  logic acq_done;
  logic [CH_W-1:0] acq_ch;
  dmd_acq_result_t acq_result;
  logic acq_rd_valid;
  dmd_sbuf_rd_t acq_rd;
  logic acq_rd_ready;
  logic acq_rdata_valid;
  dmd_sbuf_word_t acq_rdata;
  logic [UW_SLOTS*UW_MAX*2-1:0] uw_table;
  logic [THR_W-1:0] threshold;

  wfec_dmd_acq dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_acq_req        (acq_req),
      .i_acq_burst      (acq_burst),
      .o_acq_taken      (acq_taken),
      .i_stop           (stop),
      .o_acq_done       (acq_done),
      .o_acq_ch         (acq_ch),
      .o_acq_result     (acq_result),
      .o_acq_rd_valid   (acq_rd_valid),
      .o_acq_rd         (acq_rd),
      .i_acq_rd_ready   (acq_rd_ready),
      .i_acq_rdata_valid(acq_rdata_valid),
      .i_acq_rdata      (acq_rdata),
      .i_uw_table       (uw_table),
      .i_threshold      (threshold)
  );

  // one burst of a round
  typedef struct {
    int ch;
    int w;
    int uw_idx;
    int uw_len;
    logic [31:0] nominal;
    logic [31:0] deadline;
    int req_cycle;
    int stop_mode;
    int stop_delay;
    int count;
    int err_pos;
    logic [31:0] smp[];
    dmd_acq_result_t expect_result;
    int taken_cycle;
    int stop_cycle;
    bit taken;
    bit stopped;
    bit done;
  } burst_t;

  burst_t bursts[$];
  int by_channel[CHANNELS];

  int fd;
  int errors = 0;
  int checks = 0;
  int results = 0;
  int stops = 0;
  int cycle = 0;
  int max_cycles_64 = 0;
  int max_cycles_all = 0;
  int timed_64 = 0;
  int ready_mode = 0;
  bit busy = 1'b0;
  int busy_ch = -1;
  int idle_cycles = 0;
  logic [CHANNELS-1:0] req_prev = '0;

  // read port, answered a fixed number of cycles after acceptance
  typedef struct {
    int due;
    dmd_sbuf_rd_t rd;
  } read_t;
  read_t reads[$];

  function automatic dmd_sbuf_word_t read_word(dmd_sbuf_rd_t rd);
    dmd_sbuf_word_t word;
    int b;
    b = by_channel[rd.ch];
    for (int lane = 0; lane < SBUF_GROUP; lane++) begin
      logic [31:0] n;
      logic [31:0] rel;
      n = {rd.idx[31:2], 2'b00} + 32'(lane);
      // lanes outside the used samples carry noise and a parity error, which must be ignored
      word.smp[lane].i = 16'($urandom);
      word.smp[lane].q = 16'($urandom);
      word.err[lane] = 1'b1;
      if (b >= 0) begin
        rel = n - (bursts[b].nominal - 32'(2 * bursts[b].w + 1));
        if (rel < 32'(bursts[b].count)) begin
          word.smp[lane].i = bursts[b].smp[rel][31:16];
          word.smp[lane].q = bursts[b].smp[rel][15:0];
          word.err[lane]   = (int'(rel) == bursts[b].err_pos);
        end
      end
    end
    return word;
  endfunction

  function automatic void fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d (%0t): %s", cycle, $time, what);
  endfunction

  // earliest deadline among the eligible channels, lowest channel on a tie
  function automatic int edf_choice(logic [CHANNELS-1:0] eligible);
    int best;
    best = -1;
    for (int c = 0; c < CHANNELS; c++) begin
      if (eligible[c]) begin
        if (best < 0) best = c;
        else if ($signed(acq_burst[c].deadline - acq_burst[best].deadline) < 0) best = c;
      end
    end
    return best;
  endfunction

  task automatic check_result(int b);
    dmd_acq_result_t got;
    dmd_acq_result_t want;
    got  = acq_result;
    want = bursts[b].expect_result;
    checks++;
    if (got !== want) begin
      fail($sformatf(
           "channel %0d result: found %0d/%0d err %0d/%0d start %h/%h frac %0d/%0d offset %0d/%0d freq %0d/%0d phase %0d/%0d amp %0d/%0d esn0 %0d/%0d gain %0d/%0d metric %0d/%0d thr %0d/%0d (got/expected)",
           bursts[b].ch,
           got.found,
           want.found,
           got.err,
           want.err,
           got.start,
           want.start,
           $signed(
               got.frac
           ),
           $signed(
               want.frac
           ),
           $signed(
               got.offset
           ),
           $signed(
               want.offset
           ),
           $signed(
               got.freq
           ),
           $signed(
               want.freq
           ),
           $signed(
               got.phase
           ),
           $signed(
               want.phase
           ),
           got.amp,
           want.amp,
           got.esn0,
           want.esn0,
           got.gain,
           want.gain,
           got.metric,
           want.metric,
           got.thr_prod,
           want.thr_prod
           ));
    end
  endtask

  task automatic load_round(output int count);
    string tag;
    int threshold_value;
    logic [31:0] word;
    int code;
    bursts.delete();
    for (int c = 0; c < CHANNELS; c++) by_channel[c] = -1;
    code = $fscanf(fd, "%s %d %h %d", tag, count, threshold_value, ready_mode);
    if (code != 4 || tag != "R") $fatal(1, "vector file: round header");
    threshold = THR_W'(threshold_value);
    code = $fscanf(fd, "%s", tag);
    for (int k = 0; k < UW_WORDS; k++) begin
      code = $fscanf(fd, "%h", word);
      uw_table[32*k+:32] = word;
    end
    for (int n = 0; n < count; n++) begin
      burst_t b;
      logic [31:0] field[12];
      code = $fscanf(
          fd,
          "%s %d %d %d %d %h %h %d %d %d %d %d",
          tag,
          b.ch,
          b.w,
          b.uw_idx,
          b.uw_len,
          b.nominal,
          b.deadline,
          b.req_cycle,
          b.stop_mode,
          b.stop_delay,
          b.count,
          b.err_pos
      );
      if (code != 12 || tag != "B") $fatal(1, "vector file: burst header");
      b.smp = new[b.count];
      code  = $fscanf(fd, "%s", tag);
      for (int s = 0; s < b.count; s++) code = $fscanf(fd, "%h", b.smp[s]);
      code = $fscanf(fd, "%s", tag);
      for (int f = 0; f < 12; f++) code = $fscanf(fd, "%h", field[f]);
      if (tag != "E") $fatal(1, "vector file: expected result");
      b.expect_result.found = field[0][0];
      b.expect_result.err = field[1][0];
      b.expect_result.start = field[2];
      b.expect_result.frac = field[3][5:0];
      b.expect_result.offset = field[4][15:0];
      b.expect_result.freq = field[5][15:0];
      b.expect_result.phase = field[6][15:0];
      b.expect_result.amp = field[7][15:0];
      b.expect_result.esn0 = field[8][15:0];
      b.expect_result.gain = field[9][15:0];
      b.expect_result.metric = field[10];
      b.expect_result.thr_prod = field[11];
      b.taken = 1'b0;
      b.stopped = 1'b0;
      b.done = 1'b0;
      b.stop_cycle = -1;
      if (b.stop_mode == STOP_WAITING) b.stop_cycle = b.req_cycle + b.stop_delay;
      by_channel[b.ch] = bursts.size();
      bursts.push_back(b);
    end
  endtask

  // drive at the falling edge, look at the outputs just after
  task automatic run_round(int count);
    int start_cycle;
    int open;
    start_cycle = cycle;
    open = count;
    while (open > 0 || busy || reads.size() != 0) begin
      int rel;
      logic [CHANNELS-1:0] eligible;
      @(negedge clk);
      cycle++;
      rel = cycle - start_cycle;
      if (rel > ROUND_TIMEOUT) begin
        fail("round timeout");
        return;
      end

      // stops, requests and the read port
      stop = '0;
      foreach (bursts[b]) begin
        if (!bursts[b].stopped && !bursts[b].done && bursts[b].stop_cycle >= 0 &&
            rel >= bursts[b].stop_cycle) begin
          stop[bursts[b].ch] = 1'b1;
          bursts[b].stopped  = 1'b1;
          stops++;
          open--;
          if (busy && busy_ch == bursts[b].ch) begin
            busy = 1'b0;
          end
        end
      end
      acq_req = '0;
      foreach (bursts[b]) begin
        acq_burst[bursts[b].ch].ch = CH_W'(bursts[b].ch);
        acq_burst[bursts[b].ch].w = W_W'(bursts[b].w);
        acq_burst[bursts[b].ch].uw_idx = UW_IDX_W'(bursts[b].uw_idx);
        acq_burst[bursts[b].ch].uw_len = UW_LEN_W'(bursts[b].uw_len);
        acq_burst[bursts[b].ch].nominal = bursts[b].nominal;
        acq_burst[bursts[b].ch].deadline = bursts[b].deadline;
        if (rel >= bursts[b].req_cycle && !bursts[b].taken &&
            (!bursts[b].stopped || stop[bursts[b].ch]))
          acq_req[bursts[b].ch] = 1'b1;
      end
      acq_rd_ready = ready_mode == 0 ? 1'b1 : ($urandom_range(3) != 0);
      acq_rdata_valid = 1'b0;
      acq_rdata = '0;
      if (reads.size() != 0 && reads[0].due == cycle) begin
        acq_rdata_valid = 1'b1;
        acq_rdata = read_word(reads[0].rd);
        void'(reads.pop_front());
      end
      #1;

      if (acq_rd_valid && acq_rd_ready) begin
        read_t r;
        r.due = cycle + READ_LATENCY;
        r.rd  = acq_rd;
        reads.push_back(r);
        if (int'(acq_rd.ch) != busy_ch) fail("read on a channel not in acquisition");
      end

      // service order
      eligible = acq_req & req_prev & ~stop;
      if (acq_taken != '0) begin
        int want;
        int got;
        checks++;
        want = edf_choice(eligible);
        got  = -1;
        for (int c = 0; c < CHANNELS; c++) if (acq_taken[c]) got = c;
        if (busy) fail("burst taken during an acquisition");
        if (got != want) fail($sformatf("taken channel %0d, expected %0d", got, want));
        if (by_channel[got] >= 0) begin
          int b;
          b = by_channel[got];
          bursts[b].taken = 1'b1;
          bursts[b].taken_cycle = cycle;
          if (bursts[b].stop_mode == STOP_RUNNING)
            bursts[b].stop_cycle = rel + bursts[b].stop_delay;
        end
        busy = 1'b1;
        busy_ch = got;
      end else if (!busy && eligible != '0 && idle_cycles >= 2) begin
        // a stopped burst may still be draining, so only an idle unit with no reads out is checked
        fail("waiting burst not taken");
      end
      idle_cycles = (!busy && reads.size() == 0) ? idle_cycles + 1 : 0;
      req_prev = acq_req;

      // results
      if (acq_done) begin
        int b;
        int cycles;
        b = by_channel[acq_ch];
        if (b < 0 || !busy || int'(acq_ch) != busy_ch) begin
          fail($sformatf("unexpected acq_done on channel %0d", acq_ch));
        end else if (bursts[b].stopped) begin
          fail($sformatf("acq_done for stopped channel %0d", acq_ch));
        end else begin
          check_result(b);
          results++;
          bursts[b].done = 1'b1;
          open--;
          cycles = cycle - bursts[b].taken_cycle;
          if (cycles > max_cycles_all) max_cycles_all = cycles;
          if (bursts[b].uw_len == 64 && bursts[b].w == 8 && ready_mode == 0) begin
            timed_64++;
            if (cycles > max_cycles_64) max_cycles_64 = cycles;
            if (cycles > ACQ_CYCLES_MAX)
              fail($sformatf("acquisition took %0d cycles, limit %0d", cycles, ACQ_CYCLES_MAX));
          end
        end
        busy = 1'b0;
        busy_ch = -1;
      end
    end
    // the last stop must be seen at the next rising edge before it is withdrawn
    @(negedge clk);
    stop = '0;
    acq_req = '0;
    acq_rdata_valid = 1'b0;
    for (int n = 0; n < 8; n++) @(negedge clk);
  endtask

  initial begin
    string path;
    int rounds;
    int code;
    acq_req = '0;
    acq_burst = '0;
    stop = '0;
    acq_rd_ready = 1'b1;
    acq_rdata_valid = 1'b0;
    acq_rdata = '0;
    uw_table = '0;
    threshold = '0;
    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "no +vectors= file");
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    code = $fscanf(fd, "%d", rounds);
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    for (int r = 0; r < rounds; r++) begin
      int count;
      load_round(count);
      run_round(count);
      busy = 1'b0;
      busy_ch = -1;
    end
    $fclose(fd);
    $display(
        "acquisition cycles: %0d at most for a 64-symbol UW and W = 8 (%0d bursts, limit %0d), %0d over all bursts",
        max_cycles_64, timed_64, ACQ_CYCLES_MAX, max_cycles_all);
    if (timed_64 == 0) fail("no burst measured for the cycle limit");
    if (results == 0) fail("no result compared");
    if (errors == 0)
      $display(
          "dmd_acq unit test PASSED: %0d rounds, %0d results, %0d stops, %0d checks",
          rounds,
          results,
          stops,
          checks
      );
    else $display("dmd_acq unit test FAILED: %0d errors in %0d checks", errors, checks);
    $finish;
  end

endmodule

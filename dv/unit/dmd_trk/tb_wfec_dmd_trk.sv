module tb_wfec_dmd_trk;
  import wfec_dmd_pkg::*;

  localparam int unsigned MAX_BURSTS = 64;
  localparam int unsigned RD_LATENCY = 3;
  localparam int unsigned SPACE_LAG = 3;
  localparam int unsigned TIMEOUT = 400000;
  localparam int unsigned KIND_OK = 0;
  localparam int unsigned KIND_NO_UW = 1;
  localparam int unsigned KIND_ACQ_ERR = 2;
  localparam int unsigned KIND_LATE = 3;
  localparam int unsigned STOP_SYMBOLS = 1;
  localparam int unsigned STOP_ACQ = 2;
  localparam int HOT = 3;
  localparam int STOP_DRAIN = 24;
  localparam logic [31:0] GAIN_DEFAULT = 32'h0000_1007;

  typedef enum int {
    CS_WAIT,
    CS_ARM,
    CS_RUN,
    CS_DRAIN,
    CS_DONE
  } ctl_state_e;

  typedef struct {
    int ch;
    logic [SIDX_W-1:0] span_start;
    logic [SIDX_W-1:0] span_end;
    int uw_len;
    int ndata;
    int pl;
    int pp;
    logic [SIDX_W-1:0] start;
    logic [5:0] frac;
    int kind;
    int stop;
    int stop_after;
    logic [31:0] gain;
    int count;
    logic [TRK_RATE_W-1:0] rate;
    int first_symbol;
  } burst_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  // dut ports
  logic [CHANNELS-1:0] arm;
  dmd_burst_t burst;
  logic [CHANNELS-1:0] armed;
  logic [CHANNELS-1:0] late;
  logic [CHANNELS-1:0] stop;
  logic [APB_DW-1:0] loop_gain;
  logic [CHANNELS-1:0] acq_req;
  dmd_burst_t [CHANNELS-1:0] acq_burst;
  logic [CHANNELS-1:0] acq_taken;
  logic acq_done;
  logic [CH_W-1:0] acq_ch;
  dmd_acq_result_t acq_result;
  logic [CHANNELS-1:0][SIDX_W-1:0] wr_idx;
  logic [CHANNELS-1:0] hold_valid;
  logic [CHANNELS-1:0][SIDX_W-1:0] hold_idx;
  logic trk_rd_valid;
  dmd_sbuf_rd_t trk_rd;
  logic trk_rd_ready;
  logic trk_rdata_valid;
  dmd_sbuf_word_t trk_rdata;
  logic trk_valid;
  dmd_sym_t trk_sym;
  logic [CHANNELS-1:0] car_space;
  logic [CHANNELS-1:0][TRK_RATE_W-1:0] trk_rate;

  wfec_dmd_trk dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_arm            (arm),
      .i_burst          (burst),
      .o_armed          (armed),
      .o_late           (late),
      .i_stop           (stop),
      .i_loop_gain      (loop_gain),
      .o_acq_req        (acq_req),
      .o_acq_burst      (acq_burst),
      .i_acq_taken      (acq_taken),
      .i_acq_done       (acq_done),
      .i_acq_ch         (acq_ch),
      .i_acq_result     (acq_result),
      .i_wr_idx         (wr_idx),
      .o_hold_valid     (hold_valid),
      .o_hold_idx       (hold_idx),
      .o_trk_rd_valid   (trk_rd_valid),
      .o_trk_rd         (trk_rd),
      .i_trk_rd_ready   (trk_rd_ready),
      .i_trk_rdata_valid(trk_rdata_valid),
      .i_trk_rdata      (trk_rdata),
      .o_trk_valid      (trk_valid),
      .o_trk_sym        (trk_sym),
      .i_car_space      (car_space),
      .o_trk_rate       (trk_rate)
  );

  // vectors
  int ch_r[CHANNELS];
  logic [SIDX_W-1:0] ch_origin[CHANNELS];
  int ch_len[CHANNELS];
  int ch_base[CHANNELS];
  logic [35:0] samples[$];
  logic [35:0] expected[$];
  burst_t bursts[$];
  int ch_bursts[CHANNELS][$];

  // checks
  int errors = 0;
  int checked = 0;
  int rd_requests = 0;
  logic [SIDX_W-1:0] next_read[CHANNELS];
  bit reading[CHANNELS];
  int cycle = 0;

  task automatic fail(input string msg);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, msg);
  endtask

  function automatic logic signed [SIDX_W-1:0] distance(input logic [SIDX_W-1:0] to,
                                                        input logic [SIDX_W-1:0] from);
    return to - from;
  endfunction

  task automatic load_vectors(input string dir);
    int fd;
    int n;
    int total;
    logic [35:0] word;
    burst_t b;
    fd = $fopen({dir, "/channels.txt"}, "r");
    if (fd == 0) $fatal(1, "no vectors in %s", dir);
    total = 0;
    for (int c = 0; c < CHANNELS; c++) begin
      n = $fscanf(fd, "%h %h %h\n", ch_r[c], ch_origin[c], ch_len[c]);
      if (n != 3) $fatal(1, "channels.txt line %0d", c);
      ch_base[c] = total;
      total += ch_len[c];
    end
    $fclose(fd);
    fd = $fopen({dir, "/samples.txt"}, "r");
    while ($fscanf(fd, "%h\n", word) == 1) samples.push_back(word);
    $fclose(fd);
    if (samples.size() != total) $fatal(1, "samples.txt holds %0d samples", samples.size());
    fd = $fopen({dir, "/symbols.txt"}, "r");
    while ($fscanf(fd, "%h\n", word) == 1) expected.push_back(word);
    $fclose(fd);
    fd = $fopen({dir, "/bursts.txt"}, "r");
    total = 0;
    while (1) begin
      int index;
      n = $fscanf(
          fd,
          "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h\n",
          b.ch,
          index,
          b.span_start,
          b.span_end,
          b.uw_len,
          b.ndata,
          b.pl,
          b.pp,
          b.start,
          b.frac,
          b.kind,
          b.stop,
          b.stop_after,
          b.gain,
          b.count,
          b.rate
      );
      if (n != 16) break;
      b.first_symbol = total;
      total += b.count;
      ch_bursts[b.ch].push_back(bursts.size());
      bursts.push_back(b);
    end
    $fclose(fd);
    if (total != expected.size()) $fatal(1, "symbols.txt holds %0d symbols", expected.size());
  endtask

  // sample buffer: wr_idx advances a word every 8 R cycles
  int word_timer[CHANNELS];
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < CHANNELS; c++) begin
        wr_idx[c] <= ch_origin[c];
        word_timer[c] <= 0;
      end
    end else begin
      for (int c = 0; c < CHANNELS; c++) begin
        if (word_timer[c] == 8 * ch_r[c] - 1) begin
          word_timer[c] <= 0;
          if (distance(wr_idx[c] + 4, ch_origin[c]) <= ch_len[c]) wr_idx[c] <= wr_idx[c] + 4;
        end else begin
          word_timer[c] <= word_timer[c] + 1;
        end
      end
    end
  end

  // read port: random ready, responses in order after RD_LATENCY cycles
  typedef struct {
    int due;
    dmd_sbuf_word_t word;
  } response_t;
  response_t responses[$];

  function automatic dmd_sbuf_word_t read_word(input int c, input logic [SIDX_W-1:0] idx);
    dmd_sbuf_word_t w;
    for (int lane = 0; lane < SBUF_GROUP; lane++) begin
      int local_idx;
      logic [35:0] s;
      local_idx = int'(distance(idx + SIDX_W'(lane), ch_origin[c]));
      s = (local_idx >= 0 && local_idx < ch_len[c]) ? samples[ch_base[c]+local_idx] : '0;
      w.smp[lane].i = s[35:20];
      w.smp[lane].q = s[19:4];
      w.err[lane] = s[0];
    end
    return w;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      trk_rd_ready <= 1'b0;
    end else begin
      trk_rd_ready <= ($urandom_range(0, 99) < 75);
    end
  end

  always @(posedge clk) begin
    if (rst_n && trk_rd_valid && trk_rd_ready) begin
      response_t r;
      int c;
      c = int'(trk_rd.ch);
      rd_requests++;
      if (trk_rd.idx[1:0] != 2'b00) fail("read index not word aligned");
      if (distance(wr_idx[c], trk_rd.idx + 4) < 0) fail($sformatf("ch %0d read past wr_idx", c));
      if (distance(wr_idx[c], trk_rd.idx) > SBUF_DEPTH)
        fail($sformatf("ch %0d read of an overwritten word", c));
      // a symbol in flight at a stop still makes its reads, and its data is dropped
      if (!(stop_cycle[c] >= 0 && cycle <= stop_cycle[c] + STOP_DRAIN)
          && (!hold_valid[c] || distance(
              trk_rd.idx + 3, hold_idx[c]
          ) < 0))
        fail($sformatf("ch %0d read outside its held samples", c));
      // a burst reads its words once each, in order, from the word of its first symbol's m - 2
      if (ctl[c] == CS_RUN && !(stop_cycle[c] >= 0 && cycle <= stop_cycle[c] + STOP_DRAIN)) begin
        logic [SIDX_W-1:0] want;
        int b;
        b = ch_bursts[c][current[c]];
        want = next_read[c];
        if (!reading[c]) begin
          want = bursts[b].start - SIDX_W'(TRK_LEAD) - SIDX_W'(bursts[b].frac[5]);
          want[1:0] = 2'b00;
        end
        if (trk_rd.idx != want)
          fail($sformatf("ch %0d read of word %h, want %h", c, trk_rd.idx, want));
        next_read[c] = trk_rd.idx + SIDX_W'(SBUF_GROUP);
        reading[c]   = 1'b1;
      end
      r.due  = cycle + RD_LATENCY;
      r.word = read_word(c, trk_rd.idx);
      responses.push_back(r);
    end
  end

  always_comb begin
    trk_rdata_valid = (responses.size() != 0) && (responses[0].due == cycle);
    trk_rdata = (responses.size() != 0) ? responses[0].word : '0;
  end

  always @(posedge clk) begin
    if (trk_rdata_valid) void'(responses.pop_front());
  end

  // carrier credit, seen by the tracker up to SPACE_LAG cycles late
  int credit[CHANNELS];
  int recent[CHANNELS] [SPACE_LAG];
  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      int pending;
      pending = 0;
      for (int k = 0; k < SPACE_LAG; k++) pending += recent[c][k];
      car_space[c] = (credit[c] + pending) > 0;
    end
  end

  // controller and acquisition stand-ins
  ctl_state_e ctl[CHANNELS];
  int current[CHANNELS];
  int received[CHANNELS];
  int stop_at[CHANNELS];
  int done_at[CHANNELS];
  int last_valid[CHANNELS];
  int min_gap[CHANNELS];
  int stop_cycle[CHANNELS];
  logic [SIDX_W-1:0] last_hold[CHANNELS];
  int present;
  logic hot_ready;
  logic exclusive;
  int acq_busy_ch;
  int acq_until;
  int acq_wait;
  int last_any;
  int bursts_done;

  task automatic finish_burst(input int c, input int delay);
    ctl[c] = CS_DRAIN;
    done_at[c] = cycle + delay;
  endtask

  initial begin
    string dir;
    if (!$value$plusargs("vectors=%s", dir)) $fatal(1, "+vectors=<dir> missing");
    load_vectors(dir);
    void'($urandom(7));
    arm = '0;
    burst = '0;
    stop = '0;
    loop_gain = '0;
    acq_taken = '0;
    acq_done = 1'b0;
    acq_ch = '0;
    acq_result = '0;
    for (int c = 0; c < CHANNELS; c++) begin
      ctl[c] = CS_WAIT;
      current[c] = 0;
      credit[c] = 2;
      min_gap[c] = 1 << 30;
      stop_cycle[c] = -1;
      last_valid[c] = -(1 << 20);
      for (int k = 0; k < SPACE_LAG; k++) recent[c][k] = 0;
    end
    acq_busy_ch = -1;
    acq_wait = 0;
    present = 0;
    exclusive = 1'b0;
    last_any = -(1 << 20);
    bursts_done = 0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // stimulus and checks, all sampled at the clock edge
  always @(posedge clk) begin
    if (rst_n) begin
      // symbols
      if (trk_valid) begin
        int c;
        int b;
        c = int'(trk_sym.ch);
        b = (current[c] < ch_bursts[c].size()) ? ch_bursts[c][current[c]] : -1;
        if (cycle - last_any < 2) fail("two symbols within two cycles");
        last_any = cycle;
        if (cycle - last_valid[c] < min_gap[c]) min_gap[c] = cycle - last_valid[c];
        last_valid[c] = cycle;
        credit[c]--;
        recent[c][0] += 1;
        if (credit[c] < 0) fail($sformatf("ch %0d symbol without credit", c));
        if (b < 0 || !(ctl[c] == CS_RUN || (stop_cycle[c] >= 0 && cycle < stop_cycle[c] + 2))) begin
          fail($sformatf("ch %0d unexpected symbol", c));
        end else if (received[c] >= bursts[b].count) begin
          fail($sformatf("ch %0d burst %0d extra symbol", c, b));
        end else begin
          logic [35:0] want;
          want = expected[bursts[b].first_symbol+received[c]];
          if ({trk_sym.i, trk_sym.q, 3'b000, trk_sym.err} !== want)
            fail($sformatf(
                 "ch %0d burst %0d symbol %0d: got %h %h %b, want %h %h %b",
                 c,
                 b,
                 received[c],
                 trk_sym.i,
                 trk_sym.q,
                 trk_sym.err,
                 want[35:20],
                 want[19:4],
                 want[0]
                 ));
          checked++;
          received[c]++;
        end
      end

      // credit lag and refill
      for (int c = 0; c < CHANNELS; c++) begin
        for (int k = SPACE_LAG - 1; k > 0; k--) recent[c][k] = recent[c][k-1];
        recent[c][0] = 0;
        if (credit[c] < 3 && $urandom_range(0, 99) < 30) credit[c]++;
      end

      // hold follows the read position forward
      for (int c = 0; c < CHANNELS; c++) begin
        if (hold_valid[c] && ctl[c] == CS_RUN) begin
          if (distance(hold_idx[c], last_hold[c]) < 0) fail($sformatf("ch %0d hold moved back", c));
          last_hold[c] = hold_idx[c];
        end
      end

      // controller
      stop <= '0;
      for (int c = 0; c < CHANNELS; c++) begin
        int b;
        b = (current[c] < ch_bursts[c].size()) ? ch_bursts[c][current[c]] : -1;
        case (ctl[c])
          CS_WAIT: begin
            if (b < 0) begin
              ctl[c] = CS_DONE;
            end else begin
              ctl[c] = CS_ARM;
              received[c] = 0;
              stop_cycle[c] = -1;
              stop_at[c] = -1;
            end
          end
          CS_ARM: begin
            if (armed[c] || late[c]) begin
              if (late[c] != (bursts[b].kind == KIND_LATE))
                fail($sformatf("ch %0d burst %0d armed %0b late %0b", c, b, armed[c], late[c]));
              if (late[c]) begin
                finish_burst(c, 0);
              end else begin
                ctl[c] = CS_RUN;
                reading[c] = 1'b0;
                last_hold[c] = hold_idx[c];
                if (!hold_valid[c] || hold_idx[c] != bursts[b].span_start)
                  fail($sformatf("ch %0d hold at arming", c));
              end
            end
          end
          CS_RUN: begin
            if (bursts[b].stop == STOP_SYMBOLS && stop_at[c] < 0
                && received[c] >= bursts[b].stop_after)
              stop_at[c] = cycle + $urandom_range(0, 12);
            if (stop_at[c] >= 0 && cycle == stop_at[c]) begin
              stop[c] <= 1'b1;
              stop_cycle[c] = cycle;
              finish_burst(c, 40);
            end
            if (bursts[b].kind == KIND_OK && bursts[b].stop == 0
                && received[c] == bursts[b].count) begin
              finish_burst(c, 12);
            end
          end
          CS_DRAIN: begin
            if (cycle >= done_at[c]) begin
              if (bursts[b].kind == KIND_OK && bursts[b].stop == 0) begin
                if (trk_rate[c] != bursts[b].rate)
                  fail($sformatf(
                       "ch %0d burst %0d trk_rate %h, want %h", c, b, trk_rate[c], bursts[b].rate));
              end else if (bursts[b].kind != KIND_LATE && trk_rate[c] != '0) begin
                fail($sformatf("ch %0d burst %0d trk_rate %h after an early end", c, b, trk_rate[c]
                     ));
              end
              if (bursts[b].kind != KIND_LATE && hold_valid[c])
                fail($sformatf("ch %0d still holds after its burst", c));
              current[c]++;
              bursts_done++;
              ctl[c] = CS_WAIT;
            end
          end
          default: ;
        endcase
      end

      // acquisition, one burst at a time
      acq_taken <= '0;
      acq_done  <= 1'b0;
      if (acq_busy_ch < 0) begin
        if (acq_wait > 0) begin
          acq_wait--;
        end else begin
          for (int c = 0; c < CHANNELS; c++) begin
            if (acq_busy_ch < 0 && acq_req[c]) begin
              int b;
              b = ch_bursts[c][current[c]];
              if (acq_burst[c].span_start != bursts[b].span_start
                  || acq_burst[c].span_end != bursts[b].span_end)
                fail($sformatf("ch %0d acq_burst differs", c));
              if (distance(wr_idx[c], bursts[b].span_end) < 1)
                fail($sformatf("ch %0d acq_req before its span end", c));
              acq_taken[c] <= 1'b1;
              acq_busy_ch = c;
              acq_until   = cycle + $urandom_range(30, 400);
              if (bursts[b].stop == STOP_ACQ) stop_at[c] = cycle + $urandom_range(2, 20);
            end
          end
          acq_wait = $urandom_range(0, 5);
        end
      end else if (cycle >= acq_until) begin
        int c;
        int b;
        c = acq_busy_ch;
        b = ch_bursts[c][current[c]];
        acq_done <= 1'b1;
        acq_ch <= CH_W'(c);
        acq_result <= '0;
        acq_result.found <= bursts[b].kind != KIND_NO_UW;
        acq_result.err <= bursts[b].kind == KIND_ACQ_ERR;
        acq_result.start <= bursts[b].start;
        acq_result.frac <= bursts[b].frac;
        if (bursts[b].kind != KIND_OK && ctl[c] == CS_RUN) begin
          stop_at[c] = cycle + 1;
        end
        acq_busy_ch = -1;
      end

      // arm requests and the shared burst bus; the hot channel arms alone with its own gains
      hot_ready = ctl[HOT] == CS_ARM && !armed[HOT] && !late[HOT] &&
          distance(wr_idx[HOT], bursts[ch_bursts[HOT][current[HOT]]].span_start) >= 0;
      if (hot_ready) exclusive = 1'b1;
      if (armed[HOT] || late[HOT]) exclusive = 1'b0;
      for (int c = 0; c < CHANNELS; c++) begin
        arm[c] <= (ctl[c] == CS_ARM) && !armed[c] && !late[c] && (exclusive ? c == HOT : c != HOT);
      end
      loop_gain <= exclusive ? bursts[ch_bursts[HOT][current[HOT]]].gain : GAIN_DEFAULT;
      for (int n = 1; n <= CHANNELS; n++) begin
        int c;
        c = (present + n) % CHANNELS;
        if (ctl[c] == CS_ARM && !armed[c] && !late[c] && (exclusive ? c == HOT : c != HOT)) begin
          int b;
          b = ch_bursts[c][current[c]];
          burst <= '0;
          burst.tag <= TAG_W'(b);
          burst.ch <= CH_W'(c);
          burst.uw_len <= UW_LEN_W'(bursts[b].uw_len);
          burst.ndata <= NDATA_W'(bursts[b].ndata);
          burst.pl <= PL_W'(bursts[b].pl);
          burst.pp <= PP_W'(bursts[b].pp);
          burst.span_start <= bursts[b].span_start;
          burst.span_end <= bursts[b].span_end;
          present = c;
          break;
        end
      end

      if (bursts_done == bursts.size() || cycle > TIMEOUT) begin
        int worst;
        worst = 1 << 30;
        for (int c = 0; c < CHANNELS; c++) if (min_gap[c] < worst) worst = min_gap[c];
        if (bursts_done != bursts.size()) fail("timeout");
        $display("dmd_trk: %0d bursts, %0d symbols checked, %0d reads, %0d cycles", bursts_done,
                 checked, rd_requests, cycle);
        $display("dmd_trk: closest symbols of one channel %0d cycles apart", worst);
        if (worst < 8) fail("a channel ran faster than one symbol every 8 cycles");
        if (errors == 0) begin
          $display("dmd_trk unit test PASSED");
          $finish;
        end else begin
          $display("dmd_trk unit test FAILED: %0d errors", errors);
          $fatal(1);
        end
      end
    end
  end

endmodule

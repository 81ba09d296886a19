module wfec_dmd_acq
  import wfec_dmd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic       [CHANNELS-1:0] i_acq_req,
    input  dmd_burst_t [CHANNELS-1:0] i_acq_burst,
    output logic       [CHANNELS-1:0] o_acq_taken,
    input  logic       [CHANNELS-1:0] i_stop,

    output logic                       o_acq_done,
    output logic            [CH_W-1:0] o_acq_ch,
    output dmd_acq_result_t            o_acq_result,

    output logic           o_acq_rd_valid,
    output dmd_sbuf_rd_t   o_acq_rd,
    input  logic           i_acq_rd_ready,
    input  logic           i_acq_rdata_valid,
    input  dmd_sbuf_word_t i_acq_rdata,

    input logic [UW_SLOTS*UW_MAX*2-1:0] i_uw_table,
    input logic [            THR_W-1:0] i_threshold
);

  localparam int unsigned WORDS_W = $clog2((4 * W_MAX + 2 * UW_MAX) / SBUF_GROUP + 2);
  localparam int unsigned FIFO_CW = $clog2(ACQ_FIFO_DEPTH + 1);
  localparam int unsigned LANE_W = $clog2(SBUF_GROUP);
  localparam int unsigned WORD_BITS = $bits(dmd_sbuf_word_t);

  typedef enum logic [2:0] {
    ACQ_IDLE,
    ACQ_SETUP,
    ACQ_RUN,
    ACQ_EST,
    ACQ_DONE,
    ACQ_DRAIN
  } acq_state_e;

  acq_state_e state_r, state_nxt;

  // burst service order
  logic [CHANNELS-1:0][TIME_W-1:0] deadlines;
  logic idle;
  logic take;
  logic [CH_W-1:0] take_ch;

  for (genvar c = 0; c < CHANNELS; c++) begin : g_deadline
    assign deadlines[c] = i_acq_burst[c].deadline;
  end

  assign idle = state_r == ACQ_IDLE;

  wfec_dmd_acq_sched u_sched (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_req     (i_acq_req),
      .i_deadline(deadlines),
      .i_stop    (i_stop),
      .i_idle    (idle),
      .o_take    (take),
      .o_take_ch (take_ch),
      .o_taken   (o_acq_taken)
  );

  // burst copy
  logic [CH_W-1:0] ch_r;
  logic [SIDX_W-1:0] nominal_r;
  logic [W_W-1:0] w_r;
  logic [ACQ_SEG_W:0] groups_r;
  logic [UW_MAX-1:0][1:0] uw_r;
  logic [THR_W-1:0] threshold_r;
  logic stop_hit;

  always_ff @(posedge i_clk) begin
    if (take) begin
      ch_r <= take_ch;
      nominal_r <= i_acq_burst[take_ch].nominal;
      w_r <= i_acq_burst[take_ch].w;
      groups_r <= (ACQ_SEG_W + 1)'(i_acq_burst[take_ch].uw_len >> $clog2(ACQ_SEG));
      uw_r <= i_uw_table[i_acq_burst[take_ch].uw_idx*UW_MAX*2+:UW_MAX*2];
      threshold_r <= i_threshold;
    end
  end

  assign stop_hit = i_stop[ch_r] && state_r != ACQ_IDLE && state_r != ACQ_DRAIN;

  // span reads, word by word
  logic [SIDX_W-LANE_W-1:0] last_word;
  logic [SIDX_W-1:0] first_sample;
  logic [SIDX_W-1:0] rd_idx_r, rd_idx_nxt;
  logic [WORDS_W-1:0] words_left_r, words_left_nxt;
  logic [FIFO_CW-1:0] inflight_r, inflight_nxt;
  logic [FIFO_CW-1:0] fifo_count;
  logic fifo_empty;
  logic fifo_full;
  logic fifo_clear;
  logic fifo_push;
  logic fifo_pop;
  dmd_sbuf_word_t fifo_head;
  logic rd_fire;

  assign first_sample = nominal_r - SIDX_W'(2 * w_r) - SIDX_W'(1);
  assign last_word = (SIDX_W - LANE_W)'((nominal_r + SIDX_W'(2 * w_r) +
                                        SIDX_W'(32'(groups_r) * 2 * ACQ_SEG) - SIDX_W'(1)) >>
                                       LANE_W);

  assign o_acq_rd_valid = state_r == ACQ_RUN && words_left_r != '0 &&
      32'(inflight_r) + 32'(fifo_count) < ACQ_FIFO_DEPTH;
  assign o_acq_rd.ch = ch_r;
  assign o_acq_rd.idx = rd_idx_r;
  assign rd_fire = o_acq_rd_valid && i_acq_rd_ready;

  always_comb begin
    rd_idx_nxt = rd_idx_r;
    words_left_nxt = words_left_r;
    inflight_nxt = inflight_r;
    if (state_r == ACQ_SETUP) begin
      rd_idx_nxt = {first_sample[SIDX_W-1:LANE_W], LANE_W'(0)};
      words_left_nxt = WORDS_W'(last_word - first_sample[SIDX_W-1:LANE_W]) + WORDS_W'(1);
    end
    if (rd_fire) begin
      rd_idx_nxt = rd_idx_r + SIDX_W'(SBUF_GROUP);
      words_left_nxt = words_left_r - WORDS_W'(1);
    end
    if (rd_fire && !i_acq_rdata_valid) inflight_nxt = inflight_r + FIFO_CW'(1);
    if (!rd_fire && i_acq_rdata_valid) inflight_nxt = inflight_r - FIFO_CW'(1);
    if (stop_hit) words_left_nxt = '0;
  end

  // responses of a stopped burst are dropped
  assign fifo_clear = take || stop_hit;
  assign fifo_push  = i_acq_rdata_valid && state_r != ACQ_DRAIN && !stop_hit;

  wfec_fifo #(
      .WIDTH(WORD_BITS),
      .DEPTH(ACQ_FIFO_DEPTH)
  ) u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(fifo_clear),
      .i_push (fifo_push),
      .i_wdata(i_acq_rdata),
      .i_pop  (fifo_pop),
      .o_rdata(fifo_head),
      .o_empty(fifo_empty),
      .o_full (fifo_full),
      .o_count(fifo_count)
  );

  // pairs of samples into the correlator
  dmd_sbuf_word_t word_r;
  logic word_valid_r, word_valid_nxt;
  logic [LANE_W-1:0] lane_r, lane_nxt;
  logic [ACQ_PAIRS_W-1:0] pairs_left_r, pairs_left_nxt;
  logic err_r, err_nxt;
  logic last_pair;
  logic pair_valid;
  logic pair_ready;
  logic pair_fire;
  logic word_load;
  dmd_iq_t [1:0] pair;
  logic [1:0] pair_err;

  assign last_pair = pairs_left_r == ACQ_PAIRS_W'(1);
  assign pair_valid = state_r == ACQ_RUN && word_valid_r && pairs_left_r != '0 &&
      (32'(lane_r) < SBUF_GROUP - 1 || !fifo_empty || last_pair);
  assign pair_fire = pair_valid && pair_ready;

  always_comb begin
    pair[0] = word_r.smp[lane_r];
    pair_err[0] = word_r.err[lane_r];
    if (32'(lane_r) < SBUF_GROUP - 1) begin
      pair[1] = word_r.smp[lane_r+1'b1];
      pair_err[1] = word_r.err[lane_r+1'b1];
    end else if (!fifo_empty) begin
      pair[1] = fifo_head.smp[0];
      pair_err[1] = fifo_head.err[0];
    end else begin
      pair[1] = '0;
      pair_err[1] = 1'b0;
    end
  end

  // a word is loaded when none is held or the pair leaves the held word
  assign word_load = !fifo_empty && pairs_left_r != '0 &&
      (!word_valid_r || (pair_fire && 32'(lane_r) >= SBUF_GROUP - 2));
  assign fifo_pop = word_load && state_r == ACQ_RUN;

  always_comb begin
    word_valid_nxt = word_valid_r;
    lane_nxt = lane_r;
    pairs_left_nxt = pairs_left_r;
    err_nxt = err_r;
    if (state_r == ACQ_SETUP) begin
      word_valid_nxt = 1'b0;
      lane_nxt = first_sample[LANE_W-1:0];
      pairs_left_nxt = ACQ_PAIRS_W'(2 * w_r) + ACQ_PAIRS_W'(32'(groups_r) * ACQ_SEG) +
          ACQ_PAIRS_W'(1);
      err_nxt = 1'b0;
    end
    if (pair_fire) begin
      pairs_left_nxt = pairs_left_r - ACQ_PAIRS_W'(1);
      lane_nxt = lane_r + LANE_W'(2);
      err_nxt = err_r || pair_err[0] || (pair_err[1] && !last_pair);
      if (32'(lane_r) >= SBUF_GROUP - 2) word_valid_nxt = 1'b0;
    end
    if (fifo_pop) word_valid_nxt = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (fifo_pop) word_r <= fifo_head;
  end

  // correlator and estimates
  logic corr_start;
  logic corr_done;
  logic found;
  logic [ACQ_K_W-1:0] kw;
  logic [ACQ_METRIC_W-1:0] metric;
  logic [ACQ_METRIC_W-1:0] thr;
  logic [ACQ_METRIC_W-1:0] metric_prev;
  logic [ACQ_METRIC_W-1:0] metric_next;
  logic [ACQ_POW_W-1:0] power;
  dmd_acq_seg_t [ACQ_SEGS-1:0] segs;
  logic est_start;
  logic est_done;
  logic signed [5:0] frac;
  logic signed [ANGLE_OUT_W-1:0] freq;
  logic signed [ANGLE_OUT_W-1:0] phase;
  logic [15:0] amp;
  logic [15:0] esn0;
  logic [GAIN_W-1:0] gain;

  assign corr_start = state_r == ACQ_SETUP;

  wfec_dmd_acq_corr u_corr (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start      (corr_start),
      .i_clear      (stop_hit),
      .i_w          (w_r),
      .i_groups     (groups_r),
      .i_uw         (uw_r),
      .i_threshold  (threshold_r),
      .i_pair_valid (pair_valid),
      .i_pair       (pair),
      .o_pair_ready (pair_ready),
      .o_done       (corr_done),
      .o_found      (found),
      .o_kw         (kw),
      .o_metric     (metric),
      .o_thr        (thr),
      .o_metric_prev(metric_prev),
      .o_metric_next(metric_next),
      .o_power      (power),
      .o_segs       (segs)
  );

  assign est_start = state_r == ACQ_RUN && corr_done && found && !stop_hit;

  wfec_dmd_acq_est u_est (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start      (est_start),
      .i_clear      (stop_hit),
      .i_groups     (groups_r),
      .i_metric     (metric),
      .i_metric_prev(metric_prev),
      .i_metric_next(metric_next),
      .i_power      (power),
      .i_segs       (segs),
      .o_done       (est_done),
      .o_frac       (frac),
      .o_freq       (freq),
      .o_phase      (phase),
      .o_amp        (amp),
      .o_esn0       (esn0),
      .o_gain       (gain)
  );

  // burst sequence
  always_comb begin
    state_nxt = state_r;
    unique case (state_r)
      ACQ_IDLE:  if (take) state_nxt = ACQ_SETUP;
      ACQ_SETUP: state_nxt = ACQ_RUN;
      ACQ_RUN:   if (corr_done) state_nxt = found ? ACQ_EST : ACQ_DONE;
      ACQ_EST:   if (est_done) state_nxt = ACQ_DONE;
      ACQ_DONE:  state_nxt = ACQ_IDLE;
      ACQ_DRAIN: if (inflight_nxt == '0) state_nxt = ACQ_IDLE;
      default:   state_nxt = ACQ_IDLE;
    endcase
    if (stop_hit) state_nxt = ACQ_DRAIN;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ACQ_IDLE;
      rd_idx_r <= '0;
      words_left_r <= '0;
      inflight_r <= '0;
      word_valid_r <= 1'b0;
      lane_r <= '0;
      pairs_left_r <= '0;
      err_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      rd_idx_r <= rd_idx_nxt;
      words_left_r <= words_left_nxt;
      inflight_r <= inflight_nxt;
      word_valid_r <= word_valid_nxt;
      lane_r <= lane_nxt;
      pairs_left_r <= pairs_left_nxt;
      err_r <= err_nxt;
    end
  end

  // result
  logic [SIDX_W-1:0] start_idx;
  logic signed [15:0] kw_relative;
  logic signed [15:0] offset;
  dmd_acq_result_t result_r;

  assign start_idx = first_sample + SIDX_W'(kw);
  assign kw_relative = 16'(kw) - 16'(2 * w_r + 1);
  assign offset = (kw_relative <<< 5) + 16'(frac);

  always_ff @(posedge i_clk) begin
    if (state_nxt == ACQ_DONE && state_r != ACQ_DONE) begin
      result_r <= '0;
      result_r.found <= found;
      result_r.err <= err_r;
      result_r.metric <= metric;
      result_r.thr_prod <= thr;
      if (found) begin
        result_r.start <= start_idx;
        result_r.frac <= frac;
        result_r.offset <= offset;
        result_r.freq <= freq;
        result_r.phase <= phase;
        result_r.amp <= amp;
        result_r.esn0 <= esn0;
        result_r.gain <= gain;
      end
    end
  end

  // a stop in the result cycle withdraws it
  assign o_acq_done = state_r == ACQ_DONE && !i_stop[ch_r];
  assign o_acq_ch = ch_r;
  assign o_acq_result = result_r;

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_acq_rd_valid && !i_acq_rd_ready && !stop_hit |=> o_acq_rd_valid && $stable(
      o_acq_rd
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_acq_rdata_valid |-> inflight_r != '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fifo_push |-> !fifo_full);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_acq_taken));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   take |-> i_acq_burst[take_ch].uw_len inside {7'd32, 7'd48, 7'd64});
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   take |-> 32'(i_acq_burst[take_ch].w) <= W_MAX);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   state_r == ACQ_DONE |-> inflight_r == '0 && fifo_empty);

  for (genvar c = 0; c < CHANNELS; c++) begin : g_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_acq_taken[c] |=> !i_acq_req[c]);
  end
`endif

endmodule

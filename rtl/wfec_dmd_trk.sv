module wfec_dmd_trk
  import wfec_dmd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // arming
    input  logic       [CHANNELS-1:0] i_arm,
    input  dmd_burst_t                i_burst,
    output logic       [CHANNELS-1:0] o_armed,
    output logic       [CHANNELS-1:0] o_late,
    input  logic       [CHANNELS-1:0] i_stop,
    input  logic       [  APB_DW-1:0] i_loop_gain,

    // acquisition
    output logic            [CHANNELS-1:0] o_acq_req,
    output dmd_burst_t      [CHANNELS-1:0] o_acq_burst,
    input  logic            [CHANNELS-1:0] i_acq_taken,
    input  logic                           i_acq_done,
    input  logic            [    CH_W-1:0] i_acq_ch,
    input  dmd_acq_result_t                i_acq_result,

    // sample buffer
    input  logic           [CHANNELS-1:0][SIDX_W-1:0] i_wr_idx,
    output logic           [CHANNELS-1:0]             o_hold_valid,
    output logic           [CHANNELS-1:0][SIDX_W-1:0] o_hold_idx,
    output logic                                      o_trk_rd_valid,
    output dmd_sbuf_rd_t                              o_trk_rd,
    input  logic                                      i_trk_rd_ready,
    input  logic                                      i_trk_rdata_valid,
    input  dmd_sbuf_word_t                            i_trk_rdata,

    // symbols
    output logic                                    o_trk_valid,
    output dmd_sym_t                                o_trk_sym,
    input  logic     [CHANNELS-1:0]                 i_car_space,
    output logic     [CHANNELS-1:0][TRK_RATE_W-1:0] o_trk_rate
);

  localparam int unsigned IGNORE_W = 2;
  localparam logic [IGNORE_W-1:0] IGNORE_CYCLES = 2'd3;

  typedef logic [SIDX_W-1:0] sidx_t;
  typedef logic [CHANNELS-1:0] ch_mask_t;

  // pending and active bursts
  logic [CHANNELS-1:0] pend_valid_r, pend_valid_nxt;
  dmd_burst_t [CHANNELS-1:0] pend_r, pend_nxt;
  dmd_burst_t [CHANNELS-1:0] act_r, act_nxt;
  logic [CHANNELS-1:0][IGNORE_W-1:0] ignore_r, ignore_nxt;
  trk_state_e [CHANNELS-1:0] state_r, state_nxt;
  logic [CHANNELS-1:0] armed_r, armed_nxt;
  logic [CHANNELS-1:0] late_r, late_nxt;
  sidx_t [CHANNELS-1:0] hold_idx_r, hold_idx_nxt;
  logic [CHANNELS-1:0][TRK_SHIFT_W-1:0] kp_r, kp_nxt;
  logic [CHANNELS-1:0][TRK_SHIFT_W-1:0] ki_r, ki_nxt;
  ch_mask_t take;
  ch_mask_t too_old;

  // loop state
  logic [CHANNELS-1:0][TRK_POS_W-1:0] pos_r, pos_nxt;
  logic [CHANNELS-1:0][TRK_RATE_W-1:0] rate_r, rate_nxt;
  dmd_iq_t [CHANNELS-1:0] prev_r, prev_nxt;
  logic [CHANNELS-1:0] first_r, first_nxt;
  logic [CHANNELS-1:0] busy_r, busy_nxt;
  logic [CHANNELS-1:0][TRK_RATE_W-1:0] trk_rate_r, trk_rate_nxt;

  // burst layout counters
  logic [CHANNELS-1:0][UW_LEN_W-1:0] uw_left_r, uw_left_nxt;
  logic [CHANNELS-1:0][NDATA_W-1:0] data_left_r, data_left_nxt;
  logic [CHANNELS-1:0][PP_W-1:0] block_left_r, block_left_nxt;
  logic [CHANNELS-1:0][PL_W-1:0] pilot_left_r, pilot_left_nxt;

  // word prefetch
  sidx_t [CHANNELS-1:0] base;
  ch_mask_t tracking;
  logic [CHANNELS-1:0][TRK_WORD_W-1:0] base_word;
  ch_mask_t words_ready;
  ch_mask_t fetch_idle;
  dmd_sbuf_word_t word_a;
  dmd_sbuf_word_t word_b;

  // symbol start
  ch_mask_t eligible;
  logic pick_any;
  logic [CH_W-1:0] pick_ch;
  logic [CH_W-1:0] rr_r, rr_nxt;
  logic start;
  logic start_r;
  trk_ctx_t start_ctx;

  // datapath
  logic mid_valid;
  logic [CH_W-1:0] mid_ch;
  logic mid_first;
  dmd_iq_t mid;
  logic cur_valid;
  logic [CH_W-1:0] cur_ch;
  logic cur_err;
  dmd_iq_t cur;
  logic upd_valid;
  logic [CH_W-1:0] upd_ch;
  logic [TRK_POS_W-1:0] upd_pos;
  logic [TRK_RATE_W-1:0] upd_rate;
  logic [CHANNELS-1:0][TRK_SHIFT_W-1:0] gain_kp;
  logic [CHANNELS-1:0][TRK_SHIFT_W-1:0] gain_ki;

  function automatic logic signed [SIDX_W-1:0] distance(input sidx_t to, input sidx_t from);
    return to - from;
  endfunction

  // arming
  always_comb begin
    pend_valid_nxt = pend_valid_r;
    pend_nxt = pend_r;
    ignore_nxt = ignore_r;
    armed_nxt = '0;
    late_nxt = '0;
    for (int c = 0; c < CHANNELS; c++) begin
      logic copy;
      logic signed [SIDX_W-1:0] age;
      copy = i_arm[c] && (32'(i_burst.ch) == c) && (ignore_r[c] == '0);
      age = distance(i_wr_idx[c], pend_r[c].span_start);
      too_old[c] = distance(i_wr_idx[c], {pend_r[c].span_start[SIDX_W-1:TRK_LANE_W],
                                          TRK_LANE_W'(0)}) > $signed(SIDX_W'(TRK_REACH));
      take[c] = pend_valid_r[c] && i_arm[c] && (ignore_r[c] == '0) && (state_r[c] == TRK_IDLE)
          && !busy_r[c] && fetch_idle[c] && !i_stop[c] && (age >= 0);
      if (copy) pend_nxt[c] = i_burst;
      pend_valid_nxt[c] = i_arm[c] && (ignore_r[c] == '0) && !take[c] && (pend_valid_r[c] || copy);
      if (ignore_r[c] != '0) ignore_nxt[c] = ignore_r[c] - IGNORE_W'(1);
      if (take[c]) ignore_nxt[c] = IGNORE_CYCLES;
      armed_nxt[c] = take[c] && !too_old[c];
      late_nxt[c]  = take[c] && too_old[c];
    end
  end

  // channel state
  always_comb begin
    state_nxt = state_r;
    act_nxt = act_r;
    hold_idx_nxt = hold_idx_r;
    kp_nxt = kp_r;
    ki_nxt = ki_r;
    pos_nxt = pos_r;
    rate_nxt = rate_r;
    prev_nxt = prev_r;
    first_nxt = first_r;
    trk_rate_nxt = trk_rate_r;
    uw_left_nxt = uw_left_r;
    data_left_nxt = data_left_r;
    block_left_nxt = block_left_r;
    pilot_left_nxt = pilot_left_r;
    for (int c = 0; c < CHANNELS; c++) begin
      logic own_update;
      logic last;
      own_update = upd_valid && (32'(upd_ch) == c);
      last = (uw_left_r[c] == '0) && (pilot_left_r[c] == '0) && (data_left_r[c] == NDATA_W'(1));
      unique case (state_r[c])
        TRK_IDLE: begin
          if (armed_nxt[c]) begin
            state_nxt[c] = TRK_SPAN;
            act_nxt[c] = pend_r[c];
            hold_idx_nxt[c] = pend_r[c].span_start;
            kp_nxt[c] = i_loop_gain[LOOP_GAIN_KP_LSB+:TRK_SHIFT_W];
            ki_nxt[c] = i_loop_gain[LOOP_GAIN_KI_LSB+:TRK_SHIFT_W];
            trk_rate_nxt[c] = '0;
          end
        end
        TRK_SPAN: begin
          if (distance(i_wr_idx[c], act_r[c].span_end) >= 1) state_nxt[c] = TRK_REQ;
        end
        TRK_REQ: begin
          if (i_acq_taken[c]) state_nxt[c] = TRK_ACQ;
        end
        TRK_ACQ: begin
          if (i_acq_done && (32'(i_acq_ch) == c)) begin
            if (i_acq_result.found && !i_acq_result.err) begin
              state_nxt[c] = TRK_TRACK;
              pos_nxt[c] = {i_acq_result.start - SIDX_W'(TRK_LEAD), TRK_FRAC_W'(0)}
                  + (TRK_POS_W'($signed(i_acq_result.frac)) <<< (TRK_FRAC_W - 5));
              rate_nxt[c] = '0;
              first_nxt[c] = 1'b1;
              uw_left_nxt[c] = act_r[c].uw_len;
              data_left_nxt[c] = act_r[c].ndata;
              block_left_nxt[c] = act_r[c].pp;
              pilot_left_nxt[c] = '0;
            end else begin
              state_nxt[c] = TRK_IDLE;
            end
          end
        end
        TRK_TRACK: begin
          if (own_update) begin
            pos_nxt[c] = upd_pos;
            rate_nxt[c] = upd_rate;
            hold_idx_nxt[c] = upd_pos[TRK_POS_W-1-:SIDX_W];
            if (uw_left_r[c] != '0) begin
              uw_left_nxt[c] = uw_left_r[c] - UW_LEN_W'(1);
            end else if (pilot_left_r[c] != '0) begin
              pilot_left_nxt[c] = pilot_left_r[c] - PL_W'(1);
            end else begin
              data_left_nxt[c] = data_left_r[c] - NDATA_W'(1);
              if (block_left_r[c] == PP_W'(1)) begin
                block_left_nxt[c] = act_r[c].pp;
                if (!last) pilot_left_nxt[c] = act_r[c].pl;
              end else begin
                block_left_nxt[c] = block_left_r[c] - PP_W'(1);
              end
            end
            if (last) begin
              state_nxt[c] = TRK_IDLE;
              trk_rate_nxt[c] = upd_rate;
            end
          end
        end
        default: state_nxt[c] = TRK_IDLE;
      endcase
      if (i_stop[c]) state_nxt[c] = TRK_IDLE;
      if (cur_valid && (32'(cur_ch) == c)) prev_nxt[c] = cur;
      if (start && (32'(pick_ch) == c)) first_nxt[c] = 1'b0;
    end
  end

  // words of the next symbol, read ahead
  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      base[c] = pos_r[c][TRK_POS_W-1-:SIDX_W];
      base_word[c] = base[c][SIDX_W-1:TRK_LANE_W];
      tracking[c] = state_r[c] == TRK_TRACK;
    end
  end

  wfec_dmd_trk_fetch u_fetch (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_track      (tracking),
      .i_stop       (i_stop),
      .i_word       (base_word),
      .i_wr_idx     (i_wr_idx),
      .o_rd_valid   (o_trk_rd_valid),
      .o_rd         (o_trk_rd),
      .i_rd_ready   (i_trk_rd_ready),
      .i_rdata_valid(i_trk_rdata_valid),
      .i_rdata      (i_trk_rdata),
      .o_ready      (words_ready),
      .o_idle       (fetch_idle),
      .i_sel_ch     (pick_ch),
      .o_word_a     (word_a),
      .o_word_b     (word_b)
  );

  // symbol start, one every two cycles at most
  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      eligible[c] = tracking[c] && !busy_r[c] && i_car_space[c] && !i_stop[c] && words_ready[c];
    end
    pick_any = 1'b0;
    pick_ch  = '0;
    for (int n = CHANNELS - 1; n >= 0; n--) begin
      logic [CH_W-1:0] c;
      c = rr_r + CH_W'(n);
      if (eligible[c]) begin
        pick_any = 1'b1;
        pick_ch  = c;
      end
    end
    start = pick_any && !start_r;

    start_ctx.ch = pick_ch;
    start_ctx.lane = base[pick_ch][TRK_LANE_W-1:0];
    start_ctx.phase = pos_r[pick_ch][TRK_FRAC_W-1-:TRK_PHASE_W];
    start_ctx.first = first_r[pick_ch];

    rr_nxt = start ? pick_ch + CH_W'(1) : rr_r;
    busy_nxt = busy_r;
    if (start) busy_nxt[pick_ch] = 1'b1;
    if (upd_valid) busy_nxt[upd_ch] = 1'b0;
  end

  wfec_dmd_trk_interp u_interp (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (start),
      .i_word_a   (word_a),
      .i_word_b   (word_b),
      .i_ctx      (start_ctx),
      .o_mid_valid(mid_valid),
      .o_mid_ch   (mid_ch),
      .o_mid_first(mid_first),
      .o_mid      (mid),
      .o_cur_valid(cur_valid),
      .o_cur_ch   (cur_ch),
      .o_cur_err  (cur_err),
      .o_cur      (cur)
  );

  assign gain_kp = kp_r;
  assign gain_ki = ki_r;

  wfec_dmd_trk_loop u_loop (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_mid_valid(mid_valid),
      .i_mid_ch   (mid_ch),
      .i_mid_first(mid_first),
      .i_mid      (mid),
      .i_cur_valid(cur_valid),
      .i_cur_ch   (cur_ch),
      .i_cur      (cur),
      .i_prev     (prev_r),
      .i_pos      (pos_r),
      .i_rate     (rate_r),
      .i_kp       (gain_kp),
      .i_ki       (gain_ki),
      .o_upd_valid(upd_valid),
      .o_upd_ch   (upd_ch),
      .o_upd_pos  (upd_pos),
      .o_upd_rate (upd_rate)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_valid_r <= '0;
      ignore_r <= '0;
      armed_r <= '0;
      late_r <= '0;
      busy_r <= '0;
      first_r <= '0;
      trk_rate_r <= '0;
      rr_r <= '0;
      start_r <= 1'b0;
      for (int c = 0; c < CHANNELS; c++) state_r[c] <= TRK_IDLE;
    end else begin
      pend_valid_r <= pend_valid_nxt;
      ignore_r <= ignore_nxt;
      armed_r <= armed_nxt;
      late_r <= late_nxt;
      busy_r <= busy_nxt;
      first_r <= first_nxt;
      trk_rate_r <= trk_rate_nxt;
      rr_r <= rr_nxt;
      start_r <= start;
      state_r <= state_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    pend_r <= pend_nxt;
    act_r <= act_nxt;
    hold_idx_r <= hold_idx_nxt;
    kp_r <= kp_nxt;
    ki_r <= ki_nxt;
    pos_r <= pos_nxt;
    rate_r <= rate_nxt;
    prev_r <= prev_nxt;
    uw_left_r <= uw_left_nxt;
    data_left_r <= data_left_nxt;
    block_left_r <= block_left_nxt;
    pilot_left_r <= pilot_left_nxt;
  end

  // outputs
  always_comb begin
    o_armed = armed_r;
    o_late = late_r;
    o_trk_rate = trk_rate_r;
    for (int c = 0; c < CHANNELS; c++) begin
      o_acq_req[c] = state_r[c] == TRK_REQ;
      o_acq_burst[c] = act_r[c];
      o_hold_valid[c] = state_r[c] != TRK_IDLE;
      o_hold_idx[c] = hold_idx_r[c];
    end
    o_trk_valid   = cur_valid && (state_r[cur_ch] == TRK_TRACK);
    o_trk_sym.ch  = cur_ch;
    o_trk_sym.i   = cur.i;
    o_trk_sym.q   = cur.q;
    o_trk_sym.err = cur_err;
  end

  // reserved gain bits and the acquisition estimates that the carrier unit uses
  logic unused_inputs;
  assign unused_inputs = ^{
    i_loop_gain,
    i_acq_result.offset,
    i_acq_result.freq,
    i_acq_result.phase,
    i_acq_result.amp,
    i_acq_result.esn0,
    i_acq_result.gain,
    i_acq_result.metric,
    i_acq_result.thr_prod
  };

`ifndef SYNTHESIS
  // read port
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_trk_rd_valid && !i_trk_rd_ready |=> o_trk_rd_valid && $stable(
      o_trk_rd
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start |=> !start);

  // the next symbol's words are those of this one or one word later
  logic [TRK_WORD_W-1:0] upd_step;
  assign upd_step = upd_pos[TRK_POS_W-1-:TRK_WORD_W] - base_word[upd_ch];
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   upd_valid && tracking[upd_ch] |-> upd_step <= TRK_WORD_W'(1));

  // one symbol in flight per channel
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start |-> !busy_r[pick_ch]);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) upd_valid |-> busy_r[upd_ch]);

  // arming
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (armed_r & late_r) == '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_acq_taken == (i_acq_taken & o_acq_req));
`endif

endmodule

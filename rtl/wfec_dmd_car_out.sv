module wfec_dmd_car_out
  import wfec_dmd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic                      i_state_valid,
    input  logic       [    CH_W-1:0] i_state_ch,
    input  car_state_t                i_state,
    output logic       [CHANNELS-1:0] o_state_ready,

    input car_par_t [CHANNELS-1:0] i_par,
    input logic [CHANNELS-1:0] i_stop,
    input logic [CHANNELS-1:0] i_epoch,
    input logic [CHANNELS-1:0] i_written,
    output logic [CHANNELS-1:0] o_release,
    output logic [CHANNELS-1:0] o_done,
    output logic [CHANNELS-1:0] o_pending,

    output logic                      o_store_re,
    output logic [CH_W+SSTORE_AW-1:0] o_store_raddr,
    input  logic [         2*SYM_W:0] i_store_rdata,
    input  logic                      i_store_rerr,

    output logic      o_car_valid,
    output dmd_dsym_t o_car_sym,
    input  logic      i_demap_space
);

  localparam int unsigned QCNT_W = $clog2(CAR_QUEUE + 1);
  localparam int unsigned AVAIL_W = SSTORE_AW + 1;
  localparam int unsigned PROD_W = SYM_W + CAR_TRIG_W;
  localparam int unsigned OUT_DEPTH = 8;

  // per-channel state queue and group walk
  car_state_t [CAR_QUEUE-1:0] queue_r[CHANNELS];
  car_state_t [CAR_QUEUE-1:0] queue_nxt[CHANNELS];
  logic [QCNT_W-1:0] queue_count_r[CHANNELS];
  logic [QCNT_W-1:0] queue_count_nxt[CHANNELS];
  logic [CHANNELS-1:0] run_r, run_nxt;
  logic [CHANNELS-1:0] ready_r, ready_nxt;
  logic [CAR_ACC_W-1:0] ph_r[CHANNELS];
  logic [CAR_ACC_W-1:0] ph_nxt[CHANNELS];
  logic [CAR_FREQ_W-1:0] freq_r[CHANNELS];
  logic [CAR_FREQ_W-1:0] freq_nxt[CHANNELS];
  logic [CHANNELS-1:0] state_err_r, state_err_nxt;
  logic [PP_W-1:0] idx_r[CHANNELS];
  logic [PP_W-1:0] idx_nxt[CHANNELS];
  logic [NDATA_W-1:0] left_r[CHANNELS];
  logic [NDATA_W-1:0] left_nxt[CHANNELS];
  logic [NSYM_W:0] group_start_r[CHANNELS];
  logic [NSYM_W:0] group_start_nxt[CHANNELS];
  logic [AVAIL_W-1:0] avail_r[CHANNELS];
  logic [AVAIL_W-1:0] avail_nxt[CHANNELS];
  logic [SSTORE_AW-1:0] rptr_r[CHANNELS];
  logic [SSTORE_AW-1:0] rptr_nxt[CHANNELS];
  logic [CH_W-1:0] turn_r, turn_nxt;

  // group phase preparation
  logic p_valid_r, p_valid_nxt;
  logic [CH_W-1:0] p_ch_r, p_ch_nxt;
  logic [CAR_PH_W-1:0] p_th_r, p_th_nxt;
  logic signed [CAR_FREQ_W-1:0] p_freq_r, p_freq_nxt;
  logic signed [CAR_POS_W+1:0] p_dist_r, p_dist_nxt;
  logic p_err_r, p_err_nxt;
  logic q_valid_r;
  logic [CH_W-1:0] q_ch_r;
  logic [CAR_PH_W-1:0] q_th_r;
  logic signed [CAR_FREQ_W-1:0] q_freq_r;
  logic [CAR_ACC_W:0] q_dist_r;
  logic q_err_r;

  // derotation pipeline, two cycles of store read then products
  logic s1_valid_r;
  logic [CH_W-1:0] s1_ch_r;
  logic [CAR_TAB_W-1:0] s1_k_r;
  logic s1_err_r;
  logic s1_last_r;
  logic s1_epoch_r;
  logic s2_valid_r;
  logic [CH_W-1:0] s2_ch_r;
  logic [CAR_TAB_W-1:0] s2_k_r;
  logic s2_err_r;
  logic s2_last_r;
  logic s2_epoch_r;
  logic s3_valid_r;
  logic [CH_W-1:0] s3_ch_r;
  logic signed [SYM_W-1:0] s3_i_r;
  logic signed [SYM_W-1:0] s3_q_r;
  logic signed [CAR_TRIG_W-1:0] s3_cos_r;
  logic signed [CAR_TRIG_W-1:0] s3_sin_r;
  logic s3_err_r;
  logic s3_last_r;
  logic s3_epoch_r;
  logic s4_valid_r;
  logic [CH_W-1:0] s4_ch_r;
  logic signed [PROD_W-1:0] s4_ic_r;
  logic signed [PROD_W-1:0] s4_qs_r;
  logic signed [PROD_W-1:0] s4_qc_r;
  logic signed [PROD_W-1:0] s4_is_r;
  logic s4_err_r;
  logic s4_last_r;
  logic s4_epoch_r;

  typedef struct packed {
    dmd_dsym_t sym;
    logic epoch;
  } out_entry_t;

  out_entry_t out_in;
  out_entry_t out_head;
  logic out_empty;
  logic out_full;
  logic [$clog2(OUT_DEPTH+1)-1:0] out_count;
  logic out_pop;
  logic out_stale;
  logic [2:0] in_flight;
  logic [3:0] pending_r[CHANNELS];

  logic advance;
  logic issue;
  logic [CH_W-1:0] issue_ch;
  logic prep_pick;
  logic [CH_W-1:0] prep_ch;
  logic [CAR_TAB_W-1:0] issue_k;
  logic issue_last;
  logic signed [CAR_TRIG_W-1:0] table_cos;
  logic signed [CAR_TRIG_W-1:0] table_sin;
  logic signed [CAR_FREQ_W+CAR_POS_W+2:0] dist_prod;
  logic [CAR_ACC_W:0] phase_sum;
  logic [CAR_ACC_W-1:0] group_phase;
  logic unused_dist;
  logic signed [PROD_W:0] rot_i;
  logic signed [PROD_W:0] rot_q;

  // room in the output queue for every symbol already in the pipeline
  assign in_flight = 3'(s1_valid_r) + 3'(s2_valid_r) + 3'(s3_valid_r) + 3'(s4_valid_r);
  assign advance   = 32'(out_count) + 32'(in_flight) < OUT_DEPTH;

  // next channel to issue, round robin
  always_comb begin
    issue = 1'b0;
    issue_ch = '0;
    for (int n = CHANNELS - 1; n >= 0; n--) begin
      logic [CH_W-1:0] c;
      c = turn_r + CH_W'(n);
      if (run_r[c] && ready_r[c] && avail_r[c] != '0 && !i_stop[c] && advance) begin
        issue = 1'b1;
        issue_ch = c;
      end
    end
  end

  // next channel whose group needs its phase
  always_comb begin
    prep_pick = 1'b0;
    prep_ch   = '0;
    for (int c = CHANNELS - 1; c >= 0; c--) begin
      if (run_r[c] && !ready_r[c] && queue_count_r[c] != '0 && !i_stop[c] && !p_valid_r && !q_valid_r) begin
        prep_pick = 1'b1;
        prep_ch   = CH_W'(c);
      end
    end
  end

  assign issue_k = CAR_TAB_W'((ph_r[issue_ch] + (CAR_ACC_W'(1) << 17)) >> 18);
  assign issue_last = (left_r[issue_ch] == NDATA_W'(1));

  // phase at the group's first symbol
  assign dist_prod = p_freq_r * p_dist_r;
  assign phase_sum = {q_th_r, 9'd0} + q_dist_r;
  assign group_phase = phase_sum[CAR_ACC_W:1];
  assign unused_dist = ^{dist_prod[CAR_FREQ_W+CAR_POS_W+2:CAR_ACC_W+1], phase_sum[0]};

  always_comb begin
    queue_nxt = queue_r;
    queue_count_nxt = queue_count_r;
    run_nxt = run_r;
    ready_nxt = ready_r;
    ph_nxt = ph_r;
    freq_nxt = freq_r;
    state_err_nxt = state_err_r;
    idx_nxt = idx_r;
    left_nxt = left_r;
    group_start_nxt = group_start_r;
    avail_nxt = avail_r;
    rptr_nxt = rptr_r;
    turn_nxt = turn_r;
    o_release = '0;
    o_done = '0;

    p_valid_nxt = prep_pick;
    p_ch_nxt = prep_ch;
    p_th_nxt = queue_r[prep_ch][0].th;
    p_freq_nxt = queue_r[prep_ch][0].freq;
    p_dist_nxt = $signed({1'b0, group_start_r[prep_ch], 1'b0}) -
        $signed({2'b0, queue_r[prep_ch][0].centre});
    p_err_nxt = queue_r[prep_ch][0].err;

    for (int c = 0; c < CHANNELS; c++) begin
      if (!run_r[c] && queue_count_r[c] != '0) begin
        run_nxt[c] = 1'b1;
        ready_nxt[c] = 1'b0;
        idx_nxt[c] = '0;
        left_nxt[c] = i_par[c].ndata;
        group_start_nxt[c] = (NSYM_W + 1)'(i_par[c].uw_len);
      end
      if (i_written[c]) avail_nxt[c] = avail_nxt[c] + 1'b1;
    end

    if (q_valid_r && !i_stop[q_ch_r]) begin
      ready_nxt[q_ch_r] = 1'b1;
      ph_nxt[q_ch_r] = group_phase;
      freq_nxt[q_ch_r] = q_freq_r;
      state_err_nxt[q_ch_r] = q_err_r;
    end

    if (issue) begin
      turn_nxt = issue_ch + 1'b1;
      o_release[issue_ch] = 1'b1;
      ph_nxt[issue_ch] = ph_r[issue_ch] + CAR_ACC_W'($signed(freq_r[issue_ch]));
      rptr_nxt[issue_ch] = rptr_r[issue_ch] + 1'b1;
      avail_nxt[issue_ch] = avail_nxt[issue_ch] - 1'b1;
      idx_nxt[issue_ch] = idx_r[issue_ch] + 1'b1;
      left_nxt[issue_ch] = left_r[issue_ch] - 1'b1;
      // a burst without pilots is one group, since its pp field is unused and can be 0
      if (issue_last || (!i_par[issue_ch].no_pilots && idx_r[issue_ch] == i_par[issue_ch].pp - 1'b1)) begin
        ready_nxt[issue_ch] = 1'b0;
        idx_nxt[issue_ch] = '0;
        group_start_nxt[issue_ch]  = group_start_r[issue_ch] + (NSYM_W + 1)'(i_par[issue_ch].spacing);
        if (!queue_r[issue_ch][0].final_state || issue_last) begin
          queue_nxt[issue_ch][0] = queue_r[issue_ch][1];
          queue_count_nxt[issue_ch] = queue_count_r[issue_ch] - 1'b1;
        end
      end
      if (issue_last) begin
        run_nxt[issue_ch] = 1'b0;
        o_done[issue_ch]  = 1'b1;
      end
    end

    // a new state joins behind whatever the issue left
    if (i_state_valid && o_state_ready[i_state_ch]) begin
      queue_nxt[i_state_ch][queue_count_nxt[i_state_ch][0]] = i_state;
      queue_count_nxt[i_state_ch] = queue_count_nxt[i_state_ch] + 1'b1;
    end

    for (int c = 0; c < CHANNELS; c++) begin
      if (i_stop[c]) begin
        queue_count_nxt[c] = '0;
        run_nxt[c] = 1'b0;
        ready_nxt[c] = 1'b0;
        avail_nxt[c] = '0;
        rptr_nxt[c] = '0;
      end
    end
  end

  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      o_state_ready[c] = (32'(queue_count_r[c]) < CAR_QUEUE);
    end
  end

  // store read
  assign o_store_re = issue;
  assign o_store_raddr = {issue_ch, rptr_r[issue_ch]};

  wfec_dmd_car_sin u_sin (
      .i_index(s2_k_r),
      .o_cos  (table_cos),
      .o_sin  (table_sin)
  );

  // z times exp(-j phase)
  assign rot_i = (PROD_W + 1)'(s4_ic_r) + (PROD_W + 1)'(s4_qs_r) + (PROD_W + 1)'(1 << 13);
  assign rot_q = (PROD_W + 1)'(s4_qc_r) - (PROD_W + 1)'(s4_is_r) + (PROD_W + 1)'(1 << 13);

  function automatic logic signed [SYM_W-1:0] saturate(input logic signed [PROD_W:0] v);
    logic signed [PROD_W-14:0] shifted;
    shifted = (PROD_W - 13)'(v >>> 14);
    if (shifted > (PROD_W - 13)'(2 ** (SYM_W - 1) - 1)) return SYM_W'(2 ** (SYM_W - 1) - 1);
    if (shifted < -(PROD_W - 13)'(2 ** (SYM_W - 1))) return SYM_W'(-(2 ** (SYM_W - 1)));
    return SYM_W'(shifted);
  endfunction

  always_comb begin
    out_in.sym.ch = s4_ch_r;
    out_in.sym.i = saturate(rot_i);
    out_in.sym.q = saturate(rot_q);
    out_in.sym.last = s4_last_r;
    out_in.sym.err = s4_err_r;
    out_in.epoch = s4_epoch_r;
  end

  wfec_fifo #(
      .WIDTH($bits(out_entry_t)),
      .DEPTH(OUT_DEPTH)
  ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(1'b0),
      .i_push (s4_valid_r),
      .i_wdata(out_in),
      .i_pop  (out_pop),
      .o_rdata(out_head),
      .o_empty(out_empty),
      .o_full (out_full),
      .o_count(out_count)
  );

  // symbols of a burst that was stopped after they were read leave unseen
  assign out_stale = out_head.epoch != i_epoch[out_head.sym.ch] || i_stop[out_head.sym.ch];
  assign o_car_valid = !out_empty && !out_stale && i_demap_space;
  assign o_car_sym = out_head.sym;
  assign out_pop = !out_empty && (out_stale || i_demap_space);

  // symbols read and not yet sent or dropped, per channel
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < CHANNELS; c++) pending_r[c] <= '0;
    end else begin
      for (int c = 0; c < CHANNELS; c++) begin
        pending_r[c] <= pending_r[c] + 4'(issue && issue_ch == CH_W'(c)) -
            4'(out_pop && out_head.sym.ch == CH_W'(c));
      end
    end
  end

  always_comb begin
    for (int c = 0; c < CHANNELS; c++) o_pending[c] = (pending_r[c] != '0);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < CHANNELS; c++) begin
        queue_count_r[c] <= '0;
        avail_r[c] <= '0;
        rptr_r[c] <= '0;
      end
      run_r <= '0;
      ready_r <= '0;
      turn_r <= '0;
      p_valid_r <= 1'b0;
      q_valid_r <= 1'b0;
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
      s3_valid_r <= 1'b0;
      s4_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= issue;
      s2_valid_r <= s1_valid_r;
      s3_valid_r <= s2_valid_r;
      s4_valid_r <= s3_valid_r;
      queue_count_r <= queue_count_nxt;
      avail_r <= avail_nxt;
      rptr_r <= rptr_nxt;
      run_r <= run_nxt;
      ready_r <= ready_nxt;
      turn_r <= turn_nxt;
      p_valid_r <= p_valid_nxt;
      q_valid_r <= p_valid_r && !i_stop[p_ch_r];
    end
  end

  always_ff @(posedge i_clk) begin
    queue_r <= queue_nxt;
    ph_r <= ph_nxt;
    freq_r <= freq_nxt;
    state_err_r <= state_err_nxt;
    idx_r <= idx_nxt;
    left_r <= left_nxt;
    group_start_r <= group_start_nxt;
    p_ch_r <= p_ch_nxt;
    p_th_r <= p_th_nxt;
    p_freq_r <= p_freq_nxt;
    p_dist_r <= p_dist_nxt;
    p_err_r <= p_err_nxt;
    q_ch_r <= p_ch_r;
    q_th_r <= p_th_r;
    q_freq_r <= p_freq_r;
    q_dist_r <= dist_prod[CAR_ACC_W:0];
    q_err_r <= p_err_r;
    s1_ch_r <= issue_ch;
    s1_k_r <= issue_k;
    s1_err_r <= state_err_r[issue_ch];
    s1_last_r <= issue_last;
    s1_epoch_r <= i_epoch[issue_ch];
    s2_ch_r <= s1_ch_r;
    s2_k_r <= s1_k_r;
    s2_err_r <= s1_err_r;
    s2_last_r <= s1_last_r;
    s2_epoch_r <= s1_epoch_r;
    s3_ch_r <= s2_ch_r;
    s3_i_r <= i_store_rdata[2*SYM_W:SYM_W+1];
    s3_q_r <= i_store_rdata[SYM_W:1];
    s3_cos_r <= table_cos;
    s3_sin_r <= table_sin;
    s3_err_r <= s2_err_r || i_store_rdata[0] || i_store_rerr;
    s3_last_r <= s2_last_r;
    s3_epoch_r <= s2_epoch_r;
    s4_ch_r <= s3_ch_r;
    s4_ic_r <= s3_i_r * s3_cos_r;
    s4_qs_r <= s3_q_r * s3_sin_r;
    s4_qc_r <= s3_q_r * s3_cos_r;
    s4_is_r <= s3_i_r * s3_sin_r;
    s4_err_r <= s3_err_r;
    s4_last_r <= s3_last_r;
    s4_epoch_r <= s3_epoch_r;
  end

`ifndef SYNTHESIS
  for (genvar c = 0; c < CHANNELS; c++) begin : g_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(queue_count_r[c]) <= CAR_QUEUE);
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(avail_r[c]) <= SSTORE_DEPTH);
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        run_r[c] && ready_r[c] |-> queue_count_r[c] != '0);
  end
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s4_valid_r |-> !out_full || out_pop);
  for (genvar c = 0; c < CHANNELS; c++) begin : g_pending
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(pending_r[c]) <= OUT_DEPTH + 4);
  end
`endif

endmodule

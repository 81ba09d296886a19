module wfec_siso
  import wfec_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // half-iteration control
    input  logic           i_hi_start,
    input  logic           i_hi_dec,
    input  logic           i_hi_first,
    input  logic [M_W-1:0] i_hi_m,
    input  logic           i_flush,
    output logic           o_hi_done,

    // steps in, t = 0 .. M-1
    input logic      i_step_valid,
    input siso_in_t  i_step,
    input step_tag_t i_step_tag,

    // results, in window-reverse order
    output logic      o_out_valid,
    output siso_out_t o_out,
    output step_tag_t o_out_tag,

    output logic       o_parity_err,
    input  ram_group_e i_inject_group,
    output logic       o_inject_taken
);

  localparam int unsigned LSA_W = EXT_W + 1;
  localparam int unsigned POS_W = $clog2(WIN);
  localparam int unsigned WIN_W = $clog2(NWIN_MAX);
  localparam int unsigned DECODERS = 2;
  localparam int unsigned TAG_BITS = $bits(step_tag_t);
  localparam int unsigned STORE_DEPTH = 2 * WIN;
  localparam int unsigned STORE_AW = POS_W + 1;
  localparam int unsigned STORE_LANE_W = TC_STATES * SM_W + LSA_W + LLR_W;
  localparam int unsigned STORE_DATA_W = LANES * STORE_LANE_W + TAG_BITS;
  // a unit and its parity bit fill one 32-bit macro column
  localparam int unsigned STORE_UNIT_W = 31;
  localparam int unsigned STORE_UNITS = (STORE_DATA_W + STORE_UNIT_W - 1) / STORE_UNIT_W;
  localparam int unsigned STORE_W = STORE_UNITS * STORE_UNIT_W;
  localparam int unsigned BOUND_DEPTH = DECODERS * NWIN_MAX;
  localparam int unsigned BOUND_AW = $clog2(BOUND_DEPTH);
  localparam int unsigned VECTOR_W = TC_STATES * SM_W;
  localparam int unsigned READ_STAGES = RAM_RD_LAT;
  localparam int unsigned SPREAD_MAX = 375;
  localparam int unsigned DIFF_MAX = 500;

  typedef tc_metrics_t [LANES-1:0] lane_metrics_t;

  // half-iteration context
  logic busy_r;
  logic dec_r;
  logic first_r;
  logic [WIN_W-1:0] last_win_r;
  logic [POS_W-1:0] last_top_r;

  // carried initial values, per decoder
  lane_metrics_t [DECODERS-1:0] alpha_init_r;
  lane_metrics_t [DECODERS-1:0] cross_r;
  lane_metrics_t cross_next_r;
  lane_metrics_t [1:0] beta_init_r;

  // input register
  logic in_valid_r;
  siso_in_t in_step_r;
  step_tag_t in_tag_r;

  // forward recursion
  logic [POS_W-1:0] fwd_pos_r;
  logic [WIN_W-1:0] fwd_win_r;
  logic fwd_last;
  logic fwd_win_end;
  logic fwd_done_r;
  logic fwd_ended_r;
  lane_metrics_t alpha_r;
  lane_metrics_t alpha_nxt;
  logic [LANES-1:0][LSA_W-1:0] fwd_lsa;
  logic [LANES-1:0][TC_STATES-1:0][SM_W-1:0] fwd_diff;

  // window hand-over to the backward pass
  logic pend_valid_r;
  logic [WIN_W-1:0] pend_win_r;
  logic [POS_W-1:0] pend_top_r;

  // backward requests
  logic bwd_busy_r;
  logic [WIN_W-1:0] bwd_win_r;
  logic [POS_W-1:0] bwd_pos_r;
  logic bwd_start;
  logic req_valid;
  logic [WIN_W-1:0] req_win;
  logic [POS_W-1:0] req_pos;
  logic [STORE_AW-1:0] req_addr;

  logic [READ_STAGES-1:0] rd_valid_r;
  logic [READ_STAGES-1:0] rd_first_r;
  logic [READ_STAGES-1:0] rd_last_r;
  logic [READ_STAGES-1:0][WIN_W-1:0] rd_win_r;

  // backward recursion
  logic d_valid;
  logic d_first;
  logic d_last;
  logic [WIN_W-1:0] d_win;
  lane_metrics_t d_alpha;
  lane_metrics_t beta_r;
  lane_metrics_t beta_cur;
  lane_metrics_t beta_nxt;
  logic [LANES-1:0][LSA_W-1:0] d_lsa;
  logic [LANES-1:0][LLR_W-1:0] d_lp;
  logic [LANES-1:0][TC_STATES-1:0][SM_W-1:0] bwd_diff;
  step_tag_t d_tag;

  // window start value, one cycle after its last backward step
  logic save_valid_r;
  logic [WIN_W-1:0] save_win_r;

  // window store
  logic store_we;
  logic [STORE_AW-1:0] store_waddr;
  logic [LANES-1:0][STORE_LANE_W-1:0] store_lane_wdata;
  logic [STORE_W-1:0] store_wdata;
  logic [STORE_W-1:0] store_rdata;
  logic [LANES-1:0][STORE_LANE_W-1:0] store_lane_rdata;
  logic [STORE_UNITS-1:0] store_rerr;

  // boundary metrics
  logic bound_rd_pend_r;
  logic [WIN_W-1:0] bound_rd_win_r;
  logic bound_we;
  logic bound_re;
  logic [BOUND_AW-1:0] bound_addr;
  logic [LANES*VECTOR_W-1:0] bound_rdata;
  logic [LANES-1:0] bound_rerr;
  logic [READ_STAGES-1:0] bound_rv_r;
  logic [READ_STAGES-1:0] bound_rbuf_r;

  // errors and injection
  logic inject;
  logic inject_armed_r;
  logic inject_held_r;
  logic parity_err_r;

  // output
  logic out_valid;
  logic out_last;
  logic done_r;

  // half-iteration context
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      busy_r <= 1'b0;
      dec_r <= 1'b0;
      first_r <= 1'b0;
      last_win_r <= '0;
      last_top_r <= '0;
    end else if (i_hi_start) begin
      busy_r <= 1'b1;
      dec_r <= i_hi_dec;
      first_r <= i_hi_first;
      last_win_r <= WIN_W'((i_hi_m - M_W'(1)) >> POS_W);
      last_top_r <= POS_W'(i_hi_m - M_W'(1));
    end else if (out_valid && out_last) begin
      busy_r <= 1'b0;
    end
  end

  // input register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      in_valid_r <= 1'b0;
    end else begin
      in_valid_r <= i_step_valid && (busy_r || i_hi_start);
    end
  end

  always_ff @(posedge i_clk) begin
    in_step_r <= i_step;
    in_tag_r  <= i_step_tag;
  end

  // forward position
  assign fwd_last = (fwd_win_r == last_win_r) && (fwd_pos_r == last_top_r);
  assign fwd_win_end = in_valid_r && (fwd_last || (fwd_pos_r == POS_W'(WIN - 1)));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || i_hi_start) begin
      fwd_pos_r   <= '0;
      fwd_win_r   <= '0;
      fwd_done_r  <= 1'b0;
      fwd_ended_r <= 1'b0;
    end else begin
      fwd_done_r  <= in_valid_r && fwd_last;
      fwd_ended_r <= fwd_ended_r || (in_valid_r && fwd_last);
      if (in_valid_r) begin
        fwd_pos_r <= fwd_pos_r + POS_W'(1);
        if (fwd_pos_r == POS_W'(WIN - 1)) begin
          fwd_win_r <= fwd_win_r + WIN_W'(1);
        end
      end
    end
  end

  // forward recursion
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      fwd_lsa[lane] = LSA_W'($signed(in_step_r.sys[lane])) + LSA_W'($signed(in_step_r.apri[lane]));
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_fwd
    wfec_siso_acs #(
        .BACKWARD(1'b0),
        .LSA_W   (LSA_W)
    ) u_acs (
        .i_metric(alpha_r[lane]),
        .i_lsa   (fwd_lsa[lane]),
        .i_lp    (in_step_r.par[lane]),
        .o_metric(alpha_nxt[lane]),
        .o_diff  (fwd_diff[lane])
    );
  end

  always_ff @(posedge i_clk) begin
    if (i_hi_start) begin
      alpha_r <= i_hi_first ? '0 : alpha_init_r[i_hi_dec];
    end else if (in_valid_r) begin
      alpha_r <= alpha_nxt;
    end
  end

  // A_M of segment s seeds A_0 of segment s + 1
  always_ff @(posedge i_clk) begin
    if (fwd_done_r) begin
      for (int lane = 0; lane < LANES; lane++) begin
        alpha_init_r[dec_r][(lane+1)%LANES] <= alpha_r[lane];
      end
    end
  end

  // window store, double-buffered by window parity
  assign store_we = in_valid_r;
  assign store_waddr = {fwd_win_r[0], fwd_pos_r};

  for (genvar lane = 0; lane < LANES; lane++) begin : g_store
    assign store_lane_wdata[lane] = {alpha_r[lane], fwd_lsa[lane], in_step_r.par[lane]};
  end

  assign store_wdata = STORE_W'({in_tag_r, store_lane_wdata});

  wfec_ram_2p #(
      .DEPTH      (STORE_DEPTH),
      .UNITS      (STORE_UNITS),
      .UNIT_W     (STORE_UNIT_W),
      .WRITE_WHOLE(1'b1)
  ) u_store (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_we    (store_we),
      .i_waddr (store_waddr),
      .i_wmask ({STORE_UNITS{1'b1}}),
      .i_wdata (store_wdata),
      .i_inject(inject),
      .i_re    (req_valid),
      .i_raddr (req_addr),
      .o_rdata (store_rdata),
      .o_rerr  (store_rerr)
  );

  // window hand-over
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || i_hi_start) begin
      pend_valid_r <= 1'b0;
      pend_win_r   <= '0;
      pend_top_r   <= '0;
    end else if (fwd_win_end) begin
      pend_valid_r <= 1'b1;
      pend_win_r   <= fwd_win_r;
      pend_top_r   <= fwd_pos_r;
    end else if (bwd_start) begin
      pend_valid_r <= 1'b0;
    end
  end

  // backward requests, from the last step of a window down to its first
  assign bwd_start = pend_valid_r && !bwd_busy_r;
  assign req_valid = bwd_start || bwd_busy_r;
  assign req_win   = bwd_start ? pend_win_r : bwd_win_r;
  assign req_pos   = bwd_start ? pend_top_r : bwd_pos_r;
  assign req_addr  = {req_win[0], req_pos};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || i_hi_start) begin
      bwd_busy_r <= 1'b0;
      bwd_win_r  <= '0;
      bwd_pos_r  <= '0;
    end else if (req_valid) begin
      bwd_busy_r <= (req_pos != '0);
      bwd_win_r  <= req_win;
      bwd_pos_r  <= req_pos - POS_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || i_hi_start) begin
      rd_valid_r <= '0;
      rd_first_r <= '0;
      rd_last_r  <= '0;
      rd_win_r   <= '0;
    end else begin
      rd_valid_r <= {rd_valid_r[READ_STAGES-2:0], req_valid};
      rd_first_r <= {rd_first_r[READ_STAGES-2:0], bwd_start};
      rd_last_r  <= {rd_last_r[READ_STAGES-2:0], req_valid && (req_pos == '0)};
      rd_win_r   <= {rd_win_r[READ_STAGES-2:0], req_win};
    end
  end

  assign d_valid = rd_valid_r[READ_STAGES-1];
  assign d_first = rd_first_r[READ_STAGES-1];
  assign d_last = rd_last_r[READ_STAGES-1];
  assign d_win = rd_win_r[READ_STAGES-1];
  assign store_lane_rdata = store_rdata[LANES*STORE_LANE_W-1:0];
  assign d_tag = step_tag_t'(store_rdata[LANES*STORE_LANE_W+:TAG_BITS]);

  // backward recursion
  for (genvar lane = 0; lane < LANES; lane++) begin : g_bwd
    assign d_alpha[lane] = store_lane_rdata[lane][LSA_W+LLR_W+:VECTOR_W];
    assign d_lsa[lane] = store_lane_rdata[lane][LLR_W+:LSA_W];
    assign d_lp[lane] = store_lane_rdata[lane][LLR_W-1:0];
    assign beta_cur[lane] = d_first ? beta_init_r[d_win[0]][lane] : beta_r[lane];

    wfec_siso_acs #(
        .BACKWARD(1'b1),
        .LSA_W   (LSA_W)
    ) u_acs (
        .i_metric(beta_cur[lane]),
        .i_lsa   (d_lsa[lane]),
        .i_lp    (d_lp[lane]),
        .o_metric(beta_nxt[lane]),
        .o_diff  (bwd_diff[lane])
    );
  end

  always_ff @(posedge i_clk) begin
    if (d_valid) begin
      beta_r <= beta_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || i_hi_start) begin
      save_valid_r <= 1'b0;
      save_win_r   <= '0;
    end else begin
      save_valid_r <= d_valid && d_last;
      save_win_r   <= d_win;
    end
  end

  // B_0 of segment s becomes B_M of segment s - 1
  always_ff @(posedge i_clk) begin
    if (save_valid_r && (save_win_r == '0)) begin
      for (int lane = 0; lane < LANES; lane++) begin
        cross_next_r[(lane+LANES-1)%LANES] <= beta_r[lane];
      end
    end
  end

  // crossing vectors change only at the end, so every window reads the previous values
  always_ff @(posedge i_clk) begin
    if (out_valid && out_last) begin
      cross_r[dec_r] <= cross_next_r;
    end
  end

  // backward initial vector, set as the forward pass enters the window
  always_ff @(posedge i_clk) begin
    if (in_valid_r && (fwd_pos_r == '0)) begin
      if (first_r) begin
        beta_init_r[fwd_win_r[0]] <= '0;
      end else if (fwd_win_r == last_win_r) begin
        beta_init_r[fwd_win_r[0]] <= cross_r[dec_r];
      end
    end
    if (bound_rv_r[READ_STAGES-1]) begin
      beta_init_r[bound_rbuf_r[READ_STAGES-1]] <= lane_metrics_t'(bound_rdata);
    end
  end

  // boundary metrics, the write of a window start value wins over a pending read
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || i_hi_start) begin
      bound_rd_pend_r <= 1'b0;
      bound_rd_win_r  <= '0;
    end else if (in_valid_r && (fwd_pos_r == '0) && !first_r && (fwd_win_r != last_win_r)) begin
      bound_rd_pend_r <= 1'b1;
      bound_rd_win_r  <= fwd_win_r;
    end else if (bound_re) begin
      bound_rd_pend_r <= 1'b0;
    end
  end

  assign bound_we = save_valid_r && (save_win_r != '0);
  assign bound_re = bound_rd_pend_r && !bound_we;

  always_comb begin
    logic [WIN_W-1:0] window;
    window = bound_we ? save_win_r - WIN_W'(1) : bound_rd_win_r;
    bound_addr = dec_r ? BOUND_AW'(NWIN_MAX) + BOUND_AW'(window) : BOUND_AW'(window);
  end

  wfec_ram_sp #(
      .DEPTH (BOUND_DEPTH),
      .UNITS (LANES),
      .UNIT_W(VECTOR_W)
  ) u_bound (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (bound_we || bound_re),
      .i_we   (bound_we),
      .i_addr (bound_addr),
      .i_wmask({LANES{1'b1}}),
      .i_wdata(beta_r),
      .i_inject(inject),
      .o_rdata(bound_rdata),
      .o_rerr (bound_rerr)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || i_hi_start) begin
      bound_rv_r   <= '0;
      bound_rbuf_r <= '0;
    end else begin
      bound_rv_r   <= {bound_rv_r[READ_STAGES-2:0], bound_re};
      bound_rbuf_r <= {bound_rbuf_r[READ_STAGES-2:0], bound_rd_win_r[0]};
    end
  end

  // extrinsic pipeline
  wfec_siso_extr #(
      .LSA_W(LSA_W)
  ) u_extr (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_valid(d_valid),
      .i_last (d_last && (d_win == last_win_r)),
      .i_alpha(d_alpha),
      .i_beta (beta_cur),
      .i_lsa  (d_lsa),
      .i_lp   (d_lp),
      .i_tag  (d_tag),
      .o_valid(out_valid),
      .o_last (out_last),
      .o_out  (o_out),
      .o_tag  (o_out_tag)
  );

  assign o_out_valid = out_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      done_r <= 1'b0;
    end else begin
      done_r <= out_valid && out_last;
    end
  end

  assign o_hi_done = done_r;

  // parity of every entry that is consumed
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      parity_err_r <= 1'b0;
    end else begin
      parity_err_r <= (d_valid && |store_rerr) || (bound_rv_r[READ_STAGES-1] && |bound_rerr);
    end
  end

  assign o_parity_err = parity_err_r;

  // error injection, taken once per arming
  // The group is registered here so that the taken flag does not depend on an input, which
  // would make a path through this unit from the controller back to it.
  assign inject = inject_armed_r && !inject_held_r && (store_we || bound_we);
  assign o_inject_taken = inject;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inject_armed_r <= 1'b0;
      inject_held_r  <= 1'b0;
    end else begin
      inject_armed_r <= i_inject_group == GRP_BOUNDARY;
      if (!inject_armed_r) begin
        inject_held_r <= 1'b0;
      end else if (inject) begin
        inject_held_r <= 1'b1;
      end
    end
  end

  logic unused_store_pad;
  assign unused_store_pad = ^(store_rdata >> STORE_DATA_W);

`ifndef SYNTHESIS
  localparam logic signed [SM_W-1:0] SPREAD_LIMIT = SM_W'(SPREAD_MAX);
  localparam logic signed [SM_W-1:0] DIFF_LIMIT = SM_W'(DIFF_MAX);

  function automatic logic spread_ok(input tc_metrics_t metric);
    logic ok;
    ok = 1'b1;
    for (int i = 0; i < TC_STATES; i++) begin
      for (int j = 0; j < TC_STATES; j++) begin
        logic signed [SM_W-1:0] delta;
        delta = metric[i] - metric[j];
        if (delta > SPREAD_LIMIT) ok = 1'b0;
      end
    end
    return ok;
  endfunction

  function automatic logic diff_ok(input logic [TC_STATES-1:0][SM_W-1:0] diff);
    logic ok;
    ok = 1'b1;
    for (int i = 0; i < TC_STATES; i++) begin
      logic signed [SM_W-1:0] delta;
      delta = diff[i];
      if (delta > DIFF_LIMIT || delta < -DIFF_LIMIT) ok = 1'b0;
    end
    return ok;
  endfunction

  for (genvar lane = 0; lane < LANES; lane++) begin : g_check
    logic alpha_ok;
    logic beta_ok;
    logic fwd_compare_ok;
    logic bwd_compare_ok;

    assign alpha_ok = spread_ok(alpha_r[lane]);
    assign beta_ok = spread_ok(beta_cur[lane]);
    assign fwd_compare_ok = diff_ok(fwd_diff[lane]);
    assign bwd_compare_ok = diff_ok(bwd_diff[lane]);

    wfec_siso_fwd_spread :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) in_valid_r |-> alpha_ok);
    wfec_siso_bwd_spread :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) d_valid |-> beta_ok);
    wfec_siso_fwd_compare :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) in_valid_r |-> fwd_compare_ok);
    wfec_siso_bwd_compare :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) d_valid |-> bwd_compare_ok);
  end

  wfec_siso_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_hi_start |-> !busy_r);
  wfec_siso_m_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_hi_start |-> (i_hi_m != '0) && (32'(i_hi_m) <= MMAX));
  wfec_siso_step_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_step_valid |-> busy_r || i_hi_start);
  wfec_siso_step_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_valid_r |-> !fwd_ended_r);
  wfec_siso_pend_overrun :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fwd_win_end |-> !pend_valid_r || bwd_start);
  wfec_siso_bound_read_late :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      bwd_start |-> !(bound_rd_pend_r && bound_rd_win_r == pend_win_r));
  wfec_siso_done_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_hi_done |-> !o_out_valid && !in_valid_r);
  wfec_siso_flush_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flush |=> !o_hi_done && !o_out_valid);
`endif

endmodule

module wfec_dmd_car_in
  import wfec_dmd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic                    i_trk_valid,
    input  dmd_sym_t                i_trk_sym,
    output logic     [CHANNELS-1:0] o_car_space,

    input dmd_burst_t [CHANNELS-1:0] i_active,
    input logic [CHANNELS-1:0] i_stop,
    input logic [UW_SLOTS*UW_MAX*2-1:0] i_uw_table,

    output logic                      o_store_we,
    output logic [CH_W+SSTORE_AW-1:0] o_store_waddr,
    output logic [         2*SYM_W:0] o_store_wdata,
    output logic                      o_store_inject,
    input  logic                      i_inject_arm,
    output logic                      o_inject_taken,
    output logic [      CHANNELS-1:0] o_written,
    input  logic [      CHANNELS-1:0] i_release,
    input  logic [      CHANNELS-1:0] i_done,
    input  logic [      CHANNELS-1:0] i_pending,

    output logic       o_point_valid,
    output car_point_t o_point,
    input  logic       i_point_pop,

    output car_par_t [CHANNELS-1:0] o_par,
    output logic [CHANNELS-1:0] o_epoch
);

  localparam int unsigned POINT_DEPTH = 8;
  localparam int unsigned POINT_CW = $clog2(POINT_DEPTH + 1);
  localparam int unsigned COUNT_W = SSTORE_AW + 1;

  // per-channel layout state
  logic [CHANNELS-1:0] busy_r, busy_nxt;
  logic [CHANNELS-1:0] drain_r, drain_nxt;
  logic [CHANNELS-1:0] epoch_r, epoch_nxt;
  car_kind_e [CHANNELS-1:0] region_r, region_nxt;
  logic [CHANNELS-1:0][PP_W-1:0] cnt_r, cnt_nxt;
  logic [CHANNELS-1:0][NDATA_W-1:0] left_r, left_nxt;
  logic [CHANNELS-1:0][CAR_BLK_W-1:0] blk_r, blk_nxt;
  car_par_t [CHANNELS-1:0] par_r, par_nxt;
  logic [CHANNELS-1:0][COUNT_W-1:0] count_r, count_nxt;
  logic [CHANNELS-1:0][SSTORE_AW-1:0] wptr_r, wptr_nxt;
  logic [CHANNELS-1:0][POINT_CW-1:0] points_r;

  // decode stage
  logic a_valid_r, a_valid_nxt;
  logic [CH_W-1:0] a_ch_r, a_ch_nxt;
  logic signed [SYM_W-1:0] a_i_r, a_i_nxt;
  logic signed [SYM_W-1:0] a_q_r, a_q_nxt;
  logic a_err_r, a_err_nxt;
  car_kind_e a_kind_r, a_kind_nxt;
  logic [UW_IDX_W-1:0] a_slot_r, a_slot_nxt;
  logic [UW_LEN_W-2:0] a_known_r, a_known_nxt;
  logic a_first_r, a_first_nxt;
  logic a_end_r, a_end_nxt;
  logic a_seg_last_r, a_seg_last_nxt;
  logic [CAR_BLK_W-1:0] a_blk_r, a_blk_nxt;
  logic a_blk_last_r, a_blk_last_nxt;

  // correlation stage
  logic b_valid_r, b_valid_nxt;
  logic [CH_W-1:0] b_ch_r, b_ch_nxt;
  logic signed [CAR_TERM_W-1:0] b_re_r, b_re_nxt;
  logic signed [CAR_TERM_W-1:0] b_im_r, b_im_nxt;
  logic b_err_r, b_err_nxt;
  logic b_pilot_r, b_pilot_nxt;
  logic [1:0] b_seg_r, b_seg_nxt;
  logic b_first_r, b_first_nxt;
  logic b_end_r, b_end_nxt;
  logic b_seg_last_r, b_seg_last_nxt;
  logic [CAR_BLK_W-1:0] b_blk_r, b_blk_nxt;
  logic b_blk_last_r, b_blk_last_nxt;

  // point sums
  logic [CHANNELS-1:0][CAR_SUM_W-1:0] acc_re_r, acc_re_nxt;
  logic [CHANNELS-1:0][CAR_SUM_W-1:0] acc_im_r, acc_im_nxt;
  logic [CHANNELS-1:0] acc_err_r, acc_err_nxt;

  logic inject_pend_r, inject_pend_nxt;

  logic point_push;
  car_point_t point_in;
  logic point_empty;
  logic point_full;
  logic [POINT_CW-1:0] point_count;
  logic point_busy;

  logic [CH_W-1:0] in_ch;
  logic in_take;
  logic [UW_IDX_W-1:0] in_uw_idx;
  logic [UW_LEN_W-1:0] in_uw_len;
  logic [PL_W-1:0] in_pl;
  logic [PP_W-1:0] in_pp;
  car_par_t new_par;
  logic in_data;
  logic [CHANNELS-1:0] accept_data;

  logic [1:0] uw_bits;
  logic signed [CAR_TERM_W-1:0] zi_ext;
  logic signed [CAR_TERM_W-1:0] zq_ext;
  logic signed [CAR_SUM_W-1:0] sum_re;
  logic signed [CAR_SUM_W-1:0] sum_im;

  assign in_ch   = i_trk_sym.ch;
  assign in_take = i_trk_valid && !i_stop[in_ch];

  // burst figures at the first symbol
  always_comb begin
    logic [PP_W-1:0] pp;
    logic [PL_W-1:0] pl;
    logic [NDATA_W-1:0] ndata;
    pp = i_active[in_ch].pp;
    pl = i_active[in_ch].pl;
    ndata = i_active[in_ch].ndata;
    new_par = '0;
    new_par.uw_idx = i_active[in_ch].uw_idx;
    new_par.uw_len = i_active[in_ch].uw_len;
    new_par.pl = pl;
    new_par.pp = pp;
    new_par.spacing = {1'b0, pp} + (PP_W + 1)'(pl);
    new_par.ndata = ndata;
    new_par.no_pilots = (pl == '0) || ({1'b0, ndata} <= (NDATA_W + 1)'(pp));
    if ((PP_W + 3)'(pp) * 4 <= (PP_W + 3)'(SSTORE_DEPTH)) begin
      new_par.ahead = 2'd3;
    end else if ((PP_W + 3)'(pp) * 3 <= (PP_W + 3)'(SSTORE_DEPTH)) begin
      new_par.ahead = 2'd2;
    end else if ((PP_W + 3)'(pp) * 2 <= (PP_W + 3)'(SSTORE_DEPTH)) begin
      new_par.ahead = 2'd1;
    end else begin
      new_par.ahead = 2'd0;
    end
  end

  assign in_uw_idx = busy_r[in_ch] ? par_r[in_ch].uw_idx : new_par.uw_idx;
  assign in_uw_len = busy_r[in_ch] ? par_r[in_ch].uw_len : new_par.uw_len;
  assign in_pl = busy_r[in_ch] ? par_r[in_ch].pl : new_par.pl;
  assign in_pp = busy_r[in_ch] ? par_r[in_ch].pp : new_par.pp;

  // layout walk
  always_comb begin
    busy_nxt = busy_r;
    drain_nxt = drain_r;
    epoch_nxt = epoch_r;
    region_nxt = region_r;
    cnt_nxt = cnt_r;
    left_nxt = left_r;
    blk_nxt = blk_r;
    par_nxt = par_r;

    a_valid_nxt = in_take;
    a_ch_nxt = in_ch;
    a_i_nxt = i_trk_sym.i;
    a_q_nxt = i_trk_sym.q;
    a_err_nxt = i_trk_sym.err;
    a_kind_nxt = busy_r[in_ch] ? region_r[in_ch] : CAR_UW;
    a_slot_nxt = in_uw_idx;
    a_known_nxt = busy_r[in_ch] ? cnt_r[in_ch][UW_LEN_W-2:0] : '0;
    a_first_nxt = 1'b0;
    a_end_nxt = 1'b0;
    a_seg_last_nxt = 1'b0;
    a_blk_nxt = blk_r[in_ch];
    a_blk_last_nxt = 1'b0;
    in_data = 1'b0;

    if (in_take) begin
      logic [PP_W-1:0] cnt;
      cnt = busy_r[in_ch] ? cnt_r[in_ch] : '0;
      if (!busy_r[in_ch]) begin
        busy_nxt[in_ch] = 1'b1;
        par_nxt[in_ch] = new_par;
        left_nxt[in_ch] = new_par.ndata;
        blk_nxt[in_ch] = '0;
        region_nxt[in_ch] = CAR_UW;
      end
      unique case (a_kind_nxt)
        CAR_UW: begin
          a_first_nxt = (cnt[3:0] == 4'd0);
          a_end_nxt = (cnt[3:0] == 4'd15);
          a_seg_last_nxt = (cnt == PP_W'(in_uw_len) - 1'b1);
          cnt_nxt[in_ch] = cnt + 1'b1;
          if (a_seg_last_nxt) begin
            region_nxt[in_ch] = CAR_DATA;
            cnt_nxt[in_ch] = '0;
          end
        end
        CAR_DATA: begin
          in_data = 1'b1;
          left_nxt[in_ch] = left_r[in_ch] - 1'b1;
          cnt_nxt[in_ch] = cnt + 1'b1;
          if (left_r[in_ch] == NDATA_W'(1)) begin
            busy_nxt[in_ch]  = 1'b0;
            drain_nxt[in_ch] = 1'b1;
          end else if (cnt == in_pp - 1'b1) begin
            cnt_nxt[in_ch] = '0;
            if (in_pl != '0) begin
              region_nxt[in_ch] = CAR_PILOT;
              blk_nxt[in_ch] = blk_r[in_ch] + 1'b1;
            end
          end
        end
        default: begin
          a_first_nxt = (cnt == '0);
          a_end_nxt = (cnt == PP_W'(in_pl) - 1'b1);
          a_blk_last_nxt = ({1'b0, left_r[in_ch]} <= (NDATA_W + 1)'(in_pp));
          cnt_nxt[in_ch] = cnt + 1'b1;
          if (a_end_nxt) begin
            region_nxt[in_ch] = CAR_DATA;
            cnt_nxt[in_ch] = '0;
          end
        end
      endcase
    end

    for (int c = 0; c < CHANNELS; c++) begin
      if (i_done[c]) drain_nxt[c] = 1'b0;
      if (i_stop[c]) begin
        busy_nxt[c]   = 1'b0;
        drain_nxt[c]  = 1'b0;
        epoch_nxt[c]  = !epoch_r[c];
        region_nxt[c] = CAR_UW;
        cnt_nxt[c]    = '0;
      end
    end
  end

  always_comb begin
    accept_data = '0;
    accept_data[in_ch] = in_take && in_data;
  end

  // uw bits and correlation term
  assign uw_bits = i_uw_table[2*(32'(a_slot_r)*UW_MAX+32'(a_known_r))+:2];
  assign zi_ext  = CAR_TERM_W'(a_i_r);
  assign zq_ext  = CAR_TERM_W'(a_q_r);

  always_comb begin
    b_valid_nxt = a_valid_r && (a_kind_r != CAR_DATA) && !i_stop[a_ch_r];
    b_ch_nxt = a_ch_r;
    b_re_nxt = (uw_bits[0] ? -zi_ext : zi_ext) + (uw_bits[1] ? -zq_ext : zq_ext);
    b_im_nxt = (uw_bits[0] ? -zq_ext : zq_ext) - (uw_bits[1] ? -zi_ext : zi_ext);
    b_err_nxt = a_err_r;
    b_pilot_nxt = (a_kind_r == CAR_PILOT);
    b_seg_nxt = a_known_r[5:4];
    b_first_nxt = a_first_r;
    b_end_nxt = a_end_r;
    b_seg_last_nxt = a_seg_last_r;
    b_blk_nxt = a_blk_r;
    b_blk_last_nxt = a_blk_last_r;
  end

  // store write
  always_comb begin
    o_store_we = a_valid_r && (a_kind_r == CAR_DATA) && !i_stop[a_ch_r];
    o_store_waddr = {a_ch_r, wptr_r[a_ch_r]};
    o_store_wdata = {a_i_r, a_q_r, a_err_r};
    o_store_inject = o_store_we && inject_pend_r;
    o_inject_taken = o_store_inject;
    inject_pend_nxt = (inject_pend_r || i_inject_arm) && !o_store_inject;
    o_written = '0;
    o_written[a_ch_r] = o_store_we;
    wptr_nxt = wptr_r;
    if (o_store_we) wptr_nxt[a_ch_r] = wptr_r[a_ch_r] + 1'b1;
    for (int c = 0; c < CHANNELS; c++) begin
      count_nxt[c] = count_r[c] + COUNT_W'(accept_data[c]) - COUNT_W'(i_release[c]);
      if (i_stop[c]) begin
        wptr_nxt[c]  = '0;
        count_nxt[c] = '0;
      end
    end
  end

  // point sums
  assign sum_re = (b_first_r ? '0 : CAR_SUM_W'(acc_re_r[b_ch_r])) + CAR_SUM_W'(b_re_r);
  assign sum_im = (b_first_r ? '0 : CAR_SUM_W'(acc_im_r[b_ch_r])) + CAR_SUM_W'(b_im_r);

  always_comb begin
    acc_re_nxt  = acc_re_r;
    acc_im_nxt  = acc_im_r;
    acc_err_nxt = acc_err_r;
    if (b_valid_r) begin
      acc_re_nxt[b_ch_r]  = sum_re;
      acc_im_nxt[b_ch_r]  = sum_im;
      acc_err_nxt[b_ch_r] = (!b_first_r && acc_err_r[b_ch_r]) || b_err_r;
    end
    point_push = b_valid_r && b_end_r && !i_stop[b_ch_r];
    point_in = '0;
    point_in.ch = b_ch_r;
    point_in.epoch = epoch_r[b_ch_r];
    point_in.pilot = b_pilot_r;
    point_in.seg = b_seg_r;
    point_in.seg_last = b_seg_last_r;
    point_in.blk = b_blk_r;
    point_in.blk_last = b_blk_last_r;
    point_in.re = sum_re;
    point_in.im = sum_im;
    point_in.err = acc_err_nxt[b_ch_r];
  end

  wfec_fifo #(
      .WIDTH($bits(car_point_t)),
      .DEPTH(POINT_DEPTH)
  ) u_points (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(1'b0),
      .i_push (point_push),
      .i_wdata(point_in),
      .i_pop  (i_point_pop),
      .o_rdata(o_point),
      .o_empty(point_empty),
      .o_full (point_full),
      .o_count(point_count)
  );

  assign o_point_valid = !point_empty;

  // points of each channel still queued for the fit
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      points_r <= '0;
    end else begin
      for (int c = 0; c < CHANNELS; c++) begin
        points_r[c] <= points_r[c] + POINT_CW'(point_push && b_ch_r == CH_W'(c)) -
            POINT_CW'(i_point_pop && o_point.ch == CH_W'(c));
      end
    end
  end

  // two points can still be in the decode and correlation stages
  assign point_busy = 32'(point_count) + 3 > POINT_DEPTH;

  // space, with a known symbol always taken so that a look-ahead completes
  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      logic next_known;
      next_known = !busy_r[c] || (region_r[c] != CAR_DATA) ||
          ((cnt_r[c] == par_r[c].pp - 1'b1) && (par_r[c].pl != '0) && (left_r[c] != NDATA_W'(1)));
      o_car_space[c] = !drain_r[c] && !point_busy &&
          (next_known || (count_r[c] < COUNT_W'(SSTORE_DEPTH)));
      // a new burst waits until nothing of the previous one is left in the unit
      if (!busy_r[c] && (i_pending[c] || points_r[c] != '0)) o_car_space[c] = 1'b0;
    end
  end

  assign o_par   = par_r;
  assign o_epoch = epoch_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= '0;
      drain_r <= '0;
      epoch_r <= '0;
      region_r <= {CHANNELS{CAR_UW}};
      cnt_r <= '0;
      left_r <= '0;
      blk_r <= '0;
      par_r <= '0;
      count_r <= '0;
      wptr_r <= '0;
      a_valid_r <= 1'b0;
      b_valid_r <= 1'b0;
      acc_err_r <= '0;
      inject_pend_r <= 1'b0;
    end else begin
      busy_r <= busy_nxt;
      drain_r <= drain_nxt;
      epoch_r <= epoch_nxt;
      region_r <= region_nxt;
      cnt_r <= cnt_nxt;
      left_r <= left_nxt;
      blk_r <= blk_nxt;
      par_r <= par_nxt;
      count_r <= count_nxt;
      wptr_r <= wptr_nxt;
      a_valid_r <= a_valid_nxt;
      b_valid_r <= b_valid_nxt;
      acc_err_r <= acc_err_nxt;
      inject_pend_r <= inject_pend_nxt;
    end
  end

  // datapath registers
  always_ff @(posedge i_clk) begin
    a_ch_r <= a_ch_nxt;
    a_i_r <= a_i_nxt;
    a_q_r <= a_q_nxt;
    a_err_r <= a_err_nxt;
    a_kind_r <= a_kind_nxt;
    a_slot_r <= a_slot_nxt;
    a_known_r <= a_known_nxt;
    a_first_r <= a_first_nxt;
    a_end_r <= a_end_nxt;
    a_seg_last_r <= a_seg_last_nxt;
    a_blk_r <= a_blk_nxt;
    a_blk_last_r <= a_blk_last_nxt;
    b_ch_r <= b_ch_nxt;
    b_re_r <= b_re_nxt;
    b_im_r <= b_im_nxt;
    b_err_r <= b_err_nxt;
    b_pilot_r <= b_pilot_nxt;
    b_seg_r <= b_seg_nxt;
    b_first_r <= b_first_nxt;
    b_end_r <= b_end_nxt;
    b_seg_last_r <= b_seg_last_nxt;
    b_blk_r <= b_blk_nxt;
    b_blk_last_r <= b_blk_last_nxt;
    acc_re_r <= acc_re_nxt;
    acc_im_r <= acc_im_nxt;
  end

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_trk_valid |-> o_car_space[i_trk_sym.ch]);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) point_push |-> !point_full);
  for (genvar c = 0; c < CHANNELS; c++) begin : g_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r[c] <= COUNT_W'(SSTORE_DEPTH));
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_release[c] |-> count_r[c] != '0);
  end
`endif

endmodule

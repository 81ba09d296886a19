module wfec_dmd_trk_loop
  import wfec_dmd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // interpolants of one symbol, on-time one cycle after mid
    input logic               i_mid_valid,
    input logic    [CH_W-1:0] i_mid_ch,
    input logic               i_mid_first,
    input dmd_iq_t            i_mid,
    input logic               i_cur_valid,
    input logic    [CH_W-1:0] i_cur_ch,
    input dmd_iq_t            i_cur,

    // per-channel loop state
    input dmd_iq_t [CHANNELS-1:0]                  i_prev,
    input logic    [CHANNELS-1:0][  TRK_POS_W-1:0] i_pos,
    input logic    [CHANNELS-1:0][ TRK_RATE_W-1:0] i_rate,
    input logic    [CHANNELS-1:0][TRK_SHIFT_W-1:0] i_kp,
    input logic    [CHANNELS-1:0][TRK_SHIFT_W-1:0] i_ki,

    // loop update
    output logic                  o_upd_valid,
    output logic [      CH_W-1:0] o_upd_ch,
    output logic [ TRK_POS_W-1:0] o_upd_pos,
    output logic [TRK_RATE_W-1:0] o_upd_rate
);

  localparam int unsigned PROD_W = 2 * SYM_W;
  localparam int unsigned EXT_W = TRK_ERR_W + 1;
  localparam int unsigned SUM_W = TRK_RATE_W + 1;
  localparam logic [TRK_POS_W-1:0] STEP = TRK_POS_W'(2) << TRK_FRAC_W;
  localparam longint RATE_HI = (64'sd1 <<< (TRK_RATE_W - 1)) - 1;
  localparam longint RATE_LO = -(64'sd1 <<< (TRK_RATE_W - 1));
  localparam longint PROP_HI = (64'sd1 <<< (TRK_PROP_W - 1)) - 1;
  localparam longint PROP_LO = -(64'sd1 <<< (TRK_PROP_W - 1));

  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [TRK_ERR_W-1:0] err_t;
  typedef logic signed [EXT_W-1:0] ext_t;

  // rnd(e, s) = floor((e + 2^(s-1)) / 2^s), then clamped to [lo, hi]
  function automatic ext_t round_shift(input err_t e, input logic [TRK_SHIFT_W-1:0] s);
    logic [TRK_SHIFT_W-1:0] amount;
    ext_t half;
    amount = (s > TRK_SHIFT_W'(TRK_SHIFT_OFF)) ? TRK_SHIFT_W'(TRK_SHIFT_OFF) : s;
    if (amount == '0) return ext_t'(e);
    half = ext_t'(e) >>> (amount - TRK_SHIFT_W'(1));
    return (half >>> 1) + ext_t'({1'b0, half[0]});
  endfunction

  function automatic ext_t clamp(input ext_t x, input ext_t lo, input ext_t hi);
    if (x > hi) return hi;
    if (x < lo) return lo;
    return x;
  endfunction

  // mid stage
  logic mid_valid_r;
  logic [CH_W-1:0] mid_ch_r, mid_ch_nxt;
  logic mid_first_r, mid_first_nxt;
  dmd_iq_t mid_r, mid_nxt;
  dmd_iq_t prev_r, prev_nxt;

  // products
  logic prod_valid_r;
  logic [CH_W-1:0] prod_ch_r, prod_ch_nxt;
  logic prod_first_r, prod_first_nxt;
  prod_t mid_prev_i_r, mid_prev_i_nxt;
  prod_t mid_prev_q_r, mid_prev_q_nxt;
  prod_t mid_cur_i_r, mid_cur_i_nxt;
  prod_t mid_cur_q_r, mid_cur_q_nxt;

  // detector error and the channel's state
  logic err_valid_r;
  logic [CH_W-1:0] err_ch_r, err_ch_nxt;
  err_t err_r, err_nxt;
  logic [TRK_SHIFT_W-1:0] kp_r, kp_nxt;
  logic [TRK_SHIFT_W-1:0] ki_r, ki_nxt;
  logic [TRK_POS_W-1:0] err_pos_r, err_pos_nxt;
  logic signed [TRK_RATE_W-1:0] err_rate_r, err_rate_nxt;

  // gains
  logic gain_valid_r;
  logic [CH_W-1:0] gain_ch_r, gain_ch_nxt;
  logic signed [TRK_PROP_W-1:0] prop_r, prop_nxt;
  logic signed [TRK_RATE_W-1:0] integ_r, integ_nxt;
  logic [TRK_POS_W-1:0] gain_pos_r, gain_pos_nxt;
  logic signed [TRK_RATE_W-1:0] gain_rate_r, gain_rate_nxt;

  // update
  logic signed [SUM_W-1:0] rate_sum;
  logic rate_high;
  logic rate_low;
  logic [TRK_POS_W-1:0] pos_base;
  logic [TRK_POS_W-1:0] pos_free;
  logic [TRK_POS_W-1:0] pos_high;
  logic [TRK_POS_W-1:0] pos_low;

  // mid stage
  always_comb begin
    mid_ch_nxt = mid_ch_r;
    mid_first_nxt = mid_first_r;
    mid_nxt = mid_r;
    prev_nxt = prev_r;
    if (i_mid_valid) begin
      mid_ch_nxt = i_mid_ch;
      mid_first_nxt = i_mid_first;
      mid_nxt = i_mid;
      prev_nxt = i_prev[i_mid_ch];
    end
  end

  // products
  always_comb begin
    prod_ch_nxt = prod_ch_r;
    prod_first_nxt = prod_first_r;
    mid_prev_i_nxt = mid_prev_i_r;
    mid_prev_q_nxt = mid_prev_q_r;
    mid_cur_i_nxt = mid_cur_i_r;
    mid_cur_q_nxt = mid_cur_q_r;
    if (i_cur_valid) begin
      prod_ch_nxt = mid_ch_r;
      prod_first_nxt = mid_first_r;
      mid_prev_i_nxt = prod_t'(mid_r.i) * prod_t'(prev_r.i);
      mid_prev_q_nxt = prod_t'(mid_r.q) * prod_t'(prev_r.q);
      mid_cur_i_nxt = prod_t'(mid_r.i) * prod_t'(i_cur.i);
      mid_cur_q_nxt = prod_t'(mid_r.q) * prod_t'(i_cur.q);
    end
  end

  // gardner error
  always_comb begin
    err_ch_nxt = err_ch_r;
    err_nxt = err_r;
    kp_nxt = kp_r;
    ki_nxt = ki_r;
    err_pos_nxt = err_pos_r;
    err_rate_nxt = err_rate_r;
    if (prod_valid_r) begin
      err_ch_nxt = prod_ch_r;
      err_nxt = prod_first_r ? '0 :
          err_t'(mid_prev_i_r) + err_t'(mid_prev_q_r) - err_t'(mid_cur_i_r) - err_t'(mid_cur_q_r);
      kp_nxt = i_kp[prod_ch_r];
      ki_nxt = i_ki[prod_ch_r];
      err_pos_nxt = i_pos[prod_ch_r];
      err_rate_nxt = i_rate[prod_ch_r];
    end
  end

  // proportional and integral terms
  always_comb begin
    gain_ch_nxt = gain_ch_r;
    prop_nxt = prop_r;
    integ_nxt = integ_r;
    gain_pos_nxt = gain_pos_r;
    gain_rate_nxt = gain_rate_r;
    if (err_valid_r) begin
      gain_ch_nxt = err_ch_r;
      prop_nxt = TRK_PROP_W'(clamp(round_shift(err_r, kp_r), EXT_W'(PROP_LO), EXT_W'(PROP_HI)));
      integ_nxt = TRK_RATE_W'(clamp(round_shift(err_r, ki_r), EXT_W'(RATE_LO), EXT_W'(RATE_HI)));
      gain_pos_nxt = err_pos_r;
      gain_rate_nxt = err_rate_r;
    end
  end

  // integrator and position; the saturated cases are added separately to keep the adder shallow
  always_comb begin
    rate_sum = SUM_W'(gain_rate_r) + SUM_W'(integ_r);
    rate_high = rate_sum > SUM_W'(RATE_HI);
    rate_low = rate_sum < SUM_W'(RATE_LO);
    pos_base = gain_pos_r + STEP + TRK_POS_W'(prop_r);
    pos_free = pos_base + TRK_POS_W'(gain_rate_r) + TRK_POS_W'(integ_r);
    pos_high = pos_base + TRK_POS_W'(RATE_HI);
    pos_low = pos_base + TRK_POS_W'(RATE_LO);
    o_upd_valid = gain_valid_r;
    o_upd_ch = gain_ch_r;
    o_upd_pos = rate_high ? pos_high : rate_low ? pos_low : pos_free;
    o_upd_rate = rate_high ? TRK_RATE_W'(RATE_HI) :
                 rate_low ? TRK_RATE_W'(RATE_LO) : TRK_RATE_W'(rate_sum);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mid_valid_r  <= 1'b0;
      prod_valid_r <= 1'b0;
      err_valid_r  <= 1'b0;
      gain_valid_r <= 1'b0;
    end else begin
      mid_valid_r  <= i_mid_valid;
      prod_valid_r <= i_cur_valid;
      err_valid_r  <= prod_valid_r;
      gain_valid_r <= err_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    mid_ch_r <= mid_ch_nxt;
    mid_first_r <= mid_first_nxt;
    mid_r <= mid_nxt;
    prev_r <= prev_nxt;
    prod_ch_r <= prod_ch_nxt;
    prod_first_r <= prod_first_nxt;
    mid_prev_i_r <= mid_prev_i_nxt;
    mid_prev_q_r <= mid_prev_q_nxt;
    mid_cur_i_r <= mid_cur_i_nxt;
    mid_cur_q_r <= mid_cur_q_nxt;
    err_ch_r <= err_ch_nxt;
    err_r <= err_nxt;
    kp_r <= kp_nxt;
    ki_r <= ki_nxt;
    err_pos_r <= err_pos_nxt;
    err_rate_r <= err_rate_nxt;
    gain_ch_r <= gain_ch_nxt;
    prop_r <= prop_nxt;
    integ_r <= integ_nxt;
    gain_pos_r <= gain_pos_nxt;
    gain_rate_r <= gain_rate_nxt;
  end

`ifndef SYNTHESIS
  // the on-time interpolant follows its mid one in the next cycle
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cur_valid == mid_valid_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cur_valid |-> i_cur_ch == mid_ch_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_mid_valid |-> !mid_valid_r);
`endif

endmodule

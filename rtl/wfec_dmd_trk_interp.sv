module wfec_dmd_trk_interp
  import wfec_dmd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // both words of one symbol
    input logic           i_valid,
    input dmd_sbuf_word_t i_word_a,
    input dmd_sbuf_word_t i_word_b,
    input trk_ctx_t       i_ctx,

    // mid interpolant
    output logic               o_mid_valid,
    output logic    [CH_W-1:0] o_mid_ch,
    output logic               o_mid_first,
    output dmd_iq_t            o_mid,

    // on-time interpolant
    output logic               o_cur_valid,
    output logic    [CH_W-1:0] o_cur_ch,
    output logic               o_cur_err,
    output dmd_iq_t            o_cur
);

  localparam int unsigned WORD_SPAN = 2 * SBUF_GROUP;
  localparam int unsigned PROD_W = IQ_W + TRK_COEF_W;
  localparam int unsigned ACC_W = PROD_W + $clog2(TRK_TAPS);
  localparam int unsigned ROUND_HALF = 1 << (TRK_COEF_FRAC - 1);
  localparam longint SYM_HI = (64'sd1 <<< (SYM_W - 1)) - 1;
  localparam longint SYM_LO = -(64'sd1 <<< (SYM_W - 1));

  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [ACC_W-1:0] acc_t;
  typedef trk_coef_t [TRK_TAPS-1:0] taps_t;
  typedef taps_t [TRK_PHASES-1:0] table_t;

  // lagrange taps at mu = j / TRK_PHASES, rounded half up
  function automatic trk_coef_t lagrange_tap(input longint j, input int tap);
    longint p;
    longint n;
    longint num;
    longint den;
    longint q;
    p = longint'(TRK_PHASES);
    case (tap)
      0: n = -j * (j - p) * (j - 2 * p);
      1: n = 3 * (j + p) * (j - p) * (j - 2 * p);
      2: n = -3 * (j + p) * j * (j - 2 * p);
      default: n = (j + p) * j * (j - p);
    endcase
    den = 2 * 6 * p * p * p;
    num = (n <<< (TRK_COEF_FRAC + 1)) + den / 2;
    q   = num / den;
    if (num % den != 0 && num < 0) q = q - 1;
    return trk_coef_t'(q);
  endfunction

  function automatic table_t build_table();
    table_t t;
    for (int j = 0; j < TRK_PHASES; j++) begin
      for (int i = 0; i < TRK_TAPS; i++) begin
        t[j][i] = lagrange_tap(longint'(j), i);
      end
    end
    return t;
  endfunction

  localparam table_t COEF_TABLE = build_table();

  function automatic logic signed [SYM_W-1:0] round_sat(input acc_t acc);
    acc_t sum;
    acc_t shifted;
    sum = acc + acc_t'(ROUND_HALF);
    shifted = sum >>> TRK_COEF_FRAC;
    if (shifted > acc_t'(SYM_HI)) return SYM_W'(SYM_HI);
    if (shifted < acc_t'(SYM_LO)) return SYM_W'(SYM_LO);
    return SYM_W'(shifted);
  endfunction

  // window select
  dmd_iq_t [WORD_SPAN-1:0] window;
  logic [WORD_SPAN-1:0] window_err;
  dmd_iq_t [TRK_WINDOW-1:0] pick;
  logic pick_err;

  // sample stage, held for the second product cycle
  logic smp_valid_r, smp_valid_nxt;
  logic smp_hold_r, smp_hold_nxt;
  dmd_iq_t [TRK_WINDOW-1:0] smp_r, smp_nxt;
  taps_t taps_r, taps_nxt;
  logic [CH_W-1:0] smp_ch_r, smp_ch_nxt;
  logic smp_first_r, smp_first_nxt;
  logic smp_err_r, smp_err_nxt;

  // product stage
  logic prod_valid_r, prod_valid_nxt;
  logic prod_cur_r, prod_cur_nxt;
  prod_t [TRK_TAPS-1:0] prod_i_r, prod_i_nxt;
  prod_t [TRK_TAPS-1:0] prod_q_r, prod_q_nxt;
  logic [CH_W-1:0] prod_ch_r, prod_ch_nxt;
  logic prod_first_r, prod_first_nxt;
  logic prod_err_r, prod_err_nxt;
  dmd_iq_t [TRK_TAPS-1:0] operand;

  // sums
  acc_t sum_i;
  acc_t sum_q;
  logic mid_valid_r, mid_valid_nxt;
  logic [CH_W-1:0] mid_ch_r, mid_ch_nxt;
  logic mid_first_r, mid_first_nxt;
  dmd_iq_t mid_r, mid_nxt;
  logic cur_valid_r, cur_valid_nxt;
  logic [CH_W-1:0] cur_ch_r, cur_ch_nxt;
  logic cur_err_r, cur_err_nxt;
  dmd_iq_t cur_r, cur_nxt;

  // window select
  always_comb begin
    window = {i_word_b.smp, i_word_a.smp};
    window_err = {i_word_b.err, i_word_a.err};
    pick_err = 1'b0;
    for (int n = 0; n < TRK_WINDOW; n++) begin
      pick[n]  = window[32'(i_ctx.lane)+n];
      pick_err = pick_err | window_err[32'(i_ctx.lane)+n];
    end
  end

  always_comb begin
    smp_valid_nxt = i_valid;
    smp_hold_nxt = smp_valid_r;
    smp_nxt = smp_r;
    taps_nxt = taps_r;
    smp_ch_nxt = smp_ch_r;
    smp_first_nxt = smp_first_r;
    smp_err_nxt = smp_err_r;
    if (i_valid) begin
      smp_nxt = pick;
      taps_nxt = COEF_TABLE[i_ctx.phase];
      smp_ch_nxt = i_ctx.ch;
      smp_first_nxt = i_ctx.first;
      smp_err_nxt = pick_err;
    end
  end

  // products, mid on the first cycle and on-time on the second
  always_comb begin
    for (int i = 0; i < TRK_TAPS; i++) begin
      operand[i] = smp_valid_r ? smp_r[i] : smp_r[i+1];
    end
    for (int i = 0; i < TRK_TAPS; i++) begin
      prod_i_nxt[i] = prod_t'(operand[i].i) * prod_t'(taps_r[i]);
      prod_q_nxt[i] = prod_t'(operand[i].q) * prod_t'(taps_r[i]);
    end
    prod_valid_nxt = smp_valid_r | smp_hold_r;
    prod_cur_nxt = smp_hold_r;
    prod_ch_nxt = smp_ch_r;
    prod_first_nxt = smp_first_r;
    prod_err_nxt = smp_err_r;
  end

  // sums, rounding and saturation
  always_comb begin
    sum_i = '0;
    sum_q = '0;
    for (int i = 0; i < TRK_TAPS; i++) begin
      sum_i = sum_i + acc_t'(prod_i_r[i]);
      sum_q = sum_q + acc_t'(prod_q_r[i]);
    end
    mid_valid_nxt = prod_valid_r & ~prod_cur_r;
    mid_ch_nxt = mid_ch_r;
    mid_first_nxt = mid_first_r;
    mid_nxt = mid_r;
    cur_valid_nxt = prod_valid_r & prod_cur_r;
    cur_ch_nxt = cur_ch_r;
    cur_err_nxt = cur_err_r;
    cur_nxt = cur_r;
    if (mid_valid_nxt) begin
      mid_ch_nxt = prod_ch_r;
      mid_first_nxt = prod_first_r;
      mid_nxt.i = round_sat(sum_i);
      mid_nxt.q = round_sat(sum_q);
    end
    if (cur_valid_nxt) begin
      cur_ch_nxt  = prod_ch_r;
      cur_err_nxt = prod_err_r;
      cur_nxt.i   = round_sat(sum_i);
      cur_nxt.q   = round_sat(sum_q);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      smp_valid_r  <= 1'b0;
      smp_hold_r   <= 1'b0;
      prod_valid_r <= 1'b0;
      prod_cur_r   <= 1'b0;
      mid_valid_r  <= 1'b0;
      cur_valid_r  <= 1'b0;
    end else begin
      smp_valid_r  <= smp_valid_nxt;
      smp_hold_r   <= smp_hold_nxt;
      prod_valid_r <= prod_valid_nxt;
      prod_cur_r   <= prod_cur_nxt;
      mid_valid_r  <= mid_valid_nxt;
      cur_valid_r  <= cur_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    smp_r        <= smp_nxt;
    taps_r       <= taps_nxt;
    smp_ch_r     <= smp_ch_nxt;
    smp_first_r  <= smp_first_nxt;
    smp_err_r    <= smp_err_nxt;
    prod_i_r     <= prod_i_nxt;
    prod_q_r     <= prod_q_nxt;
    prod_ch_r    <= prod_ch_nxt;
    prod_first_r <= prod_first_nxt;
    prod_err_r   <= prod_err_nxt;
    mid_ch_r     <= mid_ch_nxt;
    mid_first_r  <= mid_first_nxt;
    mid_r        <= mid_nxt;
    cur_ch_r     <= cur_ch_nxt;
    cur_err_r    <= cur_err_nxt;
    cur_r        <= cur_nxt;
  end

  assign o_mid_valid = mid_valid_r;
  assign o_mid_ch = mid_ch_r;
  assign o_mid_first = mid_first_r;
  assign o_mid = mid_r;
  assign o_cur_valid = cur_valid_r;
  assign o_cur_ch = cur_ch_r;
  assign o_cur_err = cur_err_r;
  assign o_cur = cur_r;

`ifndef SYNTHESIS
  // a symbol holds the multipliers for two cycles
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !smp_valid_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(smp_valid_r && smp_hold_r));
`endif

endmodule

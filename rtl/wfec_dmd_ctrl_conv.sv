module wfec_dmd_ctrl_conv
  import wfec_dmd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                i_start,
    input logic [  TIME_W-1:0] i_begin,
    input logic [    TB_W-1:0] i_now,
    input logic [    TB_W-1:0] i_t0,
    input logic [     R_W-1:0] i_r,
    input logic [     W_W-1:0] i_w,
    input logic [UW_LEN_W-1:0] i_uw_len,

    output logic              o_busy,
    output logic              o_done,
    output logic              o_late,
    output logic [SIDX_W-1:0] o_nominal,
    output logic [SIDX_W-1:0] o_span_start,
    output logic [SIDX_W-1:0] o_span_end,
    output logic [TIME_W-1:0] o_deadline
);

  localparam int unsigned NUM_W = TB_W + 2;
  localparam int unsigned QUOT_W = TB_W;
  localparam int unsigned STEP_W = $clog2(QUOT_W + 1);
  localparam int unsigned REM_W = R_W + 1;

  typedef enum logic [2:0] {
    CONV_IDLE,
    CONV_DIVIDE,
    CONV_PLACE,
    CONV_MULTIPLY,
    CONV_DONE
  } conv_state_e;

  conv_state_e state_r, state_nxt;
  logic [STEP_W-1:0] step_r, step_nxt;
  logic [QUOT_W-1:0] quot_r, quot_nxt;
  logic [REM_W-1:0] rem_r, rem_nxt;
  logic [R_W-1:0] r_r, r_nxt;
  logic [W_W-1:0] w_r, w_nxt;
  logic [UW_LEN_W-1:0] len_r, len_nxt;
  logic [TIME_W-1:0] t0_r, t0_nxt;
  logic late_r, late_nxt;
  logic [SIDX_W-1:0] span_start_r, span_start_nxt;
  logic [SIDX_W-1:0] span_end_r, span_end_nxt;
  logic [TIME_W-1:0] factor_r, factor_nxt;
  logic [TIME_W-1:0] product_r, product_nxt;

  logic signed [TB_W-1:0] offset;
  logic [TB_W-1:0] distance;
  logic signed [NUM_W-1:0] numer;
  logic [REM_W-1:0] trial;
  logic [QUOT_W-1:0] edge_min;
  logic [SIDX_W-1:0] window;
  logic [SIDX_W-1:0] span;

  // start time widened around the present time, then measured from sample 0
  // the distance is signed modulo 2^48, so a sample 0 before time 0 or a wrap of the time base
  // between the two gives the true distance
  assign offset = TB_W'(signed'(i_begin - i_now[TIME_W-1:0]));
  assign distance = i_now + offset - i_t0;
  assign numer = NUM_W'(signed'(distance)) + signed'(NUM_W'(i_r));

  assign trial = {rem_r[REM_W-2:0], quot_r[QUOT_W-1]};
  assign edge_min = QUOT_W'(2 * 32'(w_r) + 1 + SPAN_LEAD);
  assign window = quot_r[SIDX_W-1:0] - SIDX_W'({w_r, 1'b0});
  assign span = SIDX_W'(4 * 32'(w_r) + 2 * 32'(len_r) + SPAN_LEAD + SPAN_LAG + 1);

  always_comb begin
    state_nxt = state_r;
    step_nxt = step_r;
    quot_nxt = quot_r;
    rem_nxt = rem_r;
    r_nxt = r_r;
    w_nxt = w_r;
    len_nxt = len_r;
    t0_nxt = t0_r;
    late_nxt = late_r;
    span_start_nxt = span_start_r;
    span_end_nxt = span_end_r;
    factor_nxt = factor_r;
    product_nxt = product_r;

    unique case (state_r)
      CONV_IDLE: begin
        if (i_start) begin
          // floor(n / 2R) as floor(floor(n / 2) / R)
          quot_nxt = numer[QUOT_W:1];
          rem_nxt = '0;
          step_nxt = STEP_W'(QUOT_W);
          r_nxt = i_r;
          w_nxt = i_w;
          len_nxt = i_uw_len;
          t0_nxt = i_t0[TIME_W-1:0];
          late_nxt = numer < 0;
          state_nxt = CONV_DIVIDE;
        end
      end

      // restoring division, one quotient bit a cycle
      CONV_DIVIDE: begin
        if (trial >= REM_W'(r_r)) begin
          rem_nxt  = trial - REM_W'(r_r);
          quot_nxt = {quot_r[QUOT_W-2:0], 1'b1};
        end else begin
          rem_nxt  = trial;
          quot_nxt = {quot_r[QUOT_W-2:0], 1'b0};
        end
        step_nxt = step_r - STEP_W'(1);
        if (step_r == STEP_W'(1)) state_nxt = CONV_PLACE;
      end

      CONV_PLACE: begin
        if (quot_r < edge_min) late_nxt = 1'b1;
        span_start_nxt = window - SIDX_W'(1 + SPAN_LEAD);
        span_end_nxt = quot_r[SIDX_W-1:0] + SIDX_W'({w_r, 1'b0}) + SIDX_W'({len_r, 1'b0}) +
                       SIDX_W'(SPAN_LAG - 1);
        factor_nxt = window + TIME_W'(SBUF_DEPTH) - span;
        product_nxt = '0;
        step_nxt = STEP_W'(R_W);
        state_nxt = CONV_MULTIPLY;
      end

      // deadline by shift and add over the bits of R
      CONV_MULTIPLY: begin
        if (r_r[0]) product_nxt = product_r + {factor_r[TIME_W-2:0], 1'b0};
        factor_nxt = {factor_r[TIME_W-2:0], 1'b0};
        r_nxt = r_r >> 1;
        step_nxt = step_r - STEP_W'(1);
        if (step_r == STEP_W'(1)) state_nxt = CONV_DONE;
      end

      CONV_DONE: state_nxt = CONV_IDLE;

      default: state_nxt = CONV_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= CONV_IDLE;
      step_r <= '0;
      quot_r <= '0;
      rem_r <= '0;
      r_r <= '0;
      w_r <= '0;
      len_r <= '0;
      t0_r <= '0;
      late_r <= 1'b0;
      span_start_r <= '0;
      span_end_r <= '0;
      factor_r <= '0;
      product_r <= '0;
    end else begin
      state_r <= state_nxt;
      step_r <= step_nxt;
      quot_r <= quot_nxt;
      rem_r <= rem_nxt;
      r_r <= r_nxt;
      w_r <= w_nxt;
      len_r <= len_nxt;
      t0_r <= t0_nxt;
      late_r <= late_nxt;
      span_start_r <= span_start_nxt;
      span_end_r <= span_end_nxt;
      factor_r <= factor_nxt;
      product_r <= product_nxt;
    end
  end

  assign o_busy = state_r != CONV_IDLE;
  assign o_done = state_r == CONV_DONE;
  assign o_late = late_r;
  assign o_nominal = quot_r[SIDX_W-1:0];
  assign o_span_start = span_start_r;
  assign o_span_end = span_end_r;
  assign o_deadline = t0_r + product_r;

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == CONV_IDLE);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_start |-> i_r >= R_W'(R_MIN) && i_w <= W_W'(W_MAX));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   state_r == CONV_DIVIDE |-> rem_r < REM_W'(r_r));
`endif

endmodule

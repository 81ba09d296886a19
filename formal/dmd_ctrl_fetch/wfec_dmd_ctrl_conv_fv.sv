// stand-in for the conversion, done within four cycles with a free late flag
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

  // free values come from inputs of the harness
  logic finish;
  logic late;
  logic [SIDX_W-1:0] nominal;
  logic [TIME_W-1:0] deadline;

  assign finish = wfec_dmd_ctrl_fetch_fv.i_conv_finish;
  assign late = wfec_dmd_ctrl_fetch_fv.i_conv_late;
  assign nominal = wfec_dmd_ctrl_fetch_fv.i_conv_nominal;
  assign deadline = wfec_dmd_ctrl_fetch_fv.i_conv_deadline;
  logic busy_r;
  logic [1:0] age_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      age_r  <= '0;
    end else if (i_start) begin
      busy_r <= 1'b1;
      age_r  <= '0;
    end else if (o_done) begin
      busy_r <= 1'b0;
    end else if (busy_r) begin
      age_r <= age_r + 2'd1;
    end
  end

  assign o_busy = busy_r;
  assign o_done = busy_r && (finish || age_r == 2'd3);
  assign o_late = late;
  assign o_nominal = nominal;
  assign o_span_start = nominal - SIDX_W'(SPAN_LEAD + 1);
  assign o_span_end = nominal + SIDX_W'(2 * UW_MAX);
  assign o_deadline = deadline;

  logic unused;
  assign unused = ^{i_begin, i_now, i_t0, i_r, i_w, i_uw_len};

endmodule

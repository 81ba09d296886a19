module wfec_gen_sel
  import wfec_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // turbo sequencer
    input logic                    i_iter_start,
    input logic                    i_iter_interleaved,
    input logic [M_W-1:0]          i_iter_m,
    input logic [K_W-1:0]          i_iter_kn,
    input logic [K_W-1:0]          i_iter_p0,
    input logic [    3:0][K_W-1:0] i_iter_q,
    input logic                    i_iter_ready,

    // encoder
    input logic                    i_enc_start,
    input logic                    i_enc_interleaved,
    input logic [M_W-1:0]          i_enc_m,
    input logic [K_W-1:0]          i_enc_kn,
    input logic [K_W-1:0]          i_enc_p0,
    input logic [    3:0][K_W-1:0] i_enc_q,
    input logic                    i_enc_ready,

    // address generator
    output logic                    o_start,
    output logic                    o_interleaved,
    output logic [M_W-1:0]          o_m,
    output logic [K_W-1:0]          o_kn,
    output logic [K_W-1:0]          o_p0,
    output logic [    3:0][K_W-1:0] o_q,
    output logic                    o_ready
);

  // The sequencer holds its interleaver parameters between starts, so they are gated by its
  // start. The encoder drives zero when idle.
  assign o_start       = i_iter_start | i_enc_start;
  assign o_interleaved = (i_iter_start & i_iter_interleaved) | i_enc_interleaved;
  assign o_m           = (i_iter_start ? i_iter_m : '0) | i_enc_m;
  assign o_kn          = (i_iter_start ? i_iter_kn : '0) | i_enc_kn;
  assign o_p0          = (i_iter_start ? i_iter_p0 : '0) | i_enc_p0;
  assign o_q           = (i_iter_start ? i_iter_q : '0) | i_enc_q;
  assign o_ready       = i_iter_ready | i_enc_ready;

`ifndef SYNTHESIS
  wfec_gen_sel_one_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_iter_start && i_enc_start));
`endif

endmodule

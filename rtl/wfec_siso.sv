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

endmodule

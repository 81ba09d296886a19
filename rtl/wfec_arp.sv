module wfec_arp
  import wfec_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // parameter check
    input  logic                i_chk_start,
    input  logic [     K_W-1:0] i_chk_kn,
    input  logic [     K_W-1:0] i_chk_p0,
    input  logic [3:0][K_W-1:0] i_chk_q,
    output logic                o_chk_done,
    output logic                o_chk_ok,
    output logic [         3:0] o_chk_detail,

    // address stream, natural or interleaved
    input  logic                i_gen_start,
    input  logic                i_gen_interleaved,
    input  logic [     M_W-1:0] i_gen_m,
    input  logic [     K_W-1:0] i_gen_kn,
    input  logic [     K_W-1:0] i_gen_p0,
    input  logic [3:0][K_W-1:0] i_gen_q,
    output logic                o_gen_valid,
    output step_tag_t           o_gen_tag,
    output logic                o_gen_last,
    input  logic                i_gen_ready
);

endmodule

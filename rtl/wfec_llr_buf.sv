module wfec_llr_buf
  import wfec_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic i_port_half,
    input logic i_exec_half,

    input  llr_port_req_t i_port_req,
    output llr_port_rsp_t o_port_rsp,
    input  llr_port_req_t i_exec_req,
    output llr_port_rsp_t o_exec_rsp,

    input  ram_group_e i_inject_group,
    output logic       o_inject_taken
);

endmodule

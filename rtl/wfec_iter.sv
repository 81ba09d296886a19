module wfec_iter
  import wfec_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // execute step
    input  logic          i_start,
    input  job_t          i_job,
    input  logic          i_flush,
    output logic          o_done,
    output stage_result_t o_result,

    // write-back step
    input  logic          i_wb_start,
    input  job_t          i_wb_job,
    input  logic          i_wb_flush,
    output logic          o_wb_done,
    output stage_result_t o_wb_result,

    // llr buffer, execute side
    output llr_port_req_t o_buf_req,
    input  llr_port_rsp_t i_buf_rsp,

    // interleaver
    output logic                o_gen_start,
    output logic                o_gen_interleaved,
    output logic [     M_W-1:0] o_gen_m,
    output logic [     K_W-1:0] o_gen_kn,
    output logic [     K_W-1:0] o_gen_p0,
    output logic [3:0][K_W-1:0] o_gen_q,
    input  logic                i_gen_valid,
    input  step_tag_t           i_gen_tag,
    input  logic                i_gen_last,
    output logic                o_gen_ready,

    // map processors
    output logic           o_hi_start,
    output logic           o_hi_dec,
    output logic           o_hi_first,
    output logic [M_W-1:0] o_hi_m,
    output logic           o_siso_flush,
    input  logic           i_hi_done,
    output logic           o_step_valid,
    output siso_in_t       o_step,
    output step_tag_t      o_step_tag,
    input  logic           i_out_valid,
    input  siso_out_t      i_out,
    input  step_tag_t      i_out_tag,
    input  logic           i_siso_parity_err,

    // output write stream
    output logic              o_out_req_valid,
    output dma_req_t          o_out_req,
    input  logic              i_out_req_ready,
    output logic              o_out_beat_valid,
    output logic [AXI_DW-1:0] o_out_beat,
    input  logic              i_out_beat_ready,
    input  logic              i_out_done,
    input  logic              i_out_err,
    input  logic [       1:0] i_out_resp,
    output logic              o_out_flush,

    input  ram_group_e i_inject_group,
    output logic       o_inject_taken
);

endmodule

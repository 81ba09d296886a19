module wfec_ratedm
  import wfec_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // load step
    input  logic          i_start,
    input  job_t          i_job,
    input  logic          i_flush,
    output logic          o_done,
    output stage_result_t o_result,

    // write-back step: harq write-back and encoder output
    input  logic          i_wb_start,
    input  job_t          i_wb_job,
    input  logic          i_wb_flush,
    output logic          o_wb_done,
    output stage_result_t o_wb_result,

    // load stream
    output logic         o_load_req_valid,
    output dma_req_t     o_load_req,
    output logic         o_load_raw,
    input  logic         i_load_req_ready,
    input  logic         i_load_beat_valid,
    input  dma_rd_beat_t i_load_beat,
    output logic         o_load_beat_ready,
    input  logic         i_load_done,
    input  logic         i_load_err,
    input  logic [1:0]   i_load_resp,
    output logic         o_load_flush,

    // harq read stream
    output logic         o_hrd_req_valid,
    output dma_req_t     o_hrd_req,
    input  logic         i_hrd_req_ready,
    input  logic         i_hrd_beat_valid,
    input  dma_rd_beat_t i_hrd_beat,
    output logic         o_hrd_beat_ready,
    input  logic         i_hrd_done,
    input  logic         i_hrd_err,
    input  logic [1:0]   i_hrd_resp,
    output logic         o_hrd_flush,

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

    // harq write stream
    output logic              o_hwr_req_valid,
    output dma_req_t          o_hwr_req,
    input  logic              i_hwr_req_ready,
    output logic              o_hwr_beat_valid,
    output logic [AXI_DW-1:0] o_hwr_beat,
    input  logic              i_hwr_beat_ready,
    input  logic              i_hwr_done,
    input  logic              i_hwr_err,
    input  logic [       1:0] i_hwr_resp,
    output logic              o_hwr_flush,

    // llr buffer, load side
    output llr_port_req_t o_buf_req,
    input  llr_port_rsp_t i_buf_rsp
);

endmodule

module wfec_ctrl
  import wfec_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // apb
    input  logic              i_psel,
    input  logic              i_penable,
    input  logic              i_pwrite,
    input  logic [APB_AW-1:0] i_paddr,
    input  logic [APB_DW-1:0] i_pwdata,
    input  logic [       3:0] i_pstrb,
    output logic [APB_DW-1:0] o_prdata,
    output logic              o_pready,
    output logic              o_pslverr,
    output logic              o_irq,

    // descriptor fetch
    output logic         o_desc_req_valid,
    output dma_req_t     o_desc_req,
    input  logic         i_desc_req_ready,
    input  logic         i_desc_beat_valid,
    input  dma_rd_beat_t i_desc_beat,

    // completion write
    output logic              o_cpl_req_valid,
    output dma_req_t          o_cpl_req,
    input  logic              i_cpl_req_ready,
    output logic              o_cpl_beat_valid,
    output logic [AXI_DW-1:0] o_cpl_beat,
    input  logic              i_cpl_beat_ready,
    input  logic              i_cpl_done,
    input  logic              i_cpl_err,
    input  logic [       1:0] i_cpl_resp,
    output logic              o_cpl_flush,

    // interleaver parameter check
    output logic                  o_chk_start,
    output logic [       K_W-1:0] o_chk_kn,
    output logic [       K_W-1:0] o_chk_p0,
    output logic [3:0][K_W-1:0]   o_chk_q,
    input  logic                  i_chk_done,
    input  logic                  i_chk_ok,
    input  logic [           3:0] i_chk_detail,

    // load step
    output logic          o_load_start,
    output job_t          o_load_job,
    output logic          o_port_half,
    output logic          o_load_flush,
    input  logic          i_load_done,
    input  stage_result_t i_load_result,

    // execute step, one start and done per unit
    output logic          [EXEC_UNITS-1:0] o_exec_start,
    output job_t                           o_exec_job,
    output logic                           o_exec_half,
    output logic                           o_exec_flush,
    input  logic          [EXEC_UNITS-1:0] i_exec_done,
    input  stage_result_t [EXEC_UNITS-1:0] i_exec_result,

    // write-back step, one start and done per unit
    output logic          [WB_UNITS-1:0] o_wb_start,
    output job_t                         o_wb_job,
    output logic                         o_wb_flush,
    input  logic          [WB_UNITS-1:0] i_wb_done,
    input  stage_result_t [WB_UNITS-1:0] i_wb_result,

    // parity injection
    output ram_group_e o_inject_group,
    input  logic       i_inject_taken
);

endmodule

module wfec_dma
  import wfec_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // axi read
    output logic [AXI_IDW-1:0] o_arid,
    output logic [ AXI_AW-1:0] o_araddr,
    output logic [        7:0] o_arlen,
    output logic [        2:0] o_arsize,
    output logic [        1:0] o_arburst,
    output logic               o_arlock,
    output logic [        3:0] o_arcache,
    output logic [        2:0] o_arprot,
    output logic               o_arvalid,
    input  logic               i_arready,
    input  logic [AXI_IDW-1:0] i_rid,
    input  logic [ AXI_DW-1:0] i_rdata,
    input  logic [        1:0] i_rresp,
    input  logic               i_rlast,
    input  logic               i_rvalid,
    output logic               o_rready,

    // axi write
    output logic [AXI_IDW-1:0] o_awid,
    output logic [ AXI_AW-1:0] o_awaddr,
    output logic [        7:0] o_awlen,
    output logic [        2:0] o_awsize,
    output logic [        1:0] o_awburst,
    output logic               o_awlock,
    output logic [        3:0] o_awcache,
    output logic [        2:0] o_awprot,
    output logic               o_awvalid,
    input  logic               i_awready,
    output logic [ AXI_DW-1:0] o_wdata,
    output logic [ AXI_SW-1:0] o_wstrb,
    output logic               o_wlast,
    output logic               o_wvalid,
    input  logic               i_wready,
    input  logic [AXI_IDW-1:0] i_bid,
    input  logic [        1:0] i_bresp,
    input  logic               i_bvalid,
    output logic               o_bready,

    // descriptor read, no backpressure
    input  logic         i_desc_req_valid,
    input  dma_req_t     i_desc_req,
    output logic         o_desc_req_ready,
    output logic         o_desc_beat_valid,
    output dma_rd_beat_t o_desc_beat,

    // load stream
    input  logic         i_load_req_valid,
    input  dma_req_t     i_load_req,
    input  logic         i_load_raw,
    output logic         o_load_req_ready,
    output logic         o_load_beat_valid,
    output dma_rd_beat_t o_load_beat,
    input  logic         i_load_beat_ready,
    output logic         o_load_done,
    output logic         o_load_err,
    output logic [1:0]   o_load_resp,
    input  logic         i_load_flush,

    // harq read stream
    input  logic         i_hrd_req_valid,
    input  dma_req_t     i_hrd_req,
    output logic         o_hrd_req_ready,
    output logic         o_hrd_beat_valid,
    output dma_rd_beat_t o_hrd_beat,
    input  logic         i_hrd_beat_ready,
    output logic         o_hrd_done,
    output logic         o_hrd_err,
    output logic [1:0]   o_hrd_resp,
    input  logic         i_hrd_flush,

    // completion write
    input  logic              i_cpl_req_valid,
    input  dma_req_t          i_cpl_req,
    output logic              o_cpl_req_ready,
    input  logic              i_cpl_beat_valid,
    input  logic [AXI_DW-1:0] i_cpl_beat,
    output logic              o_cpl_beat_ready,
    output logic              o_cpl_done,
    output logic              o_cpl_err,
    output logic [       1:0] o_cpl_resp,
    input  logic              i_cpl_flush,

    // output write stream
    input  logic              i_out_req_valid,
    input  dma_req_t          i_out_req,
    output logic              o_out_req_ready,
    input  logic              i_out_beat_valid,
    input  logic [AXI_DW-1:0] i_out_beat,
    output logic              o_out_beat_ready,
    output logic              o_out_done,
    output logic              o_out_err,
    output logic [       1:0] o_out_resp,
    input  logic              i_out_flush,

    // harq write stream
    input  logic              i_hwr_req_valid,
    input  dma_req_t          i_hwr_req,
    output logic              o_hwr_req_ready,
    input  logic              i_hwr_beat_valid,
    input  logic [AXI_DW-1:0] i_hwr_beat,
    output logic              o_hwr_beat_ready,
    output logic              o_hwr_done,
    output logic              o_hwr_err,
    output logic [       1:0] o_hwr_resp,
    input  logic              i_hwr_flush
);

endmodule

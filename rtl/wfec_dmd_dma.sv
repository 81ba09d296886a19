module wfec_dmd_dma
  import wfec_dmd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // axi master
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

    // descriptor reads
    input  logic              i_desc_rd_valid,
    input  logic [AXI_AW-1:0] i_desc_rd_addr,
    output logic              o_desc_rd_ready,
    output logic              o_desc_beat_valid,
    output logic [AXI_DW-1:0] o_desc_beat_data,
    output logic              o_desc_beat_err,
    output logic              o_desc_beat_parity,
    output logic [       1:0] o_desc_beat_resp,
    output logic              o_desc_beat_last,

    // report writes
    input  logic                                    i_rpt_wr_valid,
    input  logic [          AXI_AW-1:0]             i_rpt_wr_addr,
    input  logic [RPT_BYTES/AXI_SW-1:0][AXI_DW-1:0] i_rpt_wr_data,
    output logic                                    o_rpt_wr_ready,
    output logic                                    o_rpt_resp_valid,
    output logic                                    o_rpt_resp_err,

    // llr writes from the demapper
    input  logic                    i_dmap_req_valid,
    input  dmd_wr_req_t             i_dmap_req,
    output logic                    o_dmap_req_ready,
    input  logic                    i_dmap_beat_valid,
    input  dmd_wr_beat_t            i_dmap_beat,
    output logic                    o_dmap_beat_ready,
    output logic                    o_llr_offer,
    output logic         [CH_W-1:0] o_llr_offer_ch,
    output logic                    o_llr_take,
    output logic         [CH_W-1:0] o_llr_take_ch,
    output logic                    o_llr_take_last,
    output logic                    o_wr_resp_valid,
    output dmd_wr_resp_t            o_wr_resp,
    output logic                    o_wr_resp_parity,

    input  logic i_inject_arm,
    output logic o_inject_taken,
    output logic o_idle
);

  logic rd_idle;
  logic wr_idle;

  wfec_dmd_dma_rd u_rd (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_req_valid   (i_desc_rd_valid),
      .i_req_addr    (i_desc_rd_addr),
      .o_req_ready   (o_desc_rd_ready),
      .o_beat_valid  (o_desc_beat_valid),
      .o_beat_data   (o_desc_beat_data),
      .o_beat_err    (o_desc_beat_err),
      .o_beat_parity (o_desc_beat_parity),
      .o_beat_resp   (o_desc_beat_resp),
      .o_beat_last   (o_desc_beat_last),
      .i_inject_arm  (i_inject_arm),
      .o_inject_taken(o_inject_taken),
      .o_arid        (o_arid),
      .o_araddr      (o_araddr),
      .o_arlen       (o_arlen),
      .o_arsize      (o_arsize),
      .o_arburst     (o_arburst),
      .o_arlock      (o_arlock),
      .o_arcache     (o_arcache),
      .o_arprot      (o_arprot),
      .o_arvalid     (o_arvalid),
      .i_arready     (i_arready),
      .i_rid         (i_rid),
      .i_rdata       (i_rdata),
      .i_rresp       (i_rresp),
      .i_rlast       (i_rlast),
      .i_rvalid      (i_rvalid),
      .o_rready      (o_rready),
      .o_idle        (rd_idle)
  );

  wfec_dmd_dma_wr u_wr (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_rpt_valid     (i_rpt_wr_valid),
      .i_rpt_addr      (i_rpt_wr_addr),
      .i_rpt_data      (i_rpt_wr_data),
      .o_rpt_ready     (o_rpt_wr_ready),
      .o_rpt_resp_valid(o_rpt_resp_valid),
      .o_rpt_resp_err  (o_rpt_resp_err),
      .i_llr_valid     (i_dmap_req_valid),
      .i_llr_req       (i_dmap_req),
      .o_llr_ready     (o_dmap_req_ready),
      .i_beat_valid    (i_dmap_beat_valid),
      .i_beat          (i_dmap_beat),
      .o_beat_ready    (o_dmap_beat_ready),
      .o_llr_take      (o_llr_take),
      .o_llr_take_ch   (o_llr_take_ch),
      .o_llr_take_last (o_llr_take_last),
      .o_resp_valid    (o_wr_resp_valid),
      .o_resp          (o_wr_resp),
      .o_resp_parity   (o_wr_resp_parity),
      .o_awid          (o_awid),
      .o_awaddr        (o_awaddr),
      .o_awlen         (o_awlen),
      .o_awsize        (o_awsize),
      .o_awburst       (o_awburst),
      .o_awlock        (o_awlock),
      .o_awcache       (o_awcache),
      .o_awprot        (o_awprot),
      .o_awvalid       (o_awvalid),
      .i_awready       (i_awready),
      .o_wdata         (o_wdata),
      .o_wstrb         (o_wstrb),
      .o_wlast         (o_wlast),
      .o_wvalid        (o_wvalid),
      .i_wready        (i_wready),
      .i_bid           (i_bid),
      .i_bresp         (i_bresp),
      .i_bvalid        (i_bvalid),
      .o_bready        (o_bready),
      .o_idle          (wr_idle)
  );

  assign o_idle = rd_idle && wr_idle;
  assign o_llr_offer = i_dmap_req_valid;
  assign o_llr_offer_ch = i_dmap_req.ch;

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_llr_take |-> o_dmap_req_ready);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_rpt_resp_valid && o_wr_resp_valid));
`endif

endmodule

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
    input  logic               i_load_req_valid,
    input  dma_req_t           i_load_req,
    input  logic               i_load_raw,
    output logic               o_load_req_ready,
    output logic               o_load_beat_valid,
    output dma_rd_beat_t       o_load_beat,
    input  logic               i_load_beat_ready,
    output logic               o_load_done,
    output logic               o_load_err,
    output logic         [1:0] o_load_resp,
    input  logic               i_load_flush,

    // harq read stream
    input  logic               i_hrd_req_valid,
    input  dma_req_t           i_hrd_req,
    output logic               o_hrd_req_ready,
    output logic               o_hrd_beat_valid,
    output dma_rd_beat_t       o_hrd_beat,
    input  logic               i_hrd_beat_ready,
    output logic               o_hrd_done,
    output logic               o_hrd_err,
    output logic         [1:0] o_hrd_resp,
    input  logic               i_hrd_flush,

    // stop of the job in Load, first error responses of its reads for the controller
    input  logic       i_rd_stop,
    output logic       o_load_err_now,
    output logic       o_hrd_err_now,
    output logic [1:0] o_rd_err_resp,

    // completion write
    input  logic                  i_cpl_req_valid,
    input  dma_req_t              i_cpl_req,
    output logic                  o_cpl_req_ready,
    input  logic                  i_cpl_beat_valid,
    input  logic     [AXI_DW-1:0] i_cpl_beat,
    output logic                  o_cpl_beat_ready,
    output logic                  o_cpl_done,
    output logic                  o_cpl_err,
    output logic     [       1:0] o_cpl_resp,
    input  logic                  i_cpl_flush,

    // output write stream
    input  logic                  i_out_req_valid,
    input  dma_req_t              i_out_req,
    output logic                  o_out_req_ready,
    input  logic                  i_out_beat_valid,
    input  logic     [AXI_DW-1:0] i_out_beat,
    output logic                  o_out_beat_ready,
    output logic                  o_out_done,
    output logic                  o_out_err,
    output logic     [       1:0] o_out_resp,
    output logic                  o_out_parity,
    input  logic                  i_out_flush,

    // harq write stream
    input  logic                  i_hwr_req_valid,
    input  dma_req_t              i_hwr_req,
    output logic                  o_hwr_req_ready,
    input  logic                  i_hwr_beat_valid,
    input  logic     [AXI_DW-1:0] i_hwr_beat,
    output logic                  o_hwr_beat_ready,
    output logic                  o_hwr_done,
    output logic                  o_hwr_err,
    output logic     [       1:0] o_hwr_resp,
    output logic                  o_hwr_parity,
    output logic                  o_hwr_burst,
    input  logic                  i_hwr_flush,

    // parity injection into the read buffers or the write buffers
    input  ram_group_e i_inject_group,
    output logic       o_inject_taken
);

  // four 16-beat bursts cover the 20-cycle read latency at one beat a cycle
  localparam int unsigned LOAD_DEPTH = 64;
  localparam int unsigned HRD_DEPTH = 32;

  // one burst of buffering, about 86 percent of the W rate on long streams
  localparam int unsigned CPL_DEPTH = 2;
  localparam int unsigned OUT_DEPTH = 16;
  localparam int unsigned HWR_DEPTH = 16;

  logic ready_r;
  logic inject_taken_r;
  logic rd_inject_taken;
  logic wr_inject_taken;
  logic hwr_burst;
  logic hwr_burst_r;
  logic cpl_err;
  logic cpl_parity;

  // ready after reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) ready_r <= 1'b0;
    else ready_r <= 1'b1;
  end

  // The taken flag is registered like in the other units. The controller clears the group a
  // cycle after the flag, so the cycle after a take is skipped.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inject_taken_r <= 1'b0;
    end else begin
      inject_taken_r <= rd_inject_taken || wr_inject_taken;
    end
  end

  assign o_rready = ready_r;
  assign o_bready = ready_r;

  wfec_dma_rd #(
      .LOAD_DEPTH(LOAD_DEPTH),
      .HRD_DEPTH (HRD_DEPTH)
  ) u_rd (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_ready          (ready_r),
      .o_arid           (o_arid),
      .o_araddr         (o_araddr),
      .o_arlen          (o_arlen),
      .o_arsize         (o_arsize),
      .o_arburst        (o_arburst),
      .o_arlock         (o_arlock),
      .o_arcache        (o_arcache),
      .o_arprot         (o_arprot),
      .o_arvalid        (o_arvalid),
      .i_arready        (i_arready),
      .i_rid            (i_rid),
      .i_rdata          (i_rdata),
      .i_rresp          (i_rresp),
      .i_rlast          (i_rlast),
      .i_rvalid         (i_rvalid),
      .i_desc_req_valid (i_desc_req_valid),
      .i_desc_req       (i_desc_req),
      .o_desc_req_ready (o_desc_req_ready),
      .o_desc_beat_valid(o_desc_beat_valid),
      .o_desc_beat      (o_desc_beat),
      .i_load_req_valid (i_load_req_valid),
      .i_load_req       (i_load_req),
      .i_load_raw       (i_load_raw),
      .o_load_req_ready (o_load_req_ready),
      .o_load_beat_valid(o_load_beat_valid),
      .o_load_beat      (o_load_beat),
      .i_load_beat_ready(i_load_beat_ready),
      .o_load_done      (o_load_done),
      .o_load_err       (o_load_err),
      .o_load_resp      (o_load_resp),
      .i_load_flush     (i_load_flush),
      .i_hrd_req_valid  (i_hrd_req_valid),
      .i_hrd_req        (i_hrd_req),
      .o_hrd_req_ready  (o_hrd_req_ready),
      .o_hrd_beat_valid (o_hrd_beat_valid),
      .o_hrd_beat       (o_hrd_beat),
      .i_hrd_beat_ready (i_hrd_beat_ready),
      .o_hrd_done       (o_hrd_done),
      .o_hrd_err        (o_hrd_err),
      .o_hrd_resp       (o_hrd_resp),
      .i_hrd_flush      (i_hrd_flush),
      .i_stop           (i_rd_stop),
      .o_load_err_now   (o_load_err_now),
      .o_hrd_err_now    (o_hrd_err_now),
      .o_err_resp       (o_rd_err_resp),
      .i_inject         (i_inject_group == GRP_DMA && !inject_taken_r),
      .o_inject_taken   (rd_inject_taken)
  );

  wfec_dma_wr #(
      .CPL_DEPTH(CPL_DEPTH),
      .OUT_DEPTH(OUT_DEPTH),
      .HWR_DEPTH(HWR_DEPTH)
  ) u_wr (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_ready         (ready_r),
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
      .i_cpl_req_valid (i_cpl_req_valid),
      .i_cpl_req       (i_cpl_req),
      .o_cpl_req_ready (o_cpl_req_ready),
      .i_cpl_beat_valid(i_cpl_beat_valid),
      .i_cpl_beat      (i_cpl_beat),
      .o_cpl_beat_ready(o_cpl_beat_ready),
      .o_cpl_done      (o_cpl_done),
      .o_cpl_err       (cpl_err),
      .o_cpl_resp      (o_cpl_resp),
      .o_cpl_parity    (cpl_parity),
      .i_cpl_flush     (i_cpl_flush),
      .i_out_req_valid (i_out_req_valid),
      .i_out_req       (i_out_req),
      .o_out_req_ready (o_out_req_ready),
      .i_out_beat_valid(i_out_beat_valid),
      .i_out_beat      (i_out_beat),
      .o_out_beat_ready(o_out_beat_ready),
      .o_out_done      (o_out_done),
      .o_out_err       (o_out_err),
      .o_out_resp      (o_out_resp),
      .o_out_parity    (o_out_parity),
      .i_out_flush     (i_out_flush),
      .i_hwr_req_valid (i_hwr_req_valid),
      .i_hwr_req       (i_hwr_req),
      .o_hwr_req_ready (o_hwr_req_ready),
      .i_hwr_beat_valid(i_hwr_beat_valid),
      .i_hwr_beat      (i_hwr_beat),
      .o_hwr_beat_ready(o_hwr_beat_ready),
      .o_hwr_done      (o_hwr_done),
      .o_hwr_err       (o_hwr_err),
      .o_hwr_resp      (o_hwr_resp),
      .o_hwr_parity    (o_hwr_parity),
      .o_hwr_burst     (hwr_burst),
      .i_hwr_flush     (i_hwr_flush),
      .i_inject        (i_inject_group == GRP_DMA_WR && !inject_taken_r),
      .i_inject_cpl    (i_inject_group == GRP_CPL && !inject_taken_r),
      .o_inject_taken  (wr_inject_taken)
  );

  assign o_inject_taken = inject_taken_r;

  // a completion record that fails its parity check halts the engine like a failed record write
  assign o_cpl_err = cpl_err || cpl_parity;

  // The burst flag follows the address handshake a cycle later, so that i_awready does not reach
  // the rate de-matcher in the same cycle. The write-back it marks lasts until the burst's
  // response.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) hwr_burst_r <= 1'b0;
    else hwr_burst_r <= hwr_burst;
  end

  assign o_hwr_burst = hwr_burst_r;

`ifndef SYNTHESIS
  // readies high whenever out of reset
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(i_rst_n) |-> o_rready && o_bready);
`endif

endmodule

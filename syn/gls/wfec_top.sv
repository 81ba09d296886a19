module wfec_top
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
    input  logic [       2:0] i_pprot,
    output logic [APB_DW-1:0] o_prdata,
    output logic              o_pready,
    output logic              o_pslverr,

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

    output logic o_irq
);

  wfec_top_gates u_gates (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_psel   (i_psel),
      .i_penable(i_penable),
      .i_pwrite (i_pwrite),
      .i_paddr  (i_paddr),
      .i_pwdata (i_pwdata),
      .i_pstrb  (i_pstrb),
      .i_pprot  (i_pprot),
      .o_prdata (o_prdata),
      .o_pready (o_pready),
      .o_pslverr(o_pslverr),
      .o_arid   (o_arid),
      .o_araddr (o_araddr),
      .o_arlen  (o_arlen),
      .o_arsize (o_arsize),
      .o_arburst(o_arburst),
      .o_arlock (o_arlock),
      .o_arcache(o_arcache),
      .o_arprot (o_arprot),
      .o_arvalid(o_arvalid),
      .i_arready(i_arready),
      .i_rid    (i_rid),
      .i_rdata  (i_rdata),
      .i_rresp  (i_rresp),
      .i_rlast  (i_rlast),
      .i_rvalid (i_rvalid),
      .o_rready (o_rready),
      .o_awid   (o_awid),
      .o_awaddr (o_awaddr),
      .o_awlen  (o_awlen),
      .o_awsize (o_awsize),
      .o_awburst(o_awburst),
      .o_awlock (o_awlock),
      .o_awcache(o_awcache),
      .o_awprot (o_awprot),
      .o_awvalid(o_awvalid),
      .i_awready(i_awready),
      .o_wdata  (o_wdata),
      .o_wstrb  (o_wstrb),
      .o_wlast  (o_wlast),
      .o_wvalid (o_wvalid),
      .i_wready (i_wready),
      .i_bid    (i_bid),
      .i_bresp  (i_bresp),
      .i_bvalid (i_bvalid),
      .o_bready (o_bready),
      .o_irq    (o_irq)
  );

  // The error tests of the testbench reach into wfec_iter and wfec_dma by name. These stand-ins
  // let the testbench elaborate around the netlist. The gate-level run never starts those tests.
  wfec_gls_iter_probe u_iter ();
  wfec_gls_dma_probe u_dma ();

endmodule

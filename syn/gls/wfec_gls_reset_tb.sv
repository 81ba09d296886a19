module wfec_gls_reset_tb;
  import wfec_pkg::*;

  localparam int unsigned RESET_CYCLES = 16;
  localparam int unsigned CHECK_CYCLES = 64;

  logic i_clk;
  logic i_rst_n;
  logic i_psel;
  logic i_penable;
  logic i_pwrite;
  logic [APB_AW-1:0] i_paddr;
  logic [APB_DW-1:0] i_pwdata;
  logic [3:0] i_pstrb;
  logic [2:0] i_pprot;
  logic [APB_DW-1:0] o_prdata;
  logic o_pready;
  logic o_pslverr;
  logic [AXI_IDW-1:0] o_arid;
  logic [AXI_AW-1:0] o_araddr;
  logic [7:0] o_arlen;
  logic [2:0] o_arsize;
  logic [1:0] o_arburst;
  logic o_arlock;
  logic [3:0] o_arcache;
  logic [2:0] o_arprot;
  logic o_arvalid;
  logic i_arready;
  logic [AXI_IDW-1:0] i_rid;
  logic [AXI_DW-1:0] i_rdata;
  logic [1:0] i_rresp;
  logic i_rlast;
  logic i_rvalid;
  logic o_rready;
  logic [AXI_IDW-1:0] o_awid;
  logic [AXI_AW-1:0] o_awaddr;
  logic [7:0] o_awlen;
  logic [2:0] o_awsize;
  logic [1:0] o_awburst;
  logic o_awlock;
  logic [3:0] o_awcache;
  logic [2:0] o_awprot;
  logic o_awvalid;
  logic i_awready;
  logic [AXI_DW-1:0] o_wdata;
  logic [AXI_SW-1:0] o_wstrb;
  logic o_wlast;
  logic o_wvalid;
  logic i_wready;
  logic [AXI_IDW-1:0] i_bid;
  logic [1:0] i_bresp;
  logic i_bvalid;
  logic o_bready;
  logic o_irq;

  int unsigned unknown;

  wfec_top u_dut (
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

  initial begin
    i_clk = 1'b0;
    forever #5 i_clk = !i_clk;
  end

  // idle bus, every input known
  initial begin
    i_psel = '0;
    i_penable = '0;
    i_pwrite = '0;
    i_paddr = '0;
    i_pwdata = '0;
    i_pstrb = '0;
    i_pprot = '0;
    i_arready = '0;
    i_rid = '0;
    i_rdata = '0;
    i_rresp = '0;
    i_rlast = '0;
    i_rvalid = '0;
    i_awready = '0;
    i_wready = '0;
    i_bid = '0;
    i_bresp = '0;
    i_bvalid = '0;
  end

  task automatic check_known(input int unsigned cycle);
    logic [7:0] control;
    control = {o_irq, o_arvalid, o_rready, o_awvalid, o_wvalid, o_bready, o_pready, o_pslverr};
    if ($isunknown(control)) begin
      $display("ERROR cycle %0d after reset: o_irq o_arvalid o_rready o_awvalid o_wvalid o_bready o_pready o_pslverr = %b",
               cycle, control);
      unknown++;
    end
  endtask

  // every flop starts at x, which the synchronous reset must clear
  initial begin
    unknown = 0;
    i_rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge i_clk);
    #1 i_rst_n = 1'b1;
    for (int unsigned cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      @(negedge i_clk);
      check_known(cycle);
    end
    if (unknown == 0) begin
      $display("RESULT PASS control outputs known for %0d cycles after reset", CHECK_CYCLES);
    end else begin
      $display("RESULT FAIL control outputs unknown in %0d cycles", unknown);
    end
    $finish;
  end

endmodule

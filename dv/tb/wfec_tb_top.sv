module wfec_tb_top;
  import wfec_pkg::*;
  import wfec_tb_pkg::*;

  localparam int unsigned RESET_CYCLES = 8;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic irq;

  always #5 clk = ~clk;

  // the count moves on the falling edge, so every rising-edge process reads one value
  always @(negedge clk) cycle = cycle + 1;

  // buses
  wfec_tb_apb_if apb (
      .i_clk  (clk),
      .i_rst_n(rst_n)
  );

  logic [AXI_IDW-1:0] arid;
  logic [ AXI_AW-1:0] araddr;
  logic [        7:0] arlen;
  logic [        2:0] arsize;
  logic [        1:0] arburst;
  logic               arlock;
  logic [        3:0] arcache;
  logic [        2:0] arprot;
  logic               arvalid;
  logic               arready;
  logic [AXI_IDW-1:0] rid;
  logic [ AXI_DW-1:0] rdata;
  logic [        1:0] rresp;
  logic               rlast;
  logic               rvalid;
  logic               rready;
  logic [AXI_IDW-1:0] awid;
  logic [ AXI_AW-1:0] awaddr;
  logic [        7:0] awlen;
  logic [        2:0] awsize;
  logic [        1:0] awburst;
  logic               awlock;
  logic [        3:0] awcache;
  logic [        2:0] awprot;
  logic               awvalid;
  logic               awready;
  logic [ AXI_DW-1:0] wdata;
  logic [ AXI_SW-1:0] wstrb;
  logic               wlast;
  logic               wvalid;
  logic               wready;
  logic [AXI_IDW-1:0] bid;
  logic [        1:0] bresp;
  logic               bvalid;
  logic               bready;

  wfec_top u_dut (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_psel   (apb.psel),
      .i_penable(apb.penable),
      .i_pwrite (apb.pwrite),
      .i_paddr  (apb.paddr),
      .i_pwdata (apb.pwdata),
      .i_pstrb  (apb.pstrb),
      .i_pprot  (apb.pprot),
      .o_prdata (apb.prdata),
      .o_pready (apb.pready),
      .o_pslverr(apb.pslverr),
      .o_arid   (arid),
      .o_araddr (araddr),
      .o_arlen  (arlen),
      .o_arsize (arsize),
      .o_arburst(arburst),
      .o_arlock (arlock),
      .o_arcache(arcache),
      .o_arprot (arprot),
      .o_arvalid(arvalid),
      .i_arready(arready),
      .i_rid    (rid),
      .i_rdata  (rdata),
      .i_rresp  (rresp),
      .i_rlast  (rlast),
      .i_rvalid (rvalid),
      .o_rready (rready),
      .o_awid   (awid),
      .o_awaddr (awaddr),
      .o_awlen  (awlen),
      .o_awsize (awsize),
      .o_awburst(awburst),
      .o_awlock (awlock),
      .o_awcache(awcache),
      .o_awprot (awprot),
      .o_awvalid(awvalid),
      .i_awready(awready),
      .o_wdata  (wdata),
      .o_wstrb  (wstrb),
      .o_wlast  (wlast),
      .o_wvalid (wvalid),
      .i_wready (wready),
      .i_bid    (bid),
      .i_bresp  (bresp),
      .i_bvalid (bvalid),
      .o_bready (bready),
      .o_irq    (irq)
  );

  wfec_tb_axi_mem u_axi (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_arid   (arid),
      .i_araddr (araddr),
      .i_arlen  (arlen),
      .i_arsize (arsize),
      .i_arburst(arburst),
      .i_arlock (arlock),
      .i_arcache(arcache),
      .i_arprot (arprot),
      .i_arvalid(arvalid),
      .o_arready(arready),
      .o_rid    (rid),
      .o_rdata  (rdata),
      .o_rresp  (rresp),
      .o_rlast  (rlast),
      .o_rvalid (rvalid),
      .i_rready (rready),
      .i_awid   (awid),
      .i_awaddr (awaddr),
      .i_awlen  (awlen),
      .i_awsize (awsize),
      .i_awburst(awburst),
      .i_awlock (awlock),
      .i_awcache(awcache),
      .i_awprot (awprot),
      .i_awvalid(awvalid),
      .o_awready(awready),
      .i_wdata  (wdata),
      .i_wstrb  (wstrb),
      .i_wlast  (wlast),
      .i_wvalid (wvalid),
      .o_wready (wready),
      .o_bid    (bid),
      .o_bresp  (bresp),
      .o_bvalid (bvalid),
      .i_bready (bready)
  );

  wfec_tb_runner u_runner (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_irq  (irq),
      .apb    (apb)
  );

  wfec_tb_directed u_directed (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_irq  (irq),
      .apb    (apb)
  );

  // The gate-level build leaves the error tests out, because they read names inside the engine
  // that a netlist does not keep.
`ifndef WFEC_GLS
  wfec_tb_err u_err (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_irq  (irq),
      .apb    (apb)
  );
`endif

  // reset control
  bit reset_probe = 1'b0;

  // Holds an APB read open through the reset, when asked, so that a o_pready that ignores
  // the reset is seen. Ends with an ID read whose setup phase is the first cycle with
  // i_rst_n high, and checks that it completes after exactly one wait state.
  task automatic reset_engine(int unsigned cycles, bit probe);
    logic [APB_DW-1:0] data;
    bit err;
    @(posedge clk);
    rst_n <= 1'b0;
    apb.locked = 1'b0;
    apb.psel <= probe;
    apb.penable <= 1'b0;
    apb.pwrite <= 1'b0;
    apb.paddr <= REG_ID;
    apb.pstrb <= 4'b0000;
    @(posedge clk);
    apb.penable <= probe;
    reset_probe = probe;
    repeat (cycles) @(posedge clk);
    reset_probe = 1'b0;
    apb.psel <= 1'b0;
    apb.penable <= 1'b0;
    @(posedge clk);
    rst_n <= 1'b1;
    apb.access(1'b0, REG_ID, '0, 4'b0000, data, err, 1'b0);
    check(!apb.last_reset, "first access after reset was cut by a reset");
    check(!err, "first access after reset: unexpected o_pslverr");
    check_eq(data, ID_RESET, "ID read in the first cycle after reset");
    check_eq(apb.last_waits, 1, "wait states of the first access after reset");
  endtask

  // rules that hold for every test
  logic past_valid = 1'b0;
  always_ff @(posedge clk) past_valid <= 1'b1;

  apb_quiet_in_reset :
  assert property (@(posedge clk) past_valid && !rst_n && $past(
      !rst_n
  ) |-> !apb.pready && !apb.pslverr && apb.prdata == '0)
  else
    fail($sformatf(
         "APB in reset: o_pready %b o_pslverr %b o_prdata %h", apb.pready, apb.pslverr, apb.prdata
         ));

  irq_low_in_reset :
  assert property (@(posedge clk) past_valid && !rst_n && $past(!rst_n) |-> !irq)
  else fail("o_irq high in reset");

  // no error response outside the access phase
  always_ff @(posedge clk) begin
    if (rst_n && apb.psel && !apb.penable && apb.pready && apb.pslverr)
      fail("o_pslverr with o_pready in a setup phase");
    if (reset_probe && !rst_n) checks++;
  end

  // test selection and verdict
  string test_name = "";
  bit test_done = 1'b0;
  longint unsigned max_cycles = 2_000_000;

  initial begin
    string scenario_file;
    if (!$value$plusargs("test=%s", test_name)) test_name = "scenario";
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("verbose=%d", verbose));
    void'($value$plusargs("error_limit=%d", error_limit));

    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    if (test_name == "scenario") begin
      if (!$value$plusargs("scn=%s", scenario_file)) begin
        fail("+scn=FILE is missing");
      end else begin
        test_name = {"scenario ", scenario_file};
        u_runner.run_file(scenario_file);
      end
    end else if (test_name.len() > 12 && test_name.substr(0, 11) == "builtin_err_") begin
`ifdef WFEC_GLS
      $fatal(1, "ERROR %s is an error test, which cannot run on a gate-level netlist", test_name);
`else
      u_err.run(test_name);
`endif
    end else begin
      u_directed.run(test_name);
    end
    test_done = 1'b1;
    $finish;
  end

  always @(posedge clk) begin
    if (cycle >= max_cycles) begin
      fail($sformatf("watchdog: test still running after %0d cycles", max_cycles));
      $finish;
    end
  end

  final begin
    if (!test_done) fail("test did not run to its end");
    if (checks == 0) fail("test made no checks");
    if (errors == 0) $display("RESULT PASS %s (%0d checks, %0d cycles)", test_name, checks, cycle);
    else
      $display(
          "RESULT FAIL %s (%0d errors, %0d checks, %0d cycles)", test_name, errors, checks, cycle
      );
  end

endmodule

module wfec_dmd_dma_wr_hold
  import wfec_dmd_pkg::*;
(
    input logic                                            i_clk,
    input logic                                            i_rst_n,
    input logic                                            i_rpt_valid,
    input logic         [          AXI_AW-1:0]             i_rpt_addr,
    input logic         [RPT_BYTES/AXI_SW-1:0][AXI_DW-1:0] i_rpt_data,
    input logic                                            i_llr_valid,
    input dmd_wr_req_t                                     i_llr_req,
    input logic                                            i_beat_valid,
    input dmd_wr_beat_t                                    i_beat,
    input logic                                            i_awready,
    input logic                                            i_wready,
    input logic         [         AXI_IDW-1:0]             i_bid,
    input logic         [                 1:0]             i_bresp,
    input logic                                            i_bvalid
);

  wfec_dmd_dma_wr u_dut (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_rpt_valid     (i_rpt_valid),
      .i_rpt_addr      (i_rpt_addr),
      .i_rpt_data      (i_rpt_data),
      .o_rpt_ready     (),
      .o_rpt_resp_valid(),
      .o_rpt_resp_err  (),
      .i_llr_valid     (i_llr_valid),
      .i_llr_req       (i_llr_req),
      .o_llr_ready     (),
      .i_beat_valid    (i_beat_valid),
      .i_beat          (i_beat),
      .o_beat_ready    (),
      .o_llr_take      (),
      .o_llr_take_ch   (),
      .o_llr_take_last (),
      .o_resp_valid    (),
      .o_resp          (),
      .o_resp_parity   (),
      .o_awid          (),
      .o_awaddr        (),
      .o_awlen         (),
      .o_awsize        (),
      .o_awburst       (),
      .o_awlock        (),
      .o_awcache       (),
      .o_awprot        (),
      .o_awvalid       (),
      .i_awready       (i_awready),
      .o_wdata         (),
      .o_wstrb         (),
      .o_wlast         (),
      .o_wvalid        (),
      .i_wready        (i_wready),
      .i_bid           (i_bid),
      .i_bresp         (i_bresp),
      .i_bvalid        (i_bvalid),
      .o_bready        (),
      .o_idle          ()
  );

  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  // No write response without a burst waiting for one, the AXI rule that wfec_dmd_dma_wr
  // asserts as i_bvalid |-> !b_empty in every top-level test.
  always_comb begin
    if (init_r) assume (!i_rst_n);
    if (u_dut.b_empty) assume (!i_bvalid);
  end

  // The count of bursts out follows the response fifo. The last line is the claim: with
  // AXI_MAX_WR bursts out the response fifo is full, so the count term of hold never decides
  // it. WFEC_HOLD_CONTROL claims the same one burst earlier, which must fail.
`ifdef WFEC_HOLD_CONTROL
  localparam int unsigned LIMIT = AXI_MAX_WR - 1;
`else
  localparam int unsigned LIMIT = AXI_MAX_WR;
`endif

  always_comb begin
    if (!init_r) begin
      assert (32'(u_dut.b_count) <= AXI_MAX_WR);
      assert (32'(u_dut.out_r) == 32'(u_dut.b_count));
      assert (32'(u_dut.out_r) < LIMIT || u_dut.w_full || u_dut.b_full);
    end
  end

endmodule

module wfec_dmd_ctrl_halt
  import wfec_dmd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic              i_fatal,
    input logic [AXI_AW-1:0] i_fatal_addr,
    input logic [ PTR_W-1:0] i_desc_head,
    input logic [ PTR_W-1:0] i_rpt_tail,
    input logic              i_ring_restart,
    input logic              i_quiet,

    output logic              o_halted,
    output logic              o_flush,
    output logic              o_draining,
    output logic [      31:0] o_fatal_info,
    output logic [AXI_AW-1:0] o_fatal_addr
);

  logic halted_r, halted_nxt;
  logic draining_r, draining_nxt;
  dmd_fatal_e cause_r, cause_nxt;
  logic [PTR_W-1:0] rpt_ptr_r, rpt_ptr_nxt;
  logic [PTR_W-1:0] desc_ptr_r, desc_ptr_nxt;
  logic [AXI_AW-1:0] addr_r, addr_nxt;

  // only the first cause of a halt is kept
  assign o_flush = i_fatal && !halted_r;

  always_comb begin
    halted_nxt = halted_r;
    draining_nxt = draining_r;
    cause_nxt = cause_r;
    rpt_ptr_nxt = rpt_ptr_r;
    desc_ptr_nxt = desc_ptr_r;
    addr_nxt = addr_r;

    if (o_flush) begin
      halted_nxt = 1'b1;
      draining_nxt = 1'b1;
      cause_nxt = FATAL_RPT_WRITE;
      desc_ptr_nxt = i_desc_head;
      rpt_ptr_nxt = i_rpt_tail;
      addr_nxt = i_fatal_addr;
    end else if (draining_r && i_quiet) begin
      draining_nxt = 1'b0;
      rpt_ptr_nxt  = i_rpt_tail;
    end

    if (i_ring_restart) halted_nxt = 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      halted_r <= 1'b0;
      draining_r <= 1'b0;
      cause_r <= FATAL_NONE;
      rpt_ptr_r <= '0;
      desc_ptr_r <= '0;
      addr_r <= '0;
    end else begin
      halted_r <= halted_nxt;
      draining_r <= draining_nxt;
      cause_r <= cause_nxt;
      rpt_ptr_r <= rpt_ptr_nxt;
      desc_ptr_r <= desc_ptr_nxt;
      addr_r <= addr_nxt;
    end
  end

  always_comb begin
    o_fatal_info = '0;
    o_fatal_info[3:0] = cause_r;
    o_fatal_info[16:8] = rpt_ptr_r;
    o_fatal_info[28:20] = desc_ptr_r;
  end

  assign o_halted = halted_r;
  assign o_draining = draining_r;
  assign o_fatal_addr = addr_r;

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) draining_r |-> halted_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ring_restart |-> !draining_r);
`endif

endmodule

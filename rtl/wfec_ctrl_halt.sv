module wfec_ctrl_halt
  import wfec_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // causes
    input logic              i_cpl_fail,
    input logic [AXI_AW-1:0] i_cpl_addr,
    input logic              i_hang,
    input logic              i_quiet,
    input logic [ PTR_W-1:0] i_cpl_tail,
    input logic              i_restart,

    // state
    output logic                      o_halt_start,
    output logic                      o_halt_done,
    output logic                      o_halting,
    output logic                      o_halted,
    output fatal_cause_e              o_fatal_cause,
    output logic         [ PTR_W-1:0] o_fatal_ptr,
    output logic         [AXI_AW-1:0] o_fatal_addr
);

  logic halting_r, halting_nxt;
  logic halted_r, halted_nxt;
  fatal_cause_e fatal_cause_r, fatal_cause_nxt;
  logic [PTR_W-1:0] fatal_ptr_r, fatal_ptr_nxt;
  logic [AXI_AW-1:0] fatal_addr_r, fatal_addr_nxt;
  logic halt_start, halt_done;

  assign halt_start = !halting_r && !halted_r && (i_cpl_fail || i_hang);
  assign halt_done  = halting_r && i_quiet;

  always_comb begin
    halting_nxt = halting_r;
    halted_nxt = halted_r;
    fatal_cause_nxt = fatal_cause_r;
    fatal_ptr_nxt = fatal_ptr_r;
    fatal_addr_nxt = fatal_addr_r;

    // a hung slave may never let the halt drain, so the halt is reported when it starts
    if (halt_start) begin
      halting_nxt = 1'b1;
      if (i_cpl_fail) fatal_addr_nxt = i_cpl_addr;
      fatal_cause_nxt = i_cpl_fail ? FATAL_CPL_WRITE : FATAL_BUS_HANG;
      fatal_ptr_nxt   = i_cpl_tail;
    end
    if (halt_done) begin
      halting_nxt = 1'b0;
      halted_nxt = 1'b1;
      fatal_ptr_nxt = i_cpl_tail;
    end

    if (i_restart) halted_nxt = 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      halting_r <= 1'b0;
      halted_r <= 1'b0;
      fatal_cause_r <= FATAL_NONE;
      fatal_ptr_r <= '0;
      fatal_addr_r <= '0;
    end else begin
      halting_r <= halting_nxt;
      halted_r <= halted_nxt;
      fatal_cause_r <= fatal_cause_nxt;
      fatal_ptr_r <= fatal_ptr_nxt;
      fatal_addr_r <= fatal_addr_nxt;
    end
  end

  assign o_halt_start = halt_start;
  assign o_halt_done = halt_done;
  assign o_halting = halting_r;
  assign o_halted = halted_r;
  assign o_fatal_cause = fatal_cause_r;
  assign o_fatal_ptr = fatal_ptr_r;
  assign o_fatal_addr = fatal_addr_r;

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(halting_r && halted_r));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   halt_start |=> halting_r && fatal_cause_r != FATAL_NONE);

  c_fatal_halt :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) halt_start);
  c_fatal_cpl_write :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) halt_start && i_cpl_fail);
  c_fatal_bus_hang :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) halt_start && !i_cpl_fail);
  c_halt_drained :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) halt_done);
`endif

endmodule

interface wfec_tb_apb_if
  import wfec_pkg::*;
  import wfec_tb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n
);

  logic                         psel = 1'b0;
  logic                         penable = 1'b0;
  logic                         pwrite = 1'b0;
  logic            [APB_AW-1:0] paddr = '0;
  logic            [APB_DW-1:0] pwdata = '0;
  logic            [       3:0] pstrb = '0;
  logic            [       2:0] pprot = '0;
  logic            [APB_DW-1:0] prdata;
  logic                         pready;
  logic                         pslverr;

  // results of the last access
  bit                           locked = 1'b0;
  bit                           last_err = 1'b0;
  bit                           last_reset = 1'b0;
  int unsigned                  last_waits = 0;
  longint unsigned              last_cycle = 0;
  int unsigned                  wait_limit = 64;

  // An access that meets a reset ends without completing, and the bus returns to idle.
  // With sync = 0 the setup phase is driven in the current cycle, so the caller must be at a
  // clock edge.
  task automatic access (input bit write, input logic [APB_AW-1:0] addr,
                         input logic [APB_DW-1:0] wdata, input logic [3:0] strb,
                         output logic [APB_DW-1:0] rdata, output bit err, input bit sync = 1'b1,
                         input logic [2:0] prot = 3'b000);
    while (locked) @(posedge i_clk);
    locked = 1'b1;
    if (sync) @(posedge i_clk);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= addr;
    pwdata  <= write ? wdata : '0;
    pstrb   <= write ? strb : 4'b0000;
    pprot   <= prot;
    @(posedge i_clk);
    penable <= 1'b1;
    last_waits = 0;
    last_reset = 1'b0;
    forever begin
      @(posedge i_clk);
      if (!i_rst_n) begin
        last_reset = 1'b1;
        break;
      end
      if (pready) break;
      last_waits++;
      if (last_waits == wait_limit) begin
        fail($sformatf(
             "apb %s %h: no o_pready after %0d cycles", write ? "write" : "read", addr, wait_limit
             ));
        break;
      end
    end
    rdata      = prdata;
    err        = pslverr;
    last_err   = pslverr;
    last_cycle = cycle;
    psel    <= 1'b0;
    penable <= 1'b0;
    pwrite  <= 1'b0;
    pstrb   <= 4'b0000;
    locked = 1'b0;
  endtask

  task automatic write(input logic [APB_AW-1:0] addr, input logic [APB_DW-1:0] data,
                       output bit err);
    logic [APB_DW-1:0] unused;
    access (1'b1, addr, data, 4'b1111, unused, err);
  endtask

  task automatic read(input logic [APB_AW-1:0] addr, output logic [APB_DW-1:0] data,
                      output bit err);
    access (1'b0, addr, '0, 4'b0000, data, err);
  endtask

  // checked forms
  task automatic write_ok(input logic [APB_AW-1:0] addr, input logic [APB_DW-1:0] data);
    bit err;
    write(addr, data, err);
    check(!err, $sformatf("apb write %h = %h: unexpected o_pslverr", addr, data));
  endtask

  task automatic write_refused(input logic [APB_AW-1:0] addr, input logic [APB_DW-1:0] data,
                               input string why);
    bit err;
    write(addr, data, err);
    check(err, $sformatf("apb write %h = %h (%s): o_pslverr expected", addr, data, why));
  endtask

  task automatic read_ok(input logic [APB_AW-1:0] addr, output logic [APB_DW-1:0] data);
    bit err;
    read(addr, data, err);
    check(!err, $sformatf("apb read %h: unexpected o_pslverr", addr));
  endtask

  task automatic expect_reg(input logic [APB_AW-1:0] addr, input logic [APB_DW-1:0] exp,
                            input string what, input logic [APB_DW-1:0] mask = '1);
    logic [APB_DW-1:0] data;
    bit err;
    read(addr, data, err);
    check(!err, $sformatf("apb read %h (%s): unexpected o_pslverr", addr, what));
    check_eq(data & mask, exp & mask, $sformatf("%s (apb %h)", what, addr));
  endtask

endinterface

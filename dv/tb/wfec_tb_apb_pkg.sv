package wfec_tb_apb_pkg;
  import wfec_pkg::*;

  // Every test calls the interface's tasks through one object, so the access sequence is
  // compiled once. Verilator copies a module or interface task into each caller.
  class wfec_tb_apb;
    virtual wfec_tb_apb_if bus;

    function new(virtual wfec_tb_apb_if bus);
      this.bus = bus;
    endfunction

    task access(input bit write, input logic [APB_AW-1:0] addr, input logic [APB_DW-1:0] wdata,
                input logic [3:0] strb, output logic [APB_DW-1:0] rdata, output bit err,
                input bit sync = 1'b1, input logic [2:0] prot = 3'b000);
      bus.access(write, addr, wdata, strb, rdata, err, sync, prot);
    endtask

    task read(input logic [APB_AW-1:0] addr, output logic [APB_DW-1:0] data, output bit err);
      bus.read(addr, data, err);
    endtask

    task write_ok(input logic [APB_AW-1:0] addr, input logic [APB_DW-1:0] data);
      bus.write_ok(addr, data);
    endtask

    task write_refused(input logic [APB_AW-1:0] addr, input logic [APB_DW-1:0] data,
                       input string why);
      bus.write_refused(addr, data, why);
    endtask

    task read_ok(input logic [APB_AW-1:0] addr, output logic [APB_DW-1:0] data);
      bus.read_ok(addr, data);
    endtask

    task expect_reg(input logic [APB_AW-1:0] addr, input logic [APB_DW-1:0] exp,
                    input string what, input logic [APB_DW-1:0] mask = '1);
      bus.expect_reg(addr, exp, what, mask);
    endtask
  endclass

endpackage

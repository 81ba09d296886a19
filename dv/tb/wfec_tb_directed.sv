module wfec_tb_directed
  import wfec_pkg::*;
  import wfec_tb_pkg::*;
  import wfec_tb_apb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_irq,
    wfec_tb_apb_if apb
);

  localparam logic [31:0] DESC_BASE = 32'h1000_0000;
  localparam logic [31:0] CPL_BASE = 32'h1010_0000;
  localparam int unsigned POLL_LIMIT = 2000;

  // more values of the interface specification, written out
  localparam logic [2:0] OPCODE_TC_DEC = 3'd0;
  localparam logic [2:0] OPCODE_TC_ENC = 3'd2;
  localparam logic [1:0] CRC_LEN_16 = 2'd1;

  wfec_tb_rng rng = new(7);
  int unsigned ring_log2 = RING_MAX_LOG2;
  logic [PTR_W-1:0] desc_tail = '0;
  logic [2:0] posted_opcode[int];

  `include "wfec_tb_directed_firmware.svh"
  `include "wfec_tb_directed_regs.svh"
  `include "wfec_tb_directed_ring.svh"
  `include "wfec_tb_directed_irq.svh"
  `include "wfec_tb_directed_admit.svh"

  task automatic run(string name);
    wfec_tb_directed_regs  regs;
    wfec_tb_directed_ring  ring;
    wfec_tb_directed_irq   irq;
    wfec_tb_directed_admit admit;
    regs  = new;
    ring  = new;
    irq   = new;
    admit = new;
    case (name)
      "builtin_regs":  regs.test_regs();
      "builtin_ring":  ring.test_ring();
      "builtin_irq":   irq.test_irq();
      "builtin_fatal": irq.test_fatal();
      "builtin_reset": regs.test_reset();
      "builtin_admit": admit.test_admit();
      default:         fail($sformatf("unknown test %s", name));
    endcase
  endtask

endmodule

module wfec_ram_sp #(
    parameter int unsigned DEPTH  = 256,
    parameter int unsigned UNITS  = 1,
    parameter int unsigned UNIT_W = 8,
    parameter int unsigned AW     = $clog2(DEPTH)
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic                    i_en,
    input  logic                    i_we,
    input  logic [          AW-1:0] i_addr,
    input  logic [       UNITS-1:0] i_wmask,
    input  logic [UNITS*UNIT_W-1:0] i_wdata,
    input  logic                    i_inject,
    output logic [UNITS*UNIT_W-1:0] o_rdata,
    output logic [       UNITS-1:0] o_rerr
);

  localparam int unsigned EW = UNIT_W + 1;

`ifdef WFEC_SRAM_MACROS
  // arrays above this size go to SRAM macros
  localparam int unsigned FLOP_BITS_MAX = 4096;
  localparam bit USE_MACRO = DEPTH * UNITS * EW > FLOP_BITS_MAX;
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  logic [UNITS-1:0]         unit_we;
  logic [UNITS-1:0][EW-1:0] word;
  logic [UNITS-1:0][EW-1:0] flop_q;

  wfec_ram_tile #(
      .DEPTH (DEPTH),
      .UNITS (UNITS),
      .UNIT_W(UNIT_W),
      .PORTS (1),
      .MACRO (USE_MACRO)
  ) u_tile (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_we     (i_en && i_we),
      .i_waddr  (i_addr),
      .i_wmask  (i_wmask),
      .i_wdata  (i_wdata),
      .i_inject (i_inject),
      .i_re     (i_en && !i_we),
      .i_raddr  (i_addr),
      .o_rdata  (o_rdata),
      .o_rerr   (o_rerr),
      .o_unit_we(unit_we),
      .o_word   (word),
      .i_flop_q (flop_q)
  );

  if (USE_MACRO) begin : g_macro
    logic unused_write;
    assign unused_write = ^{unit_we, word};
    assign flop_q = '0;
  end else begin : g_flops
    logic [UNITS-1:0][EW-1:0] mem[DEPTH];

    always_ff @(posedge i_clk) begin
      for (int u = 0; u < UNITS; u++) begin
        if (unit_we[u]) begin
          mem[i_addr][u] <= word[u];
        end
      end
      if (i_en && !i_we) begin
        flop_q <= mem[i_addr];
      end
    end
  end

endmodule

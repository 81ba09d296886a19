module wfec_ram_2p #(
    parameter int unsigned DEPTH       = 256,
    parameter int unsigned UNITS       = 1,
    parameter int unsigned UNIT_W      = 8,
    parameter bit          WRITE_WHOLE = 1'b0,
    parameter int unsigned AW          = $clog2(DEPTH)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                    i_we,
    input logic [          AW-1:0] i_waddr,
    input logic [       UNITS-1:0] i_wmask,
    input logic [UNITS*UNIT_W-1:0] i_wdata,
    input logic                    i_inject,

    input  logic                    i_re,
    input  logic [          AW-1:0] i_raddr,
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

  // WRITE_WHOLE admits macros without bit mask, for an instance that writes every unit
  wfec_ram_tile #(
      .DEPTH      (DEPTH),
      .UNITS      (UNITS),
      .UNIT_W     (UNIT_W),
      .PORTS      (2),
      .MACRO      (USE_MACRO),
      .WRITE_WHOLE(WRITE_WHOLE)
  ) u_tile (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_we     (i_we),
      .i_waddr  (i_waddr),
      .i_wmask  (i_wmask),
      .i_wdata  (i_wdata),
      .i_inject (i_inject),
      .i_re     (i_re),
      .i_raddr  (i_raddr),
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
          mem[i_waddr][u] <= word[u];
        end
      end
      if (i_re) begin
        flop_q <= mem[i_raddr];
      end
    end
  end

endmodule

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

  logic [UNITS-1:0][EW-1:0] mem[DEPTH];
  logic [UNITS-1:0][EW-1:0] array_q;
  logic [UNITS-1:0][EW-1:0] out_r;

  // array with one parity bit per write unit
  always_ff @(posedge i_clk) begin
    if (i_en && i_we) begin
      for (int u = 0; u < UNITS; u++) begin
        if (i_wmask[u]) begin
          mem[i_addr][u] <= {
            (^i_wdata[u*UNIT_W+:UNIT_W]) ^ i_inject, i_wdata[u*UNIT_W+:UNIT_W]
          };
        end
      end
    end
    if (i_en && !i_we) begin
      array_q <= mem[i_addr];
    end
  end

  // output register, as behind a macro
  always_ff @(posedge i_clk) begin
    out_r <= array_q;
  end

  always_comb begin
    for (int u = 0; u < UNITS; u++) begin
      o_rdata[u*UNIT_W+:UNIT_W] = out_r[u][UNIT_W-1:0];
      o_rerr[u] = ^out_r[u];
    end
  end

`ifndef SYNTHESIS
  // no write to an address past the end
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_en |-> 32'(i_addr) < DEPTH);
`endif

endmodule

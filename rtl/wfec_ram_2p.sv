module wfec_ram_2p #(
    parameter int unsigned DEPTH  = 256,
    parameter int unsigned UNITS  = 1,
    parameter int unsigned UNIT_W = 8,
    parameter int unsigned AW     = $clog2(DEPTH)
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

  logic [UNITS-1:0][EW-1:0] mem[DEPTH];
  logic [UNITS-1:0][EW-1:0] array_q;
  logic [UNITS-1:0][EW-1:0] out_r;

  always_ff @(posedge i_clk) begin
    if (i_we) begin
      for (int u = 0; u < UNITS; u++) begin
        if (i_wmask[u]) begin
          mem[i_waddr][u] <= {
            (^i_wdata[u*UNIT_W+:UNIT_W]) ^ i_inject, i_wdata[u*UNIT_W+:UNIT_W]
          };
        end
      end
    end
    if (i_re) begin
      array_q <= mem[i_raddr];
    end
  end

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
  // the macro leaves a read of the address being written undefined
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_re && i_we && i_raddr == i_waddr));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_re |-> 32'(i_raddr) < DEPTH);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_we |-> 32'(i_waddr) < DEPTH);
`endif

endmodule

module wfec_dma_fifo #(
    parameter int unsigned WIDTH  = 64,
    parameter int unsigned DEPTH  = 16,
    parameter int unsigned UNIT_W = 32,
    parameter int unsigned CW     = $clog2(DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,

    input  logic             i_push,
    input  logic [WIDTH-1:0] i_wdata,
    input  logic             i_inject,
    input  logic             i_pop,
    output logic [WIDTH-1:0] o_rdata,
    output logic             o_rerr,
    output logic             o_empty,
    output logic             o_full,
    output logic [   CW-1:0] o_count
);

  localparam int unsigned UNITS = WIDTH / UNIT_W;

  logic [UNITS-1:0] wparity;
  logic [UNITS-1:0] rparity;
  logic [UNITS-1:0] bad;

  // one even parity bit per unit, inverted while an injection is armed
  always_comb begin
    for (int u = 0; u < UNITS; u++) begin
      wparity[u] = (^i_wdata[u*UNIT_W+:UNIT_W]) ^ i_inject;
    end
  end

  wfec_fifo #(
      .WIDTH(WIDTH + UNITS),
      .DEPTH(DEPTH)
  ) u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_clear),
      .i_push (i_push),
      .i_wdata({wparity, i_wdata}),
      .i_pop  (i_pop),
      .o_rdata({rparity, o_rdata}),
      .o_empty(o_empty),
      .o_full (o_full),
      .o_count(o_count)
  );

  // checked at the head, so the word is judged before it leaves
  always_comb begin
    for (int u = 0; u < UNITS; u++) begin
      bad[u] = rparity[u] ^ (^o_rdata[u*UNIT_W+:UNIT_W]);
    end
  end

  assign o_rerr = !o_empty && (bad != '0);

`ifndef SYNTHESIS
  // a clean word pushed into an empty buffer reads back clean
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_push && !i_inject && o_empty && !i_clear |=> !o_rerr);
`endif

  if (WIDTH % UNIT_W != 0) begin : g_unit_check
    $error("wfec_dma_fifo WIDTH must be a multiple of UNIT_W");
  end

endmodule

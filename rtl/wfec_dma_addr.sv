module wfec_dma_addr
  import wfec_pkg::*;
#(
    parameter int unsigned CLIENTS = 3,
    parameter int unsigned LEN_W   = $clog2(AXI_MAX_BEATS),
    parameter int unsigned CLI_W   = CLIENTS > 1 ? $clog2(CLIENTS) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // bursts offered by the clients
    input  logic [CLIENTS-1:0]             i_valid,
    input  logic [CLIENTS-1:0][AXI_AW-1:0] i_addr,
    input  logic [CLIENTS-1:0][ LEN_W-1:0] i_len,
    input  logic                           i_hold,
    output logic [CLIENTS-1:0]             o_take,
    output logic                           o_issue,
    output logic [  CLI_W-1:0]             o_grant,

    // axi address channel, read or write
    output logic [AXI_IDW-1:0] o_id,
    output logic [ AXI_AW-1:0] o_addr,
    output logic [        7:0] o_len,
    output logic [        2:0] o_size,
    output logic [        1:0] o_burst,
    output logic               o_lock,
    output logic [        3:0] o_cache,
    output logic [        2:0] o_prot,
    output logic               o_valid,
    input  logic               i_ready
);

  localparam logic [2:0] SIZE_8 = 3'd3;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [3:0] CACHE_MOD = 4'b0010;
  localparam logic [2:0] PROT_NS = 3'b010;

  logic valid_r;
  logic [CLI_W-1:0] last_r;
  logic [AXI_AW-1:0] addr_r;
  logic [LEN_W-1:0] len_r;
  logic free;

  // round robin, the client after the last winner goes first
  function automatic logic [CLI_W-1:0] rr_pick(input logic [CLIENTS-1:0] req,
                                               input logic [CLI_W-1:0] last);
    logic [CLI_W:0] slot;
    rr_pick = last;
    for (int step = CLIENTS; step >= 1; step--) begin
      slot = {1'b0, last} + (CLI_W + 1)'(step);
      if (slot >= (CLI_W + 1)'(CLIENTS)) slot = slot - (CLI_W + 1)'(CLIENTS);
      if (req[slot[CLI_W-1:0]]) rr_pick = slot[CLI_W-1:0];
    end
  endfunction

  assign free    = !valid_r || i_ready;
  assign o_issue = (i_valid != '0) && free && !i_hold;
  assign o_grant = rr_pick(i_valid, last_r);

  always_comb begin
    o_take = '0;
    o_take[o_grant] = o_issue;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
      last_r  <= '0;
    end else begin
      if (o_issue) begin
        valid_r <= 1'b1;
        last_r  <= o_grant;
      end else if (i_ready) begin
        valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_issue) begin
      addr_r <= i_addr[o_grant];
      len_r  <= i_len[o_grant];
    end
  end

  // incrementing 8-byte bursts, modifiable, non-secure data
  assign o_id    = '0;
  assign o_addr  = addr_r;
  assign o_len   = 8'(len_r);
  assign o_size  = SIZE_8;
  assign o_burst = BURST_INCR;
  assign o_lock  = 1'b0;
  assign o_cache = CACHE_MOD;
  assign o_prot  = PROT_NS;
  assign o_valid = valid_r;

`ifndef SYNTHESIS
  localparam int unsigned BEAT_LSB = $clog2(AXI_SW);
  localparam int unsigned PAGE_BYTES = 4096;
  localparam int unsigned PAGE_W = $clog2(PAGE_BYTES);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_issue |-> i_valid[o_grant]);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_valid && !i_ready |=> o_valid && $stable(
      {o_addr, o_len}
  ));

  // no burst crosses a 128-byte, and so no 4 KB, boundary
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_valid |-> 32'(o_addr[BEAT_LSB+:LEN_W]) + 32'(o_len) < AXI_MAX_BEATS);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_valid |-> 32'(o_addr[PAGE_W-1:0]) + AXI_SW * (32'(o_len) + 1) <= PAGE_BYTES);
`endif

endmodule

module wfec_dma_split
  import wfec_pkg::*;
#(
    parameter int unsigned LEN_W = $clog2(AXI_MAX_BEATS)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic     i_load,
    input dma_req_t i_req,
    input logic     i_take,
    input logic     i_stop,

    output logic              o_busy,
    output logic [AXI_AW-1:0] o_addr,
    output logic [ LEN_W-1:0] o_len,
    output logic              o_final
);

  localparam int unsigned BEAT_LSB = $clog2(AXI_SW);
  localparam int unsigned BURST_W = LEN_W + 1;
  localparam int unsigned BEAT_W = BYTES_W - BEAT_LSB + 1;

  logic [AXI_AW-1:0] addr_r, addr_nxt;
  logic [BEAT_W-1:0] left_r, left_nxt;
  logic [ BEAT_W-1:0] req_beats;
  logic [BURST_W-1:0] room;
  logic [BURST_W-1:0] beats;

  assign req_beats = BEAT_W'((32'(i_req.bytes) + AXI_SW - 1) >> BEAT_LSB);

  // beats up to the next 128-byte boundary
  assign room = BURST_W'(AXI_MAX_BEATS) - BURST_W'(addr_r[BEAT_LSB+:LEN_W]);
  assign o_final = left_r <= BEAT_W'(room);
  assign beats = o_final ? left_r[BURST_W-1:0] : room;

  assign o_busy = left_r != '0;
  assign o_addr = addr_r;
  assign o_len = LEN_W'(beats - BURST_W'(1));

  // stop wins over a load in the same cycle, so a flushed request issues nothing
  always_comb begin
    addr_nxt = addr_r;
    left_nxt = left_r;
    if (i_take) begin
      addr_nxt = addr_r + (AXI_AW'(beats) << BEAT_LSB);
      left_nxt = left_r - BEAT_W'(beats);
    end
    if (i_load) begin
      addr_nxt = i_req.addr;
      left_nxt = req_beats;
    end
    if (i_stop) left_nxt = '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      addr_r <= '0;
      left_r <= '0;
    end else begin
      addr_r <= addr_nxt;
      left_r <= left_nxt;
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> o_busy && !i_load);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load |-> !o_busy);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_load |-> i_req.addr[BEAT_LSB-1:0] == '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_busy |-> 32'(addr_r[BEAT_LSB+:LEN_W]) + 32'(o_len) < AXI_MAX_BEATS);
`endif

endmodule

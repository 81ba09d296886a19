module wfec_ratedm_raw
  import wfec_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic           i_start,
    input  logic           i_turbo,
    input  logic [    4:0] i_filler,
    input  logic [M_W-1:0] i_m,
    input  logic [K_W-1:0] i_k,
    input  logic           i_stop,
    output logic           o_done,

    // raw bytes, information bit i in bit i mod 64 of beat i div 64
    input  logic              i_beat_valid,
    input  logic [AXI_DW-1:0] i_beat,
    output logic              o_beat_ready,

    output llr_lane_req_t o_req
);

  localparam int unsigned LO_W = $clog2(WORD_ENTRIES);
  localparam int unsigned CNT_W = LO_W + 1;
  localparam int unsigned HOLD = 2 * AXI_DW;
  localparam int unsigned HOLD_W = $clog2(HOLD + 1);

  logic active_r;
  logic [WADDR_W-1:0] last_word_r;
  logic [CNT_W-1:0] tail_r;
  logic [1:0] last_lane_r;
  logic [K_W-1:0] bits_left_r, bits_left_nxt;
  logic [HOLD-1:0] hold_r, hold_nxt;
  logic [HOLD_W-1:0] count_r, count_nxt;
  logic [1:0] lane_r, lane_nxt;
  logic [WADDR_W-1:0] word_r, word_nxt;
  logic done_r, done_nxt;
  logic [CNT_W-1:0] need;
  logic write;
  logic take;
  logic [HOLD_W-1:0] take_bits;
  logic [HOLD_W-1:0] kept;

  function automatic logic [CNT_W-1:0] word_tail(input logic [LO_W-1:0] low);
    return (low == '0) ? CNT_W'(WORD_ENTRIES) : CNT_W'(low);
  endfunction

  // job shape
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_word_r <= '0;
      tail_r      <= '0;
      last_lane_r <= '0;
    end else if (i_start) begin
      if (i_turbo) begin
        last_word_r <= WADDR_W'((i_m - M_W'(1)) >> LO_W);
        tail_r      <= word_tail(i_m[LO_W-1:0]);
        last_lane_r <= 2'(LANES - 1);
      end else begin
        last_word_r <= WADDR_W'((i_k - K_W'(1)) >> LO_W);
        tail_r      <= word_tail(i_k[LO_W-1:0]);
        last_lane_r <= '0;
      end
    end
  end

  // One word of one lane per write, once enough bits are held. A stop ends the job, and the LLR
  // buffer withdraws a write of its cycle: the stop comes late, and nothing held is read after it.
  assign need = (word_r == last_word_r) ? tail_r : CNT_W'(WORD_ENTRIES);
  assign write = active_r && (count_r >= HOLD_W'(need));

  assign o_beat_ready = active_r && (bits_left_r != '0) && (count_r <= HOLD_W'(AXI_DW));
  assign take = o_beat_ready && i_beat_valid;
  assign take_bits = (bits_left_r >= K_W'(AXI_DW)) ? HOLD_W'(AXI_DW) : HOLD_W'(bits_left_r);
  assign kept = count_r - (write ? HOLD_W'(need) : '0);

  always_comb begin
    hold_nxt      = hold_r;
    count_nxt     = count_r;
    bits_left_nxt = bits_left_r;
    lane_nxt      = lane_r;
    word_nxt      = word_r;
    done_nxt      = 1'b0;
    if (write) begin
      hold_nxt = hold_r >> need;
      if (word_r != last_word_r) begin
        word_nxt = word_r + WADDR_W'(1);
      end else begin
        word_nxt = '0;
        lane_nxt = lane_r + 2'd1;
        done_nxt = (lane_r == last_lane_r) && !i_stop;
      end
    end
    count_nxt = kept;

    // bits past k in the last beat land above the count and are never read
    if (take) begin
      hold_nxt      = hold_nxt | (HOLD'(i_beat) << kept);
      count_nxt     = kept + take_bits;
      bits_left_nxt = bits_left_r - K_W'(take_bits);
    end
    // turbo blocks start with their f filler zeros already held
    if (i_start) begin
      hold_nxt      = '0;
      count_nxt     = i_turbo ? HOLD_W'(i_filler) : '0;
      bits_left_nxt = i_k;
      lane_nxt      = '0;
      word_nxt      = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r    <= 1'b0;
      hold_r      <= '0;
      count_r     <= '0;
      bits_left_r <= '0;
      lane_r      <= '0;
      word_r      <= '0;
      done_r      <= 1'b0;
    end else begin
      if (i_start) active_r <= 1'b1;
      else if (done_nxt || i_stop) active_r <= 1'b0;
      hold_r      <= hold_nxt;
      count_r     <= count_nxt;
      bits_left_r <= bits_left_nxt;
      lane_r      <= lane_nxt;
      word_r      <= word_nxt;
      done_r      <= done_nxt;
    end
  end

  assign o_done = done_r;

  always_comb begin
    o_req = '0;
    if (write) begin
      o_req.en   = 1'b1;
      o_req.we   = 1'b1;
      o_req.addr = word_r;
      o_req.lane = lane_r;
      for (int x = 0; x < WORD_ENTRIES; x++) begin
        o_req.wmask[x] = CNT_W'(x) < need;
        o_req.wdata[x] = LLR_W'(hold_r[x]);
      end
    end
  end

`ifndef SYNTHESIS
  wfec_ratedm_raw_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count_r) <= HOLD);

  // the stream ends exactly at the last word
  wfec_ratedm_raw_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      done_nxt |-> (bits_left_r == '0) && (kept == '0) && !take);
`endif

endmodule

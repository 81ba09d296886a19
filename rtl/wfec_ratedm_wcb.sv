module wfec_ratedm_wcb
  import wfec_pkg::*;
#(
    parameter int unsigned SLOTS = 8,
    parameter int unsigned KEY_W = 1 + 2 + WADDR_W
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic i_clear,
    input logic i_stop,

    // group of slots, key is {rmw, lane, word}
    input  logic                        i_grp_valid,
    input  logic                        i_grp_fresh,
    input  logic [SLOTS-1:0]            i_sel,
    input  logic [SLOTS-1:0][KEY_W-1:0] i_key,
    input  logic [SLOTS-1:0][      2:0] i_entry,
    input  logic [SLOTS-1:0][LLR_W-1:0] i_value,
    output logic                        o_done,

    input  logic i_flush_buf,
    output logic o_buf_valid,
    output logic o_idle,

    output llr_lane_req_t o_req,
    input  llr_rsp_t i_rsp,
    output logic     o_parity_err
);

  localparam int unsigned QDEPTH = 2;
  localparam int unsigned SLICE_W = KEY_W + WORD_ENTRIES * LLR_W + WORD_ENTRIES;

  typedef struct packed {
    logic [KEY_W-1:0] key;
    logic [WORD_ENTRIES-1:0][LLR_W-1:0] data;
    logic [WORD_ENTRIES-1:0] mask;
  } slice_t;

  logic [SLOTS-1:0] rest_r, rest_nxt;
  slice_t buf_r, buf_nxt;
  logic buf_valid_r, buf_valid_nxt;
  slice_t merged;
  slice_t opened;
  logic [SLOTS-1:0] pending;
  logic [SLOTS-1:0] match;
  logic [SLOTS-1:0] other;
  logic [SLOTS-1:0] same_new;
  logic [KEY_W-1:0] new_key;
  logic push;
  slice_t push_slice;

  logic q_pop;
  logic q_empty;
  logic q_full;
  slice_t q_head;
  logic [$clog2(QDEPTH+1)-1:0] q_count;

  // reads of a read-modify-write in flight, the response comes with the last stage
  localparam int unsigned RD_LAST = LLR_PORT_RD_LAT - 1;
  logic [LLR_PORT_RD_LAT-1:0] rd_valid_r;
  slice_t [LLR_PORT_RD_LAT-1:0] rd_r;
  slice_t rd_last;
  logic rd_last_valid;
  logic head_rmw;
  logic [1:0] rd_lane;
  logic [WORD_ENTRIES-1:0] rd_err;

  // merge slots that continue the open slice
  always_comb begin
    pending = i_grp_fresh ? i_sel : rest_r;
    if (!i_grp_valid) pending = '0;
    merged = buf_r;
    for (int i = 0; i < SLOTS; i++) begin
      match[i] = pending[i] && buf_valid_r && (i_key[i] == buf_r.key);
      if (match[i]) begin
        merged.data[i_entry[i]] = i_value[i];
        merged.mask[i_entry[i]] = 1'b1;
      end
    end
    other = pending & ~match;
  end

  // first slot of another slice opens the next buffer
  always_comb begin
    new_key = '0;
    for (int i = SLOTS - 1; i >= 0; i--) begin
      if (other[i]) new_key = i_key[i];
    end
    opened = '0;
    opened.key = new_key;
    for (int i = 0; i < SLOTS; i++) begin
      same_new[i] = other[i] && (i_key[i] == new_key);
      if (same_new[i]) begin
        opened.data[i_entry[i]] = i_value[i];
        opened.mask[i_entry[i]] = 1'b1;
      end
    end
  end

  always_comb begin
    buf_nxt       = buf_r;
    buf_valid_nxt = buf_valid_r;
    rest_nxt      = pending;
    push          = 1'b0;
    push_slice    = merged;
    o_done        = 1'b0;
    if (other == '0) begin
      buf_nxt  = merged;
      rest_nxt = '0;
      o_done   = 1'b1;
    end else if (!(buf_valid_r && q_full)) begin
      push          = buf_valid_r;
      buf_nxt       = opened;
      buf_valid_nxt = 1'b1;
      rest_nxt      = other & ~same_new;
      o_done        = (rest_nxt == '0);
    end
    if (i_flush_buf && !i_grp_valid && buf_valid_r && !q_full) begin
      push          = 1'b1;
      push_slice    = buf_r;
      buf_valid_nxt = 1'b0;
    end
  end

  // A stop drops the open slice and the queue, because the port may serve another job's half
  // by the time the step is idle again.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      rest_r      <= '0;
      buf_valid_r <= 1'b0;
      buf_r       <= '0;
    end else if (i_stop) begin
      rest_r      <= '0;
      buf_valid_r <= 1'b0;
    end else begin
      rest_r      <= rest_nxt;
      buf_valid_r <= buf_valid_nxt;
      buf_r       <= buf_nxt;
    end
  end

  // closed slices wait for the port
  wfec_fifo #(
      .WIDTH(SLICE_W),
      .DEPTH(QDEPTH)
  ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_clear || i_stop),
      .i_push (push),
      .i_wdata(push_slice),
      .i_pop  (q_pop),
      .o_rdata(q_head),
      .o_empty(q_empty),
      .o_full (q_full),
      .o_count(q_count)
  );

  // ram port, the write-back of a read-modify-write goes first
  assign head_rmw = q_head.key[KEY_W-1];
  assign rd_last = rd_r[RD_LAST];
  assign rd_last_valid = rd_valid_r[RD_LAST];
  assign rd_lane = rd_last.key[KEY_W-2-:2];
  assign q_pop = !i_stop && !rd_last_valid && !q_empty;

  always_comb begin
    for (int x = 0; x < WORD_ENTRIES; x++) begin
      rd_err[x] = rd_last_valid && rd_last.mask[x] && i_rsp.rerr[32'(rd_lane)*WORD_ENTRIES+x];
    end
  end

  assign o_parity_err = |rd_err;

  always_comb begin
    o_req = '0;
    if (rd_last_valid) begin
      o_req.en   = !i_stop;
      o_req.we   = 1'b1;
      o_req.addr = rd_last.key[WADDR_W-1:0];
      o_req.lane = rd_lane;
      o_req.wmask = rd_last.mask;
      for (int x = 0; x < WORD_ENTRIES; x++) begin
        o_req.wdata[x] = sat_add_llr(i_rsp.rdata[32'(rd_lane)*WORD_ENTRIES+x], rd_last.data[x]);
      end
    end else if (q_pop) begin
      o_req.en   = 1'b1;
      o_req.we   = !head_rmw;
      o_req.addr = q_head.key[WADDR_W-1:0];
      o_req.lane = q_head.key[KEY_W-2-:2];
      o_req.wmask = q_head.mask;
      o_req.wdata = q_head.data;
      if (head_rmw) begin
        o_req.wmask = '0;
        o_req.wdata = '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      rd_valid_r <= '0;
      rd_r       <= '0;
    end else begin
      rd_valid_r <= {rd_valid_r[RD_LAST-1:0] & {RD_LAST{!i_stop}}, q_pop && head_rmw};
      rd_r       <= {rd_r[RD_LAST-1:0], q_head};
    end
  end

  assign o_buf_valid = buf_valid_r;
  assign o_idle = !buf_valid_r && q_empty && rd_valid_r == '0;

`ifndef SYNTHESIS
  logic unused_count;
  assign unused_count = ^q_count;

  logic [SLOTS-1:0] overlap;

  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      overlap[i] = match[i] && buf_r.mask[i_entry[i]];
    end
  end

  // a slice never takes the same entry twice
  wfec_ratedm_wcb_no_overlap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) overlap == '0);

  // A read-modify-write never reads a slice whose earlier read-modify-write has not yet issued
  // its write. The order of the requests keeps this: a key recurs only after the trackers have
  // passed every other word the job uses in that ram, at least four other slices (K = 40 gives
  // five words a ram), while at most LLR_PORT_RD_LAT reads are in flight. Writes and reads
  // otherwise reach the ram in the order of the port, so no other read sees a stale entry.
  logic [LLR_PORT_RD_LAT-1:0] rmw_same_key;

  always_comb begin
    for (int d = 0; d < LLR_PORT_RD_LAT; d++) begin
      rmw_same_key[d] = rd_valid_r[d] && rd_r[d].key == q_head.key;
    end
  end

  wfec_ratedm_wcb_rmw_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (q_pop && head_rmw) |-> rmw_same_key == '0);

  wfec_ratedm_wcb_flush_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flush_buf |-> !i_grp_valid);

  // combining of a stored and a new value, from harq and from repetition alike
  logic [WORD_ENTRIES-1:0] cov_opposite;
  logic [WORD_ENTRIES-1:0] cov_clip;

  always_comb begin
    logic [LLR_W-1:0] stored;
    logic [LLR_W-1:0] fresh;
    logic signed [LLR_W:0] sum;
    for (int x = 0; x < WORD_ENTRIES; x++) begin
      stored = i_rsp.rdata[32'(rd_lane)*WORD_ENTRIES+x];
      fresh = rd_last.data[x];
      sum = $signed({stored[LLR_W-1], stored}) + $signed({fresh[LLR_W-1], fresh});
      cov_opposite[x] = o_req.en && rd_last.mask[x] && stored != '0 && fresh != '0 &&
          stored[LLR_W-1] != fresh[LLR_W-1] &&
          ($signed(stored) <= -LLR_MAX || $signed(stored) == LLR_MAX ||
          $signed(fresh) <= -LLR_MAX || $signed(fresh) == LLR_MAX);
      cov_clip[x] = o_req.en && rd_last.mask[x] &&
          (sum > $signed({1'b0, LLR_MAX}) || sum < -$signed({1'b0, LLR_MAX}));
    end
  end

  wfec_ratedm_wcb_cov_opposite_limit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) rd_last_valid && cov_opposite != '0);

  wfec_ratedm_wcb_cov_clip :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) rd_last_valid && cov_clip != '0);
`endif

endmodule

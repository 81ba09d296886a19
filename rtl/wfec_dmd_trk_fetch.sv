module wfec_dmd_trk_fetch
  import wfec_dmd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // word of sample m - 2 of each channel's next symbol
    input logic [CHANNELS-1:0]                 i_track,
    input logic [CHANNELS-1:0]                 i_stop,
    input logic [CHANNELS-1:0][TRK_WORD_W-1:0] i_word,
    input logic [CHANNELS-1:0][    SIDX_W-1:0] i_wr_idx,

    // sample buffer
    output logic           o_rd_valid,
    output dmd_sbuf_rd_t   o_rd,
    input  logic           i_rd_ready,
    input  logic           i_rdata_valid,
    input  dmd_sbuf_word_t i_rdata,

    // both words of the next symbol
    output logic           [CHANNELS-1:0] o_ready,
    output logic           [CHANNELS-1:0] o_idle,
    input  logic           [    CH_W-1:0] i_sel_ch,
    output dmd_sbuf_word_t                o_word_a,
    output dmd_sbuf_word_t                o_word_b
);

  localparam int unsigned SLOT_W = $clog2(TRK_CACHE_WORDS);
  localparam int unsigned COUNT_W = $clog2(TRK_TAG_DEPTH + 1);
  localparam int unsigned LEAD_W = SLOT_W + 1;

  typedef logic [TRK_WORD_W-1:0] word_t;
  typedef logic [CHANNELS-1:0] ch_mask_t;
  typedef logic [LEAD_W-1:0] lead_t;

  localparam lead_t AHEAD_LEAD = lead_t'(TRK_AHEAD);
  localparam lead_t PAIR_LEAD = lead_t'(2);

  // per-channel cache, word w in slot w mod TRK_CACHE_WORDS
  dmd_sbuf_word_t [CHANNELS-1:0][TRK_CACHE_WORDS-1:0] cache_r, cache_nxt;
  logic [CHANNELS-1:0] live_r;
  logic [CHANNELS-1:0] run;
  word_t [CHANNELS-1:0] ask_r, ask_nxt;
  word_t [CHANNELS-1:0] got_r, got_nxt;
  logic [CHANNELS-1:0][COUNT_W-1:0] out_r, out_nxt;
  lead_t [CHANNELS-1:0] ask_lead;
  lead_t [CHANNELS-1:0] got_lead;
  logic [CHANNELS-1:0] run_r;
  logic [CHANNELS-1:0] asked_r;
  logic [CHANNELS-1:0] written_r;
  logic [CHANNELS-1:0] written_next_r;

  // requests
  ch_mask_t want;
  logic pick_any;
  logic [CH_W-1:0] pick_ch;
  logic [CH_W-1:0] rr_r, rr_nxt;
  logic hold_r, hold_nxt;
  logic [CH_W-1:0] hold_ch_r, hold_ch_nxt;
  word_t hold_word_r, hold_word_nxt;
  logic req_valid;
  logic [CH_W-1:0] req_ch;
  word_t req_word;
  logic accept;

  // responses
  logic [CH_W-1:0] resp_ch;
  logic tags_empty;
  logic tags_full;
  logic [COUNT_W-1:0] tags_count;

  // A channel starts fetching in its second tracking cycle, when its words have followed the
  // first position.
  assign run = i_track & live_r;

  // The written test is registered for the word asked and the one after it, because the
  // comparison with the write index ahead of the pick and the ask counter does not fit a cycle.
  // The write index it uses is a cycle old, which only delays a request, and a channel whose ask
  // word was reloaded in the last cycle waits one cycle.
  always_ff @(posedge i_clk) begin
    for (int c = 0; c < CHANNELS; c++) begin
      logic signed [SIDX_W-1:0] written;
      written = i_wr_idx[c] - {ask_r[c], TRK_LANE_W'(0)};
      written_r[c] <= written >= $signed(SIDX_W'(SBUF_GROUP));
      written_next_r[c] <= written >= $signed(SIDX_W'(2 * SBUF_GROUP));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r   <= '0;
      asked_r <= '0;
    end else begin
      run_r <= run;
      for (int c = 0; c < CHANNELS; c++) begin
        asked_r[c] <= accept && (32'(req_ch) == c);
      end
    end
  end

  // next word of each channel, once it is written and at most TRK_AHEAD words ahead
  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      // Both leads stay within 0 to TRK_AHEAD (asserted below), so the low bits of the word
      // numbers give them exactly and keep the start decision short.
      ask_lead[c] = LEAD_W'(ask_r[c]) - LEAD_W'(i_word[c]);
      got_lead[c] = LEAD_W'(got_r[c]) - LEAD_W'(i_word[c]);
      want[c] = run[c] && run_r[c] && !i_stop[c] && (ask_lead[c] < AHEAD_LEAD) &&
          (asked_r[c] ? written_next_r[c] : written_r[c]);
    end
    pick_any = 1'b0;
    pick_ch  = '0;
    for (int n = CHANNELS - 1; n >= 0; n--) begin
      logic [CH_W-1:0] c;
      c = rr_r + CH_W'(n);
      if (want[c]) begin
        pick_any = 1'b1;
        pick_ch  = c;
      end
    end
  end

  // a request that is not accepted stays on the port unchanged
  always_comb begin
    req_valid = hold_r || (pick_any && !tags_full);
    req_ch = hold_r ? hold_ch_r : pick_ch;
    req_word = hold_r ? hold_word_r : ask_r[pick_ch];
    accept = req_valid && i_rd_ready;

    o_rd_valid = req_valid;
    o_rd.ch = req_ch;
    o_rd.idx = {req_word, TRK_LANE_W'(0)};

    hold_nxt = req_valid && !i_rd_ready;
    hold_ch_nxt = req_ch;
    hold_word_nxt = req_word;
    rr_nxt = (req_valid && !hold_r) ? pick_ch + CH_W'(1) : rr_r;
  end

  wfec_fifo #(
      .WIDTH(CH_W),
      .DEPTH(TRK_TAG_DEPTH)
  ) u_tags (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(1'b0),
      .i_push (accept),
      .i_wdata(req_ch),
      .i_pop  (i_rdata_valid),
      .o_rdata(resp_ch),
      .o_empty(tags_empty),
      .o_full (tags_full),
      .o_count(tags_count)
  );

  // cache state; a channel that is not tracking follows its position and drops its responses
  always_comb begin
    cache_nxt = cache_r;
    ask_nxt   = ask_r;
    got_nxt   = got_r;
    out_nxt   = out_r;
    for (int c = 0; c < CHANNELS; c++) begin
      if (accept && (32'(req_ch) == c)) begin
        out_nxt[c] = out_nxt[c] + COUNT_W'(1);
        ask_nxt[c] = ask_r[c] + word_t'(1);
      end
      if (i_rdata_valid && (32'(resp_ch) == c)) begin
        out_nxt[c] = out_nxt[c] - COUNT_W'(1);
        cache_nxt[c][SLOT_W'(got_r[c])] = i_rdata;
        got_nxt[c] = got_r[c] + word_t'(1);
      end
      if (!run[c]) begin
        ask_nxt[c] = i_word[c];
        got_nxt[c] = i_word[c];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= '0;
      ask_r  <= '0;
      got_r  <= '0;
      out_r  <= '0;
      rr_r   <= '0;
      hold_r <= 1'b0;
    end else begin
      live_r <= i_track;
      ask_r  <= ask_nxt;
      got_r  <= got_nxt;
      out_r  <= out_nxt;
      rr_r   <= rr_nxt;
      hold_r <= hold_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    cache_r <= cache_nxt;
    hold_ch_r <= hold_ch_nxt;
    hold_word_r <= hold_word_nxt;
  end

  // pair of the selected channel
  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      o_ready[c] = run[c] && (got_lead[c] >= PAIR_LEAD);
      o_idle[c]  = (out_r[c] == '0) && !(hold_r && (32'(hold_ch_r) == c));
    end
    o_word_a = cache_r[i_sel_ch][SLOT_W'(i_word[i_sel_ch])];
    o_word_b = cache_r[i_sel_ch][SLOT_W'(i_word[i_sel_ch]+word_t'(1))];
  end

  logic unused_count;
  assign unused_count = ^tags_count;

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rdata_valid |-> !tags_empty);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(accept && tags_full));

  // the cache never holds a word that is still needed in the slot of a new one
  for (genvar c = 0; c < CHANNELS; c++) begin : g_check
    word_t ask_ahead;
    word_t got_ahead;
    assign ask_ahead = ask_r[c] - i_word[c];
    assign got_ahead = got_r[c] - i_word[c];
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     run[c] |-> ask_ahead <= word_t'(TRK_AHEAD) && got_ahead <= ask_ahead);
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     i_rdata_valid && resp_ch == CH_W'(c) |-> out_r[c] != '0);
  end
`endif

endmodule

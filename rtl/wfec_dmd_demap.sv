module wfec_dmd_demap
  import wfec_dmd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic      i_car_valid,
    input  dmd_dsym_t i_car_sym,
    output logic      o_demap_space,

    input dmd_burst_t [CHANNELS-1:0] i_active,
    input logic [CHANNELS-1:0][GAIN_W-1:0] i_llr_gain,
    input logic [CHANNELS-1:0] i_stop,

    output logic         o_dmap_req_valid,
    output dmd_wr_req_t  o_dmap_req,
    input  logic         i_dmap_req_ready,
    output logic         o_dmap_beat_valid,
    output dmd_wr_beat_t o_dmap_beat,
    input  logic         i_dmap_beat_ready,

    input  logic i_inject_arm,
    output logic o_inject_taken
);

  localparam int unsigned PROD_W = SYM_W + GAIN_W + 1;
  localparam int unsigned SLOT_PTR_W = OUT_SLOT_W + 1;
  localparam int unsigned BEAT_W = 5;
  localparam int unsigned WORDS_W = NDATA_W - 1;
  localparam int unsigned BUF_WORDS = CHANNELS * OUT_WORDS;
  localparam int unsigned BUF_W = AXI_DW + 1;
  localparam int unsigned BEAT_DEPTH = 4;
  localparam int unsigned BEAT_CW = $clog2(BEAT_DEPTH + 1);
  localparam int unsigned SPACE_MARGIN = 2;
  localparam int unsigned REQ_CW = $clog2(OUT_REQS + 1);

  typedef struct packed {
    logic [CH_W-1:0] ch;
    logic [OUT_SLOT_W-1:0] slot;
    logic [BEAT_W-1:0] beats;
  } beat_job_t;

  // llr pipeline
  logic d1_valid_r, d1_valid_nxt;
  logic [CH_W-1:0] d1_ch_r;
  logic signed [SYM_W-1:0] d1_i_r;
  logic signed [SYM_W-1:0] d1_q_r;
  logic [GAIN_W-1:0] d1_gain_r;
  logic d1_last_r;
  logic d1_err_r;
  logic d2_valid_r, d2_valid_nxt;
  logic [CH_W-1:0] d2_ch_r;
  logic signed [PROD_W-1:0] d2_i_r;
  logic signed [PROD_W-1:0] d2_q_r;
  logic d2_last_r;
  logic d2_err_r;
  logic d3_valid_r, d3_valid_nxt;
  logic [CH_W-1:0] d3_ch_r;
  logic [15:0] d3_bytes_r;
  logic d3_last_r;
  logic d3_err_r;

  // per-channel packing and requests
  logic [AXI_DW-1:0] word_r[CHANNELS];
  logic [AXI_DW-1:0] word_nxt[CHANNELS];
  logic [1:0] pos_r[CHANNELS];
  logic [1:0] pos_nxt[CHANNELS];
  logic [CHANNELS-1:0] word_err_r, word_err_nxt;
  logic [CHANNELS-1:0] live_r, live_nxt;
  logic [AXI_AW-1:0] addr_r[CHANNELS];
  logic [AXI_AW-1:0] addr_nxt[CHANNELS];
  logic [WORDS_W-1:0] words_left_r[CHANNELS];
  logic [WORDS_W-1:0] words_left_nxt[CHANNELS];
  logic [3:0] pad_r[CHANNELS];
  logic [3:0] pad_nxt[CHANNELS];
  logic [SLOT_PTR_W-1:0] wptr_r[CHANNELS];
  logic [SLOT_PTR_W-1:0] wptr_nxt[CHANNELS];
  logic [SLOT_PTR_W-1:0] covered_ptr_r[CHANNELS];
  logic [SLOT_PTR_W-1:0] covered_ptr_nxt[CHANNELS];
  logic [SLOT_PTR_W-1:0] rptr_r[CHANNELS];
  logic [SLOT_PTR_W-1:0] rptr_nxt[CHANNELS];
  logic [CH_W-1:0] turn_r, turn_nxt;
  logic inject_pend_r, inject_pend_nxt;

  // queued and stale requests per channel
  logic [REQ_CW-1:0] queued_r[CHANNELS];
  logic [REQ_CW-1:0] queued_nxt[CHANNELS];
  logic [REQ_CW-1:0] stale_r[CHANNELS];
  logic [REQ_CW-1:0] stale_nxt[CHANNELS];
  logic held_r, held_nxt;

  // beat reader
  logic [BEAT_W-1:0] beat_r, beat_nxt;
  logic rd_valid_r, rd_valid_nxt;
  logic [CH_W-1:0] rd_ch_r, rd_ch_nxt;
  logic rd2_valid_r;
  logic [CH_W-1:0] rd2_ch_r;

  logic signed [PROD_W-1:0] gain_ext;
  logic [AXI_DW-1:0] word;
  logic [NDATA_W-1:0] ndata;
  logic [7:0] byte_i;
  logic [7:0] byte_q;
  logic buf_we;
  logic [CH_W+OUT_SLOT_W-1:0] buf_waddr;
  logic [BUF_W-1:0] buf_wdata;
  logic buf_inject;
  logic buf_re;
  logic [CH_W+OUT_SLOT_W-1:0] buf_raddr;
  logic [BUF_W-1:0] buf_rdata;
  logic buf_rerr;

  logic [BEAT_W-1:0] req_beats[CHANNELS];
  logic [CHANNELS-1:0] req_ready;
  logic form;
  logic [CH_W-1:0] form_ch;
  dmd_wr_req_t req_in;
  beat_job_t job_in;
  logic req_empty;
  logic req_full;
  logic job_empty;
  logic job_full;
  beat_job_t job;
  logic job_pop;
  logic beat_push;
  logic beat_empty;
  logic beat_full;
  logic [BEAT_CW-1:0] beat_count;
  logic [BUF_W-1:0] beat_word;
  logic [REQ_CW-1:0] req_count;
  logic [REQ_CW-1:0] job_count;
  logic [CHANNELS-1:0] stale_any;
  logic head_stale;
  logic skip;
  logic req_pop;
  logic job_even;
  logic job_ahead;

  function automatic logic [7:0] llr_byte(input logic signed [PROD_W-1:0] p);
    logic signed [PROD_W-16:0] v;
    v = (PROD_W - 15)'((p + PROD_W'(1 << 15)) >>> 16);
    if (v > (PROD_W - 15)'(LLR_MAX)) return 8'(LLR_MAX);
    if (v < -(PROD_W - 15)'(LLR_MAX)) return 8'(-LLR_MAX);
    return 8'(v);
  endfunction

  always_comb begin
    d1_valid_nxt = i_car_valid && !i_stop[i_car_sym.ch];
    d2_valid_nxt = d1_valid_r && !i_stop[d1_ch_r];
    d3_valid_nxt = d2_valid_r && !i_stop[d2_ch_r];
  end

  assign gain_ext = PROD_W'($signed({1'b0, d1_gain_r}));
  assign byte_i   = llr_byte(d2_i_r);
  assign byte_q   = llr_byte(d2_q_r);

  // request size: 16 beats, the 4 KB boundary or the words left
  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      logic [9:0] to_boundary;
      logic [SLOT_PTR_W-1:0] pend;
      to_boundary  = 10'd512 - {1'b0, addr_r[c][11:3]};
      req_beats[c] = BEAT_W'(AXI_MAX_BEATS);
      if (32'(to_boundary) < AXI_MAX_BEATS) req_beats[c] = BEAT_W'(to_boundary);
      if (32'(words_left_r[c]) < 32'(req_beats[c])) req_beats[c] = BEAT_W'(words_left_r[c]);
      pend = wptr_r[c] - covered_ptr_r[c];
      req_ready[c] = live_r[c] && !i_stop[c] && (words_left_r[c] != '0) && (32'(pend) >= 32'(req_beats[c]));
    end
  end

  always_comb begin
    form = 1'b0;
    form_ch = '0;
    for (int n = CHANNELS - 1; n >= 0; n--) begin
      logic [CH_W-1:0] c;
      c = turn_r + CH_W'(n);
      if (req_ready[c] && !req_full && !job_full) begin
        form = 1'b1;
        form_ch = c;
      end
    end
  end

  always_comb begin
    req_in = '0;
    req_in.addr = addr_r[form_ch];
    req_in.beats = req_beats[form_ch];
    req_in.ch = form_ch;
    req_in.last = (32'(words_left_r[form_ch]) == 32'(req_beats[form_ch]));
    req_in.pad_bytes = req_in.last ? pad_r[form_ch] : 4'd0;
    job_in.ch = form_ch;
    job_in.slot = covered_ptr_r[form_ch][OUT_SLOT_W-1:0];
    job_in.beats = req_beats[form_ch];
  end

  assign ndata = i_active[d3_ch_r].ndata;

  always_comb begin
    word = live_r[d3_ch_r] ? word_r[d3_ch_r] : '0;
    word[16*pos_r[d3_ch_r]+:16] = d3_bytes_r;
  end

  // packing, word writes and request forming
  always_comb begin
    word_nxt = word_r;
    pos_nxt = pos_r;
    word_err_nxt = word_err_r;
    live_nxt = live_r;
    addr_nxt = addr_r;
    words_left_nxt = words_left_r;
    pad_nxt = pad_r;
    wptr_nxt = wptr_r;
    covered_ptr_nxt = covered_ptr_r;
    rptr_nxt = rptr_r;
    turn_nxt = turn_r;
    buf_we = 1'b0;
    buf_waddr = {d3_ch_r, wptr_r[d3_ch_r][OUT_SLOT_W-1:0]};
    buf_wdata = '0;

    if (d3_valid_r && !i_stop[d3_ch_r]) begin
      if (!live_r[d3_ch_r]) begin
        live_nxt[d3_ch_r] = 1'b1;
        addr_nxt[d3_ch_r] = i_active[d3_ch_r].out_addr;
        words_left_nxt[d3_ch_r] = WORDS_W'((ndata + NDATA_W'(3)) >> 2);
        pad_nxt[d3_ch_r] = {1'b0, 2'(-ndata[1:0]), 1'b0};
      end
      buf_wdata = {word, word_err_r[d3_ch_r] || d3_err_r};
      if (pos_r[d3_ch_r] == 2'd3 || d3_last_r) begin
        buf_we = 1'b1;
        wptr_nxt[d3_ch_r] = wptr_r[d3_ch_r] + 1'b1;
        word_nxt[d3_ch_r] = '0;
        pos_nxt[d3_ch_r] = '0;
        word_err_nxt[d3_ch_r] = 1'b0;
      end else begin
        word_nxt[d3_ch_r] = word;
        pos_nxt[d3_ch_r] = pos_r[d3_ch_r] + 1'b1;
        word_err_nxt[d3_ch_r] = word_err_r[d3_ch_r] || d3_err_r;
      end
    end

    if (form) begin
      turn_nxt = form_ch + 1'b1;
      addr_nxt[form_ch] = addr_r[form_ch] + AXI_AW'({req_beats[form_ch], 3'd0});
      words_left_nxt[form_ch] = words_left_r[form_ch] - WORDS_W'(req_beats[form_ch]);
      covered_ptr_nxt[form_ch] = covered_ptr_r[form_ch] + SLOT_PTR_W'(req_beats[form_ch]);
      if (req_in.last) live_nxt[form_ch] = 1'b0;
    end

    if (rd2_valid_r) rptr_nxt[rd2_ch_r] = rptr_nxt[rd2_ch_r] + 1'b1;
    if (skip) rptr_nxt[job.ch] = rptr_nxt[job.ch] + SLOT_PTR_W'(job.beats);

    // a stop keeps the words that formed requests cover, and stale ones are released when dropped
    for (int c = 0; c < CHANNELS; c++) begin
      if (i_stop[c]) begin
        live_nxt[c] = 1'b0;
        pos_nxt[c] = '0;
        word_nxt[c] = '0;
        word_err_nxt[c] = 1'b0;
        wptr_nxt[c] = covered_ptr_nxt[c];
      end
    end
  end

  assign buf_inject = buf_we && inject_pend_r;
  assign o_inject_taken = buf_inject;
  assign inject_pend_nxt = (inject_pend_r || i_inject_arm) && !buf_inject;

  // space while every channel has two free words
  always_comb begin
    o_demap_space = 1'b1;
    for (int c = 0; c < CHANNELS; c++) begin
      logic [SLOT_PTR_W-1:0] used;
      used = wptr_r[c] - rptr_r[c];
      if (32'(used) + SPACE_MARGIN > OUT_WORDS) o_demap_space = 1'b0;
    end
  end

  wfec_ram_2p #(
      .DEPTH (BUF_WORDS),
      .UNITS (1),
      .UNIT_W(BUF_W)
  ) u_buffer (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_we    (buf_we),
      .i_waddr (buf_waddr),
      .i_wmask (1'b1),
      .i_wdata (buf_wdata),
      .i_inject(buf_inject),
      .i_re    (buf_re),
      .i_raddr (buf_raddr),
      .o_rdata (buf_rdata),
      .o_rerr  (buf_rerr)
  );

  wfec_fifo #(
      .WIDTH($bits(dmd_wr_req_t)),
      .DEPTH(OUT_REQS)
  ) u_requests (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(1'b0),
      .i_push (form),
      .i_wdata(req_in),
      .i_pop  (req_pop),
      .o_rdata(o_dmap_req),
      .o_empty(req_empty),
      .o_full (req_full),
      .o_count(req_count)
  );

  // A request of a stopped channel that was not on offer in the cycle before the stop is stale.
  // It is dropped at the head without an offer, once the beats of every accepted request have
  // been read, and its words are released unread.
  always_comb begin
    for (int c = 0; c < CHANNELS; c++) stale_any[c] = stale_r[c] != '0 || i_stop[c];
    head_stale = !held_r && stale_any[o_dmap_req.ch];
    job_even = job_count == req_count;
    job_ahead = job_count > req_count;
    skip = !req_empty && head_stale && job_even;
    req_pop = (o_dmap_req_valid && i_dmap_req_ready) || skip;
    held_nxt = o_dmap_req_valid && !i_dmap_req_ready;
  end

  assign o_dmap_req_valid = !req_empty && !head_stale;

  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      queued_nxt[c] = queued_r[c];
      if (form && form_ch == CH_W'(c)) queued_nxt[c] = queued_nxt[c] + 1'b1;
      if (req_pop && o_dmap_req.ch == CH_W'(c)) queued_nxt[c] = queued_nxt[c] - 1'b1;
      stale_nxt[c] = stale_r[c];
      if (skip && o_dmap_req.ch == CH_W'(c)) stale_nxt[c] = stale_r[c] - 1'b1;
      if (i_stop[c]) begin
        stale_nxt[c] = queued_nxt[c];
        if (held_nxt && o_dmap_req.ch == CH_W'(c)) stale_nxt[c] = queued_nxt[c] - 1'b1;
      end
    end
  end

  wfec_fifo #(
      .WIDTH($bits(beat_job_t)),
      .DEPTH(OUT_REQS)
  ) u_jobs (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(1'b0),
      .i_push (form),
      .i_wdata(job_in),
      .i_pop  (job_pop || skip),
      .o_rdata(job),
      .o_empty(job_empty),
      .o_full (job_full),
      .o_count(job_count)
  );

  // beat reads, kept within the beat queue's room for the two cycles of read latency, and only
  // for accepted requests or the one on offer
  always_comb begin
    buf_re = !job_empty && (job_ahead || (job_even && o_dmap_req_valid)) &&
        (32'(beat_count) + 32'(rd_valid_r) + 32'(rd2_valid_r) < BEAT_DEPTH);
    buf_raddr = {job.ch, job.slot + OUT_SLOT_W'(beat_r)};
    job_pop = buf_re && (beat_r == job.beats - 1'b1);
    beat_nxt = buf_re ? (job_pop ? '0 : beat_r + 1'b1) : beat_r;
    rd_valid_nxt = buf_re;
    rd_ch_nxt = job.ch;
  end

  assign beat_push = rd2_valid_r;
  assign beat_word = {buf_rdata[BUF_W-1:1], buf_rdata[0] || buf_rerr};

  wfec_fifo #(
      .WIDTH(BUF_W),
      .DEPTH(BEAT_DEPTH)
  ) u_beats (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(1'b0),
      .i_push (beat_push),
      .i_wdata(beat_word),
      .i_pop  (o_dmap_beat_valid && i_dmap_beat_ready),
      .o_rdata(o_dmap_beat),
      .o_empty(beat_empty),
      .o_full (beat_full),
      .o_count(beat_count)
  );

  assign o_dmap_beat_valid = !beat_empty;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d1_valid_r <= 1'b0;
      d2_valid_r <= 1'b0;
      d3_valid_r <= 1'b0;
      for (int c = 0; c < CHANNELS; c++) begin
        pos_r[c] <= '0;
        wptr_r[c] <= '0;
        covered_ptr_r[c] <= '0;
        rptr_r[c] <= '0;
        queued_r[c] <= '0;
        stale_r[c] <= '0;
      end
      held_r <= 1'b0;
      word_err_r <= '0;
      live_r <= '0;
      turn_r <= '0;
      inject_pend_r <= 1'b0;
      beat_r <= '0;
      rd_valid_r <= 1'b0;
      rd2_valid_r <= 1'b0;
    end else begin
      rd2_valid_r <= rd_valid_r;
      d1_valid_r <= d1_valid_nxt;
      d2_valid_r <= d2_valid_nxt;
      d3_valid_r <= d3_valid_nxt;
      pos_r <= pos_nxt;
      wptr_r <= wptr_nxt;
      covered_ptr_r <= covered_ptr_nxt;
      rptr_r <= rptr_nxt;
      queued_r <= queued_nxt;
      stale_r <= stale_nxt;
      held_r <= held_nxt;
      word_err_r <= word_err_nxt;
      live_r <= live_nxt;
      turn_r <= turn_nxt;
      inject_pend_r <= inject_pend_nxt;
      beat_r <= beat_nxt;
      rd_valid_r <= rd_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    d1_ch_r <= i_car_sym.ch;
    d1_i_r <= i_car_sym.i;
    d1_q_r <= i_car_sym.q;
    d1_gain_r <= i_llr_gain[i_car_sym.ch];
    d1_last_r <= i_car_sym.last;
    d1_err_r <= i_car_sym.err;
    d2_ch_r <= d1_ch_r;
    d2_i_r <= PROD_W'(d1_i_r) * gain_ext;
    d2_q_r <= PROD_W'(d1_q_r) * gain_ext;
    d2_last_r <= d1_last_r;
    d2_err_r <= d1_err_r;
    d3_ch_r <= d2_ch_r;
    d3_bytes_r <= {byte_q, byte_i};
    d3_last_r <= d2_last_r;
    d3_err_r <= d2_err_r;
    word_r <= word_nxt;
    addr_r <= addr_nxt;
    words_left_r <= words_left_nxt;
    pad_r <= pad_nxt;
    rd_ch_r <= rd_ch_nxt;
    rd2_ch_r <= rd_ch_r;
  end

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      form |-> 32'(req_count) < OUT_REQS && 32'(job_count) < OUT_REQS);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat_push |-> !beat_full);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) skip |-> beat_r == '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_dmap_req_valid && !i_dmap_req_ready |=> o_dmap_req_valid && $stable(
      o_dmap_req
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_dmap_beat_valid && !i_dmap_beat_ready |=> o_dmap_beat_valid && $stable(
      o_dmap_beat
  ));
  for (genvar c = 0; c < CHANNELS; c++) begin : g_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        32'(SLOT_PTR_W'(wptr_r[c] - rptr_r[c])) <= OUT_WORDS);
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        buf_we && d3_ch_r == CH_W'(c) |-> 32'(SLOT_PTR_W'(wptr_r[c] - rptr_r[c])) < OUT_WORDS);
  end

  // From a stop until the channel forms its next request, a request of the channel is offered
  // only if it was on offer and not accepted in the cycle before.
  logic [CHANNELS-1:0] quiet_r;
  logic offer_kept_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      quiet_r <= '0;
      offer_kept_r <= 1'b0;
    end else begin
      offer_kept_r <= o_dmap_req_valid && !i_dmap_req_ready;
      for (int c = 0; c < CHANNELS; c++) begin
        if (i_stop[c]) quiet_r[c] <= 1'b1;
        else if (form && form_ch == CH_W'(c)) quiet_r[c] <= 1'b0;
      end
    end
  end

  for (genvar c = 0; c < CHANNELS; c++) begin : g_stop
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_dmap_req_valid && o_dmap_req.ch == CH_W'(c) && (i_stop[c] || quiet_r[c]) |->
        offer_kept_r);
  end

  // a request lies in its burst's output range, within 16 beats and one 4 KB page, and the last
  // one ends the range with the burst's padding
  logic [AXI_AW:0] form_lo, form_hi, range_lo, range_hi;
  logic [NDATA_W-1:0] form_ndata;

  assign form_ndata = i_active[form_ch].ndata;
  assign form_lo = (AXI_AW + 1)'(req_in.addr);
  assign form_hi = form_lo + (AXI_AW + 1)'({req_in.beats, 3'd0});
  assign range_lo = (AXI_AW + 1)'(i_active[form_ch].out_addr);
  assign range_hi = range_lo + (AXI_AW + 1)'({(form_ndata + NDATA_W'(3)) >> 2, 3'd0});

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      form |-> req_in.beats != '0 && 32'(req_in.beats) <= AXI_MAX_BEATS);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      form |-> form_lo >= range_lo && form_hi <= range_hi);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      form |-> req_in.addr[11:0] == '0 || form_hi[AXI_AW-1:12] == form_lo[AXI_AW-1:12] ||
      form_hi[11:0] == '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      form |-> req_in.last == (form_hi == range_hi));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      form && req_in.last |->
      (AXI_AW + 1)'(req_in.pad_bytes) == range_hi - range_lo - (AXI_AW + 1)'({form_ndata, 1'b0}));
`endif

endmodule

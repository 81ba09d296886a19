module wfec_dmd_demap_fv
  import wfec_dmd_pkg::*;
(
    input logic i_clk,

    input logic            i_car_valid,
    input logic [CH_W-1:0] i_car_ch,
    input logic            i_car_err,

    input logic [CHANNELS-1:0][ AXI_AW-1:0] i_out_addr,
    input logic [CHANNELS-1:0][NDATA_W-1:0] i_ndata,
    input logic [CHANNELS-1:0]              i_stop,
    input logic                             i_req_ready,
    input logic                             i_beat_ready,
    input logic                             i_inject_arm
);

  localparam int unsigned ADDR_X = AXI_AW + 1;
  localparam int unsigned QUEUE_PW = $clog2(OUT_REQS);
  localparam int unsigned QUEUE_CW = $clog2(OUT_REQS + 1);

  typedef enum logic [1:0] {
    PHASE_IDLE,
    PHASE_RUN,
    PHASE_WAIT,
    PHASE_STOPPED
  } phase_e;

  logic rst_n = 1'b0;
  dmd_dsym_t car_sym;
  dmd_burst_t [CHANNELS-1:0] active;
  logic demap_space, req_valid, beat_valid, inject_taken;
  dmd_wr_req_t  req;
  dmd_wr_beat_t beat;

  // symbol values and gains do not reach a request, so they are held at zero
  wfec_dmd_demap u_demap (
      .i_clk            (i_clk),
      .i_rst_n          (rst_n),
      .i_car_valid      (i_car_valid),
      .i_car_sym        (car_sym),
      .o_demap_space    (demap_space),
      .i_active         (active),
      .i_llr_gain       ('0),
      .i_stop           (i_stop),
      .o_dmap_req_valid (req_valid),
      .o_dmap_req       (req),
      .i_dmap_req_ready (i_req_ready),
      .o_dmap_beat_valid(beat_valid),
      .o_dmap_beat      (beat),
      .i_dmap_beat_ready(i_beat_ready),
      .i_inject_arm     (i_inject_arm),
      .o_inject_taken   (inject_taken)
  );

  always_ff @(posedge i_clk) rst_n <= 1'b1;

  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      active[c] = '0;
      active[c].ch = CH_W'(c);
      active[c].out_addr = i_out_addr[c];
      active[c].ndata = i_ndata[c];
    end
  end

  // the carrier unit and the controller, one burst at a time per channel
  phase_e [CHANNELS-1:0] phase_r;
  logic [CHANNELS-1:0][NDATA_W-1:0] sent_r;
  logic [CHANNELS-1:0][AXI_AW-1:0] out_addr_r;
  logic [CHANNELS-1:0][NDATA_W-1:0] ndata_r;
  logic [CHANNELS-1:0][1:0] settle_r;
  logic [CHANNELS-1:0] offer_kept_r, allowed_r, head_r;
  logic [CHANNELS-1:0] offer, accept, symbol, last_symbol;
  logic [CHANNELS-1:0] drained;

  always_comb begin
    car_sym = '0;
    car_sym.ch = i_car_ch;
    car_sym.err = i_car_err;
    car_sym.last = i_car_valid && phase_r[i_car_ch] != PHASE_IDLE ?
        sent_r[i_car_ch] + NDATA_W'(1) == ndata_r[i_car_ch] : i_ndata[i_car_ch] == NDATA_W'(1);
    for (int c = 0; c < CHANNELS; c++) begin
      offer[c] = req_valid && req.ch == CH_W'(c);
      accept[c] = offer[c] && i_req_ready;
      symbol[c] = i_car_valid && i_car_ch == CH_W'(c);
      last_symbol[c] = symbol[c] && car_sym.last;
      // A burst ends once its last request is formed. The controller waits longer, for the DMA
      // to accept it, so this also lets the next burst start earlier than it can.
      drained[c] = !u_demap.live_r[c] && !(u_demap.d1_valid_r && u_demap.d1_ch_r == CH_W'(c)) &&
          !(u_demap.d2_valid_r && u_demap.d2_ch_r == CH_W'(c)) &&
          !(u_demap.d3_valid_r && u_demap.d3_ch_r == CH_W'(c));
    end
  end

  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      if (phase_r[c] != PHASE_IDLE) begin
        assume (i_out_addr[c] == out_addr_r[c] && i_ndata[c] == ndata_r[c]);
      end
      assume (i_out_addr[c][2:0] == '0);
      assume (i_ndata[c] != '0 && i_ndata[c] <= NDATA_W'(NDATA_MAX));
      assume (ADDR_X'(i_out_addr[c]) + ADDR_X'({i_ndata[c], 1'b0}) <= ADDR_X'(1) << AXI_AW);
      if (symbol[c]) assume (phase_r[c] inside {PHASE_IDLE, PHASE_RUN} && !i_stop[c]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      phase_r <= '{default: PHASE_IDLE};
      sent_r <= '0;
      settle_r <= '0;
      allowed_r <= '0;
      head_r <= '0;
      offer_kept_r <= '0;
    end else begin
      for (int c = 0; c < CHANNELS; c++) begin
        offer_kept_r[c] <= offer[c] && !accept[c];
        if (accept[c]) begin
          allowed_r[c] <= 1'b0;
          head_r[c] <= 1'b0;
        end
        unique case (phase_r[c])
          PHASE_IDLE: begin
            if (symbol[c]) begin
              out_addr_r[c] <= i_out_addr[c];
              ndata_r[c] <= i_ndata[c];
              sent_r[c] <= NDATA_W'(1);
              phase_r[c] <= last_symbol[c] ? PHASE_WAIT : PHASE_RUN;
            end
          end
          PHASE_RUN, PHASE_WAIT: begin
            if (symbol[c]) sent_r[c] <= sent_r[c] + NDATA_W'(1);
            if (last_symbol[c]) phase_r[c] <= PHASE_WAIT;
            if (phase_r[c] == PHASE_WAIT && drained[c]) phase_r[c] <= PHASE_IDLE;
            if (i_stop[c]) begin
              phase_r[c] <= PHASE_STOPPED;
              allowed_r[c] <= offer_kept_r[c] && !accept[c];
              head_r[c] <= offer[c] && !accept[c];
              settle_r[c] <= 2'd2;
            end
          end
          // the next burst is armed two cycles after the stop with no request of the channel offered
          PHASE_STOPPED: begin
            if (!offer[c] && settle_r[c] != '0) settle_r[c] <= settle_r[c] - 2'd1;
            if (settle_r[c] == '0) phase_r[c] <= PHASE_IDLE;
          end
          default: ;
        endcase
      end
    end
  end

  function automatic logic [ADDR_X-1:0] range_end(input logic [AXI_AW-1:0] addr,
                                                  input logic [NDATA_W-1:0] ndata);
    logic [NDATA_W-1:0] words;
    words = (ndata + NDATA_W'(3)) >> 2;
    return ADDR_X'(addr) + ADDR_X'({words, 3'd0});
  endfunction

  // each request the demapper forms lies in the range of its channel's burst, is split at 16
  // beats and 4 KB, and the last one ends the burst with its padding
  dmd_wr_req_t formed;
  logic [ADDR_X-1:0] form_lo, form_hi, burst_lo, burst_hi;

  assign formed   = u_demap.req_in;
  assign form_lo  = ADDR_X'(formed.addr);
  assign form_hi  = form_lo + ADDR_X'({formed.beats, 3'd0});
  assign burst_lo = ADDR_X'(out_addr_r[formed.ch]);
  assign burst_hi = range_end(out_addr_r[formed.ch], ndata_r[formed.ch]);

  always_ff @(posedge i_clk) begin
    if (rst_n && u_demap.form) begin
      assert (phase_r[formed.ch] inside {PHASE_RUN, PHASE_WAIT});
      assert (formed.beats != '0 && 32'(formed.beats) <= AXI_MAX_BEATS);
      assert (form_lo >= burst_lo && form_hi <= burst_hi);
      assert (formed.addr[11:0] == '0 || form_hi[AXI_AW-1:12] == form_lo[AXI_AW-1:12] ||
              form_hi[11:0] == '0);
      assert (formed.last == (form_hi == burst_hi));
      if (formed.last) begin
        assert (ADDR_X'(formed.pad_bytes) ==
                burst_hi - burst_lo - ADDR_X'({ndata_r[formed.ch], 1'b0}));
      end else begin
        assert (formed.pad_bytes == '0);
      end
    end
  end

  // invariants of the address state that make the induction step hold
  always_ff @(posedge i_clk) begin
    if (rst_n) begin
      for (int c = 0; c < CHANNELS; c++) begin
        if (u_demap.live_r[c]) begin
          assert (phase_r[c] inside {PHASE_RUN, PHASE_WAIT});
          assert (u_demap.words_left_r[c] != '0);
          assert (ADDR_X'(u_demap.addr_r[c]) >= ADDR_X'(out_addr_r[c]));
          assert (ADDR_X'(u_demap.addr_r[c]) + ADDR_X'({u_demap.words_left_r[c], 3'd0}) ==
                  range_end(
              out_addr_r[c], ndata_r[c]
          ));
          assert (u_demap.addr_r[c][2:0] == '0);
          assert (u_demap.pad_r[c] == {1'b0, 2'(-ndata_r[c][1:0]), 1'b0});
        end
        if (phase_r[c] != PHASE_IDLE) begin
          assert (out_addr_r[c][2:0] == '0);
          assert (ndata_r[c] != '0 && ndata_r[c] <= NDATA_W'(NDATA_MAX));
          assert (ADDR_X'(out_addr_r[c]) + ADDR_X'({ndata_r[c], 1'b0}) <= ADDR_X'(1) << AXI_AW);
          assert (sent_r[c] <= ndata_r[c]);
          assert ((phase_r[c] == PHASE_RUN) == (sent_r[c] != ndata_r[c]) ||
                  phase_r[c] == PHASE_STOPPED);
        end
        if (u_demap.d1_valid_r && u_demap.d1_ch_r == CH_W'(c))
          assert (phase_r[c] inside {PHASE_RUN, PHASE_WAIT});
        if (u_demap.d2_valid_r && u_demap.d2_ch_r == CH_W'(c))
          assert (phase_r[c] inside {PHASE_RUN, PHASE_WAIT});
        if (u_demap.d3_valid_r && u_demap.d3_ch_r == CH_W'(c))
          assert (phase_r[c] inside {PHASE_RUN, PHASE_WAIT});
      end
    end
  end

  // After a stop, only the request that was on offer and not accepted in the cycle before, as
  // the specification states, until it is accepted.
  always_ff @(posedge i_clk) begin
    if (rst_n && req_valid && i_stop[req.ch]) assert (offer_kept_r[req.ch]);
    if (rst_n && req_valid && phase_r[req.ch] == PHASE_STOPPED) begin
      assert (allowed_r[req.ch]);
      assert (head_r[req.ch]);
    end
  end

  // invariants of the request queue that make the induction step hold
  logic [CHANNELS-1:0][QUEUE_CW-1:0] in_queue;
  logic [CHANNELS-1:0] held_ch;

  always_comb begin
    in_queue = '0;
    for (int k = 0; k < OUT_REQS; k++) begin
      dmd_wr_req_t entry;
      entry = u_demap.u_requests.store_r[QUEUE_PW'(u_demap.u_requests.rd_ptr_r+QUEUE_PW'(k))];
      if (k < 32'(u_demap.u_requests.count_r)) in_queue[entry.ch] = in_queue[entry.ch] + 1'b1;
    end
    for (int c = 0; c < CHANNELS; c++) held_ch[c] = u_demap.held_r && req.ch == CH_W'(c);
  end

  always_ff @(posedge i_clk) begin
    if (rst_n) begin
      if (u_demap.held_r) assert (!u_demap.req_empty);
      assert (32'(u_demap.u_requests.count_r) <= OUT_REQS);
      assert (u_demap.u_requests.wr_ptr_r ==
              QUEUE_PW'(u_demap.u_requests.rd_ptr_r + u_demap.u_requests.count_r));
      for (int c = 0; c < CHANNELS; c++) begin
        assert (u_demap.queued_r[c] == in_queue[c]);
        assert (32'(u_demap.stale_r[c]) + 32'(held_ch[c]) <= 32'(u_demap.queued_r[c]));
        assert (offer_kept_r[c] == held_ch[c]);
        if (phase_r[c] == PHASE_STOPPED) begin
          assert (u_demap.stale_r[c] == u_demap.queued_r[c] - QUEUE_CW'(held_ch[c]));
          assert (allowed_r[c] == held_ch[c]);
          assert (head_r[c] == allowed_r[c]);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (rst_n) begin
      cover (accept[0] && req.last && req.addr != out_addr_r[0]);
      cover (accept[1] && phase_r[1] == PHASE_STOPPED);
    end
  end

endmodule

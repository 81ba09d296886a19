module tb_wfec_dmd_demap;
  import wfec_dmd_pkg::*;

  localparam int unsigned MAX_BURSTS = 2048;
  localparam int unsigned TIMEOUT = 20000;
  localparam int unsigned RANDOM_ROUNDS = 300;

  typedef enum int {
    READY_LOW,
    READY_HIGH,
    READY_RANDOM
  } ready_mode_e;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  logic car_valid;
  dmd_dsym_t car_sym;
  logic demap_space;
  dmd_burst_t [CHANNELS-1:0] active;
  logic [CHANNELS-1:0][GAIN_W-1:0] llr_gain;
  logic [CHANNELS-1:0] stop;
  logic req_valid;
  dmd_wr_req_t req;
  logic req_ready;
  logic beat_valid;
  dmd_wr_beat_t beat;
  logic beat_ready;
  logic inject_taken;

  wfec_dmd_demap u_demap (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_car_valid      (car_valid),
      .i_car_sym        (car_sym),
      .o_demap_space    (demap_space),
      .i_active         (active),
      .i_llr_gain       (llr_gain),
      .i_stop           (stop),
      .o_dmap_req_valid (req_valid),
      .o_dmap_req       (req),
      .i_dmap_req_ready (req_ready),
      .o_dmap_beat_valid(beat_valid),
      .o_dmap_beat      (beat),
      .i_dmap_beat_ready(beat_ready),
      .i_inject_arm     (1'b0),
      .o_inject_taken   (inject_taken)
  );

  // bursts and their expected requests, from the interface specification
  int n_bursts = 0;
  int b_ch[MAX_BURSTS];
  longint b_addr[MAX_BURSTS];
  int b_ndata[MAX_BURSTS];
  int b_gain[MAX_BURSTS];
  int b_sent[MAX_BURSTS];
  int b_next_req[MAX_BURSTS];
  bit b_stopped[MAX_BURSTS];
  int b_sym_i[MAX_BURSTS][$];
  int b_sym_q[MAX_BURSTS][$];
  longint b_req_addr[MAX_BURSTS][$];
  int b_req_beats[MAX_BURSTS][$];
  int b_req_first[MAX_BURSTS][$];

  int ch_burst[CHANNELS];
  bit ch_has_burst[CHANNELS];

  // stop state per channel, as the monitor sees it
  bit quiet[CHANNELS];
  bit kept_valid[CHANNELS];
  dmd_wr_req_t kept[CHANNELS];
  int quiet_run[CHANNELS];

  logic [63:0] owed_words[$];
  bit prev_refused = 1'b0;
  dmd_wr_req_t prev_req;
  logic form_prev = 1'b0;
  logic [CH_W-1:0] form_prev_ch;

  ready_mode_e req_mode = READY_LOW;
  int req_percent = 70;
  int beat_percent = 70;

  int errors = 0;
  int cycle = 0;
  int last_progress = 0;
  int checked_reqs = 0;
  int checked_beats = 0;
  int stops_done = 0;
  int stops_kept = 0;
  int cover_cause_form = 0;
  int cover_words_uncovered = 0;

  task automatic fail(input string what);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, what);
  endtask

  function automatic int llr(input int gain, input int z);
    longint v;
    v = (longint'(gain) * longint'(z) + 64'sd32768) >>> 16;
    if (v > 31) v = 31;
    if (v < -31) v = -31;
    return int'(v);
  endfunction

  function automatic logic [63:0] expected_word(input int id, input int w);
    logic [63:0] word;
    word = '0;
    for (int k = 0; k < 8; k++) begin
      int byte_index;
      int s;
      byte_index = 8 * w + k;
      s = byte_index / 2;
      if (s < b_ndata[id])
        word[8*k+:8] = 8'(llr(b_gain[id], (byte_index % 2 == 0) ? b_sym_i[id][s] : b_sym_q[id][s]));
    end
    return word;
  endfunction

  function automatic int words_of(input int id);
    return (b_ndata[id] + 3) / 4;
  endfunction

  function automatic bit request_matches(input int id, input int k, input dmd_wr_req_t r);
    bit last;
    int pad;
    last = (k == b_req_addr[id].size() - 1);
    pad  = last ? 8 * words_of(id) - 2 * b_ndata[id] : 0;
    return longint'(r.addr) == b_req_addr[id][k] && int'(r.beats) == b_req_beats[id][k] &&
        int'(r.ch) == b_ch[id] && int'(r.pad_bytes) == pad && r.last == last;
  endfunction

  // a new burst with random symbols and its request list
  function automatic int new_burst(input int c, input longint addr, input int ndata);
    int id;
    int gain;
    int reach;
    longint a;
    int left;
    int first;
    id = n_bursts++;
    if (id >= MAX_BURSTS) $fatal(1, "too many bursts");
    gain  = $urandom_range(65535, 256);
    reach = 40 * 65536 / gain;
    if (reach > 32767) reach = 32767;
    b_ch[id] = c;
    b_addr[id] = addr;
    b_ndata[id] = ndata;
    b_gain[id] = gain;
    b_sent[id] = 0;
    b_next_req[id] = 0;
    b_stopped[id] = 1'b0;
    for (int s = 0; s < ndata; s++) begin
      b_sym_i[id].push_back($urandom_range(2 * reach) - reach);
      b_sym_q[id].push_back($urandom_range(2 * reach) - reach);
    end
    a = addr;
    left = (ndata + 3) / 4;
    first = 0;
    while (left > 0) begin
      int n;
      n = 16;
      if ((4096 - a % 4096) / 8 < longint'(n)) n = int'((4096 - a % 4096) / 8);
      if (left < n) n = left;
      b_req_addr[id].push_back(a);
      b_req_beats[id].push_back(n);
      b_req_first[id].push_back(first);
      a += 8 * n;
      first += n;
      left -= n;
    end
    return id;
  endfunction

  // the dma side: requests by mode, beats only of accepted requests
  always @(negedge clk) begin
    case (req_mode)
      READY_LOW:  req_ready = 1'b0;
      READY_HIGH: req_ready = rst_n;
      default:    req_ready = rst_n && ($urandom_range(99) < req_percent);
    endcase
    beat_ready = rst_n && owed_words.size() > 0 && ($urandom_range(99) < beat_percent);
  end

  // checks of every output
  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;

      // a stop holds from its own cycle, keeping only the request refused in the cycle before
      for (int c = 0; c < CHANNELS; c++) begin
        if (stop[c]) begin
          quiet[c] = 1'b1;
          quiet_run[c] = 0;
          kept_valid[c] = prev_refused && int'(prev_req.ch) == c;
          kept[c] = prev_req;
          if (ch_has_burst[c]) b_stopped[ch_burst[c]] = 1'b1;
          stops_done++;
          if (kept_valid[c]) stops_kept++;
          if (form_prev && int'(form_prev_ch) == c) cover_cause_form++;
          if (u_demap.wptr_r[c] != u_demap.covered_ptr_r[c]) cover_words_uncovered++;
        end
      end

      if (req_valid && quiet[req.ch] && !(kept_valid[req.ch] && req == kept[req.ch]))
        fail($sformatf(
             "channel %0d offers request %h (%0d beats) after its stop", req.ch, req.addr, req.beats
             ));
      if (prev_refused && !(req_valid && req == prev_req))
        fail($sformatf(
             "request %h of channel %0d withdrawn while refused", prev_req.addr, prev_req.ch));

      for (int c = 0; c < CHANNELS; c++) begin
        if (req_valid && int'(req.ch) == c) quiet_run[c] = 0;
        else quiet_run[c]++;
      end

      // a beat ahead of every accepted one belongs to the request on offer
      if (beat_valid && owed_words.size() == 0) begin
        if (!req_valid) begin
          fail("beat offered with no request accepted or on offer");
        end else if (ch_has_burst[req.ch]) begin
          int id;
          int k;
          id = ch_burst[req.ch];
          k  = b_next_req[id];
          if (k < b_req_addr[id].size() && request_matches(id, k, req))
            if (beat.data != expected_word(id, b_req_first[id][k]))
              fail($sformatf(
                   "beat %h offered is not the first word of request %h", beat.data, req.addr));
        end
      end

      if (req_valid && req_ready) begin
        int c;
        int id;
        int k;
        c = int'(req.ch);
        if (quiet[c] && kept_valid[c] && req == kept[c]) kept_valid[c] = 1'b0;
        if (!ch_has_burst[c]) begin
          fail($sformatf("request of channel %0d without a burst", c));
        end else begin
          id = ch_burst[c];
          k  = b_next_req[id];
          if (k >= b_req_addr[id].size()) begin
            fail($sformatf("burst %0d: extra request %h", id, req.addr));
          end else if (!request_matches(id, k, req)) begin
            fail($sformatf(
                 "burst %0d request %0d: got %h %0d beats pad %0d last %0d, expected %h %0d beats",
                 id,
                 k,
                 req.addr,
                 req.beats,
                 req.pad_bytes,
                 req.last,
                 b_req_addr[id][k],
                 b_req_beats[id][k]
                 ));
          end else begin
            int end_word;
            end_word = b_req_first[id][k] + b_req_beats[id][k];
            if (4 * end_word > b_sent[id] && b_sent[id] != b_ndata[id])
              fail($sformatf("burst %0d request %0d accepted before its symbols", id, k));
            for (int w = b_req_first[id][k]; w < end_word; w++)
            owed_words.push_back(expected_word(id, w));
            b_next_req[id]++;
          end
        end
        checked_reqs++;
        last_progress = cycle;
      end

      if (beat_valid && beat_ready) begin
        if (owed_words.size() == 0) begin
          fail("beat taken with none owed");
        end else begin
          logic [63:0] want;
          want = owed_words.pop_front();
          if (beat.data != want || beat.err)
            fail($sformatf("beat %h err %0d, expected %h err 0", beat.data, beat.err, want));
        end
        checked_beats++;
        last_progress = cycle;
      end

      if (inject_taken) fail("injection taken while none armed");
      prev_refused = req_valid && !req_ready;
      prev_req = req;
      form_prev = u_demap.form;
      form_prev_ch = u_demap.form_ch;
    end
  end

  // driving at the falling edge
  task automatic idle(input int n = 1);
    repeat (n) begin
      car_valid = 1'b0;
      stop = '0;
      @(negedge clk);
    end
  endtask

  task automatic watch(input int since, input string what);
    if (cycle - since > TIMEOUT) begin
      fail($sformatf("no progress: %s", what));
      $display("dmd_demap: FAIL, %0d errors", errors);
      $finish;
    end
  endtask

  // a channel's next burst follows once its last one is done, or two quiet cycles after a stop
  task automatic start(input int c, input int id);
    int since;
    since = cycle;
    if (ch_has_burst[c]) begin
      int old;
      old = ch_burst[c];
      while (quiet[c] ? (kept_valid[c] || quiet_run[c] < 2) :
             b_next_req[old] != b_req_addr[old].size()) begin
        watch(since, $sformatf("channel %0d waits to start burst %0d", c, id));
        idle();
      end
    end
    quiet[c] = 1'b0;
    kept_valid[c] = 1'b0;
    ch_burst[c] = id;
    ch_has_burst[c] = 1'b1;
    active[c] = '0;
    active[c].ch = CH_W'(c);
    active[c].ndata = NDATA_W'(b_ndata[id]);
    active[c].out_addr = AXI_AW'(b_addr[id]);
    llr_gain[c] = GAIN_W'(b_gain[id]);
  endtask

  task automatic send(input int c, input int n);
    int id;
    int since;
    id = ch_burst[c];
    since = cycle;
    repeat (n) begin
      int s;
      while (!demap_space) begin
        watch(since, "demap_space");
        idle();
      end
      s = b_sent[id];
      if (s >= b_ndata[id]) $fatal(1, "burst %0d has no symbol left", id);
      car_valid = 1'b1;
      stop = '0;
      car_sym.ch = CH_W'(c);
      car_sym.i = SYM_W'(b_sym_i[id][s]);
      car_sym.q = SYM_W'(b_sym_q[id][s]);
      car_sym.last = (s == b_ndata[id] - 1);
      car_sym.err = 1'b0;
      b_sent[id]++;
      @(negedge clk);
    end
    car_valid = 1'b0;
  endtask

  task automatic stop_channel(input int c);
    car_valid = 1'b0;
    stop = '0;
    stop[c] = 1'b1;
    @(negedge clk);
    stop = '0;
  endtask

  // every accepted beat sent, nothing on offer, and every burst not stopped written whole
  task automatic drain();
    int still;
    int since;
    req_mode = READY_RANDOM;
    still = 0;
    since = cycle;
    while (still < 40) begin
      watch(since, "drain");
      if (req_valid || beat_valid || owed_words.size() != 0) still = 0;
      else still++;
      idle();
    end
    for (int c = 0; c < CHANNELS; c++) begin
      if (kept_valid[c])
        fail($sformatf("channel %0d: the request kept at the stop was never taken", c));
      if (ch_has_burst[c] && !b_stopped[ch_burst[c]] &&
          b_sent[ch_burst[c]] == b_ndata[ch_burst[c]] &&
          b_next_req[ch_burst[c]] != b_req_addr[ch_burst[c]].size())
        fail($sformatf(
             "burst %0d: %0d of %0d requests",
             ch_burst[c],
             b_next_req[ch_burst[c]],
             b_req_addr[ch_burst[c]].size()
             ));
    end
  endtask

  // a whole burst of a channel, after its earlier ones
  task automatic full_burst(input int c, input longint addr, input int ndata);
    int id;
    id = new_burst(c, addr, ndata);
    start(c, id);
    send(c, ndata);
  endtask

  task automatic report(input string name, input int first_error);
    $display("dmd_demap: %s, %0d errors", name, errors - first_error);
  endtask

  task automatic expect_queued(input int count, input string name);
    if (!(req_valid && int'(u_demap.req_count) == count))
      fail($sformatf(
           "%s: %0d requests queued, not the %0d the case needs", name, u_demap.req_count, count));
  endtask

  // channel 0's one-word request on offer, channel 1's queued behind it, then a stop
  task automatic case_queued(input int stopped);
    int a;
    int b;
    int stopped_id;
    req_mode = READY_LOW;
    a = new_burst(0, 64'h0000_1FF8, 64);
    b = new_burst(1, 64'h0004_3FF8, 64);
    start(0, a);
    start(1, b);
    send(0, 4);
    send(1, 4);
    idle(20);
    expect_queued(2, "queued case");
    if (!(req_valid && req.ch == 0)) fail("queued case: channel 0 not on offer");
    stop_channel(stopped);
    idle(6);
    req_mode = READY_RANDOM;
    idle(30);
    send(1 - stopped, 60);
    drain();
    stopped_id = (stopped == 0) ? a : b;
    if (b_next_req[stopped_id] != ((stopped == 0) ? 1 : 0))
      fail($sformatf(
           "queued case, stop of channel %0d: %0d requests of the stopped burst taken",
           stopped,
           b_next_req[stopped_id]
           ));
    full_burst(stopped, stopped == 0 ? 64'h0000_8000 : 64'h0004_8000, 70);
    drain();
  endtask

  // two requests of one channel, the first on offer, then a stop
  task automatic case_two(input int c);
    int a;
    req_mode = READY_LOW;
    a = new_burst(c, 64'h0010_0FF8 + 64'(c) * 64'h1_0000, 66);
    start(c, a);
    send(c, 66);
    idle(30);
    expect_queued(2, "two-request case");
    stop_channel(c);
    idle(6);
    req_mode = READY_RANDOM;
    drain();
    if (b_next_req[a] != 1) fail($sformatf("two-request case: %0d requests taken", b_next_req[a]));
    full_burst(c, 64'h0020_0000 + 64'(c) * 64'h1_0000, 66);
    drain();
  endtask

  // a stop at every offset from the cycle of a burst's fourth symbol, alone or behind another
  // channel's refused request, with the dma refusing or taking at once
  task automatic case_sweep(input int offset, input bit behind, input bit take);
    int a;
    int b;
    req_mode = take ? READY_HIGH : READY_LOW;
    if (behind) begin
      a = new_burst(0, 64'h0030_0FF8, 64);
      start(0, a);
      send(0, 4);
      idle(20);
    end
    b = new_burst(1, 64'h0040_0FF8 + 64'(offset) * 64'h1000, 64);
    start(1, b);
    send(1, 4);
    idle(offset);
    stop_channel(1);
    idle(10);
    req_mode = READY_RANDOM;
    if (behind) send(0, 60);
    drain();
    full_burst(1, 64'h0050_0000 + 64'(offset) * 64'h1000, 64);
    drain();
  endtask

  // random bursts on three channels, with stops at random points and a random dma
  task automatic random_round();
    int chans[3];
    int ids[3];
    int stop_at[3];
    int busy;
    int since;
    chans[0] = $urandom_range(CHANNELS - 1);
    chans[1] = (chans[0] + 1 + $urandom_range(CHANNELS - 3)) % CHANNELS;
    chans[2] = (chans[1] + 1) % CHANNELS;
    if (chans[2] == chans[0]) chans[2] = (chans[2] + 1) % CHANNELS;
    req_mode = READY_RANDOM;
    req_percent = $urandom_range(90, 5);
    beat_percent = $urandom_range(95, 20);
    for (int j = 0; j < 3; j++) begin
      longint addr;
      int ndata;
      ndata = $urandom_range(160, 64);
      addr  = 64'($urandom_range(32'h00ff_ffff)) & ~64'h7;
      if ($urandom_range(1) == 0)
        addr = (addr & ~64'hfff) + 64'h1000 - 64'(8 * $urandom_range(4, 1));
      ids[j] = new_burst(chans[j], addr, ndata);
      start(chans[j], ids[j]);
      stop_at[j] = ($urandom_range(2) == 0) ? -1 : $urandom_range(ndata);
    end

    // a stop only while the burst still has a request to come
    busy  = 3;
    since = cycle;
    while (busy > 0) begin
      int j;
      int id;
      watch(since, "random round");
      j  = $urandom_range(2);
      id = ids[j];
      if (b_next_req[id] == b_req_addr[id].size()) stop_at[j] = -1;
      if (stop_at[j] >= 0 && b_sent[id] >= stop_at[j] && $urandom_range(7) == 0) begin
        stop_channel(chans[j]);
        stop_at[j] = -1;
      end else if (!b_stopped[id] && b_sent[id] < b_ndata[id] && $urandom_range(99) < 70) begin
        send(chans[j], 1);
      end else begin
        idle();
      end
      busy = 0;
      for (int k = 0; k < 3; k++)
      if (stop_at[k] >= 0 || (!b_stopped[ids[k]] && b_sent[ids[k]] < b_ndata[ids[k]])) busy++;
    end
    drain();
  endtask

  initial begin
    int first_error;
    active = '0;
    llr_gain = '0;
    stop = '0;
    car_valid = 1'b0;
    car_sym = '0;
    req_ready = 1'b0;
    beat_ready = 1'b0;
    for (int c = 0; c < CHANNELS; c++) begin
      quiet[c] = 1'b0;
      kept_valid[c] = 1'b0;
      quiet_run[c] = 0;
      ch_has_burst[c] = 1'b0;
    end
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    first_error = errors;
    case_queued(1);
    report("stop of the queued channel 1", first_error);
    first_error = errors;
    case_queued(0);
    report("stop of channel 0 on offer", first_error);
    first_error = errors;
    case_two(0);
    case_two(5);
    report("stop with a second request queued", first_error);
    for (int offset = 0; offset <= 10; offset++) begin
      first_error = errors;
      case_sweep(offset, 1'b0, 1'b0);
      case_sweep(offset, 1'b0, 1'b1);
      case_sweep(offset, 1'b1, 1'b0);
      report($sformatf("stop %0d cycles after the fourth symbol", offset + 1), first_error);
    end
    first_error = errors;
    for (int r = 0; r < RANDOM_ROUNDS; r++) random_round();
    report($sformatf("%0d random rounds", RANDOM_ROUNDS), first_error);

    if (cover_cause_form == 0) fail("no stop followed a request formed in the cycle before");
    if (cover_words_uncovered == 0) fail("no stop met complete words that no request covered");
    $display(
        "dmd_demap: %0d bursts, %0d stops (%0d kept one), %0d requests, %0d beats, %0d cycles",
        n_bursts, stops_done, stops_kept, checked_reqs, checked_beats, cycle);
    $display("dmd_demap: %0d stops in the cycle after a request formed, %0d with words uncovered",
             cover_cause_form, cover_words_uncovered);
    if (errors == 0) $display("dmd_demap: PASS");
    else $display("dmd_demap: FAIL, %0d errors", errors);
    $finish;
  end

endmodule

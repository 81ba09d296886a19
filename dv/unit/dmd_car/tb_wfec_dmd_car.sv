module tb_wfec_dmd_car;
  import wfec_dmd_pkg::*;

  localparam int unsigned MAX_BURSTS = 256;
  localparam int unsigned TIMEOUT = 400000;
  localparam int unsigned STOP_QUIET = 64;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  // dut connections
  logic trk_valid;
  dmd_sym_t trk_sym;
  logic [CHANNELS-1:0] car_space;
  logic car_valid;
  dmd_dsym_t car_sym;
  logic demap_space;
  dmd_burst_t [CHANNELS-1:0] active;
  logic [CHANNELS-1:0][GAIN_W-1:0] llr_gain;
  logic [CHANNELS-1:0] stop;
  logic [UW_SLOTS*UW_MAX*2-1:0] uw_table;
  logic car_inject_arm;
  logic car_inject_taken;
  logic out_inject_arm;
  logic out_inject_taken;
  logic req_valid;
  dmd_wr_req_t req;
  logic req_ready;
  logic beat_valid;
  dmd_wr_beat_t beat;
  logic beat_ready;
  logic beat_random;
  int pending_beats = 0;

  // the sink takes beats only of requests that it has accepted
  assign beat_ready = beat_random && pending_beats > 0;

  wfec_dmd_car u_car (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_trk_valid   (trk_valid),
      .i_trk_sym     (trk_sym),
      .o_car_space   (car_space),
      .o_car_valid   (car_valid),
      .o_car_sym     (car_sym),
      .i_demap_space (demap_space),
      .i_active      (active),
      .i_stop        (stop),
      .i_uw_table    (uw_table),
      .i_inject_arm  (car_inject_arm),
      .o_inject_taken(car_inject_taken)
  );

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
      .i_inject_arm     (out_inject_arm),
      .o_inject_taken   (out_inject_taken)
  );

  // vectors
  int n_bursts;
  int b_ch[MAX_BURSTS], b_slot[MAX_BURSTS], b_uw[MAX_BURSTS], b_pl[MAX_BURSTS];
  int b_pp[MAX_BURSTS], b_ndata[MAX_BURSTS], b_gain[MAX_BURSTS], b_nsym[MAX_BURSTS];
  int b_stop[MAX_BURSTS], b_nreq[MAX_BURSTS], b_nwords[MAX_BURSTS];
  longint b_addr[MAX_BURSTS];
  int sym_off[MAX_BURSTS], car_off[MAX_BURSTS], req_off[MAX_BURSTS], word_off[MAX_BURSTS];
  int sym_i[$], sym_q[$], sym_err[$];
  int ec_i[$], ec_q[$], ec_err[$], ec_last[$];
  longint er_addr[$];
  int er_beats[$], er_pad[$], er_last[$], er_first[$];
  logic [63:0] ew_data[$];
  int ew_err[$];

  // per-channel progress
  typedef enum int {
    CH_NEXT,
    CH_SEND,
    CH_WAIT,
    CH_DRAIN,
    CH_END
  } ch_state_e;

  ch_state_e ch_state[CHANNELS];
  int ch_queue[CHANNELS][$];
  int ch_burst[CHANNELS];
  int ch_sent[CHANNELS];
  int ch_data[CHANNELS];
  int ch_car[CHANNELS];
  int ch_req[CHANNELS];
  int ch_beats_done[CHANNELS];
  int ch_wait[CHANNELS];
  bit ch_stopped[CHANNELS];

  typedef struct {
    int burst;
    int index;
    int beat;
  } accepted_t;
  accepted_t accepted[$];

  int errors = 0;
  int checked_syms = 0;
  int checked_reqs = 0;
  int checked_beats = 0;
  int stops_done = 0;
  int car_injections = 0;
  int out_injections = 0;
  int unexpected_err_beats = 0;
  int bursts_done = 0;
  int demand_cycles = 0;
  int demand_symbols = 0;
  int send_percent = 60;
  int sink_percent = 80;
  int min_rate_percent = 0;
  int cycle = 0;
  int last_progress = 0;
  bit sent_data;
  int sent_burst;
  int sent_index;
  bit mon_data;
  int mon_burst;
  int mon_index;

  task automatic fail(input string what);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, what);
  endtask

  task automatic load(input string dir);
    int fd;
    int a, b, c, d, e;
    longint la;
    logic [63:0] w;
    fd = $fopen({dir, "/uw.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/uw.txt", dir);
    void'($fscanf(fd, "%h", uw_table));
    $fclose(fd);
    fd = $fopen({dir, "/bursts.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open bursts");
    n_bursts = 0;
    while ($fscanf(
        fd,
        "%d %d %d %d %d %d %d %d %d %d %d %d",
        b_ch[n_bursts],
        b_slot[n_bursts],
        b_uw[n_bursts],
        b_pl[n_bursts],
        b_pp[n_bursts],
        b_ndata[n_bursts],
        b_gain[n_bursts],
        b_addr[n_bursts],
        b_nsym[n_bursts],
        b_stop[n_bursts],
        b_nreq[n_bursts],
        b_nwords[n_bursts]
    ) == 12) begin
      n_bursts++;
    end
    $fclose(fd);
    fd = $fopen({dir, "/syms.txt"}, "r");
    while ($fscanf(
        fd, "%d %d %d", a, b, c
    ) == 3) begin
      sym_i.push_back(a);
      sym_q.push_back(b);
      sym_err.push_back(c);
    end
    $fclose(fd);
    fd = $fopen({dir, "/exp_car.txt"}, "r");
    while ($fscanf(
        fd, "%d %d %d %d", a, b, c, d
    ) == 4) begin
      ec_i.push_back(a);
      ec_q.push_back(b);
      ec_err.push_back(c);
      ec_last.push_back(d);
    end
    $fclose(fd);
    fd = $fopen({dir, "/exp_req.txt"}, "r");
    while ($fscanf(
        fd, "%d %d %d %d %d", la, b, c, d, e
    ) == 5) begin
      er_addr.push_back(la);
      er_beats.push_back(b);
      er_pad.push_back(c);
      er_last.push_back(d);
      er_first.push_back(e);
    end
    $fclose(fd);
    fd = $fopen({dir, "/exp_words.txt"}, "r");
    while ($fscanf(
        fd, "%h %d", w, a
    ) == 2) begin
      ew_data.push_back(w);
      ew_err.push_back(a);
    end
    $fclose(fd);
    for (int k = 0; k < n_bursts; k++) begin
      sym_off[k]  = (k == 0) ? 0 : sym_off[k-1] + b_nsym[k-1];
      car_off[k]  = (k == 0) ? 0 : car_off[k-1] + b_ndata[k-1];
      req_off[k]  = (k == 0) ? 0 : req_off[k-1] + b_nreq[k-1];
      word_off[k] = (k == 0) ? 0 : word_off[k-1] + b_nwords[k-1];
      ch_queue[b_ch[k]].push_back(k);
    end
    if (sym_i.size() != sym_off[n_bursts-1] + b_nsym[n_bursts-1] ||
        ec_i.size() != car_off[n_bursts-1] + b_ndata[n_bursts-1] ||
        er_addr.size() != req_off[n_bursts-1] + b_nreq[n_bursts-1] ||
        ew_data.size() != word_off[n_bursts-1] + b_nwords[n_bursts-1])
      $fatal(1, "vector files disagree");
  endtask

  function automatic bit burst_output_done(input int b, input int c);
    return ch_req[c] == b_nreq[b] && ch_beats_done[c] == b_nreq[b];
  endfunction

  // symbol source, a tracker that honours car_space
  task automatic drive();
    int pick;
    int count;
    int waiting;
    int k;
    trk_valid <= 1'b0;
    stop <= '0;
    count = 0;
    pick = -1;
    waiting = 0;
    for (int c = 0; c < CHANNELS; c++) begin
      if (ch_state[c] == CH_SEND) waiting++;
      if (ch_state[c] == CH_SEND && car_space[c]) begin
        count++;
        if ($urandom_range(count - 1) == 0) pick = c;
      end
    end
    sent_data <= 1'b0;
    if (waiting > 0) demand_cycles++;
    if (pick >= 0 && $urandom_range(99) < send_percent) begin
      int b;
      b = ch_burst[pick];
      if (b_stop[b] >= 0 && ch_sent[pick] == b_stop[b]) begin
        stop[pick] <= 1'b1;
        ch_state[pick] = CH_DRAIN;
        ch_wait[pick]  = 0;
        stops_done++;
      end else begin
        k = sym_off[b] + ch_sent[pick];
        trk_valid   <= 1'b1;
        trk_sym.ch  <= CH_W'(pick);
        trk_sym.i   <= SYM_W'(sym_i[k]);
        trk_sym.q   <= SYM_W'(sym_q[k]);
        trk_sym.err <= sym_err[k][0];
        if (is_data(b, ch_sent[pick])) begin
          sent_data  <= 1'b1;
          sent_burst <= b;
          sent_index <= ch_data[pick];
          ch_data[pick]++;
        end
        ch_sent[pick]++;
        demand_symbols++;
        if (ch_sent[pick] == b_nsym[b]) ch_state[pick] = CH_WAIT;
      end
    end
  endtask

  function automatic bit is_data(input int b, input int t);
    int rest;
    if (t < b_uw[b]) return 1'b0;
    if (b_pl[b] == 0) return 1'b1;
    rest = (t - b_uw[b]) % (b_pp[b] + b_pl[b]);
    return rest < b_pp[b];
  endfunction

  task automatic start_bursts();
    for (int c = 0; c < CHANNELS; c++) begin
      if (ch_state[c] == CH_NEXT) begin
        if (ch_queue[c].size() == 0) begin
          ch_state[c] = CH_END;
        end else begin
          int b;
          b = ch_queue[c].pop_front();
          ch_burst[c] = b;
          ch_sent[c] = 0;
          ch_data[c] = 0;
          ch_car[c] = 0;
          ch_req[c] = 0;
          ch_beats_done[c] = 0;
          ch_stopped[c] = 1'b0;
          active[c] <= '0;
          active[c].ch <= CH_W'(c);
          active[c].uw_idx <= UW_IDX_W'(b_slot[b]);
          active[c].uw_len <= UW_LEN_W'(b_uw[b]);
          active[c].pl <= PL_W'(b_pl[b]);
          active[c].pp <= PP_W'(b_pp[b]);
          active[c].ndata <= NDATA_W'(b_ndata[b]);
          active[c].out_addr <= AXI_AW'(b_addr[b]);
          llr_gain[c] <= GAIN_W'(b_gain[b]);
          ch_state[c] = CH_SEND;
        end
      end
    end
  endtask

  // checks of every output
  always @(posedge clk) begin
    if (rst_n) begin
      if (car_valid) begin
        int c, b, k;
        c = int'(car_sym.ch);
        b = ch_burst[c];
        k = car_off[b] + ch_car[c];
        if (ch_stopped[c]) fail($sformatf("symbol of stopped channel %0d", c));
        else if (ch_car[c] >= b_ndata[b]) fail($sformatf("extra symbol on channel %0d", c));
        else if (int'(car_sym.i) != ec_i[k] || int'(car_sym.q) != ec_q[k] ||
                 int'(car_sym.err) != ec_err[k] || int'(car_sym.last) != ec_last[k])
          fail($sformatf(
               "burst %0d symbol %0d: got %0d %0d err %0d last %0d, expected %0d %0d err %0d last %0d",
               b,
               ch_car[c],
               int'(car_sym.i),
               int'(car_sym.q),
               car_sym.err,
               car_sym.last,
               ec_i[k],
               ec_q[k],
               ec_err[k],
               ec_last[k]
               ));
        ch_car[c]++;
        checked_syms++;
        last_progress = cycle;
      end

      if (req_valid && req_ready) begin
        int c, b, k;
        accepted_t a;
        c = int'(req.ch);
        b = ch_burst[c];
        k = req_off[b] + ch_req[c];
        if (ch_req[c] >= b_nreq[b]) fail($sformatf("extra request on channel %0d", c));
        else if (longint'(req.addr) != er_addr[k] || int'(req.beats) != er_beats[k] ||
                 int'(req.pad_bytes) != er_pad[k] || int'(req.last) != er_last[k])
          fail($sformatf(
               "burst %0d request %0d: got %h %0d pad %0d last %0d, expected %h %0d pad %0d last %0d",
               b,
               ch_req[c],
               req.addr,
               req.beats,
               req.pad_bytes,
               req.last,
               er_addr[k],
               er_beats[k],
               er_pad[k],
               er_last[k]
               ));
        pending_beats += int'(req.beats);
        a.burst = b;
        a.index = ch_req[c];
        a.beat  = 0;
        accepted.push_back(a);
        ch_req[c]++;
        checked_reqs++;
        last_progress = cycle;
      end

      if (beat_valid && beat_ready) begin
        accepted_t a;
        int k;
        int want_err;
        a = accepted[0];
        k = word_off[a.burst] + er_first[req_off[a.burst]+a.index] + a.beat;
        want_err = ew_err[k];
        if (beat.data != ew_data[k])
          fail($sformatf(
               "burst %0d word %0d: got %h expected %h",
               a.burst,
               k - word_off[a.burst],
               beat.data,
               ew_data[k]
               ));
        if (int'(beat.err) != want_err) begin
          if (beat.err && !want_err) unexpected_err_beats++;
          else fail($sformatf("burst %0d word %0d: err missing", a.burst, k - word_off[a.burst]));
        end
        accepted[0].beat++;
        pending_beats--;
        if (accepted[0].beat == er_beats[req_off[a.burst]+a.index]) begin
          void'(accepted.pop_front());
          ch_beats_done[b_ch[a.burst]]++;
        end
        checked_beats++;
        last_progress = cycle;
      end

      // a parity error in the store marks the symbol written in that cycle and its word
      if (car_inject_taken) begin
        if (!mon_data) fail("store injection without a data write");
        else begin
          ec_err[car_off[mon_burst]+mon_index] = 1;
          ew_err[word_off[mon_burst]+mon_index/4] = 1;
          car_injections++;
        end
      end
      if (out_inject_taken) out_injections++;
      mon_data  = trk_valid && sent_data;
      mon_burst = sent_burst;
      mon_index = sent_index;
      for (int c = 0; c < CHANNELS; c++) if (stop[c]) ch_stopped[c] = 1'b1;
    end
  end

  // dma side with random stalls
  always @(posedge clk) begin
    int slow;
    slow = ((cycle / 3000) % 4 == 2 && sink_percent < 100) ? 85 : 100 - sink_percent;
    req_ready   <= rst_n && ($urandom_range(99) >= slow);
    beat_random <= rst_n && ($urandom_range(99) >= slow);
  end

  initial begin
    string dir;
    if (!$value$plusargs("vectors=%s", dir)) dir = "vectors";
    void'($value$plusargs("send=%d", send_percent));
    void'($value$plusargs("sink=%d", sink_percent));
    void'($value$plusargs("min_rate=%d", min_rate_percent));
    load(dir);
    $display("dmd_car: %0d bursts, %0d symbols", n_bursts, sym_i.size());
    for (int c = 0; c < CHANNELS; c++) ch_state[c] = CH_NEXT;
    active = '0;
    llr_gain = '0;
    stop = '0;
    trk_valid = 1'b0;
    trk_sym = '0;
    car_inject_arm = 1'b0;
    out_inject_arm = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // drive at the falling edge, where car_space already shows this cycle's state
    while (1) begin
      int ended;
      @(negedge clk);
      cycle++;
      car_inject_arm <= (cycle == 3000);
      out_inject_arm <= (cycle == 2000);
      start_bursts();
      drive();
      ended = 0;
      for (int c = 0; c < CHANNELS; c++) begin
        int b;
        b = ch_burst[c];
        unique case (ch_state[c])
          CH_WAIT: begin
            if (burst_output_done(b, c)) begin
              if (ch_car[c] != b_ndata[b])
                fail($sformatf("burst %0d: %0d of %0d symbols", b, ch_car[c], b_ndata[b]));
              bursts_done++;
              ch_state[c] = CH_NEXT;
            end
          end
          // the next burst follows as soon as the stopped one shows no more requests,
          // while its symbols may still be inside the unit
          CH_DRAIN: begin
            ch_wait[c]++;
            if ((req_valid && int'(req.ch) == c) || ch_beats_done[c] != ch_req[c]) ch_wait[c] = 0;
            if (ch_wait[c] >= STOP_QUIET) begin
              if (ch_beats_done[c] != ch_req[c]) fail($sformatf("burst %0d: beats missing", b));
              bursts_done++;
              ch_state[c] = CH_NEXT;
            end
          end
          CH_END:  ended++;
          default: ;
        endcase
      end
      if (ended == CHANNELS) break;
      if (cycle - last_progress > TIMEOUT) begin
        fail("no progress");
        break;
      end
    end

    repeat (200) @(posedge clk);
    if (car_valid || req_valid || beat_valid || accepted.size() != 0) fail("output after the end");
    if (car_injections != 1) fail($sformatf("%0d store injections taken", car_injections));
    if (out_injections != 1 || unexpected_err_beats != out_injections)
      fail($sformatf(
           "%0d buffer injections, %0d beats with an unexpected err",
           out_injections,
           unexpected_err_beats
           ));
    $display(
        "dmd_car: %0d bursts (%0d stopped), %0d symbols, %0d requests, %0d beats checked, %0d cycles",
        bursts_done, stops_done, checked_syms, checked_reqs, checked_beats, cycle);
    $display("dmd_car: %0d symbols in %0d cycles with a symbol waiting, %0d.%03d symbols a cycle",
             demand_symbols, demand_cycles, demand_symbols / demand_cycles,
             (1000 * longint'(demand_symbols) / demand_cycles) % 1000);
    if (100 * demand_symbols < min_rate_percent * demand_cycles)
      fail($sformatf("input rate below %0d symbols per 100 cycles", min_rate_percent));
    if (errors == 0) $display("dmd_car: PASS");
    else $display("dmd_car: FAIL, %0d errors", errors);
    $finish;
  end

endmodule

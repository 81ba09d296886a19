module tb_wfec_dmd_front;
  import wfec_dmd_pkg::*;

  localparam int unsigned GRP_MF_CODE = 1;
  localparam int unsigned GRP_SBUF_CODE = 2;
  localparam int unsigned RESPONSE_DELAY = 3;
  localparam int INJECT_REACH = 12;

  logic i_clk = 1'b0;
  logic i_rst_n = 1'b0;

  always #5 i_clk = !i_clk;

  // ports
  logic smp_valid;
  logic signed [SMP_W-1:0] smp_i;
  logic signed [SMP_W-1:0] smp_q;
  logic [CHANNELS-1:0] ch_enable;
  logic [CHANNELS-1:0][R_W-1:0] ch_r;
  logic [CHANNELS-1:0][GAIN_W-1:0] ch_gain;
  logic [CHANNELS-1:0][NCO_W-1:0] ch_nco;
  logic [CHANNELS-1:0][CSET_W-1:0] ch_cset;
  logic [COEF_SETS-1:0][MF_COEFS-1:0][COEF_W-1:0] coef;
  logic [CHANNELS-1:0][LOAD_W-1:0] ch_load;
  logic ddc_valid;
  dmd_smp_t ddc_smp;
  logic mf_valid;
  dmd_mf_smp_t mf_smp;
  logic [CHANNELS-1:0][SIDX_W-1:0] wr_idx;
  logic [CHANNELS-1:0] hold_valid;
  logic [CHANNELS-1:0][SIDX_W-1:0] hold_idx;
  logic [CHANNELS-1:0] overrun;
  logic acq_rd_valid;
  dmd_sbuf_rd_t acq_rd;
  logic acq_rd_ready;
  logic acq_rdata_valid;
  dmd_sbuf_word_t acq_rdata;
  logic trk_rd_valid;
  dmd_sbuf_rd_t trk_rd;
  logic trk_rd_ready;
  logic trk_rdata_valid;
  dmd_sbuf_word_t trk_rdata;
  logic mf_inject_arm;
  logic mf_inject_taken;
  logic sbuf_inject_arm;
  logic sbuf_inject_taken;

  wfec_dmd_ddc u_ddc (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_smp_valid(smp_valid),
      .i_smp_i    (smp_i),
      .i_smp_q    (smp_q),
      .i_ch_enable(ch_enable),
      .i_ch_r     (ch_r),
      .i_ch_gain  (ch_gain),
      .i_ch_nco   (ch_nco),
      .o_ch_load  (ch_load),
      .o_ddc_valid(ddc_valid),
      .o_ddc_smp  (ddc_smp)
  );

  wfec_dmd_mf u_mf (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_ch_enable   (ch_enable),
      .i_ch_cset     (ch_cset),
      .i_coef        (coef),
      .i_ddc_valid   (ddc_valid),
      .i_ddc_smp     (ddc_smp),
      .o_mf_valid    (mf_valid),
      .o_mf_smp      (mf_smp),
      .i_inject_arm  (mf_inject_arm),
      .o_inject_taken(mf_inject_taken)
  );

  wfec_dmd_sbuf u_sbuf (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_ch_enable      (ch_enable),
      .i_mf_valid       (mf_valid),
      .i_mf_smp         (mf_smp),
      .o_wr_idx         (wr_idx),
      .i_hold_valid     (hold_valid),
      .i_hold_idx       (hold_idx),
      .o_overrun        (overrun),
      .i_acq_rd_valid   (acq_rd_valid),
      .i_acq_rd         (acq_rd),
      .o_acq_rd_ready   (acq_rd_ready),
      .o_acq_rdata_valid(acq_rdata_valid),
      .o_acq_rdata      (acq_rdata),
      .i_trk_rd_valid   (trk_rd_valid),
      .i_trk_rd         (trk_rd),
      .o_trk_rd_ready   (trk_rd_ready),
      .o_trk_rdata_valid(trk_rdata_valid),
      .o_trk_rdata      (trk_rdata),
      .i_inject_arm     (sbuf_inject_arm),
      .o_inject_taken   (sbuf_inject_taken)
  );

  // case data
  int cycles;
  int stim_valid[];
  int stim_i[];
  int stim_q[];
  int stim_mask[];
  int event_kind[$];
  int event_cycle[$];
  int event_a[$];
  longint event_b[$];
  int expect_i[longint];
  int expect_q[longint];
  int count_value[longint];
  int count_complete[longint];
  bit overrun_expected[longint];
  int hold_on[CHANNELS];
  int hold_at[CHANNELS];

  // scoreboard state
  int epoch[CHANNELS];
  int mf_count[CHANNELS];
  bit mf_err_seen[longint];
  longint mf_emit_cycle[longint];
  bit sbuf_bad_word[longint];
  int errors;
  int checks;
  int mf_checked;
  int reads_checked;
  int reads_served;
  int reads_empty;
  int overruns_seen;
  int cycle;

  int mf_inject_cycle;
  int mf_marked;
  int mf_first_ch;
  int mf_first_n;
  int mf_first_epoch;
  bit sbuf_inject_pending;

  typedef struct {
    int due;
    bit trk;
    int ch;
    int ep;
    longint idx;
    bit check;
    bit served;
  } pending_t;
  pending_t pending[$];

  function automatic longint key(int ch, int ep, longint n);
    return (longint'(ch) << 48) | (longint'(ep) << 40) | n;
  endfunction

  function automatic int unsigned16(logic [IQ_W-1:0] value);
    return int'(value);
  endfunction

  task automatic fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, message);
  endtask

  task automatic load_case(string folder);
    int fd;
    int count;
    int c;
    int ep;
    int n;
    int a;
    int b;
    int d;
    int e;
    longint w;
    int gain_value;
    int cset_value;
    longint nco_value;

    fd = $fopen({folder, "/config.txt"}, "r");
    if (fd == 0) $fatal(1, "missing %s/config.txt", folder);
    void'($fscanf(fd, "%d", cycles));
    for (int ch = 0; ch < CHANNELS; ch++) begin
      void'($fscanf(fd, "%d %d %d %d %d %d", a, gain_value, cset_value, nco_value, b, d));
      ch_r[ch] = R_W'(a);
      ch_gain[ch] = GAIN_W'(gain_value);
      ch_cset[ch] = CSET_W'(cset_value);
      ch_nco[ch] = NCO_W'(nco_value);
      hold_on[ch] = b;
      hold_at[ch] = d;
    end
    for (int s = 0; s < COEF_SETS; s++) begin
      for (int k = 0; k < MF_COEFS; k++) begin
        void'($fscanf(fd, "%d", a));
        coef[s][k] = COEF_W'(a);
      end
    end
    $fclose(fd);

    stim_valid = new[cycles];
    stim_i = new[cycles];
    stim_q = new[cycles];
    stim_mask = new[cycles];
    fd = $fopen({folder, "/stim.txt"}, "r");
    for (int t = 0; t < cycles; t++) begin
      void'($fscanf(fd, "%d %d %d %d", stim_valid[t], stim_i[t], stim_q[t], stim_mask[t]));
    end
    $fclose(fd);

    fd = $fopen({folder, "/events.txt"}, "r");
    forever begin
      void'($fscanf(fd, "%d %d %d %d", e, a, b, w));
      if (e == 9) break;
      event_kind.push_back(e);
      event_cycle.push_back(a);
      event_a.push_back(b);
      event_b.push_back(w);
    end
    $fclose(fd);

    fd = $fopen({folder, "/expect.txt"}, "r");
    void'($fscanf(fd, "%d", count));
    for (int r = 0; r < count; r++) begin
      void'($fscanf(fd, "%d %d %d %d %d", c, ep, n, a, b));
      expect_i[key(c, ep, n)] = a;
      expect_q[key(c, ep, n)] = b;
    end
    $fclose(fd);

    fd = $fopen({folder, "/counts.txt"}, "r");
    void'($fscanf(fd, "%d", count));
    for (int r = 0; r < count; r++) begin
      void'($fscanf(fd, "%d %d %d %d", c, ep, n, a));
      count_value[key(c, ep, 0)] = n;
      count_complete[key(c, ep, 0)] = a;
    end
    $fclose(fd);

    fd = $fopen({folder, "/overruns.txt"}, "r");
    void'($fscanf(fd, "%d", count));
    for (int r = 0; r < count; r++) begin
      void'($fscanf(fd, "%d %d %d", c, ep, n));
      overrun_expected[key(c, ep, n)] = 1'b1;
    end
    $fclose(fd);
  endtask

  // filter outputs against the model, err only on the injected run
  task automatic check_mf();
    longint k;
    int c;
    int n;
    if (!mf_valid) return;
    c = int'(mf_smp.ch);
    n = mf_count[c];
    k = key(c, epoch[c], n);
    mf_count[c]++;
    if (!expect_i.exists(k)) begin
      fail($sformatf("filter output %0d of channel %0d epoch %0d beyond the model's", n, c, epoch[c]
           ));
      return;
    end
    mf_checked++;
    checks++;
    if (unsigned16(mf_smp.i) != expect_i[k] || unsigned16(mf_smp.q) != expect_q[k]) begin
      fail($sformatf(
           "channel %0d sample %0d: got (%0d, %0d), model (%0d, %0d)",
           c,
           n,
           unsigned16(
               mf_smp.i
           ),
           unsigned16(
               mf_smp.q
           ),
           expect_i[k],
           expect_q[k]
           ));
    end
    mf_err_seen[k]   = mf_smp.err;
    mf_emit_cycle[k] = cycle;
    if (mf_smp.err) begin
      if (mf_marked == 0) begin
        mf_first_ch = c;
        mf_first_n = n;
        mf_first_epoch = epoch[c];
        if (mf_inject_cycle < 0) fail("filter err without an injection");
      end else if (c != mf_first_ch || epoch[c] != mf_first_epoch || n != mf_first_n + mf_marked) begin
        fail($sformatf(
             "filter err on channel %0d sample %0d outside the run after %0d", c, n, mf_first_n));
      end
      mf_marked++;
    end
  endtask

  // word layout and history rule of the sample buffer
  task automatic issue_reads();
    for (int p = 0; p < 2; p++) begin
      bit busy;
      busy = (p == 0) ? (acq_rd_valid && !acq_rd_ready) : (trk_rd_valid && !trk_rd_ready);
      if (!busy) begin
        int c;
        int choice;
        longint d;
        dmd_sbuf_rd_t request;
        bit go;
        c = $urandom_range(CHANNELS - 1);
        choice = $urandom_range(99);
        go = ch_enable[c] && ($urandom_range(3) != 0);
        if (choice < 45) d = 4;
        else if (choice < 80) d = 4 * longint'($urandom_range(126, 2));
        else if (choice < 90) d = 4 * longint'($urandom_range(1, 0)) - 4;
        else d = 4 * longint'($urandom_range(150, 129));
        request.ch  = CH_W'(c);
        request.idx = SIDX_W'(longint'(wr_idx[c]) - d + longint'($urandom_range(3)));
        if (p == 0) begin
          acq_rd_valid <= go;
          acq_rd <= request;
        end else begin
          trk_rd_valid <= go;
          trk_rd <= request;
        end
      end
    end
  endtask

  task automatic accept_reads();
    for (int p = 0; p < 2; p++) begin
      logic valid;
      logic ready;
      dmd_sbuf_rd_t request;
      valid   = (p == 0) ? acq_rd_valid : trk_rd_valid;
      ready   = (p == 0) ? acq_rd_ready : trk_rd_ready;
      request = (p == 0) ? acq_rd : trk_rd;
      if (valid && ready) begin
        pending_t entry;
        longint   aligned;
        longint   d;
        longint   written;
        aligned = longint'(request.idx) & ~longint'(SBUF_GROUP - 1);
        d = (longint'(wr_idx[request.ch]) - aligned) & 64'hFFFF_FFFF;
        written = longint'(wr_idx[request.ch]);
        entry.due = cycle + RESPONSE_DELAY;
        entry.trk = (p == 1);
        entry.ch = int'(request.ch);
        entry.ep = epoch[request.ch];
        entry.idx = aligned;
        entry.check = (d != SBUF_DEPTH);
        entry.served = (d >= SBUF_GROUP) && (d <= ((written < SBUF_DEPTH) ? written : SBUF_DEPTH));
        pending.push_back(entry);
      end
    end
  endtask

  task automatic check_responses();
    bit due_acq;
    bit due_trk;
    due_acq = 1'b0;
    due_trk = 1'b0;
    while (pending.size() > 0 && pending[0].due == cycle) begin
      pending_t entry;
      dmd_sbuf_word_t word;
      entry = pending.pop_front();
      word  = entry.trk ? trk_rdata : acq_rdata;
      if (entry.trk) due_trk = 1'b1;
      else due_acq = 1'b1;
      if (entry.check) begin
        reads_checked++;
        checks++;
        for (int lane = 0; lane < SBUF_GROUP; lane++) begin
          longint k;
          int want_i;
          int want_q;
          bit want_err;
          k = key(entry.ch, entry.ep, entry.idx + lane);
          want_i = 0;
          want_q = 0;
          want_err = 1'b0;
          if (entry.served) begin
            want_i = expect_i.exists(k) ? expect_i[k] : -1;
            want_q = expect_q.exists(k) ? expect_q[k] : -1;
            want_err = (mf_err_seen.exists(k) && mf_err_seen[k]) ||
                sbuf_bad_word.exists(key(entry.ch, entry.ep, entry.idx));
          end
          if (unsigned16(
                  word.smp[lane].i
              ) != want_i || unsigned16(
                  word.smp[lane].q
              ) != want_q || word.err[lane] != want_err) begin
            fail($sformatf(
                 "read ch %0d idx %0d lane %0d served %0d: got (%0d, %0d, %0d), want (%0d, %0d, %0d)",
                 entry.ch,
                 entry.idx,
                 lane,
                 entry.served,
                 unsigned16(
                     word.smp[lane].i
                 ),
                 unsigned16(
                     word.smp[lane].q
                 ),
                 word.err[lane],
                 want_i,
                 want_q,
                 want_err
                 ));
          end
        end
        if (entry.served) reads_served++;
        else reads_empty++;
      end
    end
    if (acq_rdata_valid != due_acq || trk_rdata_valid != due_trk) begin
      fail($sformatf(
           "response valid acq %0d trk %0d, expected %0d %0d",
           acq_rdata_valid,
           trk_rdata_valid,
           due_acq,
           due_trk
           ));
    end
  endtask

  // index steps, overrun per written word
  logic [CHANNELS-1:0][SIDX_W-1:0] wr_idx_prev;
  logic [CHANNELS-1:0] rise_pending;

  task automatic check_writes();
    for (int c = 0; c < CHANNELS; c++) begin
      longint k;
      if (wr_idx[c] != wr_idx_prev[c]) begin
        if (wr_idx[c] == '0 && rise_pending[c]) begin
          rise_pending[c] = 1'b0;
        end else if (wr_idx[c] != wr_idx_prev[c] + SIDX_W'(SBUF_GROUP)) begin
          fail($sformatf(
               "wr_idx of channel %0d stepped from %0d to %0d", c, wr_idx_prev[c], wr_idx[c]));
        end else begin
          k = key(c, epoch[c], longint'(wr_idx_prev[c]));
          checks++;
          if (overrun[c] != (hold_on[c] != 0 && overrun_expected.exists(k))) begin
            fail($sformatf(
                 "overrun of channel %0d at word %0d: got %0d", c, wr_idx_prev[c], overrun[c]));
          end
          if (overrun[c]) overruns_seen++;
          if (sbuf_inject_pending) begin
            sbuf_bad_word[k] = 1'b1;
            sbuf_inject_pending = 1'b0;
          end
        end
      end else if (overrun[c]) begin
        fail($sformatf("overrun of channel %0d without a write", c));
      end
    end
  endtask

  int next_event;
  int reset_until;

  task automatic apply_events(int t);
    while (next_event < event_kind.size() && event_cycle[next_event] <= t) begin
      if (event_kind[next_event] == 0) begin
        ch_nco[event_a[next_event]] <= NCO_W'(event_b[next_event]);
      end else if (event_kind[next_event] == 2) begin
        reset_until = t + event_a[next_event];
      end else if (event_a[next_event] == GRP_MF_CODE) begin
        mf_inject_arm <= 1'b1;
      end else begin
        sbuf_inject_arm <= 1'b1;
      end
      next_event++;
    end
  endtask

  initial begin
    string folder;

    if (!$value$plusargs("case=%s", folder)) $fatal(1, "no +case");
    errors = 0;
    checks = 0;
    load_case(folder);

    smp_valid = 1'b0;
    smp_i = '0;
    smp_q = '0;
    ch_enable = '0;
    acq_rd_valid = 1'b0;
    trk_rd_valid = 1'b0;
    acq_rd = '0;
    trk_rd = '0;
    mf_inject_arm = 1'b0;
    sbuf_inject_arm = 1'b0;
    mf_inject_cycle = -1;
    mf_marked = 0;
    sbuf_inject_pending = 1'b0;
    next_event = 0;
    reset_until = -1;
    rise_pending = '0;
    for (int c = 0; c < CHANNELS; c++) begin
      epoch[c] = -1;
      mf_count[c] = 0;
      hold_valid[c] = hold_on[c] != 0;
      hold_idx[c] = SIDX_W'(hold_at[c]);
    end

    repeat (4) @(posedge i_clk);
    i_rst_n <= 1'b1;

    // load figures after reset against an independent ceiling division
    repeat (10) @(posedge i_clk);
    for (int c = 0; c < CHANNELS; c++) begin
      longint want;
      want = ((longint'(1) << LOAD_FRAC) + longint'(ch_r[c]) - 1) / longint'(ch_r[c]);
      checks++;
      if (longint'(ch_load[c]) != want) begin
        fail($sformatf(
             "ch_load of channel %0d at R %0d: got %0d, want %0d", c, ch_r[c], ch_load[c], want));
      end
    end

    for (cycle = 0; cycle < cycles + 40; cycle++) begin
      @(posedge i_clk);

      // outputs of the cycle that just ended
      if (!i_rst_n) begin
        pending.delete();
        rise_pending = '1;
        mf_inject_arm   <= 1'b0;
        sbuf_inject_arm <= 1'b0;
      end else if (cycle > 0) begin
        check_mf();
        check_writes();
        accept_reads();
        check_responses();
        if (mf_inject_taken) begin
          mf_inject_cycle = cycle;
          mf_inject_arm <= 1'b0;
        end
        if (sbuf_inject_taken) begin
          sbuf_inject_pending = 1'b1;
          sbuf_inject_arm <= 1'b0;
        end
      end
      wr_idx_prev = wr_idx;

      // inputs of the next cycle
      if (cycle < cycles) begin
        logic [CHANNELS-1:0] mask;
        logic in_reset;
        apply_events(cycle);
        in_reset = cycle < reset_until;
        i_rst_n <= !in_reset;
        mask = CHANNELS'(stim_mask[cycle]);
        for (int c = 0; c < CHANNELS; c++) begin
          if (mask[c] && !in_reset && (!ch_enable[c] || cycle - 1 < reset_until)) begin
            epoch[c]++;
            mf_count[c] = 0;
            rise_pending[c] = wr_idx[c] != '0;
          end
        end
        ch_enable <= mask;
        smp_valid <= stim_valid[cycle] != 0;
        smp_i <= SMP_W'(stim_i[cycle]);
        smp_q <= SMP_W'(stim_q[cycle]);
      end else begin
        smp_valid <= 1'b0;
      end
      issue_reads();
    end

    // counts of every epoch that ran to the end, prefixes of the others
    for (int c = 0; c < CHANNELS; c++) begin
      for (int ep = 0; ep <= epoch[c]; ep++) begin
        longint k;
        k = key(c, ep, 0);
        if (!count_value.exists(k)) continue;
        checks++;
        if (count_complete[k] != 0 && ep == epoch[c]) begin
          if (mf_count[c] != count_value[k]) begin
            fail($sformatf(
                 "channel %0d epoch %0d: %0d filter outputs, model %0d",
                 c,
                 ep,
                 mf_count[c],
                 count_value[k]
                 ));
          end
          if (longint'(wr_idx[c]) != longint'(count_value[k] / SBUF_GROUP * SBUF_GROUP)) begin
            fail($sformatf("channel %0d: wr_idx %0d, model %0d", c, wr_idx[c], count_value[k]));
          end
        end
      end
    end

    // an injected pair marks the next 15 outputs of its channel
    if (mf_inject_cycle >= 0) begin
      longint k;
      int left;
      checks++;
      if (mf_marked == 0) begin
        fail("no filter output marked after the injection");
      end else begin
        k = key(mf_first_ch, mf_first_epoch, mf_first_n - 1);
        left = count_value[key(mf_first_ch, mf_first_epoch, 0)] - mf_first_n;
        if (!mf_emit_cycle.exists(
                k
            ) || mf_emit_cycle[k] < mf_inject_cycle ||
                mf_emit_cycle[k] > longint'(mf_inject_cycle + INJECT_REACH)) begin
          fail("the first marked output does not follow the pair written at the injection");
        end
        if (mf_marked != ((left < 15) ? left : 15)) begin
          fail($sformatf("%0d filter outputs marked, expected 15", mf_marked));
        end
      end
    end

    $display(
        "dmd_front %s: %0d checks, %0d filter samples, %0d reads (%0d served, %0d empty), %0d overruns, %0d marked, %0d bad words, %0d errors",
        folder, checks, mf_checked, reads_checked, reads_served, reads_empty, overruns_seen,
        mf_marked, sbuf_bad_word.size(), errors);
    if (errors == 0 && mf_checked > 0 && reads_served > 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

endmodule

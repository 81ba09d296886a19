module tb_wfec_dmd_ctrl;
  import wfec_dmd_pkg::*;

  localparam logic [31:0] DESC_BASE = 32'h0000_1000;
  localparam logic [31:0] RPT_BASE = 32'h0000_2000;
  localparam int RING_LOG2 = 5;
  localparam int R = 64;
  localparam int W = 4;
  localparam int UW_LEN = 64;
  localparam int TAGS = 29;
  localparam int RD_LATENCY = 8;
  localparam int WR_LATENCY = 5;
  localparam int RPT_LATENCY = 3;
  localparam int TIMEOUT = 20000;

  // queued within 45 cycles while the queue has room, plus the testbench's own report
  // write round trips for at most four reports ahead of it
  localparam int REPORT_BOUND = 45 + 4 * (RPT_LATENCY + 3);

  localparam int TAG_A = 0;
  localparam int TAG_B = 1;
  localparam int TAG_C = 2;
  localparam int TAG_D = 3;
  localparam int TAG_E = 4;
  localparam int TAG_F = 5;
  localparam int TAG_G = 6;
  localparam int TAG_H = 7;
  localparam int TAG_I = 8;
  localparam int TAG_L = 9;
  localparam int TAG_M = 10;
  localparam int TAG_N = 11;
  localparam int TAG_J = 12;
  localparam int TAG_CHECKS = 13;
  localparam int TAG_DIRECTED = 21;
  localparam int TAG_BEFORE = 21;
  localparam int TAG_SAME = 23;
  localparam int TAG_AFTER = 25;
  localparam int TAG_DISABLE = 27;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  int cycle = 0;
  int errors = 0;
  int checks = 0;

  // dut ports
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [APB_AW-1:0] paddr = '0;
  logic [APB_DW-1:0] pwdata = '0;
  logic [3:0] pstrb = 4'hF;
  logic [APB_DW-1:0] prdata;
  logic pready;
  logic pslverr;
  logic smp_valid = 1'b0;
  logic irq;
  logic [CHANNELS-1:0] ch_enable;
  logic [CHANNELS-1:0][R_W-1:0] ch_r;
  logic [CHANNELS-1:0][GAIN_W-1:0] ch_gain;
  logic [CHANNELS-1:0][NCO_W-1:0] ch_nco;
  logic [CHANNELS-1:0][CSET_W-1:0] ch_cset;
  logic [COEF_SETS-1:0][MF_COEFS-1:0][COEF_W-1:0] coef;
  logic [CHANNELS-1:0][LOAD_W-1:0] ch_load;
  logic [UW_SLOTS-1:0][2*UW_MAX-1:0] uw;
  logic [THRESHOLD_W-1:0] threshold;
  logic [31:0] loop_gain;
  logic [TB_W-1:0] time_base;
  logic [CHANNELS-1:0] arm;
  dmd_burst_t burst;
  logic [CHANNELS-1:0] active_valid;
  dmd_burst_t [CHANNELS-1:0] active;
  logic [CHANNELS-1:0][GAIN_W-1:0] llr_gain;
  logic [CHANNELS-1:0] stop;
  logic [CHANNELS-1:0] armed = '0;
  logic [CHANNELS-1:0] late = '0;
  logic [CHANNELS-1:0] overrun = '0;
  logic acq_done = 1'b0;
  logic [CH_W-1:0] acq_ch = '0;
  dmd_acq_result_t acq_result = '0;
  logic [CHANNELS-1:0][15:0] trk_rate = '0;
  logic [GROUPS-1:0] inject_arm;
  logic [GROUPS-1:0] inject_taken = '0;
  logic desc_rd_valid;
  logic [AXI_AW-1:0] desc_rd_addr;
  logic desc_rd_ready = 1'b0;
  logic desc_beat_valid = 1'b0;
  logic [AXI_DW-1:0] desc_beat_data = '0;
  logic desc_beat_last = 1'b0;
  logic rpt_wr_valid;
  logic [AXI_AW-1:0] rpt_wr_addr;
  logic [RPT_BYTES/AXI_SW-1:0][AXI_DW-1:0] rpt_wr_data;
  logic rpt_wr_ready = 1'b0;
  logic rpt_resp_valid = 1'b0;
  logic llr_offer = 1'b0;
  logic [CH_W-1:0] llr_offer_ch = '0;
  logic llr_take = 1'b0;
  logic [CH_W-1:0] llr_take_ch = '0;
  logic llr_take_last = 1'b0;
  logic wr_resp_valid = 1'b0;
  dmd_wr_resp_t wr_resp = '0;

  wfec_dmd_ctrl dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_psel            (psel),
      .i_penable         (penable),
      .i_pwrite          (pwrite),
      .i_paddr           (paddr),
      .i_pwdata          (pwdata),
      .i_pstrb           (pstrb),
      .o_prdata          (prdata),
      .o_pready          (pready),
      .o_pslverr         (pslverr),
      .i_smp_valid       (smp_valid),
      .o_irq             (irq),
      .o_ch_enable       (ch_enable),
      .o_ch_r            (ch_r),
      .o_ch_gain         (ch_gain),
      .o_ch_nco          (ch_nco),
      .o_ch_cset         (ch_cset),
      .o_coef            (coef),
      .i_ch_load         (ch_load),
      .o_uw              (uw),
      .o_threshold       (threshold),
      .o_loop_gain       (loop_gain),
      .o_time            (time_base),
      .o_arm             (arm),
      .o_burst           (burst),
      .o_active_valid    (active_valid),
      .o_active          (active),
      .o_llr_gain        (llr_gain),
      .o_stop            (stop),
      .i_armed           (armed),
      .i_late            (late),
      .i_overrun         (overrun),
      .i_acq_done        (acq_done),
      .i_acq_ch          (acq_ch),
      .i_acq_result      (acq_result),
      .i_trk_rate        (trk_rate),
      .o_inject_arm      (inject_arm),
      .i_inject_taken    (inject_taken),
      .o_desc_rd_valid   (desc_rd_valid),
      .o_desc_rd_addr    (desc_rd_addr),
      .i_desc_rd_ready   (desc_rd_ready),
      .i_desc_beat_valid (desc_beat_valid),
      .i_desc_beat_data  (desc_beat_data),
      .i_desc_beat_err   (1'b0),
      .i_desc_beat_parity(1'b0),
      .i_desc_beat_resp  (2'd0),
      .i_desc_beat_last  (desc_beat_last),
      .o_rpt_wr_valid    (rpt_wr_valid),
      .o_rpt_wr_addr     (rpt_wr_addr),
      .o_rpt_wr_data     (rpt_wr_data),
      .i_rpt_wr_ready    (rpt_wr_ready),
      .i_rpt_resp_valid  (rpt_resp_valid),
      .i_rpt_resp_err    (1'b0),
      .i_llr_offer       (llr_offer),
      .i_llr_offer_ch    (llr_offer_ch),
      .i_llr_take        (llr_take),
      .i_llr_take_ch     (llr_take_ch),
      .i_llr_take_last   (llr_take_last),
      .i_wr_resp_valid   (wr_resp_valid),
      .i_wr_resp         (wr_resp),
      .i_wr_resp_parity  (1'b0),
      .i_dma_idle        (1'b1)
  );

  // load figures as the front end gives them, ceil(2^24 / R)
  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      ch_load[c] = LOAD_W'(((1 << LOAD_FRAC) + 32'(ch_r[c]) - 1) / 32'(ch_r[c]));
    end
  end

  // time base as specified: counts valid samples, zero after reset
  logic [TB_W-1:0] now = '0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) now <= '0;
    else if (smp_valid) now <= now + TB_W'(1);
  end

  task automatic fail(input string msg);
    errors++;
    if (errors <= 30) $display("ERROR cycle %0d: %s", cycle, msg);
  endtask

  task automatic expect_eq(input string what, input longint got, input longint want);
    checks++;
    if (got != want) fail($sformatf("%s is 0x%0h, expected 0x%0h", what, got, want));
  endtask

  // memory and descriptors
  logic [31:0] mem[int unsigned];
  int beat_cycle[TAGS];

  function automatic logic [7:0][31:0] descriptor(
      input int ch, input int w, input int uw_len_code, input int gain_fixed, input int gain,
      input logic [31:0] start, input int n, input logic [31:0] out);
    logic [7:0][31:0] d;
    d = '0;
    d[0] = 32'(ch) | (32'(w) << 4) | (32'(uw_len_code) << 10) | (32'(gain_fixed) << 28);
    d[1] = start;
    d[2] = 32'(n) | (32'(gain) << 16);
    d[3] = out;
    return d;
  endfunction

  task automatic place(input int tag, input logic [7:0][31:0] d);
    for (int k = 0; k < 8; k++) mem[(DESC_BASE+32'(tag)*32+32'(k)*4)>>2] = d[k];
  endtask

  // apb master, inputs change at the falling edge
  task automatic apb(input logic write, input logic [11:0] addr, input logic [31:0] wdata,
                     output logic [31:0] rdata, output logic err);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = wdata;
    @(negedge clk);
    penable = 1'b1;
    #1;
    while (!pready) begin
      @(negedge clk);
      #1;
    end
    rdata = prdata;
    err   = pslverr;
    @(posedge clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic write_reg(input logic [11:0] addr, input logic [31:0] wdata);
    logic [31:0] rdata;
    logic err;
    apb(1'b1, addr, wdata, rdata, err);
    if (err) fail($sformatf("write of 0x%0h to 0x%03h refused", wdata, addr));
  endtask

  task automatic read_reg(input logic [11:0] addr, output logic [31:0] rdata);
    logic err;
    apb(1'b0, addr, '0, rdata, err);
    if (err) fail($sformatf("read of 0x%03h refused", addr));
  endtask

  int abort_cycle[TAGS];

  task automatic abort(input int tag);
    logic [31:0] rdata;
    logic err;
    abort_cycle[tag] = cycle + 1;
    apb(1'b1, 12'h03C, 32'(tag), rdata, err);
    if (err) fail("ABORT write refused");
  endtask

  // descriptor reads: accepted at once, four beats after a fixed latency, in order
  logic [31:0] rd_queue[$];
  int rd_due[$];
  int beat_index = 0;

  always @(negedge clk) begin
    desc_rd_ready   = rst_n;
    desc_beat_valid = 1'b0;
    desc_beat_last  = 1'b0;
    if (rst_n && desc_rd_valid) begin
      rd_queue.push_back(desc_rd_addr);
      rd_due.push_back(cycle + RD_LATENCY);
    end
    if (rd_queue.size() != 0 && rd_due[0] <= cycle) begin
      logic [31:0] a;
      a = rd_queue[0] + 32'(beat_index) * 8;
      desc_beat_valid = 1'b1;
      desc_beat_data = {
        mem.exists((a + 4) >> 2) ? mem[(a+4)>>2] : 32'd0, mem.exists(a >> 2) ? mem[a>>2] : 32'd0
      };
      desc_beat_last = beat_index == 3;
      if (beat_index == 3) begin
        beat_cycle[(rd_queue[0]-DESC_BASE)>>5] = cycle;
        beat_index = 0;
        void'(rd_queue.pop_front());
        void'(rd_due.pop_front());
      end else begin
        beat_index++;
      end
    end
  end

  // report writes: accepted at once, answered OKAY after a fixed latency
  logic [7:0][31:0] rpt_words[TAGS];
  int rpt_count[TAGS];
  int rpt_cycle[TAGS];
  int rpt_order[$];
  int rpt_written = 0;
  int rpt_resp_due = -1;
  logic rpt_hold = 1'b0;

  always @(negedge clk) begin
    rpt_wr_ready   = rst_n && !rpt_hold;
    rpt_resp_valid = 1'b0;
    if (rpt_resp_due == cycle) rpt_resp_valid = 1'b1;
    if (rpt_wr_ready && rpt_wr_valid) begin
      logic [7:0][31:0] words;
      int tag;
      for (int b = 0; b < 4; b++) begin
        words[2*b]   = rpt_wr_data[b][31:0];
        words[2*b+1] = rpt_wr_data[b][63:32];
      end
      tag = int'(words[6][31:16]);
      expect_eq("report address", rpt_wr_addr, RPT_BASE + 32 * (rpt_written % (1 << RING_LOG2)));
      rpt_written++;
      if (tag < TAGS) begin
        rpt_words[tag] = words;
        rpt_count[tag]++;
        rpt_cycle[tag] = cycle;
        rpt_order.push_back(tag);
      end else begin
        fail($sformatf("report for unknown descriptor number %0d", tag));
      end
      rpt_resp_due = cycle + RPT_LATENCY;
    end
  end

  // tracker stand-in: arms a channel's pending burst when the test allows it, one cycle after
  // the cycle in which it saw the burst with arm high
  int arm_tag[CHANNELS];
  int armed_count[CHANNELS];
  logic [TB_W-1:0] enable_time;
  logic [7:0][31:0] desc_of[TAGS];
  int presented[TAGS];

  function automatic longint floor_div(input longint a, input longint b);
    longint q;
    q = a / b;
    if ((a % b != 0) && ((a < 0) != (b < 0))) q = q - 1;
    return q;
  endfunction

  // nominal position from the start time, as Start time and nominal position gives it
  task automatic check_placement(input int tag);
    longint t0;
    longint s;
    longint nominal;
    longint window;
    longint span;
    logic [31:0] start;
    logic [31:0] diff;
    start = desc_of[tag][1];
    diff = start - now[31:0];
    t0 = longint'(enable_time) - (31 * R) / 2 - 2;
    s = longint'(now) + longint'($signed(diff));
    nominal = floor_div(s - t0 + R, 2 * R);
    window = nominal - 2 * W;
    span = 4 * W + 2 * UW_LEN + SPAN_LEAD + SPAN_LAG + 1;
    expect_eq($sformatf("burst %0d nominal", tag), burst.nominal, nominal & 32'hFFFF_FFFF);
    expect_eq($sformatf("burst %0d span_start", tag), burst.span_start,
              (window - 1 - SPAN_LEAD) & 32'hFFFF_FFFF);
    expect_eq($sformatf("burst %0d span_end", tag), burst.span_end,
              (nominal + 2 * W + 2 * UW_LEN - 1 + SPAN_LAG) & 32'hFFFF_FFFF);
    expect_eq($sformatf("burst %0d deadline", tag), burst.deadline,
              (t0 + 2 * R * (window + 512 - span)) & 32'hFFFF_FFFF);
    expect_eq($sformatf("burst %0d output", tag), burst.out_addr, desc_of[tag][3]);
    expect_eq($sformatf("burst %0d data symbols", tag), burst.ndata, desc_of[tag][2][13:0]);
  endtask

  // a timed take-up follows the tracker's own timing: armed[c] comes in the cycle after the
  // one in which arm[c] was high with a full slot, whatever arm[c] does in the cycle of the pulse
  int take_cycle[CHANNELS];
  int slot_tag[CHANNELS];
  int ready_tag[CHANNELS];
  int armed_cycle[CHANNELS];
  int tracker_tag[CHANNELS];
  int first_stop[CHANNELS];

  always @(negedge clk) begin
    armed = '0;
    for (int c = 0; c < CHANNELS; c++) begin
      if (rst_n && take_cycle[c] == cycle && ready_tag[c] >= 0) begin
        armed[c] = 1'b1;
        armed_count[c]++;
        armed_cycle[c] = cycle;
        tracker_tag[c] = ready_tag[c];
        take_cycle[c]  = -1;
      end

      if (rst_n && arm[c] && burst.ch == CH_W'(c) && burst.tag < TAGS) begin
        if (presented[burst.tag] == 0) check_placement(int'(burst.tag));
        presented[burst.tag]++;
      end

      // pending slot
      if (!rst_n || !arm[c]) slot_tag[c] = -1;
      else if (burst.ch == CH_W'(c)) slot_tag[c] = int'(burst.tag);
      ready_tag[c] = (arm[c] && !stop[c] && tracker_tag[c] < 0) ? slot_tag[c] : -1;

      // an untimed take-up of the burst that the test allows, as soon as the tracker can
      if (rst_n && arm_tag[c] >= 0 && ready_tag[c] == arm_tag[c]) begin
        take_cycle[c] = cycle + 1;
        arm_tag[c] = -1;
      end

      // a stop in the cycle of armed applies to the new burst
      if (rst_n && stop[c]) begin
        if (first_stop[c] < 0) first_stop[c] = cycle;
        tracker_tag[c] = -1;
      end
    end
  end

  // requests taken by the dma, each belonging to the burst that the tracker runs
  int taken_after_report[TAGS];
  int write_cycle = -1;

  always @(posedge clk) begin
    if (rst_n && llr_take) begin
      int tag;
      tag = tracker_tag[llr_take_ch];
      if (tag >= 0 && tag < TAGS && rpt_count[tag] != 0) taken_after_report[tag]++;
      if (llr_take_last) tracker_tag[llr_take_ch] = -1;
    end
    if (rst_n && psel && penable && pready && pwrite) write_cycle = cycle;
  end

  // llr stand-in for the demapper and the dma: requests of one channel, offered and taken
  task automatic offer(input int ch, input int beats, input int pad, input logic last,
                       input int hold);
    @(negedge clk);
    llr_offer = 1'b1;
    llr_offer_ch = CH_W'(ch);
    repeat (hold) @(negedge clk);
    llr_take = 1'b1;
    llr_take_ch = CH_W'(ch);
    llr_take_last = last;
    @(negedge clk);
    llr_offer = 1'b0;
    llr_take = 1'b0;
    llr_take_last = 1'b0;
  endtask

  task automatic respond(input int ch, input int beats, input int pad, input logic last,
                         input logic err);
    @(negedge clk);
    wr_resp_valid = 1'b1;
    wr_resp = '0;
    wr_resp.ch = CH_W'(ch);
    wr_resp.beats = 5'(beats);
    wr_resp.pad_bytes = 4'(pad);
    wr_resp.err = err;
    wr_resp.final_burst = 1'b1;
    @(negedge clk);
    wr_resp_valid = 1'b0;
  endtask

  task automatic acquire(input int ch, input dmd_acq_result_t result);
    @(negedge clk);
    acq_done = 1'b1;
    acq_ch = CH_W'(ch);
    acq_result = result;
    @(negedge clk);
    acq_done   = 1'b0;
    acq_result = '0;
  endtask

  task automatic wait_report(input int tag);
    int limit;
    limit = cycle + TIMEOUT;
    while (rpt_count[tag] == 0 && cycle < limit) @(negedge clk);
    if (rpt_count[tag] == 0) fail($sformatf("no report for index %0d", tag));
  endtask

  task automatic wait_armed(input int ch, input int count);
    int limit;
    limit = cycle + TIMEOUT;
    while (armed_count[ch] < count && cycle < limit) @(negedge clk);
    if (armed_count[ch] < count) fail($sformatf("channel %0d never armed", ch));
  endtask

  // report words from the Report table
  task automatic check_report(input int tag, input int ch, input int status, input int detail,
                              input logic [7:1][31:0] want);
    logic [31:0] word0;
    word0 = 32'(tag) | (32'(ch) << 8) | (32'(status) << 12) | (32'(detail) << 16) | (32'd1 << 31);
    expect_eq($sformatf("report %0d count", tag), rpt_count[tag], 1);
    expect_eq($sformatf("report %0d word 0", tag), rpt_words[tag][0], word0);
    for (int k = 1; k < 8; k++) begin
      expect_eq($sformatf("report %0d word %0d", tag, k), rpt_words[tag][k],
                k == 6 ? want[k] | (32'(tag) << 16) : want[k]);
    end
  endtask

  logic [7:1][31:0] none = '0;

  // a burst of channel 5 that runs to its end with status 0
  task automatic normal_burst(input int tag);
    dmd_acq_result_t result;
    logic [7:1][31:0] want;
    int count;
    desc_of[tag] = descriptor(5, W, 2, 0, 0, now[31:0] + 32'd40000, 64,
                              32'h0012_0000 + 32'(tag - TAG_DIRECTED) * 32'h1000);
    place(tag, desc_of[tag]);
    count = armed_count[5];
    trk_rate[5] = '0;
    arm_tag[5] = tag;
    write_reg(12'h020, 32'(tag + 1));
    wait_armed(5, count + 1);

    result = '0;
    result.found = 1'b1;
    result.offset = 16'sh0011;
    result.freq = -16'sd40;
    result.phase = 16'sh0123;
    result.amp = 16'h0800;
    result.esn0 = 16'h0150;
    result.gain = 16'(16'h0300 + tag);
    result.metric = 32'h0000_7000;
    result.thr_prod = 32'h0000_6000;
    acquire(5, result);
    trk_rate[5] = 16'hFFE0;
    offer(5, 8, 0, 1'b0, 0);
    offer(5, 8, 0, 1'b1, 1);
    repeat (WR_LATENCY) @(negedge clk);
    respond(5, 8, 0, 1'b0, 1'b0);
    respond(5, 8, 0, 1'b1, 1'b0);
    wait_report(tag);
    want = '0;
    want[1] = result.metric;
    want[2] = result.thr_prod;
    want[3] = {result.freq, result.offset};
    want[4] = {result.amp, result.phase};
    want[5] = {16'hFFE0, result.esn0};
    want[6] = 32'd128;
    want[7] = 32'(result.gain);
    check_report(tag, 5, 0, 0, want);
  endtask

  // an ABORT, or a fall of channel 5's enable, offset cycles after the cycle of armed[5] for the
  // channel's pending burst. Two cycles before, the tracker sees arm[5] low in time and never
  // takes the burst up. One cycle before, it takes the burst up while arm[5] is still high, and
  // the stop in the cycle of armed[5] ends it. An ABORT of the pending burst is answered by a
  // stop in the next cycle whenever arm[5] was high, and an abort before armed reports the burst
  // as pending.
  task automatic race_armed(input int tag, input int offset, input logic by_disable);
    int limit;
    int cause;
    int fall;
    dmd_acq_result_t result;
    desc_of[tag] = descriptor(5, W, 2, 0, 0, now[31:0] + 32'd40000, 64,
                              32'h0012_0000 + 32'(tag - TAG_DIRECTED) * 32'h1000);
    place(tag, desc_of[tag]);
    write_reg(12'h020, 32'(tag + 1));
    limit = cycle + TIMEOUT;
    while (slot_tag[5] != tag && cycle < limit) @(negedge clk);
    if (slot_tag[5] != tag) fail($sformatf("burst %0d never pending", tag));
    repeat (4) @(negedge clk);

    // the write's access phase is two cycles on, and the enable bit falls in the cycle after it
    first_stop[5] = -1;
    cause = by_disable ? cycle + 3 : cycle + 2;
    take_cycle[5] = cause - offset;
    if (by_disable) write_reg(12'h058, 32'h00);
    else abort(tag);
    expect_eq($sformatf("burst %0d write cycle", tag), write_cycle, by_disable ? cause - 1 : cause);
    fall = -1;
    repeat (4) begin
      @(negedge clk);
      if (fall < 0 && !ch_enable[5]) fall = cycle;
    end
    if (by_disable) expect_eq($sformatf("burst %0d enable fall", tag), fall, cause);
    if (offset < -1) begin
      expect_eq($sformatf("burst %0d taken up after its abort", tag), take_cycle[5],
                cause - offset);
    end else if (take_cycle[5] >= 0) begin
      fail($sformatf("burst %0d not taken up by the tracker", tag));
    end else begin
      expect_eq($sformatf("burst %0d cause after armed", tag), cause - armed_cycle[5], offset);
    end
    take_cycle[5] = -1;

    wait_report(tag);
    check_report(tag, 5, 5, offset < 0 ? 1 : 2, none);
    expect_eq($sformatf("stop after the abort of %0d", tag), first_stop[5] - cause, 1);

    // a burst that the tracker still runs goes on to its acquisition and its llrs
    repeat (20) @(negedge clk);
    if (tracker_tag[5] == tag) begin
      result = '0;
      result.found = 1'b1;
      result.gain = 16'h0100;
      result.metric = 32'h0000_7000;
      result.thr_prod = 32'h0000_6000;
      acquire(5, result);
      offer(5, 8, 0, 1'b1, 0);
      repeat (WR_LATENCY) @(negedge clk);
      respond(5, 8, 0, 1'b1, 1'b0);
      repeat (20) @(negedge clk);
    end
    expect_eq($sformatf("requests of %0d taken after its report", tag), taken_after_report[tag], 0);
  endtask

  initial begin
    logic [31:0] rdata;
    logic [31:0] e_start;
    dmd_acq_result_t result;
    logic [7:1][31:0] want;
    int stop_cycle;
    int cause_cycle;

    for (int c = 0; c < CHANNELS; c++) begin
      arm_tag[c] = -1;
      take_cycle[c] = -1;
      slot_tag[c] = -1;
      ready_tag[c] = -1;
      armed_cycle[c] = -1;
      tracker_tag[c] = -1;
      first_stop[c] = -1;
    end
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    smp_valid = 1'b1;

    // rings, uw slot 0, channels 2 and 5 at R = 64
    write_reg(12'h018, RING_LOG2);
    write_reg(12'h010, DESC_BASE);
    write_reg(12'h014, RPT_BASE);
    for (int k = 0; k < 4; k++) write_reg(12'h300 + 12'(4 * k), 32'h1B1B_E4E4 ^ 32'(k));
    write_reg(12'h120, R);
    write_reg(12'h150, R);
    write_reg(12'h058, 32'h24);
    enable_time = now;
    read_reg(12'h050, rdata);
    expect_eq("TIME_LO", rdata, now[31:0] - 32'd1);
    write_reg(12'h008, 1);

    // A running, B pending, C waits for channel 5's slot
    e_start = enable_time[31:0];
    desc_of[TAG_A] = descriptor(5, W, 2, 1, 16'h1234, e_start + 32'd40000, 256, 32'h0010_0000);
    desc_of[TAG_B] = descriptor(5, W, 2, 0, 0, e_start + 32'd80000, 64, 32'h0010_1000);
    desc_of[TAG_C] = descriptor(5, W, 2, 0, 0, e_start + 32'd90000, 64, 32'h0010_2000);
    desc_of[TAG_D] = descriptor(5, W, 2, 0, 0, e_start + 32'd95000, 64, 32'h0010_3004);
    desc_of[TAG_E] = descriptor(2, 9, 2, 0, 0, e_start + 32'd95000, 64, 32'h0010_4000);
    desc_of[TAG_E][5] = 32'h0000_0100;
    desc_of[TAG_F] = descriptor(5, W, 2, 0, 0, e_start + 32'd99000, 64, 32'h0010_5000);
    desc_of[TAG_G] = descriptor(5, W, 2, 0, 0, e_start + 32'd99500, 64, 32'h0010_6000);
    desc_of[TAG_H] = descriptor(2, W, 2, 0, 0, e_start + 32'd60000, 65, 32'h0010_7000);
    desc_of[TAG_I] = descriptor(2, W, 2, 0, 0, e_start + 32'd70000, 64, 32'h0010_8000);
    desc_of[TAG_L] = descriptor(5, W, 2, 0, 0, e_start + 32'd120000, 64, 32'h0010_9000);
    desc_of[TAG_M] = descriptor(5, W, 2, 0, 0, e_start + 32'd130000, 64, 32'h0010_A000);
    desc_of[TAG_N] = descriptor(5, W, 2, 0, 0, e_start + 32'd140000, 64, 32'h0010_B000);
    desc_of[TAG_J] = descriptor(2, W, 2, 0, 0, e_start + 32'd141000, 64, 32'h0010_C000);
    // one descriptor for each check, the lowest failing number being the one listed
    for (int k = 0; k < 8; k++) begin
      desc_of[TAG_CHECKS+k] =
          descriptor(5, W, 2, 0, 0, e_start + 32'd200000, 64, 32'h0011_0000 + 32'(k) * 32'h1000);
    end
    desc_of[TAG_CHECKS][0][3] = 1'b1;
    desc_of[TAG_CHECKS+1][0][2:0] = 3'd2;
    desc_of[TAG_CHECKS+2][0][7:4] = 4'd9;
    desc_of[TAG_CHECKS+3][0][11:10] = 2'd3;
    desc_of[TAG_CHECKS+4][0][9:8] = 2'd1;
    desc_of[TAG_CHECKS+5][2][13:0] = 14'd63;
    desc_of[TAG_CHECKS+6][0][27:12] = {11'd15, 5'd4};
    desc_of[TAG_CHECKS+7][3] = 32'h0011_7002;
    for (int t = 0; t < TAGS; t++) place(t, desc_of[t]);

    arm_tag[5] = TAG_A;
    write_reg(12'h020, 3);
    wait_armed(5, 1);
    repeat (400) @(negedge clk);
    expect_eq("channel 5 running", active_valid[5], 1);
    expect_eq("running burst", active[5].tag, TAG_A);

    // D (misaligned) and E (reserved bit, W too large) arrive behind the waiting C
    write_reg(12'h020, 6);
    wait_report(TAG_D);
    wait_report(TAG_E);
    if (rpt_cycle[TAG_D] - beat_cycle[TAG_D] > REPORT_BOUND) begin
      fail($sformatf(
           "illegal D reported %0d cycles after its data", rpt_cycle[TAG_D] - beat_cycle[TAG_D]));
    end
    if (rpt_cycle[TAG_E] - beat_cycle[TAG_E] > REPORT_BOUND) begin
      fail($sformatf(
           "illegal E reported %0d cycles after its data", rpt_cycle[TAG_E] - beat_cycle[TAG_E]));
    end
    check_report(TAG_D, 5, 3, 8, none);
    check_report(TAG_E, 2, 3, 1, none);
    expect_eq("A still running", active_valid[5], 1);
    expect_eq("C not reported while it waits", rpt_count[TAG_C], 0);

    // abort F behind the head, then the waiting head C
    repeat (20) @(negedge clk);
    abort(TAG_F);
    wait_report(TAG_F);
    if (rpt_cycle[TAG_F] - abort_cycle[TAG_F] > REPORT_BOUND) fail("abort of F reported late");
    check_report(TAG_F, 5, 5, 0, none);
    abort(TAG_C);
    wait_report(TAG_C);
    if (rpt_cycle[TAG_C] - abort_cycle[TAG_C] > REPORT_BOUND) fail("abort of C reported late");
    check_report(TAG_C, 5, 5, 0, none);

    // G waits behind the pending B, which is then aborted
    write_reg(12'h020, 7);
    repeat (300) @(negedge clk);
    expect_eq("G not reported while it waits", rpt_count[TAG_G], 0);
    abort(TAG_B);
    wait_report(TAG_B);
    if (rpt_cycle[TAG_B] - abort_cycle[TAG_B] > REPORT_BOUND) fail("abort of B reported late");
    check_report(TAG_B, 5, 5, 1, none);
    expect_eq("A still running after the aborts", active_valid[5], 1);

    // A ends with no UW and a fixed gain
    result = '0;
    result.metric = 32'h0001_2345;
    result.thr_prod = 32'h0002_0000;
    arm_tag[5] = TAG_G;
    acquire(5, result);
    cause_cycle = cycle - 1;
    stop_cycle  = -1;
    while (stop_cycle < 0 && cycle < cause_cycle + 10) begin
      if (stop[5]) stop_cycle = cycle;
      @(negedge clk);
    end
    expect_eq("stop after no UW", stop_cycle - cause_cycle, 1);
    wait_report(TAG_A);
    want = '0;
    want[1] = result.metric;
    want[2] = result.thr_prod;
    want[7] = 32'h1234;
    check_report(TAG_A, 5, 6, 0, want);

    // G runs and its acquisition finds the UW with a parity error
    wait_armed(5, 2);
    result = '0;
    result.found = 1'b1;
    result.err = 1'b1;
    result.start = 32'd777;
    result.offset = 16'sh0040;
    result.freq = -16'sd5;
    result.phase = 16'sh1111;
    result.amp = 16'h2222;
    result.esn0 = 16'h0333;
    result.gain = 16'h4444;
    result.metric = 32'h0003_0000;
    result.thr_prod = 32'h0001_0000;
    acquire(5, result);
    wait_report(TAG_G);
    want = '0;
    want[1] = result.metric;
    want[2] = result.thr_prod;
    want[3] = {result.freq, result.offset};
    want[4] = {result.amp, result.phase};
    want[5] = {16'd0, result.esn0};
    want[7] = 32'(result.gain);
    check_report(TAG_G, 5, 2, 1, want);

    // H on channel 2: two requests, 130 bytes with the pad of the last word
    trk_rate[2] = 16'hFFF3;
    arm_tag[2]  = TAG_H;
    write_reg(12'h020, 8);
    wait_armed(2, 1);
    result = '0;
    result.found = 1'b1;
    result.offset = -16'sd3;
    result.freq = 16'sd12;
    result.phase = 16'sh0F00;
    result.amp = 16'h1000;
    result.esn0 = 16'h0200;
    result.gain = 16'h5A5A;
    result.metric = 32'h0000_9000;
    result.thr_prod = 32'h0000_8000;
    acquire(2, result);
    @(negedge clk);
    expect_eq("llr gain after acq_done", llr_gain[2], result.gain);
    offer(2, 8, 0, 1'b0, 1);
    offer(2, 9, 6, 1'b1, 0);
    repeat (WR_LATENCY) @(negedge clk);
    respond(2, 8, 0, 1'b0, 1'b0);
    respond(2, 9, 6, 1'b1, 1'b0);
    wait_report(TAG_H);
    want = '0;
    want[1] = result.metric;
    want[2] = result.thr_prod;
    want[3] = {result.freq, result.offset};
    want[4] = {result.amp, result.phase};
    want[5] = {16'hFFF3, result.esn0};
    want[6] = 32'd130;
    want[7] = 32'(result.gain);
    check_report(TAG_H, 2, 0, 0, want);

    // I: the first request fails while the second is on offer, which is still taken
    arm_tag[2] = TAG_I;
    write_reg(12'h020, 9);
    wait_armed(2, 2);
    result.gain = 16'h0777;
    acquire(2, result);
    offer(2, 8, 0, 1'b0, 0);
    repeat (WR_LATENCY) @(negedge clk);
    @(negedge clk);
    llr_offer = 1'b1;
    llr_offer_ch = 2;
    wr_resp_valid = 1'b1;
    wr_resp = '0;
    wr_resp.ch = 2;
    wr_resp.beats = 8;
    wr_resp.err = 1'b1;
    wr_resp.final_burst = 1'b1;
    @(negedge clk);
    wr_resp_valid = 1'b0;
    expect_eq("stop after the error response", stop[2], 1);
    repeat (2) @(negedge clk);
    llr_take = 1'b1;
    llr_take_ch = 2;
    llr_take_last = 1'b1;
    @(negedge clk);
    llr_offer = 1'b0;
    llr_take = 1'b0;
    llr_take_last = 1'b0;
    repeat (20) @(negedge clk);
    expect_eq("I waits for its last response", rpt_count[TAG_I], 0);
    respond(2, 8, 0, 1'b1, 1'b0);
    wait_report(TAG_I);
    want[5] = {16'd0, result.esn0};
    want[6] = 32'd64;
    want[7] = 32'h0777;
    check_report(TAG_I, 2, 1, 1, want);

    // disabling channel 2 aborts J, which waits behind N, then channel 5 takes L, M and N
    arm_tag[5] = TAG_L;
    write_reg(12'h020, 13);
    wait_armed(5, 3);
    repeat (300) @(negedge clk);
    for (int t = TAG_L; t <= TAG_J; t++)
    expect_eq($sformatf("report %0d early", t), rpt_count[t], 0);
    abort_cycle[TAG_J] = cycle + 1;
    write_reg(12'h058, 32'h20);
    wait_report(TAG_J);
    if (rpt_cycle[TAG_J] - abort_cycle[TAG_J] > REPORT_BOUND)
      fail("J reported late after the disable");
    check_report(TAG_J, 2, 5, 0, none);
    expect_eq("L still running", active_valid[5], 1);
    write_reg(12'h058, 32'h00);
    wait_report(TAG_L);
    wait_report(TAG_M);
    wait_report(TAG_N);
    check_report(TAG_L, 5, 5, 2, none);
    check_report(TAG_M, 5, 5, 1, none);
    check_report(TAG_N, 5, 5, 0, none);

    // eight illegal ones while report writes are held, so the report queue fills and the
    // later ones keep their dispatch queue entries
    write_reg(12'h058, 32'h20);
    rpt_hold = 1'b1;
    write_reg(12'h020, TAG_DIRECTED);
    repeat (400) @(negedge clk);
    rpt_hold = 1'b0;
    for (int k = 0; k < 8; k++) begin
      wait_report(TAG_CHECKS + k);
      check_report(TAG_CHECKS + k, k == 1 ? 2 : 5, 3, k + 1, none);
    end

    // an abort of an index that has reported is a miss
    abort(TAG_D);
    read_reg(12'h030, rdata);
    expect_eq("abort miss", rdata[2], 1);
    read_reg(12'h068, rdata);
    expect_eq("MISSED_COUNT", rdata, 1);
    read_reg(12'h02C, rdata);
    expect_eq("RPT_TAIL", rdata, TAG_DIRECTED);

    // channel 5 restarts so that its enable time is known again
    write_reg(12'h058, 32'h00);
    write_reg(12'h058, 32'h20);
    enable_time = now;

    // abort or disable timed against armed, each followed by a burst that runs normally. The
    // plusargs select the abort and the fall of the enable one cycle earlier, run alone.
    race_armed(TAG_BEFORE, $test$plusargs("armed_before") ? -1 : -2, 1'b0);
    normal_burst(TAG_BEFORE + 1);
    race_armed(TAG_SAME, 0, 1'b0);
    normal_burst(TAG_SAME + 1);
    race_armed(TAG_AFTER, 1, 1'b0);
    normal_burst(TAG_AFTER + 1);
    race_armed(TAG_DISABLE, $test$plusargs("disable_armed") ? 0 : 1, 1'b1);
    write_reg(12'h058, 32'h20);
    enable_time = now;
    normal_burst(TAG_DISABLE + 1);
    repeat (RPT_LATENCY + 1) @(negedge clk);
    read_reg(12'h02C, rdata);
    expect_eq("RPT_TAIL after the timed aborts", rdata, TAGS);

    // the failed and aborted ones reported ahead of the running A
    for (int k = 0; k < TAGS; k++) expect_eq($sformatf("reports of %0d", k), rpt_count[k], 1);
    foreach (rpt_order[k]) begin
      if (rpt_order[k] == TAG_A) begin
        expect_eq("reports ahead of A", k, 5);
      end
    end

    if (errors == 0 && checks > 100) begin
      $display("dmd_ctrl unit test PASSED (%0d checks in %0d cycles)", checks, cycle);
    end else begin
      $display("dmd_ctrl unit test FAILED (%0d errors, %0d checks)", errors, checks);
    end
    $finish;
  end

  initial begin
    #(10 * 200000);
    $display("dmd_ctrl unit test FAILED (timeout)");
    $finish;
  end

endmodule

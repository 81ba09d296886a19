module wfec_dmd_ctrl_fetch_fv
  import wfec_dmd_pkg::*;
#(
    parameter int unsigned LATENCY = 3,
    parameter int unsigned EARLY_BOUND = (PREFETCH + 1) * (CHANNELS + 1)
) (
    input logic i_clk,

    input logic                i_enable,
    input logic [   PTR_W-1:0] i_desc_tail,
    input logic                i_rpt_step,
    input logic [   TAG_W-1:0] i_rpt_step_tag,
    input logic                i_rd_ready,
    input logic                i_beat_valid,
    input logic [  AXI_DW-1:0] i_beat_data,
    input logic                i_beat_err,
    input logic                i_beat_parity,
    input logic [         1:0] i_beat_resp,
    input logic [CHANNELS-1:0] i_ch_enable,
    input logic [UW_SLOTS-1:0] i_uw_written,
    input logic [CHANNELS-1:0] i_slot_free,
    input logic                i_abort_valid,
    input logic [   TAG_W-1:0] i_abort_tag,
    input logic                i_rpt_ready,

    // free results of the conversion stand-in
    input logic              i_conv_finish,
    input logic              i_conv_late,
    input logic [SIDX_W-1:0] i_conv_nominal,
    input logic [TIME_W-1:0] i_conv_deadline
);

  localparam int unsigned RING = 1 << RING_MAX_LOG2;
  localparam int unsigned TAGS = 1 << TAG_W;
  localparam int unsigned DESC_BEATS = DESC_BYTES / AXI_SW;
  localparam int unsigned AGE_W = 8;
  localparam int unsigned DESC_LSB = $clog2(DESC_BYTES);

  logic rst_n = 1'b0;
  logic [PTR_W-1:0] desc_head;
  logic [PTR_W-1:0] desc_read;
  logic busy, rd_valid, abort_hit, rpt_valid;
  logic [AXI_AW-1:0] rd_addr;
  logic [CHANNELS-1:0] dispatch;
  dmd_burst_t burst;
  dmd_rpt_t rpt;
  logic beat_last;
  logic [PTR_W-1:0] rpt_tail_r;

  wfec_dmd_ctrl_fetch u_fetch (
      .i_clk          (i_clk),
      .i_rst_n        (rst_n),
      .i_enable       (i_enable),
      .i_halted       (1'b0),
      .i_flush        (1'b0),
      .i_ring_restart (1'b0),
      .i_desc_base    ('0),
      .i_ring_log2    (4'(RING_MAX_LOG2)),
      .i_desc_tail    (i_desc_tail),
      .i_rpt_tail     (rpt_tail_r),
      .i_rpt_done     (i_rpt_step),
      .i_rpt_done_half(i_rpt_step_tag[TAG_W-1]),
      .o_desc_head    (desc_head),
      .o_desc_read    (desc_read),
      .o_busy         (busy),
      .o_rd_valid     (rd_valid),
      .o_rd_addr      (rd_addr),
      .i_rd_ready     (i_rd_ready),
      .i_beat_valid   (i_beat_valid),
      .i_beat_data    (i_beat_data),
      .i_beat_err     (i_beat_err),
      .i_beat_parity  (i_beat_parity),
      .i_beat_resp    (i_beat_resp),
      .i_beat_last    (beat_last),
      .i_ch_enable    (i_ch_enable),
      .i_ch_r         ('0),
      .i_ch_start     ('0),
      .i_uw_written   (i_uw_written),
      .i_time         ('0),
      .o_dispatch     (dispatch),
      .o_burst        (burst),
      .i_slot_free    (i_slot_free),
      .i_abort_valid  (i_abort_valid),
      .i_abort_tag    (i_abort_tag),
      .o_abort_hit    (abort_hit),
      .o_rpt_valid    (rpt_valid),
      .o_rpt          (rpt),
      .i_rpt_ready    (i_rpt_ready)
  );

  always_ff @(posedge i_clk) rst_n <= 1'b1;

  // the reads decided up to the last cycle
  logic [PTR_W-1:0] read_r;
  logic read_seen_r = 1'b0;
  always_ff @(posedge i_clk) begin
    read_r <= desc_read;
    read_seen_r <= rst_n;
  end

  // the registers keep DESC_TAIL within a ring of DESC_HEAD
  always_comb begin
    assume (i_desc_tail - desc_head <= PTR_W'(RING));
    assume (i_conv_nominal == '0 && i_conv_deadline == '0);
  end

  // descriptor reads: ready and every beat within LATENCY cycles, four beats in issue order
  logic rd_issue;
  logic [2:0] open_r;
  logic [1:0] beat_r;
  logic [AGE_W-1:0] req_wait_r, beat_wait_r;

  assign rd_issue  = rd_valid && i_rd_ready;
  assign beat_last = i_beat_valid && beat_r == 2'(DESC_BEATS - 1);

  always_comb begin
    if (open_r == '0) assume (!i_beat_valid);
    if (rd_valid && req_wait_r >= AGE_W'(LATENCY - 1)) assume (i_rd_ready);
    if (open_r != '0 && beat_wait_r >= AGE_W'(LATENCY - 1)) assume (i_beat_valid);
  end

  // Fields that no check reads are held at zero to keep the search small: the start time, the
  // address above its low bits, the fixed gain above bit 0 and words 4 to 7 above bit 0. Each
  // check can still fail on its own.
  always_comb begin
    if (i_beat_valid && beat_r == 2'd0)
      assume (i_beat_data[63:32] == '0 && i_beat_data[2:CH_W] == '0);
    if (i_beat_valid && beat_r == 2'd1) begin
      assume (i_beat_data[31:17] == '0 && i_beat_data[63:35] == '0);
    end
    if (i_beat_valid && beat_r >= 2'd2) begin
      assume (i_beat_data[31:1] == '0 && i_beat_data[63:33] == '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      open_r <= '0;
      beat_r <= '0;
      req_wait_r <= '0;
      beat_wait_r <= '0;
    end else begin
      open_r <= open_r + 3'(rd_issue) - 3'(beat_last);
      if (i_beat_valid) beat_r <= beat_r + 2'd1;
      req_wait_r  <= rd_valid && !i_rd_ready ? req_wait_r + AGE_W'(1) : '0;
      beat_wait_r <= open_r != '0 && !i_beat_valid ? beat_wait_r + AGE_W'(1) : '0;
    end
  end

  // The report arbiter serves the other CHANNELS sources in turn, so a waiting report is taken
  // within CHANNELS + 1 cycles while the report queue has space.
  logic [AGE_W-1:0] rpt_wait_r;

  always_comb begin
    if (rpt_valid && rpt_wait_r >= AGE_W'(CHANNELS)) assume (i_rpt_ready);
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) rpt_wait_r <= '0;
    else rpt_wait_r <= rpt_valid && !i_rpt_ready ? rpt_wait_r + AGE_W'(1) : '0;
  end

  // the checks of a descriptor as the specification lists them, from the beats as they arrive
  logic [31:0] word0_r, word2_r, word3_r;
  logic reserved_r, bad_read_r;
  logic [31:0] word0, word2, word3;
  logic reserved, bad_read, fails;

  always_comb begin
    word0 = beat_r == 2'd0 ? i_beat_data[31:0] : word0_r;
    word2 = beat_r == 2'd1 ? i_beat_data[31:0] : word2_r;
    word3 = beat_r == 2'd1 ? i_beat_data[63:32] : word3_r;
    reserved = reserved_r || (beat_r >= 2'd2 && i_beat_data != '0);
    bad_read = bad_read_r || i_beat_err || i_beat_parity;
    fails = word0[3] || word0[31:29] != '0 || word2[15:14] != '0 || reserved ||
        (word0[16:12] == '0 && word0[27:17] != '0) || (!word0[28] && word2[31:16] != '0) ||
        !i_ch_enable[word0[CH_W-1:0]] || word0[7:4] > 4'd8 || word0[11:10] == 2'd3 ||
        !i_uw_written[word0[9:8]] || word2[13:0] < 14'd64 || word2[13:0] > 14'd9216 ||
        word0[16:12] > 5'd16 ||
        (word0[16:12] != '0 && (word0[27:17] < 11'd16 || word0[27:17] > 11'd1024)) ||
        word3[2:0] != '0;
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n || beat_last) begin
      reserved_r <= 1'b0;
      bad_read_r <= 1'b0;
    end else if (i_beat_valid) begin
      word0_r <= word0;
      word2_r <= word2;
      word3_r <= word3;
      reserved_r <= reserved;
      bad_read_r <= bad_read;
    end
  end

  // each fetched descriptor leaves once, by a report of its own or by a dispatch
  logic [TAG_W-1:0] fetch_seq_r, arrive_seq_r;
  logic [PTR_W-1:0] fetch_ptr, done_r;
  logic [TAG_W-1:0] fetch_tag, arrive_tag, report_tag, dispatch_tag;
  logic [RING-1:0] fetched_r, arrived_r, abort_wait_r, early_r;
  logic [RING-1:0][TAG_W-1:0] queue_tag_r;
  logic [RING-1:0][ CH_W-1:0] channel_r;
  logic [RING-1:0][AGE_W-1:0] early_age_r;
  logic [TAGS-1:0] left_r, flight_r;
  logic report, dispatched;
  logic [RING_MAX_LOG2-1:0] fetch_slot, arrive_slot, report_slot, dispatch_slot, abort_slot;

  // The descriptors between a read and their report or dispatch lie within the PREFETCH entries
  // of the dispatch queue, which are consecutive numbers, so their ring slots differ and each
  // slot keeps the number of its descriptor.
  function automatic logic queued(input logic [RING-1:0] held,
                                  input logic [RING-1:0][TAG_W-1:0] tags,
                                  input logic [TAG_W-1:0] tag);
    return held[RING_MAX_LOG2'(tag)] && tags[RING_MAX_LOG2'(tag)] == tag;
  endfunction

  // descriptor numbers count the reads, and their low bits are the ring pointer
  assign fetch_tag = fetch_seq_r;
  assign fetch_ptr = PTR_W'(fetch_seq_r);
  assign arrive_tag = arrive_seq_r;
  assign fetch_slot = RING_MAX_LOG2'(fetch_tag);
  assign arrive_slot = RING_MAX_LOG2'(arrive_tag);
  assign report_slot = RING_MAX_LOG2'(report_tag);
  assign dispatch_slot = RING_MAX_LOG2'(dispatch_tag);
  assign abort_slot = RING_MAX_LOG2'(i_abort_tag);
  assign report = rpt_valid && i_rpt_ready;
  assign report_tag = rpt.tag;
  assign dispatched = dispatch != '0;
  assign dispatch_tag = burst.tag;

  // and refuse a tail that withdraws a descriptor whose read has been decided
  always_comb begin
    assume (PTR_W'(i_desc_tail - desc_head) >= PTR_W'(fetch_ptr + PTR_W'(rd_valid) - desc_head));
  end

  // RPT_TAIL moves over descriptors that have left, once each and in any order, because reports
  // are written in completion order
  always_comb begin
    if (i_rpt_step) assume (rpt_tail_r != done_r && left_r[i_rpt_step_tag]);
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      fetch_seq_r <= '0;
      arrive_seq_r <= '0;
      done_r <= '0;
      rpt_tail_r <= '0;
      fetched_r <= '0;
      arrived_r <= '0;
      left_r <= '0;
      flight_r <= '0;
      abort_wait_r <= '0;
      early_r <= '0;
      early_age_r <= '0;
    end else begin
      done_r <= done_r + PTR_W'(report) + PTR_W'(dispatched);
      if (i_rpt_step) rpt_tail_r <= rpt_tail_r + PTR_W'(1);
      for (int t = 0; t < RING; t++) begin
        if (early_r[t]) early_age_r[t] <= early_age_r[t] + AGE_W'(1);
      end
      if (i_rpt_step) begin
        left_r[i_rpt_step_tag]   <= 1'b0;
        flight_r[i_rpt_step_tag] <= 1'b0;
      end
      if (rd_issue) begin
        fetch_seq_r <= fetch_seq_r + TAG_W'(1);
        fetched_r[fetch_slot] <= 1'b1;
        queue_tag_r[fetch_slot] <= fetch_tag;
        flight_r[fetch_tag] <= 1'b1;
        arrived_r[fetch_slot] <= 1'b0;
        abort_wait_r[fetch_slot] <= 1'b0;
      end
      if (beat_last) begin
        arrive_seq_r <= arrive_seq_r + TAG_W'(1);
        arrived_r[arrive_slot] <= 1'b1;
        channel_r[arrive_slot] <= word0[CH_W-1:0];
        if (queued(
                fetched_r, queue_tag_r, arrive_tag
            ) && !early_r[arrive_slot] && (bad_read || fails || abort_wait_r[arrive_slot] ||
                                           (i_abort_valid && i_abort_tag == arrive_tag))) begin
          early_r[arrive_slot] <= 1'b1;
          early_age_r[arrive_slot] <= '0;
        end
      end

      // an abort before dispatch is timed from the write, or from the last beat if that is later
      if (i_abort_valid && queued(
              fetched_r, queue_tag_r, i_abort_tag
          ) && !early_r[abort_slot] && !(dispatched && dispatch_tag == i_abort_tag)) begin
        if (arrived_r[abort_slot]) begin
          early_r[abort_slot] <= 1'b1;
          early_age_r[abort_slot] <= '0;
        end else begin
          abort_wait_r[abort_slot] <= 1'b1;
        end
      end

      if (report) begin
        fetched_r[report_slot] <= 1'b0;
        early_r[report_slot]   <= 1'b0;
        left_r[report_tag]     <= 1'b1;
      end
      if (dispatched) begin
        fetched_r[dispatch_slot] <= 1'b0;
        left_r[dispatch_tag] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (rst_n) begin
      // at most one burst in flight per descriptor number
      if (rd_issue) assert (!flight_r[fetch_tag]);

      // DESC_HEAD passes a slot once its last beat is in, and the reads decided include a
      // decision in this cycle
      assert (desc_head == PTR_W'(arrive_seq_r));
      if (read_seen_r) assert (read_r == fetch_ptr + PTR_W'(rd_valid));
      if (rd_valid) assert (rd_addr[DESC_LSB+:RING_MAX_LOG2] == RING_MAX_LOG2'(fetch_seq_r));
      if (report) assert (queued(fetched_r, queue_tag_r, report_tag) && arrived_r[report_slot]);
      if (dispatched) begin
        assert (queued(fetched_r, queue_tag_r, dispatch_tag) && arrived_r[dispatch_slot]);
        assert (!(report && report_tag == dispatch_tag));
        assert (!early_r[dispatch_slot]);
        assert (burst.ch == channel_r[dispatch_slot] && dispatch[channel_r[dispatch_slot]]);
      end

      // dispatches in ring order: nothing older waits, other than in the report register
      if (dispatched) begin
        for (int t = 0; t < RING; t++) begin
          if (fetched_r[t] && queue_tag_r[t] != dispatch_tag &&
              !(rpt_valid && report_tag == queue_tag_r[t])) begin
            assert (TAG_W'(fetch_seq_r - queue_tag_r[t]) < TAG_W'(fetch_seq_r - dispatch_tag));
          end
        end
      end

      // a descriptor that never becomes active leaves within the bound
      for (int t = 0; t < RING; t++) begin
        if (early_r[t]) assert (early_age_r[t] < AGE_W'(EARLY_BOUND));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (rst_n) begin
      cover (dispatched && fetch_seq_r == TAG_W'(RING + 1));
      cover (report && rpt.status == ST_ABORT && early_age_r[report_slot] > AGE_W'(4));
      cover (report && rpt.status == ST_ILLEGAL && dispatched);
      cover (rd_issue && flight_r[TAG_W'(fetch_seq_r-TAG_W'(RING))]);
    end
  end

endmodule

module wfec_dmd_ctrl_chan_fv
  import wfec_dmd_pkg::*;
#(
    parameter int unsigned LATENCY = 3
) (
    input logic i_clk,

    input logic             i_dispatch,
    input logic [TAG_W-1:0] i_tag,
    input logic             i_armed,
    input logic             i_late,
    input logic             i_overrun,
    input logic             i_acq_done,
    input logic             i_acq_found,
    input logic             i_acq_err,
    input logic             i_llr_offer,
    input logic             i_llr_take,
    input logic             i_llr_take_last,
    input logic             i_wr_resp_valid,
    input logic             i_wr_resp_err,
    input logic             i_wr_resp_parity,
    input logic             i_abort_valid,
    input logic [TAG_W-1:0] i_abort_tag,
    input logic             i_ch_enable,
    input logic             i_rpt_ready
);

  localparam int unsigned TAGS = 1 << TAG_W;
  localparam int unsigned AGE_W = 8;

  logic rst_n = 1'b0;
  dmd_burst_t burst, pending, active;
  dmd_acq_result_t acq_result;
  dmd_wr_resp_t wr_resp;
  logic slot_free, arm, active_valid, stop, abort_hit, rpt_valid, busy;
  logic [GAIN_W-1:0] llr_gain;
  dmd_rpt_t rpt;
  logic [UW_SLOTS-1:0] uw_busy;

  always_comb begin
    burst = '0;
    burst.tag = i_tag;
    acq_result = '0;
    acq_result.found = i_acq_found;
    acq_result.err = i_acq_err;
    wr_resp = '0;
    wr_resp.beats = 5'd1;
    wr_resp.err = i_wr_resp_err;
    wr_resp.final_burst = 1'b1;
  end

  wfec_dmd_ctrl_chan u_chan (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n),
      .i_dispatch      (i_dispatch),
      .i_burst         (burst),
      .o_slot_free     (slot_free),
      .o_arm           (arm),
      .o_pending       (pending),
      .o_active_valid  (active_valid),
      .o_active        (active),
      .o_llr_gain      (llr_gain),
      .o_stop          (stop),
      .i_armed         (i_armed),
      .i_late          (i_late),
      .i_overrun       (i_overrun),
      .i_acq_done      (i_acq_done),
      .i_acq_result    (acq_result),
      .i_trk_rate      ('0),
      .i_llr_offer     (i_llr_offer),
      .i_llr_take      (i_llr_take),
      .i_llr_take_last (i_llr_take_last),
      .i_wr_resp_valid (i_wr_resp_valid),
      .i_wr_resp       (wr_resp),
      .i_wr_resp_parity(i_wr_resp_parity),
      .i_wdog_limit    ('0),
      .i_abort_valid   (i_abort_valid),
      .i_abort_tag     (i_abort_tag),
      .o_abort_hit     (abort_hit),
      .i_ch_enable     (i_ch_enable),
      .i_flush         (1'b0),
      .i_halted        (1'b0),
      .o_rpt_valid     (rpt_valid),
      .o_rpt           (rpt),
      .i_rpt_ready     (i_rpt_ready),
      .o_uw_busy       (uw_busy),
      .o_busy          (busy)
  );

  always_ff @(posedge i_clk) rst_n <= 1'b1;

  // the dispatch gives a free slot a burst whose index is not in flight
  logic [TAGS-1:0] live_r;

  always_comb begin
    if (i_dispatch) assume (slot_free && !live_r[i_tag]);
  end

  // tracker, acquisition and carrier as the specification requires of them. The tracker takes
  // the pending burst up in a cycle with arm high and stop low, and answers in the next cycle.
  logic take_r;
  logic [TAG_W-1:0] take_tag_r;
  logic run_r, acq_wait_r, offer_r;
  logic [1:0] quiet_r;
  logic [TAG_W-1:0] run_tag_r;
  logic [AGE_W-1:0] offer_wait_r, resp_wait_r, rpt_wait_r;
  logic [2:0] outstanding_r;

  always_comb begin
    if (i_armed || i_late) assume (take_r);
    assume (!(i_armed && i_late));
    if (i_acq_done) assume (acq_wait_r && !stop);
    if (offer_r) assume (i_llr_offer);
    if (i_llr_offer && !offer_r) assume (run_r && !stop);
    if (i_llr_take) assume (i_llr_offer && (outstanding_r < 3'(AXI_MAX_WR) || i_wr_resp_valid));
    if (offer_r && offer_wait_r >= AGE_W'(LATENCY - 1)) assume (i_llr_take);
    if (i_wr_resp_valid) assume (outstanding_r != '0);
    if (outstanding_r != '0 && resp_wait_r >= AGE_W'(LATENCY - 1)) assume (i_wr_resp_valid);
    if (rpt_valid && rpt_wait_r >= AGE_W'(LATENCY - 1)) assume (i_rpt_ready);
  end

  always_ff @(posedge i_clk) begin
    take_r <= rst_n && arm && !stop && quiet_r == '0 && !i_armed && !i_late;
    take_tag_r <= pending.tag;
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      run_r <= 1'b0;
      acq_wait_r <= 1'b0;
      offer_r <= 1'b0;
      quiet_r <= '0;
      offer_wait_r <= '0;
      resp_wait_r <= '0;
      rpt_wait_r <= '0;
      outstanding_r <= '0;
    end else begin
      if (quiet_r != '0) quiet_r <= quiet_r - 2'd1;
      if (i_armed || i_late) quiet_r <= 2'd2;
      if (i_armed) begin
        run_r <= 1'b1;
        acq_wait_r <= 1'b1;
        run_tag_r <= take_tag_r;
      end
      if (i_acq_done) acq_wait_r <= 1'b0;
      if (stop || (i_llr_take && i_llr_take_last)) begin
        run_r <= 1'b0;
        acq_wait_r <= 1'b0;
      end
      offer_r <= i_llr_offer && !i_llr_take;
      offer_wait_r <= i_llr_offer && !i_llr_take ? offer_wait_r + AGE_W'(1) : '0;
      outstanding_r <= outstanding_r + 3'(i_llr_take) - 3'(i_wr_resp_valid);
      resp_wait_r <= outstanding_r != '0 && !i_wr_resp_valid ? resp_wait_r + AGE_W'(1) : '0;
      rpt_wait_r <= rpt_valid && !i_rpt_ready ? rpt_wait_r + AGE_W'(1) : '0;
    end
  end

  // one report per dispatched burst, bursts that ran in the order they ran
  logic report;
  logic [1:0][TAG_W-1:0] ran_r;
  logic [1:0] ran_count_r;
  logic [TAGS-1:0] pending_abort_r;
  logic [TAGS-1:0][AGE_W-1:0] pending_age_r;

  logic abort_run_r, abort_armed_r, withdrawn_r;
  logic [TAGS-1:0] armed_tag_r, withdrawn_tag_r;

  assign report = rpt_valid && i_rpt_ready;

  // the tracker runs a burst from the cycle of its armed pulse. An abort while arm is high
  // withdraws the burst, which the tracker may still have taken up in that cycle. A fall of the
  // enable lowers arm in its own cycle, so only an abort can come one cycle before armed.
  always_ff @(posedge i_clk) begin
    abort_armed_r <= rst_n && i_armed && !stop &&
                     (!i_ch_enable || i_abort_valid && i_abort_tag == take_tag_r);
    abort_run_r <= rst_n && i_abort_valid && run_r && !stop && i_abort_tag == run_tag_r;
    withdrawn_r <= rst_n && arm && (!i_ch_enable || i_abort_valid && i_abort_tag == pending.tag);
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      live_r <= '0;
      armed_tag_r <= '0;
      withdrawn_tag_r <= '0;
      ran_count_r <= '0;
      pending_abort_r <= '0;
      pending_age_r <= '0;
    end else begin
      logic [1:0] count;
      count = ran_count_r;
      if (report && count != '0 && rpt.tag == ran_r[0]) begin
        ran_r[0] <= ran_r[1];
        count = count - 2'd1;
      end
      if (i_armed && !withdrawn_r) begin
        ran_r[count[0]] <= take_tag_r;
        count = count + 2'd1;
      end
      ran_count_r <= count;

      for (int t = 0; t < TAGS; t++) begin
        if (pending_abort_r[t]) pending_age_r[t] <= pending_age_r[t] + AGE_W'(1);
      end
      if (i_abort_valid && arm && pending.tag == i_abort_tag && !i_armed && !i_late) begin
        pending_abort_r[i_abort_tag] <= 1'b1;
        pending_age_r[i_abort_tag]   <= '0;
      end

      if (i_dispatch) begin
        live_r[i_tag] <= 1'b1;
        armed_tag_r[i_tag] <= 1'b0;
        withdrawn_tag_r[i_tag] <= 1'b0;
      end
      if (i_armed && !withdrawn_r) armed_tag_r[take_tag_r] <= 1'b1;
      if (i_armed && withdrawn_r) withdrawn_tag_r[take_tag_r] <= 1'b1;
      if (report) begin
        live_r[rpt.tag] <= 1'b0;
        pending_abort_r[rpt.tag] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (rst_n) begin
      if (report) assert (live_r[rpt.tag]);
      if (report && ran_count_r == 2'd2) assert (rpt.tag != ran_r[1]);

      // an abort stops a running burst in the next cycle, and reports a pending one within the
      // report handshake's own wait
      if (abort_run_r || abort_armed_r) assert (stop);
      if (report && armed_tag_r[rpt.tag] && rpt.status == ST_ABORT) assert (rpt.detail == 8'd2);

      // a burst withdrawn in the cycle before its armed is stopped in the cycle of armed and
      // reported as pending, and the tracker runs no burst that the channel does not run
      if (i_armed && withdrawn_r) assert (stop);
      if (report && withdrawn_tag_r[rpt.tag]) assert (rpt.status == ST_ABORT && rpt.detail == 8'd1);
      if (run_r && !stop) assert (active_valid && active.tag == run_tag_r);
      for (int t = 0; t < TAGS; t++) begin
        if (pending_abort_r[t]) assert (pending_age_r[t] < AGE_W'(2 * LATENCY + 2));
      end
    end
  end

  // every request belongs to the burst that the tracker ran when it was offered, and no request
  // of a burst is taken or answered after its report
  logic [3:0][TAG_W-1:0] req_tag_r;
  logic [2:0] req_count_r;
  logic [TAGS-1:0] reported_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      req_count_r <= '0;
      reported_r  <= '0;
    end else begin
      logic [3:0][TAG_W-1:0] tags;
      logic [2:0] count;
      tags  = req_tag_r;
      count = req_count_r;
      if (i_wr_resp_valid) begin
        tags  = {tags[3], tags[3:1]};
        count = count - 3'd1;
      end
      if (i_llr_take) begin
        tags[count[1:0]] = run_tag_r;
        count = count + 3'd1;
      end
      req_tag_r   <= tags;
      req_count_r <= count;

      if (i_dispatch) reported_r[i_tag] <= 1'b0;
      if (report) reported_r[rpt.tag] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rst_n) begin
      if (i_llr_take) assert (!reported_r[run_tag_r]);
      if (i_wr_resp_valid) assert (!reported_r[req_tag_r[0]]);
      if (report) begin
        for (int k = 0; k < 4; k++) begin
          if (3'(k) < req_count_r) assert (req_tag_r[k] != rpt.tag);
        end
      end
    end
  end

  // every dispatched burst is reported: with bounded answers the slots never stay busy
  logic [AGE_W-1:0] busy_age_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n || !busy || report) busy_age_r <= '0;
    else if (!run_r && !arm) busy_age_r <= busy_age_r + AGE_W'(1);
  end

  always_ff @(posedge i_clk) begin
    if (rst_n) assert (busy_age_r < AGE_W'(4 * LATENCY + 4));
  end

  always_ff @(posedge i_clk) begin
    if (rst_n) begin
      cover (report && ran_count_r == 2'd2);
      cover (report && rpt.status == ST_ABORT && rpt.detail == 8'd1);
      cover (report && rpt.status == ST_ABORT && rpt.detail == 8'd2 && rpt.llr_bytes != '0);
      cover (abort_armed_r);
      cover (report && withdrawn_tag_r[rpt.tag]);
    end
  end

endmodule

module wfec_dmd_ctrl
  import wfec_dmd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // apb
    input  logic              i_psel,
    input  logic              i_penable,
    input  logic              i_pwrite,
    input  logic [APB_AW-1:0] i_paddr,
    input  logic [APB_DW-1:0] i_pwdata,
    input  logic [       3:0] i_pstrb,
    output logic [APB_DW-1:0] o_prdata,
    output logic              o_pready,
    output logic              o_pslverr,

    input  logic i_smp_valid,
    output logic o_irq,

    // sample path settings
    output logic [   CHANNELS-1:0]                           o_ch_enable,
    output logic [   CHANNELS-1:0][     R_W-1:0]             o_ch_r,
    output logic [   CHANNELS-1:0][  GAIN_W-1:0]             o_ch_gain,
    output logic [   CHANNELS-1:0][   NCO_W-1:0]             o_ch_nco,
    output logic [   CHANNELS-1:0][  CSET_W-1:0]             o_ch_cset,
    output logic [  COEF_SETS-1:0][MF_COEFS-1:0][COEF_W-1:0] o_coef,
    input  logic [   CHANNELS-1:0][  LOAD_W-1:0]             i_ch_load,
    output logic [   UW_SLOTS-1:0][2*UW_MAX-1:0]             o_uw,
    output logic [THRESHOLD_W-1:0]                           o_threshold,
    output logic [           31:0]                           o_loop_gain,
    output logic [       TB_W-1:0]                           o_time,

    // burst flow
    output logic            [CHANNELS-1:0]             o_arm,
    output dmd_burst_t                                 o_burst,
    output logic            [CHANNELS-1:0]             o_active_valid,
    output dmd_burst_t      [CHANNELS-1:0]             o_active,
    output logic            [CHANNELS-1:0][GAIN_W-1:0] o_llr_gain,
    output logic            [CHANNELS-1:0]             o_stop,
    input  logic            [CHANNELS-1:0]             i_armed,
    input  logic            [CHANNELS-1:0]             i_late,
    input  logic            [CHANNELS-1:0]             i_overrun,
    input  logic                                       i_acq_done,
    input  logic            [    CH_W-1:0]             i_acq_ch,
    input  dmd_acq_result_t                            i_acq_result,
    input  logic            [CHANNELS-1:0][      15:0] i_trk_rate,

    // parity injection
    output logic [GROUPS-1:0] o_inject_arm,
    input  logic [GROUPS-1:0] i_inject_taken,

    // dma
    output logic                                            o_desc_rd_valid,
    output logic         [          AXI_AW-1:0]             o_desc_rd_addr,
    input  logic                                            i_desc_rd_ready,
    input  logic                                            i_desc_beat_valid,
    input  logic         [          AXI_DW-1:0]             i_desc_beat_data,
    input  logic                                            i_desc_beat_err,
    input  logic                                            i_desc_beat_parity,
    input  logic         [                 1:0]             i_desc_beat_resp,
    input  logic                                            i_desc_beat_last,
    output logic                                            o_rpt_wr_valid,
    output logic         [          AXI_AW-1:0]             o_rpt_wr_addr,
    output logic         [RPT_BYTES/AXI_SW-1:0][AXI_DW-1:0] o_rpt_wr_data,
    input  logic                                            i_rpt_wr_ready,
    input  logic                                            i_rpt_resp_valid,
    input  logic                                            i_rpt_resp_err,
    input  logic                                            i_llr_offer,
    input  logic         [            CH_W-1:0]             i_llr_offer_ch,
    input  logic                                            i_llr_take,
    input  logic         [            CH_W-1:0]             i_llr_take_ch,
    input  logic                                            i_llr_take_last,
    input  logic                                            i_wr_resp_valid,
    input  dmd_wr_resp_t                                    i_wr_resp,
    input  logic                                            i_wr_resp_parity,
    input  logic                                            i_dma_idle
);

  localparam int unsigned RPT_GROUP = 32'(GRP_RPT);

  logic enable;
  logic [AXI_AW-1:0] desc_base;
  logic [AXI_AW-1:0] rpt_base;
  logic [3:0] ring_log2;
  logic [PTR_W-1:0] desc_tail;
  logic [PTR_W-1:0] desc_head;
  logic [PTR_W-1:0] rpt_head;
  logic [PTR_W-1:0] rpt_tail;
  logic rpt_done;
  logic [TAG_W-1:0] rpt_done_tag;
  logic ring_restart;
  logic [WDOG_W-1:0] wdog_limit;
  logic abort_valid;
  logic [TAG_W-1:0] abort_tag;
  logic abort_hit;
  logic fetch_abort_hit;
  logic [CHANNELS-1:0] chan_abort_hit;
  logic [GROUPS-1:0] inject_arm;
  logic [GROUPS-1:0] inject_taken;
  logic rpt_inject_taken;
  logic [CHANNELS-1:0][TB_W-1:0] ch_start;
  logic [UW_SLOTS-1:0] uw_written;
  logic [CHANNELS-1:0][UW_SLOTS-1:0] chan_uw_busy;
  logic [UW_SLOTS-1:0] uw_busy;

  logic [PTR_W-1:0] desc_read;
  logic fetch_busy;
  logic [CHANNELS-1:0] dispatch;
  dmd_burst_t dispatch_burst;
  logic [CHANNELS-1:0] slot_free;
  logic [CHANNELS-1:0] chan_busy;
  dmd_burst_t [CHANNELS-1:0] pending;
  logic [CH_W-1:0] present_r;

  logic [CHANNELS:0] rpt_valid;
  dmd_rpt_t [CHANNELS:0] rpt;
  logic [CHANNELS:0] rpt_ready;
  logic rpt_busy;
  logic count_late;
  logic count_missed;
  logic count_overrun;

  logic fatal;
  logic [AXI_AW-1:0] fatal_addr_in;
  logic halted;
  logic flush;
  logic draining;
  logic [31:0] fatal_info;
  logic [AXI_AW-1:0] fatal_addr;
  logic busy;

  // pending bursts take turns on the shared bus, one channel a cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) present_r <= '0;
    else present_r <= present_r + CH_W'(1);
  end

  always_comb begin
    o_burst = pending[present_r];
    o_burst.ch = present_r;
  end

  // the report write holds its data until the response, which advances RPT_TAIL
  assign rpt_done = i_rpt_resp_valid && !i_rpt_resp_err;
  assign rpt_done_tag = o_rpt_wr_data[3][16+:TAG_W];

  assign busy = fetch_busy || chan_busy != '0 || rpt_busy || draining;
  assign abort_hit = fetch_abort_hit || chan_abort_hit != '0;

  always_comb begin
    uw_busy = '0;
    for (int c = 0; c < CHANNELS; c++) uw_busy = uw_busy | chan_uw_busy[c];
  end

  // the report queue is the controller's own injection group
  always_comb begin
    inject_taken = i_inject_taken;
    inject_taken[RPT_GROUP] = rpt_inject_taken;
    o_inject_arm = inject_arm;
    o_inject_arm[RPT_GROUP] = 1'b0;
  end

  wfec_dmd_ctrl_regs u_regs (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_psel         (i_psel),
      .i_penable      (i_penable),
      .i_pwrite       (i_pwrite),
      .i_paddr        (i_paddr),
      .i_pwdata       (i_pwdata),
      .i_pstrb        (i_pstrb),
      .o_prdata       (o_prdata),
      .o_pready       (o_pready),
      .o_pslverr      (o_pslverr),
      .i_smp_valid    (i_smp_valid),
      .i_desc_head    (desc_head),
      .i_rpt_tail     (rpt_tail),
      .i_desc_read    (desc_read),
      .i_busy         (busy),
      .i_halted       (halted),
      .i_fatal_info   (fatal_info),
      .i_fatal_addr   (fatal_addr),
      .i_fatal_event  (flush),
      .i_abort_hit    (abort_hit),
      .i_count_late   (count_late),
      .i_count_missed (count_missed),
      .i_count_overrun(count_overrun),
      .i_ch_load      (i_ch_load),
      .i_uw_busy      (uw_busy),
      .i_inject_taken (inject_taken),
      .o_enable       (enable),
      .o_desc_base    (desc_base),
      .o_rpt_base     (rpt_base),
      .o_ring_log2    (ring_log2),
      .o_desc_tail    (desc_tail),
      .o_rpt_head     (rpt_head),
      .o_ring_restart (ring_restart),
      .o_wdog_limit   (wdog_limit),
      .o_abort_valid  (abort_valid),
      .o_abort_tag    (abort_tag),
      .o_inject_arm   (inject_arm),
      .o_time         (o_time),
      .o_ch_enable    (o_ch_enable),
      .o_ch_start     (ch_start),
      .o_ch_r         (o_ch_r),
      .o_ch_gain      (o_ch_gain),
      .o_ch_cset      (o_ch_cset),
      .o_ch_nco       (o_ch_nco),
      .o_coef         (o_coef),
      .o_uw           (o_uw),
      .o_uw_written   (uw_written),
      .o_threshold    (o_threshold),
      .o_loop_gain    (o_loop_gain),
      .o_irq          (o_irq)
  );

  wfec_dmd_ctrl_fetch u_fetch (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_enable       (enable),
      .i_halted       (halted),
      .i_flush        (flush),
      .i_ring_restart (ring_restart),
      .i_desc_base    (desc_base),
      .i_ring_log2    (ring_log2),
      .i_desc_tail    (desc_tail),
      .i_rpt_tail     (rpt_tail),
      .i_rpt_done     (rpt_done),
      .i_rpt_done_half(rpt_done_tag[TAG_W-1]),
      .o_desc_head    (desc_head),
      .o_desc_read    (desc_read),
      .o_busy         (fetch_busy),
      .o_rd_valid     (o_desc_rd_valid),
      .o_rd_addr      (o_desc_rd_addr),
      .i_rd_ready     (i_desc_rd_ready),
      .i_beat_valid   (i_desc_beat_valid),
      .i_beat_data    (i_desc_beat_data),
      .i_beat_err     (i_desc_beat_err),
      .i_beat_parity  (i_desc_beat_parity),
      .i_beat_resp    (i_desc_beat_resp),
      .i_beat_last    (i_desc_beat_last),
      .i_ch_enable    (o_ch_enable),
      .i_ch_r         (o_ch_r),
      .i_ch_start     (ch_start),
      .i_uw_written   (uw_written),
      .i_time         (o_time),
      .o_dispatch     (dispatch),
      .o_burst        (dispatch_burst),
      .i_slot_free    (slot_free),
      .i_abort_valid  (abort_valid),
      .i_abort_tag    (abort_tag),
      .o_abort_hit    (fetch_abort_hit),
      .o_rpt_valid    (rpt_valid[0]),
      .o_rpt          (rpt[0]),
      .i_rpt_ready    (rpt_ready[0])
  );

  for (genvar c = 0; c < CHANNELS; c++) begin : g_chan
    wfec_dmd_ctrl_chan u_chan (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_dispatch      (dispatch[c]),
        .i_burst         (dispatch_burst),
        .o_slot_free     (slot_free[c]),
        .o_arm           (o_arm[c]),
        .o_pending       (pending[c]),
        .o_active_valid  (o_active_valid[c]),
        .o_active        (o_active[c]),
        .o_llr_gain      (o_llr_gain[c]),
        .o_stop          (o_stop[c]),
        .i_armed         (i_armed[c]),
        .i_late          (i_late[c]),
        .i_overrun       (i_overrun[c]),
        .i_acq_done      (i_acq_done && i_acq_ch == CH_W'(c)),
        .i_acq_result    (i_acq_result),
        .i_trk_rate      (i_trk_rate[c]),
        .i_llr_offer     (i_llr_offer && i_llr_offer_ch == CH_W'(c)),
        .i_llr_take      (i_llr_take && i_llr_take_ch == CH_W'(c)),
        .i_llr_take_last (i_llr_take_last),
        .i_wr_resp_valid (i_wr_resp_valid && i_wr_resp.ch == CH_W'(c)),
        .i_wr_resp       (i_wr_resp),
        .i_wr_resp_parity(i_wr_resp_parity),
        .i_wdog_limit    (wdog_limit),
        .i_abort_valid   (abort_valid),
        .i_abort_tag     (abort_tag),
        .o_abort_hit     (chan_abort_hit[c]),
        .i_ch_enable     (o_ch_enable[c]),
        .i_flush         (flush),
        .i_halted        (halted),
        .o_rpt_valid     (rpt_valid[c+1]),
        .o_rpt           (rpt[c+1]),
        .i_rpt_ready     (rpt_ready[c+1]),
        .o_uw_busy       (chan_uw_busy[c]),
        .o_busy          (chan_busy[c])
    );
  end

  wfec_dmd_ctrl_rpt u_rpt (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_valid        (rpt_valid),
      .i_rpt          (rpt),
      .o_ready        (rpt_ready),
      .i_halted       (halted),
      .i_flush        (flush),
      .i_ring_restart (ring_restart),
      .i_rpt_base     (rpt_base),
      .i_ring_log2    (ring_log2),
      .i_rpt_head     (rpt_head),
      .o_rpt_tail     (rpt_tail),
      .i_inject_arm   (inject_arm[RPT_GROUP]),
      .o_inject_taken (rpt_inject_taken),
      .o_wr_valid     (o_rpt_wr_valid),
      .o_wr_addr      (o_rpt_wr_addr),
      .o_wr_data      (o_rpt_wr_data),
      .i_wr_ready     (i_rpt_wr_ready),
      .i_wr_resp_valid(i_rpt_resp_valid),
      .i_wr_resp_err  (i_rpt_resp_err),
      .o_count_late   (count_late),
      .o_count_missed (count_missed),
      .o_count_overrun(count_overrun),
      .o_fatal        (fatal),
      .o_fatal_addr   (fatal_addr_in),
      .o_busy         (rpt_busy)
  );

  wfec_dmd_ctrl_halt u_halt (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_fatal       (fatal),
      .i_fatal_addr  (fatal_addr_in),
      .i_desc_head   (desc_head),
      .i_rpt_tail    (rpt_tail),
      .i_ring_restart(ring_restart),
      .i_quiet       (i_dma_idle && !fetch_busy),
      .o_halted      (halted),
      .o_flush       (flush),
      .o_draining    (draining),
      .o_fatal_info  (fatal_info),
      .o_fatal_addr  (fatal_addr)
  );

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(dispatch));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(rpt_ready));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) halted |-> !o_desc_rd_valid || $past(
      o_desc_rd_valid
  ));

  // One report per fetched descriptor: queued once, written once. Descriptor numbers are too
  // wide to index a table, so each burst from its fetch to its report's response holds one of
  // a few records, found by its number.
  localparam int unsigned RECORDS = 64;
  localparam int unsigned REC_W = $clog2(RECORDS);
  localparam int unsigned EARLY_BOUND = (PREFETCH + 1) * (CHANNELS + 1);

  logic [TAG_W-1:0] fetch_tag, push_tag, write_tag, arrive_tag;
  logic push;
  logic fetch_take;
  logic arrive_take;
  logic [RECORDS-1:0] fetched_r, queued_r, writing_r, arrived_r, dispatched_r, abort_wait_r;
  logic [RECORDS-1:0] early_r;
  logic [RECORDS-1:0][TAG_W-1:0] tag_r;
  logic [RECORDS-1:0][7:0] early_age_r;
  logic [RECORDS-1:0] live;
  logic [PREFETCH-1:0][TAG_W-1:0] arrive_order_r;
  logic [TAG_W-1:0] fetch_count_r;
  logic [$clog2(PREFETCH+1)-1:0] arrive_count_r;
  logic arrive_fails;
  logic [CHANNELS-1:0][1:0][TAG_W-1:0] ran_r;
  logic [CHANNELS-1:0][1:0] ran_count_r;

  // record of a burst by its number, RECORDS when none holds it
  logic [REC_W:0] free_rec, fetch_rec, arrive_rec, abort_rec, dispatch_rec, push_rec, write_rec;
  logic [REC_W:0] done_rec, early_rpt_rec;

  function automatic logic [REC_W:0] record_of(input logic [RECORDS-1:0] held,
                                               input logic [RECORDS-1:0][TAG_W-1:0] tags,
                                               input logic [TAG_W-1:0] tag);
    record_of = (REC_W + 1)'(RECORDS);
    for (int r = RECORDS - 1; r >= 0; r--) begin
      if (held[r] && tags[r] == tag) record_of = (REC_W + 1)'(r);
    end
  endfunction

  assign live = fetched_r | writing_r;
  assign fetch_tag = u_fetch.rd_tag_r;
  assign fetch_take = o_desc_rd_valid && i_desc_rd_ready && !halted;
  assign push = rpt_ready != '0;
  assign write_tag = o_rpt_wr_data[3][16+:TAG_W];
  assign arrive_tag = arrive_order_r[0];
  assign arrive_take = i_desc_beat_valid && i_desc_beat_last && u_fetch.discard_r == '0 &&
                       arrive_count_r != '0;

  always_comb begin
    push_tag = '0;
    for (int s = 0; s <= CHANNELS; s++) if (rpt_ready[s]) push_tag = rpt[s].tag;
    free_rec = (REC_W + 1)'(RECORDS);
    for (int r = RECORDS - 1; r >= 0; r--) if (!live[r]) free_rec = (REC_W + 1)'(r);
    fetch_rec = record_of(live, tag_r, fetch_tag);
    arrive_rec = record_of(fetched_r, tag_r, arrive_tag);
    abort_rec = record_of(fetched_r, tag_r, abort_tag);
    dispatch_rec = record_of(fetched_r, tag_r, dispatch_burst.tag);
    push_rec = record_of(fetched_r, tag_r, push_tag);
    write_rec = record_of(fetched_r, tag_r, write_tag);
    done_rec = record_of(writing_r, tag_r, rpt_done_tag);
    early_rpt_rec = record_of(fetched_r, tag_r, rpt[0].tag);
  end

  // the read's own result and the descriptor checks as the fetch unit stores them
  assign arrive_fails = i_desc_beat_err || i_desc_beat_parity ||
      u_fetch.entry_nxt[u_fetch.fill_ptr_r].err || u_fetch.entry_nxt[u_fetch.fill_ptr_r].parity ||
      u_fetch.entry_nxt[u_fetch.fill_ptr_r].check != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush || ring_restart) begin
      fetched_r <= '0;
      queued_r <= '0;
      writing_r <= '0;
      arrived_r <= '0;
      dispatched_r <= '0;
      abort_wait_r <= '0;
      early_r <= '0;
      early_age_r <= '0;
      arrive_count_r <= '0;
      fetch_count_r <= '0;
      ran_count_r <= '0;
    end else begin
      logic [$clog2(PREFETCH+1)-1:0] count;
      count = arrive_count_r;
      // a cycle in which the report queue turns a waiting report away is not counted
      for (int r = 0; r < RECORDS; r++) begin
        if (early_r[r] && !(rpt_valid != '0 && rpt_ready == '0)) begin
          early_age_r[r] <= early_age_r[r] + 8'd1;
        end
      end
      if (arrive_take) begin
        if (arrive_rec < (REC_W + 1)'(RECORDS)) begin
          arrived_r[REC_W'(arrive_rec)] <= 1'b1;
          if ((arrive_fails || abort_wait_r[REC_W'(arrive_rec)] ||
               (abort_valid && abort_tag == arrive_tag)) && !early_r[REC_W'(arrive_rec)]) begin
            early_r[REC_W'(arrive_rec)] <= 1'b1;
            early_age_r[REC_W'(arrive_rec)] <= '0;
          end
        end
        for (int k = 0; k < PREFETCH - 1; k++) arrive_order_r[k] <= arrive_order_r[k+1];
        count = count - 1'b1;
      end
      if (fetch_take && free_rec < (REC_W + 1)'(RECORDS)) begin
        fetched_r[REC_W'(free_rec)] <= 1'b1;
        tag_r[REC_W'(free_rec)] <= fetch_tag;
        queued_r[REC_W'(free_rec)] <= 1'b0;
        arrived_r[REC_W'(free_rec)] <= 1'b0;
        dispatched_r[REC_W'(free_rec)] <= 1'b0;
        abort_wait_r[REC_W'(free_rec)] <= 1'b0;
        early_r[REC_W'(free_rec)] <= 1'b0;
      end
      if (fetch_take) begin
        arrive_order_r[count] <= fetch_tag;
        fetch_count_r <= fetch_tag + TAG_W'(1);
        count = count + 1'b1;
      end
      arrive_count_r <= count;
      if (dispatch != '0 && dispatch_rec < (REC_W + 1)'(RECORDS)) begin
        dispatched_r[REC_W'(dispatch_rec)] <= 1'b1;
      end

      // an abort before dispatch is timed from the write, or from the last beat if later
      if (abort_valid && abort_rec < (REC_W + 1)'(RECORDS) && !queued_r[REC_W'(abort_rec)] &&
          !dispatched_r[REC_W'(abort_rec)] && !early_r[REC_W'(abort_rec)]) begin
        if (arrived_r[REC_W'(abort_rec)]) begin
          early_r[REC_W'(abort_rec)] <= 1'b1;
          early_age_r[REC_W'(abort_rec)] <= '0;
        end else begin
          abort_wait_r[REC_W'(abort_rec)] <= 1'b1;
        end
      end

      // the tags of the bursts that ran on each channel, oldest first
      for (int c = 0; c < CHANNELS; c++) begin
        logic [1:0] ran;
        ran = ran_count_r[c];
        if (push && ran != '0 && push_tag == ran_r[c][0]) begin
          ran_r[c][0] <= ran_r[c][1];
          ran = ran - 2'd1;
        end
        if (i_armed[c]) begin
          ran_r[c][ran[0]] <= pending[c].tag;
          ran = ran + 2'd1;
        end
        ran_count_r[c] <= ran;
      end

      if (push && push_rec < (REC_W + 1)'(RECORDS)) begin
        queued_r[REC_W'(push_rec)] <= 1'b1;
        early_r[REC_W'(push_rec)]  <= 1'b0;
      end
      if (o_rpt_wr_valid && i_rpt_wr_ready && write_rec < (REC_W + 1)'(RECORDS)) begin
        fetched_r[REC_W'(write_rec)] <= 1'b0;
        queued_r[REC_W'(write_rec)]  <= 1'b0;
        writing_r[REC_W'(write_rec)] <= 1'b1;
      end
      if (i_rpt_resp_valid) writing_r <= '0;
    end
  end

  // no two bursts in flight share a descriptor number, and a record is free for each
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   fetch_take |-> fetch_rec == (REC_W + 1)'(RECORDS) &&
                   free_rec != (REC_W + 1)'(RECORDS));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   rpt_done |-> done_rec != (REC_W + 1)'(RECORDS));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   push |-> push_rec != (REC_W + 1)'(RECORDS) && !queued_r[REC_W'(push_rec)]);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_rpt_wr_valid && i_rpt_wr_ready |->
                   write_rec != (REC_W + 1)'(RECORDS) && queued_r[REC_W'(write_rec)]);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   arrive_take |-> arrive_rec != (REC_W + 1)'(RECORDS));

  // a burst that ran reports after every older burst that ran on its channel, a descriptor that
  // never becomes active is queued within the bound, and an abort stops a running burst at once
  for (genvar c = 0; c < CHANNELS; c++) begin : g_order
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     push && ran_count_r[c] == 2'd2 |-> push_tag != ran_r[c][1]);
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     abort_valid && o_active_valid[c] && o_active[c].tag == abort_tag && !flush
                     |=> o_stop[c]);
  end
  // dispatches keep fetch order: no older descriptor waits, other than in the report register
  for (genvar r = 0; r < RECORDS; r++) begin : g_dispatch
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     dispatch != '0 && fetched_r[r] && !queued_r[r] && !dispatched_r[r] &&
                     tag_r[r] != dispatch_burst.tag &&
                     !(rpt_valid[0] && early_rpt_rec == (REC_W + 1)'(r))
                     |-> TAG_W'(fetch_count_r - tag_r[r]) <
                     TAG_W'(fetch_count_r - dispatch_burst.tag));
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     early_r[r] |-> 32'(early_age_r[r]) < EARLY_BOUND);
  end
`endif

endmodule

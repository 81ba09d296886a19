module wfec_dmd_sbuf_fv
  import wfec_dmd_pkg::*;
(
    input logic i_clk,

    input logic [CHANNELS-1:0] i_ch_enable,
    input logic                i_mf_valid,
    input logic [    CH_W-1:0] i_mf_ch,

    input logic [CHANNELS-1:0]             i_hold_valid,
    input logic [CHANNELS-1:0][SIDX_W-1:0] i_hold_idx,

    input logic         i_acq_rd_valid,
    input dmd_sbuf_rd_t i_acq_rd,
    input logic         i_trk_rd_valid,
    input dmd_sbuf_rd_t i_trk_rd,

    // the watched channel and word, fixed for the whole trace
    input logic [  CH_W-1:0] i_watch_ch,
    input logic [SIDX_W-1:0] i_watch_idx
);

  localparam logic [SIDX_W-1:0] GROUP = SIDX_W'(SBUF_GROUP);
  localparam logic [SIDX_W-1:0] DEPTH = SIDX_W'(SBUF_DEPTH);

  logic rst_n = 1'b0;
  dmd_mf_smp_t mf_smp;
  logic [CHANNELS-1:0][SIDX_W-1:0] wr_idx;
  logic [CHANNELS-1:0] overrun;
  logic acq_rd_ready, acq_rdata_valid, trk_rd_ready, trk_rdata_valid, inject_taken;
  dmd_sbuf_word_t acq_rdata, trk_rdata;

  wfec_dmd_sbuf u_sbuf (
      .i_clk            (i_clk),
      .i_rst_n          (rst_n),
      .i_ch_enable      (i_ch_enable),
      .i_mf_valid       (i_mf_valid),
      .i_mf_smp         (mf_smp),
      .o_wr_idx         (wr_idx),
      .i_hold_valid     (i_hold_valid),
      .i_hold_idx       (i_hold_idx),
      .o_overrun        (overrun),
      .i_acq_rd_valid   (i_acq_rd_valid),
      .i_acq_rd         (i_acq_rd),
      .o_acq_rd_ready   (acq_rd_ready),
      .o_acq_rdata_valid(acq_rdata_valid),
      .o_acq_rdata      (acq_rdata),
      .i_trk_rd_valid   (i_trk_rd_valid),
      .i_trk_rd         (i_trk_rd),
      .o_trk_rd_ready   (trk_rd_ready),
      .o_trk_rdata_valid(trk_rdata_valid),
      .o_trk_rdata      (trk_rdata),
      .i_inject_arm     (1'b0),
      .o_inject_taken   (inject_taken)
  );

  always_ff @(posedge i_clk) rst_n <= 1'b1;

  // Each sample carries its own index since the enable, with err set, so that a sample served
  // from memory differs from every other sample and from the zeros of a refused read.
  logic [CHANNELS-1:0][SIDX_W-1:0] count_r;
  logic [CHANNELS-1:0] enable_r;
  logic [SIDX_W-1:0] sample;

  assign sample = count_r[i_mf_ch];
  assign mf_smp = '{ch: i_mf_ch, i: sample[15:0], q: sample[31:16], err: 1'b1};

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      count_r  <= '0;
      enable_r <= '0;
    end else begin
      enable_r <= i_ch_enable;
      for (int c = 0; c < CHANNELS; c++) begin
        if (i_ch_enable[c] && !enable_r[c]) count_r[c] <= '0;
      end
      if (i_mf_valid && i_ch_enable[i_mf_ch]) count_r[i_mf_ch] <= count_r[i_mf_ch] + SIDX_W'(1);
    end
  end

  // filter outputs come at most every other cycle and never in the first cycle of an enable
  logic mf_valid_r;
  logic [SIDX_W-1:0] watch_idx_r;
  logic [CH_W-1:0] watch_ch_r;
  logic [1:0] acq_hold_r, trk_hold_r;
  dmd_sbuf_rd_t acq_rd_r, trk_rd_r;

  always_ff @(posedge i_clk) begin
    mf_valid_r  <= rst_n && i_mf_valid;
    watch_idx_r <= i_watch_idx;
    watch_ch_r  <= i_watch_ch;
    acq_hold_r  <= {rst_n && i_acq_rd_valid && !acq_rd_ready, 1'b0};
    trk_hold_r  <= {rst_n && i_trk_rd_valid && !trk_rd_ready, 1'b0};
    acq_rd_r    <= i_acq_rd;
    trk_rd_r    <= i_trk_rd;
  end

  always_comb begin
    assume (i_watch_idx[SBUF_LANE_W-1:0] == '0);
    if (rst_n) assume (i_watch_idx == watch_idx_r && i_watch_ch == watch_ch_r);
    if (mf_valid_r) assume (!i_mf_valid);
    if (i_mf_valid && i_ch_enable[i_mf_ch]) assume (enable_r[i_mf_ch]);
    if (acq_hold_r[1]) assume (i_acq_rd_valid && i_acq_rd == acq_rd_r);
    if (trk_hold_r[1]) assume (i_trk_rd_valid && i_trk_rd == trk_rd_r);
  end

  // a hold lies at or behind the write index, as the tracker keeps it
  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      logic [SIDX_W-1:0] behind;
      behind = wr_idx[c] - i_hold_idx[c];
      if (i_hold_valid[c]) assume (behind[SIDX_W-1:SIDX_W-2] == 2'b00);
    end
  end

  // Indices stay below 2**8, far above what the depth of the search can write, which keeps the
  // search fast. The wrap of an index is not covered.
  always_comb begin
    assume (i_watch_idx < SIDX_W'(256));
    assume (i_acq_rd.idx < SIDX_W'(256) && i_trk_rd.idx < SIDX_W'(256));
    for (int c = 0; c < CHANNELS; c++) assume (i_hold_idx[c] < SIDX_W'(256));
  end

  // the watched word: in the history and held, from then on until the hold lets it go
  logic [SIDX_W-1:0] distance, margin;
  logic full_r, covered, present, watch_r, watching, overrun_seen_r;

  assign distance = wr_idx[i_watch_ch] - i_watch_idx;
  assign margin = i_watch_idx - i_hold_idx[i_watch_ch];
  assign covered = i_ch_enable[i_watch_ch] && enable_r[i_watch_ch] && i_hold_valid[i_watch_ch] &&
      !margin[SIDX_W-1];
  assign present = distance >= GROUP && distance < DEPTH &&
      (full_r || distance <= wr_idx[i_watch_ch]);
  assign watching = covered && (watch_r || present);

  always_ff @(posedge i_clk) begin
    if (!rst_n || (i_ch_enable[i_watch_ch] && !enable_r[i_watch_ch])) full_r <= 1'b0;
    else if (wr_idx[i_watch_ch] == DEPTH) full_r <= 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      watch_r <= 1'b0;
      overrun_seen_r <= 1'b0;
    end else begin
      watch_r <= watching;
      if (!watch_r) overrun_seen_r <= 1'b0;
      if (watch_r && overrun[i_watch_ch]) overrun_seen_r <= 1'b1;
    end
  end

  // reads of the watched word while it is held, checked at their response
  logic acq_hit, trk_hit;
  logic [SBUF_RD_LATENCY-1:0] acq_pipe_r, trk_pipe_r, ovr_pipe_r;
  logic overrun_now;
  dmd_sbuf_word_t expected;

  assign acq_hit = i_acq_rd_valid && acq_rd_ready && watching && i_acq_rd.ch == i_watch_ch &&
      i_acq_rd.idx[SIDX_W-1:SBUF_LANE_W] == i_watch_idx[SIDX_W-1:SBUF_LANE_W];
  assign trk_hit = i_trk_rd_valid && trk_rd_ready && watching && i_trk_rd.ch == i_watch_ch &&
      i_trk_rd.idx[SIDX_W-1:SBUF_LANE_W] == i_watch_idx[SIDX_W-1:SBUF_LANE_W];
  assign overrun_now = watch_r && overrun[i_watch_ch];

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      acq_pipe_r <= '0;
      trk_pipe_r <= '0;
      ovr_pipe_r <= '0;
    end else begin
      acq_pipe_r <= {acq_pipe_r[SBUF_RD_LATENCY-2:0], acq_hit};
      trk_pipe_r <= {trk_pipe_r[SBUF_RD_LATENCY-2:0], trk_hit};
      ovr_pipe_r <= {
        ovr_pipe_r[SBUF_RD_LATENCY-2:0] | {(SBUF_RD_LATENCY - 1) {overrun_now}},
        overrun_seen_r || overrun_now
      };
    end
  end

  always_comb begin
    for (int lane = 0; lane < SBUF_GROUP; lane++) begin
      logic [SIDX_W-1:0] index;
      index = i_watch_idx + SIDX_W'(lane);
      expected.smp[lane] = '{i: index[15:0], q: index[31:16]};
      expected.err[lane] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rst_n) begin
      if (acq_pipe_r[SBUF_RD_LATENCY-1]) assert (acq_rdata_valid);
      if (trk_pipe_r[SBUF_RD_LATENCY-1]) assert (trk_rdata_valid);
      if (acq_pipe_r[SBUF_RD_LATENCY-1] && !ovr_pipe_r[SBUF_RD_LATENCY-1] && !overrun_now) begin
        assert (acq_rdata == expected);
      end
      if (trk_pipe_r[SBUF_RD_LATENCY-1] && !ovr_pipe_r[SBUF_RD_LATENCY-1] && !overrun_now) begin
        assert (trk_rdata == expected);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (rst_n) begin
      cover (trk_pipe_r[SBUF_RD_LATENCY-1] && trk_rdata == expected && full_r);
      cover (acq_pipe_r[SBUF_RD_LATENCY-1] && ovr_pipe_r[SBUF_RD_LATENCY-1]);
    end
  end

endmodule

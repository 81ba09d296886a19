module wfec_dmd_ddc
  import wfec_dmd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                    i_smp_valid,
    input logic signed [SMP_W-1:0] i_smp_i,
    input logic signed [SMP_W-1:0] i_smp_q,

    input logic [CHANNELS-1:0]             i_ch_enable,
    input logic [CHANNELS-1:0][   R_W-1:0] i_ch_r,
    input logic [CHANNELS-1:0][GAIN_W-1:0] i_ch_gain,
    input logic [CHANNELS-1:0][ NCO_W-1:0] i_ch_nco,

    output logic [CHANNELS-1:0][LOAD_W-1:0] o_ch_load,

    output logic     o_ddc_valid,
    output dmd_smp_t o_ddc_smp
);

  localparam int unsigned QUEUE_CW = $clog2(DDC_QUEUE_DEPTH + 1);
  localparam int unsigned IQ_BITS = $bits(dmd_iq_t);

  // input register
  logic signed [SMP_W-1:0] smp_i_r;
  logic signed [SMP_W-1:0] smp_q_r;
  logic [CHANNELS-1:0] take_r;
  logic [CHANNELS-1:0][NCO_W-1:0] nco_r;
  logic [CHANNELS-1:0][GAIN_W-1:0] gain_r;
  logic [CHANNELS-1:0] enable_r;
  logic [CHANNELS-1:0] restart;

  // lanes and queues
  logic [CHANNELS-1:0] lane_valid;
  dmd_iq_t [CHANNELS-1:0] lane_smp;
  logic [CHANNELS-1:0] queue_empty;
  logic [CHANNELS-1:0] queue_full;
  logic [CHANNELS-1:0][QUEUE_CW-1:0] queue_count;
  logic [CHANNELS-1:0][IQ_BITS-1:0] queue_data;
  dmd_iq_t head;

  // arbiter
  logic [CH_W-1:0] pointer_r;
  logic [CHANNELS-1:0] grant;
  logic granted;
  logic [CH_W-1:0] grant_ch;
  logic ddc_valid_r;
  dmd_smp_t ddc_smp_r;

  // load figures
  logic [CHANNELS-1:0][R_W-1:0] seen_r;
  logic [CHANNELS-1:0][LOAD_W-1:0] load_r;
  logic [CH_W-1:0] scan_r;
  logic [CH_W-1:0] load_ch;
  logic [LOAD_W-1:0] load_value;

  assign restart = i_ch_enable & ~enable_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      take_r   <= '0;
      enable_r <= '0;
    end else begin
      take_r   <= i_smp_valid ? i_ch_enable : '0;
      enable_r <= i_ch_enable;
    end
  end

  // The gain is registered ahead of the lanes' shift and multiplier, which it fed straight from
  // the register file. It only changes while its channel is disabled.
  always_ff @(posedge i_clk) begin
    smp_i_r <= i_smp_i;
    smp_q_r <= i_smp_q;
    nco_r   <= i_ch_nco;
    gain_r  <= i_ch_gain;
  end

  for (genvar c = 0; c < CHANNELS; c++) begin : g_lane
    wfec_dmd_ddc_lane u_lane (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_enable (i_ch_enable[c]),
        .i_restart(restart[c]),
        .i_take   (take_r[c]),
        .i_smp_i  (smp_i_r),
        .i_smp_q  (smp_q_r),
        .i_nco    (nco_r[c]),
        .i_r      (i_ch_r[c]),
        .i_gain   (gain_r[c]),
        .o_valid  (lane_valid[c]),
        .o_smp    (lane_smp[c])
    );

    // a low enable empties the queue
    wfec_fifo #(
        .WIDTH(IQ_BITS),
        .DEPTH(DDC_QUEUE_DEPTH)
    ) u_queue (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_clear(!i_ch_enable[c]),
        .i_push (lane_valid[c]),
        .i_wdata(lane_smp[c]),
        .i_pop  (grant[c]),
        .o_rdata(queue_data[c]),
        .o_empty(queue_empty[c]),
        .o_full (queue_full[c]),
        .o_count(queue_count[c])
    );
  end

  // round robin from the channel after the last grant
  always_comb begin
    grant    = '0;
    granted  = 1'b0;
    grant_ch = '0;
    for (int k = 0; k < CHANNELS; k++) begin
      logic [CH_W-1:0] c;
      c = pointer_r + CH_W'(k);
      if (!granted && !queue_empty[c]) begin
        granted  = 1'b1;
        grant_ch = c;
        grant[c] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pointer_r   <= '0;
      ddc_valid_r <= 1'b0;
    end else begin
      ddc_valid_r <= granted && i_ch_enable[grant_ch];
      if (granted) begin
        pointer_r <= grant_ch + CH_W'(1);
      end
    end
  end

  assign head = dmd_iq_t'(queue_data[grant_ch]);

  always_ff @(posedge i_clk) begin
    ddc_smp_r.ch <= grant_ch;
    ddc_smp_r.i  <= head.i;
    ddc_smp_r.q  <= head.q;
  end

  assign o_ddc_valid = ddc_valid_r;
  assign o_ddc_smp   = ddc_smp_r;

  // load figures, a changed channel first, otherwise a scan
  always_comb begin
    load_ch = scan_r;
    for (int c = CHANNELS - 1; c >= 0; c--) begin
      if (i_ch_r[c] != seen_r[c]) begin
        load_ch = CH_W'(c);
      end
    end
  end

  wfec_dmd_ddc_load u_load (
      .i_r   (i_ch_r[load_ch]),
      .o_load(load_value)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scan_r <= '0;
      for (int c = 0; c < CHANNELS; c++) begin
        seen_r[c] <= R_W'(R_MIN);
        load_r[c] <= LOAD_W'(LOAD_ONE / R_MIN);
      end
    end else begin
      scan_r          <= scan_r + CH_W'(1);
      seen_r[load_ch] <= i_ch_r[load_ch];
      load_r[load_ch] <= load_value;
    end
  end

  assign o_ch_load = load_r;

`ifndef SYNTHESIS
  // The queues together never hold more samples than there are enabled channels. A channel
  // counts also in the cycle of its fall, when its queue still holds the sample being dropped.
  logic [CH_W+QUEUE_CW:0] backlog;
  logic [CH_W:0] enabled;
  always_comb begin
    backlog = '0;
    enabled = '0;
    for (int c = 0; c < CHANNELS; c++) begin
      backlog = backlog + (CH_W + QUEUE_CW + 1)'(queue_count[c]);
      enabled = enabled + (CH_W + 1)'(i_ch_enable[c] || enable_r[c]);
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) backlog <= (CH_W + QUEUE_CW + 1)'(enabled));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (lane_valid & queue_full & ~grant) == '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(grant));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (grant & queue_empty) == '0);
`endif

endmodule

module wfec_dmd_sbuf
  import wfec_dmd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic [CHANNELS-1:0] i_ch_enable,

    input logic        i_mf_valid,
    input dmd_mf_smp_t i_mf_smp,

    output logic [CHANNELS-1:0][SIDX_W-1:0] o_wr_idx,
    input  logic [CHANNELS-1:0]             i_hold_valid,
    input  logic [CHANNELS-1:0][SIDX_W-1:0] i_hold_idx,
    output logic [CHANNELS-1:0]             o_overrun,

    input  logic           i_acq_rd_valid,
    input  dmd_sbuf_rd_t   i_acq_rd,
    output logic           o_acq_rd_ready,
    output logic           o_acq_rdata_valid,
    output dmd_sbuf_word_t o_acq_rdata,

    input  logic           i_trk_rd_valid,
    input  dmd_sbuf_rd_t   i_trk_rd,
    output logic           o_trk_rd_ready,
    output logic           o_trk_rdata_valid,
    output dmd_sbuf_word_t o_trk_rdata,

    input  logic i_inject_arm,
    output logic o_inject_taken
);

  localparam int unsigned IQ_BITS = $bits(dmd_iq_t);
  localparam int unsigned UNIT_W = IQ_BITS + 1;
  localparam int unsigned RAM_DEPTH = CHANNELS * SBUF_WORDS;
  localparam int unsigned RAM_AW = $clog2(RAM_DEPTH);
  localparam logic [SIDX_W-1:0] GROUP = SIDX_W'(SBUF_GROUP);
  localparam logic [SIDX_W-1:0] DEPTH = SIDX_W'(SBUF_DEPTH);

  // one stored sample, the filter's err flag on top
  typedef struct packed {
    logic    err;
    dmd_iq_t iq;
  } unit_t;

  typedef enum logic {
    PORT_ACQ = 1'b0,
    PORT_TRK = 1'b1
  } port_e;

  // staging and writes
  logic [CHANNELS-1:0] enable_r;
  logic [CHANNELS-1:0] restart;
  logic take;
  logic [CHANNELS-1:0][SBUF_LANE_W-1:0] lane_r;
  unit_t stage_r[CHANNELS][SBUF_GROUP-1];
  unit_t incoming;
  logic we_r;
  logic [CH_W-1:0] wch_r;
  unit_t [SBUF_GROUP-1:0] word_r;
  logic write;
  logic [SIDX_W-1:0] write_idx;
  logic [SIDX_W-1:0] held_margin;
  logic [CHANNELS-1:0][SIDX_W-1:0] wr_idx_r;
  logic [CHANNELS-1:0] full_r;
  logic [CHANNELS-1:0] overrun_r;

  // reads
  port_e priority_r;
  logic accept_acq;
  logic accept_trk;
  logic accept;
  dmd_sbuf_rd_t request;
  logic [SIDX_W-1:0] request_idx;
  logic [SIDX_W-1:0] distance;
  logic [SIDX_W-1:0] history;
  logic served;
  logic [RAM_AW-1:0] raddr;
  logic [SBUF_GROUP*UNIT_W-1:0] rdata;
  logic [SBUF_GROUP-1:0] rerr;
  logic [SBUF_RD_LATENCY-2:0] pipe_valid_r;
  port_e pipe_port_r[SBUF_RD_LATENCY-1];
  logic [SBUF_RD_LATENCY-2:0] pipe_served_r;
  logic response_valid_r;
  port_e response_port_r;
  dmd_sbuf_word_t response_r;

  assign restart = i_ch_enable & ~enable_r;
  assign take = i_mf_valid && i_ch_enable[i_mf_smp.ch];
  assign incoming = '{err: i_mf_smp.err, iq: '{i: i_mf_smp.i, q: i_mf_smp.q}};

  // staging of a partial word
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r <= '0;
      lane_r   <= '0;
      we_r     <= 1'b0;
    end else begin
      enable_r <= i_ch_enable;
      we_r     <= take && (lane_r[i_mf_smp.ch] == '1);
      for (int c = 0; c < CHANNELS; c++) begin
        if (restart[c]) begin
          lane_r[c] <= '0;
        end
      end
      if (take) begin
        lane_r[i_mf_smp.ch] <= lane_r[i_mf_smp.ch] + SBUF_LANE_W'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (take && (lane_r[i_mf_smp.ch] != '1)) begin
      stage_r[i_mf_smp.ch][lane_r[i_mf_smp.ch]] <= incoming;
    end
    if (take) begin
      wch_r <= i_mf_smp.ch;
      for (int lane = 0; lane < SBUF_GROUP - 1; lane++) begin
        word_r[lane] <= stage_r[i_mf_smp.ch][lane];
      end
      word_r[SBUF_GROUP-1] <= incoming;
    end
  end

  // write, index and overrun check
  assign write = we_r && i_ch_enable[wch_r];
  assign write_idx = wr_idx_r[wch_r];
  assign held_margin = i_hold_idx[wch_r] - (write_idx - (DEPTH - GROUP));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_idx_r  <= '0;
      full_r    <= '0;
      overrun_r <= '0;
    end else begin
      overrun_r <= '0;
      for (int c = 0; c < CHANNELS; c++) begin
        if (restart[c]) begin
          wr_idx_r[c] <= '0;
          full_r[c]   <= 1'b0;
        end
      end
      if (write) begin
        wr_idx_r[wch_r]  <= write_idx + GROUP;
        overrun_r[wch_r] <= i_hold_valid[wch_r] && held_margin[SIDX_W-1];
        if (write_idx == DEPTH - GROUP) begin
          full_r[wch_r] <= 1'b1;
        end
      end
    end
  end

  assign o_wr_idx = wr_idx_r;
  assign o_overrun = overrun_r;

  // port choice, the loser of the last conflict goes first
  assign o_acq_rd_ready = !(i_trk_rd_valid && priority_r == PORT_TRK);
  assign o_trk_rd_ready = !(i_acq_rd_valid && priority_r == PORT_ACQ);
  assign accept_acq = i_acq_rd_valid && o_acq_rd_ready;
  assign accept_trk = i_trk_rd_valid && o_trk_rd_ready;
  assign accept = accept_acq || accept_trk;
  assign request = accept_trk ? i_trk_rd : i_acq_rd;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      priority_r <= PORT_ACQ;
    end else if (i_acq_rd_valid && i_trk_rd_valid) begin
      priority_r <= accept_acq ? PORT_TRK : PORT_ACQ;
    end
  end

  // in the history unless not yet written, overwritten or being overwritten now
  assign request_idx = {request.idx[SIDX_W-1:SBUF_LANE_W], SBUF_LANE_W'(0)};
  assign distance = wr_idx_r[request.ch] - request_idx;
  assign history = full_r[request.ch] ? DEPTH : wr_idx_r[request.ch];
  assign served = (distance >= GROUP) && (distance <= history)
      && !(write && wch_r == request.ch && distance == DEPTH);
  assign raddr = {request.ch, request.idx[SBUF_LANE_W+:RAM_AW-CH_W]};

  wfec_ram_2p #(
      .DEPTH      (RAM_DEPTH),
      .UNITS      (SBUF_GROUP),
      .UNIT_W     (UNIT_W),
      .WRITE_WHOLE(1'b1)
  ) u_ram (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_we    (write),
      .i_waddr ({wch_r, write_idx[SBUF_LANE_W+:RAM_AW-CH_W]}),
      .i_wmask ('1),
      .i_wdata (word_r),
      .i_inject(write && i_inject_arm),
      .i_re    (accept && served),
      .i_raddr (raddr),
      .o_rdata (rdata),
      .o_rerr  (rerr)
  );

  assign o_inject_taken = write && i_inject_arm;

  // read pipeline
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pipe_valid_r     <= '0;
      response_valid_r <= 1'b0;
    end else begin
      pipe_valid_r     <= {pipe_valid_r[SBUF_RD_LATENCY-3:0], accept};
      response_valid_r <= pipe_valid_r[SBUF_RD_LATENCY-2];
    end
  end

  always_ff @(posedge i_clk) begin
    pipe_port_r[0]   <= accept_trk ? PORT_TRK : PORT_ACQ;
    pipe_served_r[0] <= served;
    for (int s = 1; s < SBUF_RD_LATENCY - 1; s++) begin
      pipe_port_r[s]   <= pipe_port_r[s-1];
      pipe_served_r[s] <= pipe_served_r[s-1];
    end
    response_port_r <= pipe_port_r[SBUF_RD_LATENCY-2];
    for (int lane = 0; lane < SBUF_GROUP; lane++) begin
      unit_t stored;
      stored = unit_t'(rdata[lane*UNIT_W+:UNIT_W]);
      if (pipe_served_r[SBUF_RD_LATENCY-2]) begin
        response_r.smp[lane] <= stored.iq;
        response_r.err[lane] <= stored.err || rerr[lane];
      end else begin
        response_r.smp[lane] <= '0;
        response_r.err[lane] <= 1'b0;
      end
    end
  end

  assign o_acq_rdata_valid = response_valid_r && response_port_r == PORT_ACQ;
  assign o_trk_rdata_valid = response_valid_r && response_port_r == PORT_TRK;
  assign o_acq_rdata = response_r;
  assign o_trk_rdata = response_r;

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(accept_acq && accept_trk));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_acq_rd_valid || i_trk_rd_valid) |-> accept);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_mf_valid |=> !i_mf_valid);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_acq_rd_valid && !o_acq_rd_ready |=> i_acq_rd_valid && $stable(
      i_acq_rd
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_trk_rd_valid && !o_trk_rd_ready |=> i_trk_rd_valid && $stable(
      i_trk_rd
  ));
  // a word in the history is the one the write port filled
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write |-> (write_idx[SBUF_LANE_W-1:0] == '0));

  // A read of a held word in the history is served from the word it names, unless the channel's
  // overrun pulses in the next cycle. An overrun since the hold rose waives the check.
  logic [SIDX_W-1:0] written_idx_r[RAM_DEPTH];
  logic [CHANNELS-1:0] lost_r;
  logic [SIDX_W-1:0] hold_margin;
  logic held_read;

  always_ff @(posedge i_clk) begin
    if (write) written_idx_r[{wch_r, write_idx[SBUF_LANE_W+:RAM_AW-CH_W]}] <= write_idx;
    for (int c = 0; c < CHANNELS; c++) begin
      if (!i_rst_n || !i_hold_valid[c]) lost_r[c] <= 1'b0;
      else if (overrun_r[c]) lost_r[c] <= 1'b1;
    end
  end

  assign hold_margin = request_idx - i_hold_idx[request.ch];
  assign held_read = accept && i_ch_enable[request.ch] && !restart[request.ch] &&
      i_hold_valid[request.ch] && !hold_margin[SIDX_W-1] && !lost_r[request.ch] &&
      distance >= GROUP && distance <= history;

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   held_read && !(served && written_idx_r[raddr] == request_idx) |=>
                   o_overrun[$past(
      request.ch
  )]);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   accept && served |-> written_idx_r[raddr] == request_idx);
`endif

endmodule

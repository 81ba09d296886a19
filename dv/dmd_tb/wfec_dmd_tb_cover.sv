module wfec_dmd_tb_cover
  import wfec_dmd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // apb
    input logic              i_psel,
    input logic              i_penable,
    input logic              i_pwrite,
    input logic [APB_AW-1:0] i_paddr,
    input logic [APB_DW-1:0] i_pwdata,
    input logic              i_pready,
    input logic              i_pslverr,

    // axi read
    input logic [AXI_AW-1:0] i_araddr,
    input logic              i_arvalid,
    input logic              i_arready,
    input logic [AXI_DW-1:0] i_rdata,
    input logic              i_rlast,
    input logic              i_rvalid,
    input logic              i_rready,

    // axi write
    input logic [AXI_AW-1:0] i_awaddr,
    input logic [       7:0] i_awlen,
    input logic              i_awvalid,
    input logic              i_awready,
    input logic [AXI_DW-1:0] i_wdata,
    input logic              i_wlast,
    input logic              i_wvalid,
    input logic              i_wready,
    input logic [       1:0] i_bresp,
    input logic              i_bvalid,
    input logic              i_bready,

    // unit handshakes
    input logic                                       i_acq_rd_valid,
    input logic                                       i_acq_rd_ready,
    input logic                                       i_trk_rd_valid,
    input logic                                       i_trk_rd_ready,
    input logic            [CHANNELS-1:0]             i_acq_req,
    input dmd_burst_t      [CHANNELS-1:0]             i_acq_burst,
    input logic            [CHANNELS-1:0]             i_acq_taken,
    input logic                                       i_acq_done,
    input logic            [    CH_W-1:0]             i_acq_ch,
    input dmd_acq_result_t                            i_acq_result,
    input logic            [CHANNELS-1:0]             i_armed,
    input logic            [CHANNELS-1:0]             i_stop,
    input logic                                       i_car_valid,
    input dmd_dsym_t                                  i_car_sym,
    input logic            [CHANNELS-1:0][GAIN_W-1:0] i_llr_gain,
    input logic            [CHANNELS-1:0]             i_ch_enable,
    input logic                                       i_abort_valid,
    input logic            [   TAG_W-1:0]             i_abort_tag,
    input logic                                       i_fetch_abort_hit,
    input logic            [CHANNELS-1:0]             i_chan_abort_hit
);

  localparam int unsigned NONE = 1023;
  localparam int unsigned SLOTS = 2;

  // burst slots of the channel controllers
  dmd_slot_e [CHANNELS-1:0][SLOTS-1:0] slot_state;
  logic [CHANNELS-1:0][SLOTS-1:0][TAG_W-1:0] slot_tag;

  for (genvar c = 0; c < CHANNELS; c++) begin : g_channel
    for (genvar s = 0; s < SLOTS; s++) begin : g_slot
      assign slot_state[c][s] = wfec_dmd_tb_top.u_dut.u_ctrl.g_chan[c].u_chan.slot_r[s].state;
      assign slot_tag[c][s]   = wfec_dmd_tb_top.u_dut.u_ctrl.g_chan[c].u_chan.burst_r[s].tag;
    end
  end

  // firmware set-up seen on APB
  logic [AXI_AW-1:0] desc_base = '0;
  logic [AXI_AW-1:0] rpt_base = '0;
  int unsigned ring_log2 = RING_MAX_LOG2;
  logic [PTR_W-1:0] rpt_head = '0;
  logic [PTR_W-1:0] rpt_tail = '0;
  int unsigned ch_r[CHANNELS];

  // descriptor word 0 and the channel's R, by ring index, as last fetched
  logic [31:0] desc_word0[1 << RING_MAX_LOG2];
  int unsigned desc_r[1 << RING_MAX_LOG2];
  bit desc_valid[1 << RING_MAX_LOG2];

  logic [AXI_AW-1:0] read_addr[$];
  bit read_first = 1'b1;
  logic [31:0] read_word0;
  logic [AXI_AW-1:0] write_addr[$];
  logic [7:0] write_len[$];
  logic [31:0] write_word0[$];
  bit write_first = 1'b1;

  // sampled values, NONE where a point does not apply
  int unsigned status;
  int unsigned r_power;
  int unsigned r_odd;
  int unsigned uw_len;
  int unsigned window;
  int unsigned pilots;
  int unsigned gain_fixed;

  covergroup cg_dmd_report;
    cp_status: coverpoint status {
      bins ok = {ST_OK};
      bins bus = {ST_BUS};
      bins parity = {ST_PARITY};
      bins illegal = {ST_ILLEGAL};
      bins watchdog = {ST_WATCHDOG};
      bins abort = {ST_ABORT};
      bins no_uw = {ST_NO_UW};
      bins late = {ST_LATE};
      bins overrun = {ST_OVERRUN};
    }
  endgroup

  covergroup cg_dmd_burst;
    cp_r: coverpoint r_power {
      bins r4 = {4};
      bins r8 = {8};
      bins r16 = {16};
      bins r32 = {32};
      bins r64 = {64};
      bins r128 = {128};
      bins r256 = {256};
    }
    cp_r_odd: coverpoint r_odd {bins odd = {1};}
    cp_uw_len: coverpoint uw_len {bins uw32 = {32}; bins uw48 = {48}; bins uw64 = {64};}
    cp_w: coverpoint window {bins w0 = {0}; bins w8 = {8};}
    x_uw_w: cross cp_uw_len, cp_w;
    cp_pilots: coverpoint pilots {bins none = {0}; bins blocks = {1};}
    cp_gain: coverpoint gain_fixed {bins measured = {0}; bins fixed = {1};}
  endgroup

  cg_dmd_report report_cov = new;
  cg_dmd_burst  burst_cov = new;

  function automatic bit in_ring(logic [AXI_AW-1:0] addr, logic [AXI_AW-1:0] base);
    return addr >= base && addr < base + AXI_AW'(DESC_BYTES << ring_log2);
  endfunction

  function automatic int unsigned ring_index(logic [AXI_AW-1:0] addr, logic [AXI_AW-1:0] base);
    return int'((addr - base) / DESC_BYTES);
  endfunction

  function automatic int unsigned ring_fill();
    return int'((rpt_tail - rpt_head) & PTR_W'((1 << (ring_log2 + 1)) - 1));
  endfunction

  // one report and, for a burst that ended well, its descriptor
  function automatic void sample_report(logic [31:0] word0);
    int unsigned slot;
    logic [31:0] desc;
    slot   = int'(word0[7:0]);
    status = int'(word0[15:12]);
    report_cov.sample();
    if (status != ST_OK || !desc_valid[slot]) return;
    desc = desc_word0[slot];
    if (desc[CH_W-1:0] != word0[8+:CH_W]) return;
    r_power = (desc_r[slot] & (desc_r[slot] - 1)) == 0 ? desc_r[slot] : NONE;
    r_odd = desc_r[slot] % 2;
    uw_len = desc[11:10] == 2'd0 ? 32 : desc[11:10] == 2'd1 ? 48 : desc[11:10] == 2'd2 ? 64 : NONE;
    window = int'(desc[7:4]);
    pilots = int'(desc[16:12] != '0);
    gain_fixed = int'(desc[28]);
    burst_cov.sample();
  endfunction

  // acquisition and tracking of each channel's running burst
  bit [CHANNELS-1:0] acquiring = '0;
  bit [CHANNELS-1:0] tracking = '0;
  bit [CHANNELS-1:0] acq_req_last = '0;
  dmd_burst_t taken_burst;

  // events seen by the cover properties below
  bit apb_done;
  bit apb_written;
  bit ring_full;
  bit both_ports;
  bit deadline_tie;
  bit edge_first;
  bit edge_last;
  bit saturated_positive;
  bit saturated_negative;
  bit disabled_busy;
  bit abort_pending;
  bit abort_acquiring;
  bit abort_tracking;
  bit abort_writing;

  assign apb_done = i_psel && i_penable && i_pready;
  assign apb_written = apb_done && i_pwrite && !i_pslverr;
  assign ring_full = ring_fill() == (1 << ring_log2);
  assign both_ports = i_acq_rd_valid && i_trk_rd_valid;

  // a burst takes part in the choice from the second cycle of its request
  always_comb begin
    deadline_tie = 1'b0;
    for (int t = 0; t < CHANNELS; t++) begin
      if (!i_acq_taken[t]) continue;
      for (int c = 0; c < CHANNELS; c++) begin
        if (c != t && i_acq_req[c] && acq_req_last[c] && !i_stop[c] &&
            i_acq_burst[c].deadline == i_acq_burst[t].deadline)
          deadline_tie = 1'b1;
      end
    end
  end

  // winner at the first or the last candidate of a window of W >= 1
  always_comb begin
    logic [SIDX_W-1:0] first;
    logic [SIDX_W-1:0] last;
    first = taken_burst.nominal - SIDX_W'(2 * taken_burst.w);
    last = taken_burst.nominal + SIDX_W'(2 * taken_burst.w);
    edge_first = i_acq_done && i_acq_result.found && taken_burst.w != '0 &&
        i_acq_result.start == first;
    edge_last = i_acq_done && i_acq_result.found && taken_burst.w != '0 &&
        i_acq_result.start == last;
  end

  // llr before the clamp, rnd(G16 * z, 16), on either rail
  always_comb begin
    logic signed [SYM_W+GAIN_W:0] product_i;
    logic signed [SYM_W+GAIN_W:0] product_q;
    logic signed [SYM_W+GAIN_W:0] llr_i;
    logic signed [SYM_W+GAIN_W:0] llr_q;
    product_i = i_car_sym.i * $signed({1'b0, i_llr_gain[i_car_sym.ch]});
    product_q = i_car_sym.q * $signed({1'b0, i_llr_gain[i_car_sym.ch]});
    llr_i = (product_i + (SYM_W + GAIN_W + 1)'(1 << 15)) >>> 16;
    llr_q = (product_q + (SYM_W + GAIN_W + 1)'(1 << 15)) >>> 16;
    saturated_positive = i_car_valid && (llr_i > 31 || llr_q > 31);
    saturated_negative = i_car_valid && (llr_i < -31 || llr_q < -31);
  end

  // channel disabled with a burst in a slot, and the state of an aborted burst
  always_comb begin
    logic [CHANNELS-1:0] falling;
    falling = i_ch_enable & ~i_pwdata[CHANNELS-1:0];
    disabled_busy = 1'b0;
    abort_pending = 1'b0;
    abort_acquiring = 1'b0;
    abort_tracking = 1'b0;
    abort_writing = 1'b0;
    for (int c = 0; c < CHANNELS; c++) begin
      for (int s = 0; s < SLOTS; s++) begin
        if (apb_written && i_paddr == REG_CH_ENABLE && falling[c] &&
            slot_state[c][s] inside {SLOT_PENDING, SLOT_RUN, SLOT_WRITE})
          disabled_busy = 1'b1;
        if (!i_abort_valid || !i_chan_abort_hit[c] || slot_tag[c][s] != i_abort_tag) continue;
        case (slot_state[c][s])
          SLOT_PENDING: abort_pending = 1'b1;
          SLOT_RUN: begin
            if (acquiring[c]) abort_acquiring = 1'b1;
            if (tracking[c]) abort_tracking = 1'b1;
          end
          SLOT_WRITE: abort_writing = 1'b1;
          default: ;
        endcase
      end
    end
  end

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_addr.delete();
      write_addr.delete();
      write_len.delete();
      write_word0.delete();
      read_first = 1'b1;
      write_first = 1'b1;
      ring_log2 = RING_MAX_LOG2;
      rpt_head = '0;
      rpt_tail = '0;
      desc_base = '0;
      rpt_base = '0;
      foreach (ch_r[c]) ch_r[c] = R_MIN;
      foreach (desc_valid[i]) desc_valid[i] = 1'b0;
      acquiring = '0;
      tracking = '0;
      acq_req_last = '0;
    end else begin

      // ring set-up, the consumer pointer and each channel's R
      if (apb_written) begin
        case (i_paddr)
          REG_DESC_BASE: desc_base = i_pwdata;
          REG_RPT_BASE: rpt_base = i_pwdata;
          REG_RING_SIZE: begin
            ring_log2 = int'(i_pwdata[3:0]);
            rpt_head  = '0;
            rpt_tail  = '0;
            foreach (desc_valid[i]) desc_valid[i] = 1'b0;
          end
          REG_RPT_HEAD: rpt_head = PTR_W'(i_pwdata);
          default: ;
        endcase
        for (int c = 0; c < CHANNELS; c++)
        if (i_paddr == REG_CH_BASE + APB_AW'(c) * REG_CH_STRIDE) ch_r[c] = int'(i_pwdata[8:0]);
      end

      // descriptor reads, in order on one id
      if (i_arvalid && i_arready) read_addr.push_back(i_araddr);
      if (i_rvalid && i_rready && read_addr.size() > 0) begin
        if (read_first) read_word0 = i_rdata[31:0];
        read_first = i_rlast;
        if (i_rlast) begin
          logic [AXI_AW-1:0] addr;
          addr = read_addr.pop_front();
          if (in_ring(addr, desc_base)) begin
            int unsigned slot;
            slot = ring_index(addr, desc_base);
            desc_word0[slot] = read_word0;
            desc_r[slot] = ch_r[read_word0[CH_W-1:0]];
            desc_valid[slot] = 1'b1;
          end
        end
      end

      // report writes, counted once the response is OKAY
      if (i_awvalid && i_awready) begin
        write_addr.push_back(i_awaddr);
        write_len.push_back(i_awlen);
      end
      if (i_wvalid && i_wready) begin
        if (write_first) write_word0.push_back(i_wdata[31:0]);
        write_first = i_wlast;
      end
      if (i_bvalid && i_bready && write_addr.size() > 0 && write_word0.size() > 0) begin
        logic [AXI_AW-1:0] addr;
        logic [7:0] len;
        logic [31:0] word0;
        addr  = write_addr.pop_front();
        len   = write_len.pop_front();
        word0 = write_word0.pop_front();
        if (i_bresp == 2'b00 && len == 8'd3 && in_ring(addr, rpt_base)) begin
          sample_report(word0);
          rpt_tail = (rpt_tail + 1) & PTR_W'((1 << (ring_log2 + 1)) - 1);
        end
      end

      // the burst the acquisition works on, and each channel's progress
      acq_req_last = i_acq_req;
      for (int c = 0; c < CHANNELS; c++) begin
        if (i_acq_taken[c]) begin
          taken_burst  = i_acq_burst[c];
          acquiring[c] = 1'b1;
        end
        if (i_acq_done && i_acq_ch == CH_W'(c)) begin
          acquiring[c] = 1'b0;
          tracking[c]  = i_acq_result.found && !i_acq_result.err;
        end
        if (i_stop[c] || i_armed[c]) begin
          acquiring[c] = 1'b0;
          tracking[c]  = 1'b0;
        end
      end
    end
  end

  // report ring
  c_report_ring_full :
  cover property (@(posedge i_clk) i_rst_n && ring_full);

  // sample buffer ports
  c_sbuf_both_ports :
  cover property (@(posedge i_clk) i_rst_n && both_ports);

  c_sbuf_both_ports_acq_first :
  cover property (@(posedge i_clk) i_rst_n && both_ports && i_acq_rd_ready);

  c_sbuf_both_ports_trk_first :
  cover property (@(posedge i_clk) i_rst_n && both_ports && i_trk_rd_ready);

  // acquisition order and window
  c_acq_deadline_tie :
  cover property (@(posedge i_clk) i_rst_n && deadline_tie);

  c_uw_window_first :
  cover property (@(posedge i_clk) i_rst_n && edge_first);

  c_uw_window_last :
  cover property (@(posedge i_clk) i_rst_n && edge_last);

  // llr clamp
  c_llr_saturated_positive :
  cover property (@(posedge i_clk) i_rst_n && saturated_positive);

  c_llr_saturated_negative :
  cover property (@(posedge i_clk) i_rst_n && saturated_negative);

  // channel disable and aborts by burst state
  c_channel_disabled_busy :
  cover property (@(posedge i_clk) i_rst_n && disabled_busy);

  c_abort_queued :
  cover property (@(posedge i_clk) i_rst_n && i_abort_valid && i_fetch_abort_hit);

  c_abort_pending :
  cover property (@(posedge i_clk) i_rst_n && abort_pending);

  c_abort_acquiring :
  cover property (@(posedge i_clk) i_rst_n && abort_acquiring);

  c_abort_tracking :
  cover property (@(posedge i_clk) i_rst_n && abort_tracking);

  c_abort_writing :
  cover property (@(posedge i_clk) i_rst_n && abort_writing);

endmodule

bind wfec_dmd_tb_top wfec_dmd_tb_cover u_cover (
    .i_clk            (clk),
    .i_rst_n          (rst_n),
    .i_psel           (u_apb.psel),
    .i_penable        (u_apb.penable),
    .i_pwrite         (u_apb.pwrite),
    .i_paddr          (u_apb.paddr),
    .i_pwdata         (u_apb.pwdata),
    .i_pready         (u_apb.pready),
    .i_pslverr        (u_apb.pslverr),
    .i_araddr         (araddr),
    .i_arvalid        (arvalid),
    .i_arready        (arready),
    .i_rdata          (rdata),
    .i_rlast          (rlast),
    .i_rvalid         (rvalid),
    .i_rready         (rready),
    .i_awaddr         (awaddr),
    .i_awlen          (awlen),
    .i_awvalid        (awvalid),
    .i_awready        (awready),
    .i_wdata          (wdata),
    .i_wlast          (wlast),
    .i_wvalid         (wvalid),
    .i_wready         (wready),
    .i_bresp          (bresp),
    .i_bvalid         (bvalid),
    .i_bready         (bready),
    .i_acq_rd_valid   (u_dut.acq_rd_valid),
    .i_acq_rd_ready   (u_dut.acq_rd_ready),
    .i_trk_rd_valid   (u_dut.trk_rd_valid),
    .i_trk_rd_ready   (u_dut.trk_rd_ready),
    .i_acq_req        (u_dut.acq_req),
    .i_acq_burst      (u_dut.acq_burst),
    .i_acq_taken      (u_dut.acq_taken),
    .i_acq_done       (u_dut.acq_done),
    .i_acq_ch         (u_dut.acq_ch),
    .i_acq_result     (u_dut.acq_result),
    .i_armed          (u_dut.armed),
    .i_stop           (u_dut.stop),
    .i_car_valid      (u_dut.car_valid),
    .i_car_sym        (u_dut.car_sym),
    .i_llr_gain       (u_dut.llr_gain),
    .i_ch_enable      (u_dut.ch_enable),
    .i_abort_valid    (u_dut.u_ctrl.abort_valid),
    .i_abort_tag      (u_dut.u_ctrl.abort_tag),
    .i_fetch_abort_hit(u_dut.u_ctrl.fetch_abort_hit),
    .i_chan_abort_hit (u_dut.u_ctrl.chan_abort_hit)
);

module wfec_dmd_ctrl_chan
  import wfec_dmd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // dispatch into the channel's two slots
    input  logic       i_dispatch,
    input  dmd_burst_t i_burst,
    output logic       o_slot_free,

    // the units
    output logic                         o_arm,
    output dmd_burst_t                   o_pending,
    output logic                         o_active_valid,
    output dmd_burst_t                   o_active,
    output logic            [GAIN_W-1:0] o_llr_gain,
    output logic                         o_stop,
    input  logic                         i_armed,
    input  logic                         i_late,
    input  logic                         i_overrun,
    input  logic                         i_acq_done,
    input  dmd_acq_result_t              i_acq_result,
    input  logic signed     [      15:0] i_trk_rate,

    // llr writes of the channel
    input logic         i_llr_offer,
    input logic         i_llr_take,
    input logic         i_llr_take_last,
    input logic         i_wr_resp_valid,
    input dmd_wr_resp_t i_wr_resp,
    input logic         i_wr_resp_parity,

    input  logic [WDOG_W-1:0] i_wdog_limit,
    input  logic              i_abort_valid,
    input  logic [ TAG_W-1:0] i_abort_tag,
    output logic              o_abort_hit,
    input  logic              i_ch_enable,
    input  logic              i_flush,
    input  logic              i_halted,

    // report
    output logic     o_rpt_valid,
    output dmd_rpt_t o_rpt,
    input  logic     i_rpt_ready,

    output logic [UW_SLOTS-1:0] o_uw_busy,
    output logic                o_busy
);

  localparam int unsigned SLOTS = 2;
  localparam int unsigned SETTLE = 2;
  localparam int unsigned SETTLE_W = $clog2(SETTLE + 1);
  localparam int unsigned BEAT_BYTES_LSB = $clog2(AXI_SW);

  typedef struct packed {
    dmd_slot_e state;
    logic ran;
    logic failed;
    dmd_status_e status;
    logic [7:0] detail;
    logic acq_seen;
    logic [LLR_OUT_W-1:0] outstanding;
    logic [SETTLE_W-1:0] settle;
    logic [WDOG_W-1:0] wdog;
    logic [LLR_BYTES_W-1:0] llr_bytes;
    logic signed [15:0] rate;
  } slot_t;

  slot_t [SLOTS-1:0] slot_r, slot_nxt;
  dmd_burst_t [SLOTS-1:0] burst_r;
  dmd_acq_result_t [SLOTS-1:0] acq_r;
  logic older_r, older_nxt;
  logic stop_r, stop_nxt;
  logic [GAIN_W-1:0] llr_gain_r, llr_gain_nxt;

  logic [SLOTS-1:0] is_free;
  logic [SLOTS-1:0] is_pending;
  logic [SLOTS-1:0] is_run;
  logic pending_slot;
  logic run_slot;
  logic free_slot;
  logic have_run;
  logic take_slot;
  logic resp_slot;
  logic [SLOTS-1:0] may_report;
  logic rpt_slot;
  logic rpt_any;
  logic resp_done;
  logic [LLR_BYTES_W-1:0] resp_bytes;
  logic settling;

  function automatic slot_t fail(input slot_t s, input dmd_status_e status,
                                 input logic [7:0] detail);
    fail = s;
    if (!s.failed) begin
      fail.failed = 1'b1;
      fail.status = status;
      fail.detail = detail;
    end
  endfunction

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      is_free[s] = slot_r[s].state == SLOT_FREE;
      is_pending[s] = slot_r[s].state == SLOT_PENDING;
      is_run[s] = slot_r[s].state == SLOT_RUN;
    end
  end

  assign pending_slot = is_pending[1];
  assign run_slot = is_run[1];
  assign free_slot = !is_free[0];
  assign have_run = is_run != '0;
  assign settling = slot_r[0].settle != '0 || slot_r[1].settle != '0;

  // requests go to the running burst, or to the one stopped just before
  assign take_slot = have_run ? run_slot : (slot_r[1].settle != '0);

  // responses return in request order, so the older slot with requests owns them
  always_comb begin
    if (slot_r[older_r].outstanding != '0) resp_slot = older_r;
    else resp_slot = !older_r;
  end
  assign resp_done = i_wr_resp_valid && i_wr_resp.final_burst;
  assign resp_bytes = (i_wr_resp.err || i_wr_resp_parity) ? '0 :
                      (LLR_BYTES_W'(i_wr_resp.beats) << BEAT_BYTES_LSB) -
                      LLR_BYTES_W'(i_wr_resp.pad_bytes);

  // a younger burst that ran reports after the older one
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      may_report[s] = slot_r[s].state == SLOT_DONE &&
                      (!slot_r[s].ran || is_free[1-s] || !slot_r[1-s].ran || older_r == 1'(s));
    end
    rpt_any  = may_report != '0;
    rpt_slot = may_report[older_r] ? older_r : !older_r;
  end

  always_comb begin
    slot_nxt = slot_r;
    older_nxt = older_r;
    stop_nxt = 1'b0;
    llr_gain_nxt = llr_gain_r;
    o_abort_hit = 1'b0;

    for (int s = 0; s < SLOTS; s++) begin
      logic abort_me;
      logic wdog_fire;
      abort_me = i_abort_valid && burst_r[s].tag == i_abort_tag &&
                 slot_r[s].state inside {SLOT_PENDING, SLOT_RUN, SLOT_WRITE};
      if (abort_me) o_abort_hit = 1'b1;
      wdog_fire = i_wdog_limit != '0 && slot_r[s].wdog + WDOG_W'(1) == i_wdog_limit;

      unique case (slot_r[s].state)
        SLOT_FREE: ;

        SLOT_PENDING: begin
          // the tracker runs a burst from its armed pulse, so an abort in that cycle stops it
          if (i_armed && (abort_me || !i_ch_enable)) begin
            slot_nxt[s] = fail(slot_r[s], ST_ABORT, 8'd2);
            slot_nxt[s].state = SLOT_WRITE;
            slot_nxt[s].ran = 1'b1;
            slot_nxt[s].wdog = '0;
            slot_nxt[s].settle = SETTLE_W'(SETTLE);
            stop_nxt = 1'b1;
          end else if (abort_me && o_arm) begin
            // arm is still high, so the tracker may take the burst up now and pulse armed in
            // the next cycle. The stop lands in that cycle, and the report waits for it.
            slot_nxt[s] = fail(slot_r[s], ST_ABORT, 8'd1);
            slot_nxt[s].state = SLOT_WRITE;
            slot_nxt[s].settle = SETTLE_W'(SETTLE);
            stop_nxt = 1'b1;
          end else if (abort_me || !i_ch_enable) begin
            slot_nxt[s] = fail(slot_r[s], ST_ABORT, 8'd1);
            slot_nxt[s].state = SLOT_DONE;
          end else if (i_late) begin
            slot_nxt[s] = fail(slot_r[s], ST_LATE, 8'd0);
            slot_nxt[s].state = SLOT_DONE;
          end else if (i_armed) begin
            slot_nxt[s].state = SLOT_RUN;
            slot_nxt[s].ran   = 1'b1;
            slot_nxt[s].wdog  = '0;
          end
        end

        SLOT_RUN: begin
          slot_nxt[s].wdog = slot_r[s].wdog + WDOG_W'(1);
          if (i_acq_done) begin
            slot_nxt[s].acq_seen = 1'b1;
            llr_gain_nxt = burst_r[s].gain_fixed ? burst_r[s].gain : i_acq_result.gain;
          end

          // causes in rank order
          if (i_wr_resp_valid && resp_slot == 1'(s) && i_wr_resp.err) begin
            slot_nxt[s] = fail(slot_nxt[s], ST_BUS, 8'h01);
          end
          if (resp_done && resp_slot == 1'(s) && i_wr_resp_parity) begin
            slot_nxt[s] = fail(slot_nxt[s], ST_PARITY, 8'd2);
          end
          if (i_acq_done && i_acq_result.err) slot_nxt[s] = fail(slot_nxt[s], ST_PARITY, 8'd1);
          if (i_overrun) slot_nxt[s] = fail(slot_nxt[s], ST_OVERRUN, 8'd0);
          if (wdog_fire) slot_nxt[s] = fail(slot_nxt[s], ST_WATCHDOG, 8'd2);
          if (abort_me || !i_ch_enable) slot_nxt[s] = fail(slot_nxt[s], ST_ABORT, 8'd2);
          if (i_acq_done && !i_acq_result.found) slot_nxt[s] = fail(slot_nxt[s], ST_NO_UW, 8'd0);

          if (slot_nxt[s].failed) begin
            slot_nxt[s].state = SLOT_WRITE;
            slot_nxt[s].settle = SETTLE_W'(SETTLE);
            stop_nxt = 1'b1;
          end else if (i_llr_take && i_llr_take_last) begin
            slot_nxt[s].state = SLOT_WRITE;
            slot_nxt[s].rate  = i_trk_rate;
          end
        end

        SLOT_WRITE: begin
          slot_nxt[s].wdog = slot_r[s].wdog + WDOG_W'(1);
          // a request offered before the stop is still taken and belongs to this burst
          if (slot_r[s].settle != '0 && !i_llr_offer) begin
            slot_nxt[s].settle = slot_r[s].settle - SETTLE_W'(1);
          end
          if (i_wr_resp_valid && resp_slot == 1'(s) && i_wr_resp.err) begin
            slot_nxt[s] = fail(slot_nxt[s], ST_BUS, 8'h01);
          end
          if (resp_done && resp_slot == 1'(s) && i_wr_resp_parity) begin
            slot_nxt[s] = fail(slot_nxt[s], ST_PARITY, 8'd2);
          end
          if (wdog_fire) slot_nxt[s] = fail(slot_nxt[s], ST_WATCHDOG, 8'd2);
          if (abort_me) slot_nxt[s] = fail(slot_nxt[s], ST_ABORT, 8'd2);
        end

        SLOT_DONE: begin
          if (i_rpt_ready && rpt_any && rpt_slot == 1'(s)) slot_nxt[s].state = SLOT_FREE;
        end

        default: slot_nxt[s].state = SLOT_FREE;
      endcase

      // request and response accounting
      if (i_llr_take && take_slot == 1'(s)) begin
        slot_nxt[s].outstanding = slot_nxt[s].outstanding + LLR_OUT_W'(1);
      end
      if (resp_done && resp_slot == 1'(s) && slot_r[s].outstanding != '0) begin
        slot_nxt[s].outstanding = slot_nxt[s].outstanding - LLR_OUT_W'(1);
        slot_nxt[s].llr_bytes   = slot_r[s].llr_bytes + resp_bytes;
      end

      // drained
      if (slot_r[s].state == SLOT_WRITE && slot_nxt[s].state == SLOT_WRITE &&
          slot_nxt[s].outstanding == '0 && slot_nxt[s].settle == '0 &&
          !(i_llr_take && take_slot == 1'(s))) begin
        slot_nxt[s].state = SLOT_DONE;
        if (slot_nxt[s].failed) slot_nxt[s].rate = '0;
      end
    end

    // a dispatched burst takes a free slot
    if (i_dispatch) begin
      slot_nxt[free_slot] = '0;
      slot_nxt[free_slot].state = SLOT_PENDING;
      older_nxt = is_free[!free_slot] ? free_slot : !free_slot;
    end

    if (i_flush) begin
      for (int s = 0; s < SLOTS; s++) slot_nxt[s] = '0;
      stop_nxt = have_run || o_arm;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_r <= '0;
      older_r <= 1'b0;
      stop_r <= 1'b0;
      llr_gain_r <= '0;
    end else begin
      slot_r <= slot_nxt;
      older_r <= older_nxt;
      stop_r <= stop_nxt;
      llr_gain_r <= llr_gain_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_dispatch) burst_r[free_slot] <= i_burst;
    for (int s = 0; s < SLOTS; s++) begin
      if (is_run[s] && i_acq_done) acq_r[s] <= i_acq_result;
    end
  end

  // report
  always_comb begin
    o_rpt = '0;
    o_rpt.tag = burst_r[rpt_slot].tag;
    o_rpt.ch = burst_r[rpt_slot].ch;
    o_rpt.status = slot_r[rpt_slot].failed ? slot_r[rpt_slot].status : ST_OK;
    o_rpt.detail = slot_r[rpt_slot].detail;
    if (slot_r[rpt_slot].acq_seen) begin
      o_rpt.metric = acq_r[rpt_slot].metric;
      o_rpt.thr_prod = acq_r[rpt_slot].thr_prod;
      o_rpt.offset = acq_r[rpt_slot].offset;
      o_rpt.freq = acq_r[rpt_slot].freq;
      o_rpt.phase = acq_r[rpt_slot].phase;
      o_rpt.amp = acq_r[rpt_slot].amp;
      o_rpt.esn0 = acq_r[rpt_slot].esn0;
      o_rpt.gain = burst_r[rpt_slot].gain_fixed ? burst_r[rpt_slot].gain : acq_r[rpt_slot].gain;
    end
    o_rpt.rate = slot_r[rpt_slot].rate;
    o_rpt.llr_bytes = slot_r[rpt_slot].llr_bytes;
  end

  assign o_rpt_valid = rpt_any;

  always_comb begin
    o_uw_busy = '0;
    for (int s = 0; s < SLOTS; s++) begin
      if (!is_free[s]) o_uw_busy[burst_r[s].uw_idx] = 1'b1;
    end
  end

  assign o_slot_free = is_pending == '0 && is_free != '0;
  assign o_arm = is_pending != '0 && !have_run && !settling && i_ch_enable;
  assign o_pending = burst_r[pending_slot];
  assign o_active_valid = have_run;
  assign o_active = burst_r[run_slot];
  assign o_llr_gain = llr_gain_r;
  assign o_stop = stop_r;
  assign o_busy = is_free != '1;

  // the channel of a response is decoded by the caller
  logic [CH_W-1:0] unused_resp;
  assign unused_resp = i_wr_resp.ch;

`ifndef SYNTHESIS
  logic abort_pending;
  logic [TAG_W-1:0] pending_tag_r;
  assign abort_pending = i_abort_valid && i_abort_tag == o_pending.tag;
  always_ff @(posedge i_clk) pending_tag_r <= o_pending.tag;

  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(is_pending) <= 1);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(is_run) <= 1);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_dispatch |-> o_slot_free);
  // armed and late answer arm of the cycle before, and a burst withdrawn then meets a stop
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_armed |-> $past(o_arm));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_late |-> $past(o_arm));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_armed |-> is_pending != '0 || o_stop);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_armed && !o_stop && !i_flush && i_ch_enable && !abort_pending |=>
                   o_active_valid && o_active.tag == pending_tag_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_wr_resp_valid && !i_halted |-> slot_r[resp_slot].outstanding != '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_llr_take && !i_halted |-> have_run ||
                   slot_r[take_slot].settle != '0 || i_flush);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_rpt_valid && !i_rpt_ready |=> o_rpt_valid || i_flush);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_armed && !i_flush && (!i_ch_enable || i_abort_valid &&
                   i_abort_tag == o_pending.tag) |=> o_stop);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_rpt_valid && slot_r[rpt_slot].ran && o_rpt.status == ST_ABORT |->
                   o_rpt.detail == 8'd2);
`endif

endmodule

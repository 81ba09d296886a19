module wfec_dmd_ctrl_regs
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

    input logic i_smp_valid,

    // state shown to firmware
    input logic [PTR_W-1:0] i_desc_head,
    input logic [PTR_W-1:0] i_rpt_tail,
    input logic [PTR_W-1:0] i_desc_read,
    input logic             i_busy,
    input logic             i_halted,
    input logic [     31:0] i_fatal_info,
    input logic [     31:0] i_fatal_addr,
    input logic             i_fatal_event,
    input logic             i_abort_hit,
    input logic             i_count_late,
    input logic             i_count_missed,
    input logic             i_count_overrun,

    input logic [CHANNELS-1:0][LOAD_W-1:0] i_ch_load,
    input logic [UW_SLOTS-1:0]             i_uw_busy,
    input logic [  GROUPS-1:0]             i_inject_taken,

    // rings
    output logic              o_enable,
    output logic [AXI_AW-1:0] o_desc_base,
    output logic [AXI_AW-1:0] o_rpt_base,
    output logic [       3:0] o_ring_log2,
    output logic [ PTR_W-1:0] o_desc_tail,
    output logic [ PTR_W-1:0] o_rpt_head,
    output logic              o_ring_restart,
    output logic [WDOG_W-1:0] o_wdog_limit,
    output logic              o_abort_valid,
    output logic [ TAG_W-1:0] o_abort_tag,
    output logic [GROUPS-1:0] o_inject_arm,
    output logic [  TB_W-1:0] o_time,

    // channels
    output logic [   CHANNELS-1:0]                           o_ch_enable,
    output logic [   CHANNELS-1:0][    TB_W-1:0]             o_ch_start,
    output logic [   CHANNELS-1:0][     R_W-1:0]             o_ch_r,
    output logic [   CHANNELS-1:0][  GAIN_W-1:0]             o_ch_gain,
    output logic [   CHANNELS-1:0][  CSET_W-1:0]             o_ch_cset,
    output logic [   CHANNELS-1:0][   NCO_W-1:0]             o_ch_nco,
    output logic [  COEF_SETS-1:0][MF_COEFS-1:0][COEF_W-1:0] o_coef,
    output logic [   UW_SLOTS-1:0][2*UW_MAX-1:0]             o_uw,
    output logic [   UW_SLOTS-1:0]                           o_uw_written,
    output logic [THRESHOLD_W-1:0]                           o_threshold,
    output logic [           31:0]                           o_loop_gain,

    output logic o_irq
);

  localparam int unsigned IRQ_BITS = 4;
  localparam int unsigned LOAD_SUM_W = LOAD_W + CH_W;
  localparam int unsigned CH_FIELD_LSB = 2;
  localparam int unsigned CH_INDEX_LSB = 4;
  localparam int unsigned WORD_LSB = 2;
  localparam int unsigned COEF_AW = $clog2(COEF_WORDS);
  localparam int unsigned UW_AW = $clog2(UW_WORDS);
  localparam int unsigned UW_SLOT_LSB = $clog2(UW_WORDS_PER_SLOT);
  localparam int unsigned COEF_SET_LSB = $clog2(MF_COEFS / 2);
  localparam int unsigned COUNTERS = 3;
  localparam int unsigned GROUP_W = $clog2(GROUPS);
  localparam logic [31:0] LOOP_GAIN_MASK = 32'h0000_3F3F;

  typedef enum logic [1:0] {
    CH_FIELD_R    = 2'd0,
    CH_FIELD_GAIN = 2'd1,
    CH_FIELD_CSET = 2'd2,
    CH_FIELD_NCO  = 2'd3
  } ch_field_e;

  logic pready_arm_r, pready_r;
  logic access;
  logic wr;
  logic rd;
  logic strb_ok;

  logic enable_r, enable_nxt;
  logic [AXI_AW-1:0] desc_base_r, desc_base_nxt;
  logic [AXI_AW-1:0] rpt_base_r, rpt_base_nxt;
  logic [3:0] ring_log2_r, ring_log2_nxt;
  logic [PTR_W-1:0] desc_tail_r, desc_tail_nxt;
  logic [PTR_W-1:0] rpt_head_r, rpt_head_nxt;
  logic [IRQ_BITS-1:0] irq_event_r, irq_event_nxt;
  logic [IRQ_BITS-1:0] irq_enable_r, irq_enable_nxt;
  logic irq_r;
  logic [WDOG_W-1:0] wdog_r, wdog_nxt;
  logic [3:0] inject_r, inject_nxt;
  logic [TB_W-1:0] time_r, time_nxt;
  logic [15:0] time_shadow_r, time_shadow_nxt;
  logic [CHANNELS-1:0] ch_enable_r, ch_enable_nxt;
  logic [CHANNELS-1:0][TB_W-1:0] ch_start_r, ch_start_nxt;
  logic [CHANNELS-1:0][R_W-1:0] ch_r_r, ch_r_nxt;
  logic [CHANNELS-1:0][GAIN_W-1:0] ch_gain_r, ch_gain_nxt;
  logic [CHANNELS-1:0][CSET_W-1:0] ch_cset_r, ch_cset_nxt;
  logic [CHANNELS-1:0][NCO_W-1:0] ch_nco_r, ch_nco_nxt;
  logic [COEF_WORDS-1:0][31:0] coef_r, coef_nxt;
  logic [UW_WORDS-1:0][31:0] uw_r, uw_nxt;
  logic [UW_WORDS-1:0] uw_seen_r, uw_seen_nxt;
  logic [THRESHOLD_W-1:0] threshold_r, threshold_nxt;
  logic [31:0] loop_gain_r, loop_gain_nxt;
  logic [COUNTERS-1:0][31:0] count_r, count_nxt;

  logic [PTR_W-1:0] ptr_mask;
  logic [PTR_W:0] ring_entries;
  logic [PTR_W-1:0] new_ptr;
  logic [PTR_W-1:0] tail_dist;
  logic [PTR_W-1:0] head_dist;
  logic [PTR_W-1:0] read_dist;
  logic [LOAD_SUM_W-1:0] load_sum;
  logic load_over;
  logic [COEF_SETS-1:0] cset_in_use;

  logic is_ch;
  logic is_coef;
  logic is_uw;
  logic [CH_W-1:0] ch_sel;
  ch_field_e ch_field;
  logic [COEF_AW-1:0] coef_sel;
  logic [UW_AW-1:0] uw_sel;

  logic mapped;
  logic read_only;
  logic illegal;
  logic wr_ok;
  logic [APB_DW-1:0] rdata;
  logic [COUNTERS-1:0] count_event;

  // apb handshake, ready one cycle after reset ends
  assign access = i_psel && i_penable && pready_r;
  assign wr = access && i_pwrite;
  assign rd = access && !i_pwrite;
  assign strb_ok = i_pstrb == 4'b1111;

  // address decode
  assign is_ch = i_paddr[APB_AW-1:CH_INDEX_LSB+CH_W] ==
                 (APB_AW - CH_INDEX_LSB - CH_W)'(REG_CH_BASE >> (CH_INDEX_LSB + CH_W));
  assign is_coef = i_paddr[APB_AW-1:WORD_LSB+COEF_AW] ==
                   (APB_AW - WORD_LSB - COEF_AW)'(REG_COEF_BASE >> (WORD_LSB + COEF_AW));
  assign is_uw = i_paddr[APB_AW-1:WORD_LSB+UW_AW] ==
                 (APB_AW - WORD_LSB - UW_AW)'(REG_UW_BASE >> (WORD_LSB + UW_AW));
  assign ch_sel = i_paddr[CH_INDEX_LSB+:CH_W];
  assign ch_field = ch_field_e'(i_paddr[CH_FIELD_LSB+:2]);
  assign coef_sel = i_paddr[WORD_LSB+:COEF_AW];
  assign uw_sel = i_paddr[WORD_LSB+:UW_AW];

  // ring pointer arithmetic over L + 1 bits
  assign ptr_mask = PTR_W'((1 << (32'(ring_log2_r) + 1)) - 1);
  assign ring_entries = (PTR_W + 1)'(1) << ring_log2_r;
  assign new_ptr = i_pwdata[PTR_W-1:0] & ptr_mask;
  assign tail_dist = (new_ptr - i_desc_head) & ptr_mask;
  assign head_dist = (i_rpt_tail - new_ptr) & ptr_mask;
  assign read_dist = (i_desc_read - i_desc_head) & ptr_mask;

  // load rule over the written enable set
  always_comb begin
    load_sum = '0;
    for (int c = 0; c < CHANNELS; c++) begin
      if (i_pwdata[c]) load_sum = load_sum + LOAD_SUM_W'(i_ch_load[c]);
    end
  end
  assign load_over = load_sum > LOAD_SUM_W'(1 << LOAD_FRAC);

  always_comb begin
    cset_in_use = '0;
    for (int c = 0; c < CHANNELS; c++) begin
      if (ch_enable_r[c]) cset_in_use[ch_cset_r[c]] = 1'b1;
    end
  end

  // map, access rights and refused values
  always_comb begin
    mapped = 1'b1;
    read_only = 1'b0;
    illegal = 1'b0;
    if (is_ch) begin
      if (ch_field != CH_FIELD_NCO && ch_enable_r[ch_sel]) illegal = 1'b1;
      if (ch_field == CH_FIELD_R && (i_pwdata > APB_DW'(R_MAX) || i_pwdata < APB_DW'(R_MIN))) begin
        illegal = 1'b1;
      end
    end else if (is_coef) begin
      illegal = cset_in_use[coef_sel[COEF_AW-1:COEF_SET_LSB]];
    end else if (is_uw) begin
      illegal = i_uw_busy[uw_sel[UW_AW-1:UW_SLOT_LSB]];
    end else begin
      unique case (i_paddr)
        REG_ID, REG_STATUS, REG_DESC_HEAD, REG_RPT_TAIL, REG_FATAL_INFO, REG_FATAL_ADDR: begin
          read_only = 1'b1;
        end
        REG_CTRL, REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_WDOG_LIMIT, REG_ABORT, REG_THRESHOLD,
            REG_LOOP_GAIN, REG_LATE_COUNT, REG_MISSED_COUNT, REG_OVERRUN_COUNT: begin
        end
        REG_DESC_BASE, REG_RPT_BASE: illegal = enable_r || i_busy;
        REG_RING_SIZE: begin
          illegal = enable_r || i_busy || i_pwdata == '0 || i_pwdata > APB_DW'(RING_MAX_LOG2);
        end
        REG_DESC_TAIL: begin
          // a tail that withdraws a descriptor whose read has been decided is refused
          illegal = (PTR_W + 1)'(tail_dist) > ring_entries || tail_dist < read_dist;
        end
        REG_RPT_HEAD: illegal = (PTR_W + 1)'(head_dist) > ring_entries;
        REG_ERR_INJECT: illegal = i_pwdata >= APB_DW'(GROUPS);
        REG_TIME_LO, REG_TIME_HI: illegal = ch_enable_r != '0;
        REG_CH_ENABLE: illegal = load_over;
        default: mapped = 1'b0;
      endcase
    end
  end

  assign o_pslverr = access && (!mapped || (i_pwrite && (read_only || !strb_ok || illegal)));
  assign wr_ok = wr && mapped && !read_only && strb_ok && !illegal;

  // register writes
  always_comb begin
    enable_nxt = enable_r;
    desc_base_nxt = desc_base_r;
    rpt_base_nxt = rpt_base_r;
    ring_log2_nxt = ring_log2_r;
    desc_tail_nxt = desc_tail_r;
    rpt_head_nxt = rpt_head_r;
    irq_enable_nxt = irq_enable_r;
    wdog_nxt = wdog_r;
    inject_nxt = inject_r;
    time_shadow_nxt = time_shadow_r;
    ch_enable_nxt = ch_enable_r;
    ch_start_nxt = ch_start_r;
    ch_r_nxt = ch_r_r;
    ch_gain_nxt = ch_gain_r;
    ch_cset_nxt = ch_cset_r;
    ch_nco_nxt = ch_nco_r;
    coef_nxt = coef_r;
    uw_nxt = uw_r;
    uw_seen_nxt = uw_seen_r;
    threshold_nxt = threshold_r;
    loop_gain_nxt = loop_gain_r;
    o_ring_restart = 1'b0;
    o_abort_valid = 1'b0;

    // time base
    time_nxt = time_r + TB_W'(i_smp_valid);
    if (wr_ok && i_paddr == REG_TIME_LO) time_nxt = {time_r[TB_W-1:32], i_pwdata};
    if (wr_ok && i_paddr == REG_TIME_HI) time_nxt = {i_pwdata[TB_W-33:0], time_r[31:0]};
    if (rd && i_paddr == REG_TIME_LO) time_shadow_nxt = time_r[TB_W-1:32];

    // one-shot injection clears when taken, a write in that cycle wins
    if (inject_r != '0 && i_inject_taken[GROUP_W'(inject_r)]) inject_nxt = '0;

    if (wr_ok) begin
      if (is_ch) begin
        unique case (ch_field)
          CH_FIELD_R: ch_r_nxt[ch_sel] = i_pwdata[R_W-1:0];
          CH_FIELD_GAIN: ch_gain_nxt[ch_sel] = i_pwdata[GAIN_W-1:0];
          CH_FIELD_CSET: ch_cset_nxt[ch_sel] = i_pwdata[CSET_W-1:0];
          CH_FIELD_NCO: ch_nco_nxt[ch_sel] = i_pwdata[NCO_W-1:0];
          default: ;
        endcase
      end else if (is_coef) begin
        coef_nxt[coef_sel] = i_pwdata;
      end else if (is_uw) begin
        uw_nxt[uw_sel] = i_pwdata;
        uw_seen_nxt[uw_sel] = 1'b1;
      end else begin
        unique case (i_paddr)
          REG_CTRL: enable_nxt = i_pwdata[0];
          REG_DESC_BASE: desc_base_nxt = {i_pwdata[AXI_AW-1:5], 5'd0};
          REG_RPT_BASE: rpt_base_nxt = {i_pwdata[AXI_AW-1:5], 5'd0};
          REG_RING_SIZE: begin
            ring_log2_nxt  = i_pwdata[3:0];
            desc_tail_nxt  = '0;
            rpt_head_nxt   = '0;
            o_ring_restart = 1'b1;
          end
          REG_DESC_TAIL: desc_tail_nxt = new_ptr;
          REG_RPT_HEAD: rpt_head_nxt = new_ptr;
          REG_IRQ_ENABLE: irq_enable_nxt = i_pwdata[IRQ_BITS-1:0];
          REG_WDOG_LIMIT: wdog_nxt = i_pwdata;
          REG_ABORT: o_abort_valid = 1'b1;
          REG_ERR_INJECT: inject_nxt = i_pwdata[3:0];
          REG_THRESHOLD: threshold_nxt = i_pwdata[THRESHOLD_W-1:0];
          REG_LOOP_GAIN: loop_gain_nxt = i_pwdata & LOOP_GAIN_MASK;
          REG_CH_ENABLE: begin
            ch_enable_nxt = i_pwdata[CHANNELS-1:0];
            for (int c = 0; c < CHANNELS; c++) begin
              if (i_pwdata[c] && !ch_enable_r[c]) ch_start_nxt[c] = time_nxt;
            end
          end
          default: ;
        endcase
      end
    end
  end

  assign o_abort_tag = i_pwdata[TAG_W-1:0];

  // interrupt events, a set wins over a clear in the same cycle
  always_comb begin
    irq_event_nxt = irq_event_r;
    if (wr_ok && i_paddr == REG_IRQ_STATUS) begin
      irq_event_nxt = irq_event_r & ~i_pwdata[IRQ_BITS-1:0];
    end
    irq_event_nxt[IRQ_RPT] = 1'b0;
    if (i_fatal_event) irq_event_nxt[IRQ_FATAL] = 1'b1;
    if (o_abort_valid && !i_abort_hit) irq_event_nxt[IRQ_ABORT_MISS] = 1'b1;
    if (wr && i_paddr == REG_CH_ENABLE && strb_ok && load_over) begin
      irq_event_nxt[IRQ_LOAD] = 1'b1;
    end
  end

  // burst counters, a clear in the cycle of a count leaves one
  assign count_event = {i_count_overrun, i_count_missed, i_count_late};

  always_comb begin
    for (int k = 0; k < COUNTERS; k++) begin
      count_nxt[k] = count_r[k];
      if (wr_ok && i_paddr == REG_LATE_COUNT + APB_AW'(4 * k)) count_nxt[k] = '0;
      if (count_event[k] && count_nxt[k] != '1) count_nxt[k] = count_nxt[k] + 32'd1;
    end
  end

  // read data
  always_comb begin
    rdata = '0;
    if (is_ch) begin
      unique case (ch_field)
        CH_FIELD_R: rdata = APB_DW'(ch_r_r[ch_sel]);
        CH_FIELD_GAIN: rdata = APB_DW'(ch_gain_r[ch_sel]);
        CH_FIELD_CSET: rdata = APB_DW'(ch_cset_r[ch_sel]);
        CH_FIELD_NCO: rdata = APB_DW'(ch_nco_r[ch_sel]);
        default: ;
      endcase
    end else if (is_coef) begin
      rdata = coef_r[coef_sel];
    end else if (is_uw) begin
      rdata = uw_r[uw_sel];
    end else begin
      unique case (i_paddr)
        REG_ID: rdata = ID_VALUE;
        REG_STATUS: begin
          rdata[0] = enable_r;
          rdata[1] = i_busy;
          rdata[2] = i_halted;
          rdata[16:8] = (i_desc_head - i_rpt_tail) & ptr_mask;
        end
        REG_CTRL: rdata[0] = enable_r;
        REG_DESC_BASE: rdata = desc_base_r;
        REG_RPT_BASE: rdata = rpt_base_r;
        REG_RING_SIZE: rdata = APB_DW'(ring_log2_r);
        REG_DESC_TAIL: rdata = APB_DW'(desc_tail_r);
        REG_DESC_HEAD: rdata = APB_DW'(i_desc_head);
        REG_RPT_HEAD: rdata = APB_DW'(rpt_head_r);
        REG_RPT_TAIL: rdata = APB_DW'(i_rpt_tail);
        REG_IRQ_STATUS: begin
          rdata[IRQ_BITS-1:0] = irq_event_r;
          rdata[IRQ_RPT] = i_rpt_tail != rpt_head_r;
        end
        REG_IRQ_ENABLE: rdata = APB_DW'(irq_enable_r);
        REG_WDOG_LIMIT: rdata = wdog_r;
        REG_ERR_INJECT: rdata = APB_DW'(inject_r);
        REG_FATAL_INFO: rdata = i_fatal_info;
        REG_FATAL_ADDR: rdata = i_fatal_addr;
        REG_TIME_LO: rdata = time_r[31:0];
        REG_TIME_HI: rdata = APB_DW'(time_shadow_r);
        REG_CH_ENABLE: rdata = APB_DW'(ch_enable_r);
        REG_THRESHOLD: rdata = APB_DW'(threshold_r);
        REG_LOOP_GAIN: rdata = loop_gain_r;
        REG_LATE_COUNT: rdata = count_r[0];
        REG_MISSED_COUNT: rdata = count_r[1];
        REG_OVERRUN_COUNT: rdata = count_r[2];
        default: ;
      endcase
    end
  end

  assign o_prdata = rd ? rdata : '0;
  assign o_pready = pready_r && i_rst_n;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pready_arm_r <= 1'b0;
      pready_r <= 1'b0;
      enable_r <= 1'b0;
      desc_base_r <= '0;
      rpt_base_r <= '0;
      ring_log2_r <= 4'(RING_MAX_LOG2);
      desc_tail_r <= '0;
      rpt_head_r <= '0;
      irq_event_r <= '0;
      irq_enable_r <= '0;
      irq_r <= 1'b0;
      wdog_r <= '0;
      inject_r <= '0;
      time_r <= '0;
      time_shadow_r <= '0;
      ch_enable_r <= '0;
      ch_start_r <= '0;
      ch_r_r <= {CHANNELS{R_W'(R_MIN)}};
      ch_gain_r <= '0;
      ch_cset_r <= '0;
      ch_nco_r <= '0;
      coef_r <= '0;
      uw_r <= '0;
      uw_seen_r <= '0;
      threshold_r <= '0;
      loop_gain_r <= '0;
      count_r <= '0;
    end else begin
      pready_arm_r <= 1'b1;
      pready_r <= pready_arm_r;
      enable_r <= enable_nxt;
      desc_base_r <= desc_base_nxt;
      rpt_base_r <= rpt_base_nxt;
      ring_log2_r <= ring_log2_nxt;
      desc_tail_r <= desc_tail_nxt;
      rpt_head_r <= rpt_head_nxt;
      irq_event_r <= irq_event_nxt;
      irq_enable_r <= irq_enable_nxt;
      irq_r <= |({irq_event_r[IRQ_BITS-1:1], i_rpt_tail != rpt_head_r} & irq_enable_r);
      wdog_r <= wdog_nxt;
      inject_r <= inject_nxt;
      time_r <= time_nxt;
      time_shadow_r <= time_shadow_nxt;
      ch_enable_r <= ch_enable_nxt;
      ch_start_r <= ch_start_nxt;
      ch_r_r <= ch_r_nxt;
      ch_gain_r <= ch_gain_nxt;
      ch_cset_r <= ch_cset_nxt;
      ch_nco_r <= ch_nco_nxt;
      coef_r <= coef_nxt;
      uw_r <= uw_nxt;
      uw_seen_r <= uw_seen_nxt;
      threshold_r <= threshold_nxt;
      loop_gain_r <= loop_gain_nxt;
      count_r <= count_nxt;
    end
  end

  // outputs
  assign o_enable = enable_r;
  assign o_desc_base = desc_base_r;
  assign o_rpt_base = rpt_base_r;
  assign o_ring_log2 = ring_log2_r;
  assign o_desc_tail = desc_tail_r;
  assign o_rpt_head = rpt_head_r;
  assign o_wdog_limit = wdog_r;
  assign o_time = time_r;
  assign o_ch_enable = ch_enable_r;
  assign o_ch_start = ch_start_r;
  assign o_ch_r = ch_r_r;
  assign o_ch_gain = ch_gain_r;
  assign o_ch_cset = ch_cset_r;
  assign o_ch_nco = ch_nco_r;
  assign o_threshold = threshold_r;
  assign o_loop_gain = loop_gain_r;
  assign o_irq = irq_r && i_rst_n;

  always_comb begin
    for (int g = 0; g < GROUPS; g++) o_inject_arm[g] = g != 0 && inject_r == 4'(g);
  end

  always_comb begin
    for (int k = 0; k < COEF_WORDS; k++) begin
      o_coef[k>>COEF_SET_LSB][2*(k%(MF_COEFS/2))]   = coef_r[k][COEF_W-1:0];
      o_coef[k>>COEF_SET_LSB][2*(k%(MF_COEFS/2))+1] = coef_r[k][2*COEF_W-1:COEF_W];
    end
  end

  always_comb begin
    for (int s = 0; s < UW_SLOTS; s++) begin
      o_uw_written[s] = &uw_seen_r[s*UW_WORDS_PER_SLOT+:UW_WORDS_PER_SLOT];
      for (int k = 0; k < UW_WORDS_PER_SLOT; k++) begin
        o_uw[s][32*k+:32] = uw_r[s*UW_WORDS_PER_SLOT+k];
      end
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) o_pslverr |-> o_pready);
  assert property (@(posedge i_clk) !i_rst_n |-> !o_pready && !o_irq && o_prdata == '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   ring_log2_r >= 4'd1 && ring_log2_r <= 4'(RING_MAX_LOG2));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(o_inject_arm) <= 1);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_psel && i_penable && o_pready |-> !$isunknown(
      i_paddr
  ));
`endif

endmodule

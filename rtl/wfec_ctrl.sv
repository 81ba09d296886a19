module wfec_ctrl
  import wfec_pkg::*;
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
    output logic              o_irq,

    // descriptor fetch
    output logic         o_desc_req_valid,
    output dma_req_t     o_desc_req,
    input  logic         i_desc_req_ready,
    input  logic         i_desc_beat_valid,
    input  dma_rd_beat_t i_desc_beat,

    // completion write
    output logic                  o_cpl_req_valid,
    output dma_req_t              o_cpl_req,
    input  logic                  i_cpl_req_ready,
    output logic                  o_cpl_beat_valid,
    output logic     [AXI_DW-1:0] o_cpl_beat,
    input  logic                  i_cpl_beat_ready,
    input  logic                  i_cpl_done,
    input  logic                  i_cpl_err,
    input  logic     [       1:0] i_cpl_resp,
    output logic                  o_cpl_flush,

    // interleaver parameter check
    output logic                    o_chk_start,
    output logic [K_W-1:0]          o_chk_kn,
    output logic [K_W-1:0]          o_chk_p0,
    output logic [    3:0][K_W-1:0] o_chk_q,
    input  logic                    i_chk_done,
    input  logic                    i_chk_ok,
    input  logic [    3:0]          i_chk_detail,

    // load step
    output logic          o_load_start,
    output job_t          o_load_job,
    output logic          o_port_half,
    output logic          o_load_flush,
    input  logic          i_load_done,
    input  stage_result_t i_load_result,

    // execute step, one start and done per unit
    output logic          [EXEC_UNITS-1:0] o_exec_start,
    output job_t                           o_exec_job,
    output logic                           o_exec_half,
    output logic                           o_exec_flush,
    input  logic          [EXEC_UNITS-1:0] i_exec_done,
    input  stage_result_t [EXEC_UNITS-1:0] i_exec_result,

    // write-back step, one start and done per unit
    output logic          [WB_UNITS-1:0] o_wb_start,
    output job_t                         o_wb_job,
    output logic                         o_wb_flush,
    input  logic          [WB_UNITS-1:0] i_wb_done,
    input  stage_result_t [WB_UNITS-1:0] i_wb_result,

    // parity injection
    output ram_group_e o_inject_group,
    input  logic       i_inject_taken
);

  localparam int unsigned ROB_DEPTH = 4;
  localparam int unsigned ROB_W = $clog2(ROB_DEPTH);
  localparam int unsigned HALVES = 2;
  localparam int unsigned L_W = 4;
  localparam logic [L_W-1:0] RING_LOG2_RESET = L_W'(RING_MAX_LOG2);
  localparam int unsigned DESC_LSB = $clog2(DESC_BYTES);
  localparam int unsigned CPL_LSB = $clog2(CPL_BYTES);
  localparam int unsigned IRQ_W = 3;
  localparam int unsigned INJECT_W = 4;
  localparam int unsigned ABORT_W = 8;
  localparam logic [3:0] STRB_ALL = 4'b1111;

  // apb ready after reset
  logic pready_arm_r, pready_r;

  // registers
  logic enable_r, enable_nxt;
  logic [AXI_AW-1:DESC_LSB] desc_base_r, desc_base_nxt;
  logic [AXI_AW-1:CPL_LSB] cpl_base_r, cpl_base_nxt;
  logic [L_W-1:0] ring_log2_r, ring_log2_nxt;
  logic [PTR_W-1:0] desc_tail_r, desc_tail_nxt;
  logic [PTR_W-1:0] desc_head_r, desc_head_nxt;
  logic [PTR_W-1:0] cpl_head_r, cpl_head_nxt;
  logic [PTR_W-1:0] cpl_tail_r, cpl_tail_nxt;
  logic irq_fatal_r, irq_fatal_nxt;
  logic irq_miss_r, irq_miss_nxt;
  logic [IRQ_W-1:0] irq_enable_r, irq_enable_nxt;
  logic [31:0] wdog_limit_r, wdog_limit_nxt;
  logic [INJECT_W-1:0] inject_r, inject_nxt;
  fatal_cause_e fatal_cause_r, fatal_cause_nxt;
  logic [PTR_W-1:0] fatal_ptr_r, fatal_ptr_nxt;
  logic [AXI_AW-1:0] fatal_addr_r, fatal_addr_nxt;
  logic halting_r, halting_nxt;
  logic halted_r, halted_nxt;
  logic irq_r;

  // ring arithmetic
  logic [PTR_W-1:0] ring_size, ptr_mask;
  logic [TAG_W-1:0] index_mask;
  logic [PTR_W-1:0] jobs_in_flight, cpl_used;
  logic cpl_space, fetch_ok, busy;
  logic [AXI_AW-1:0] head_addr;

  // apb decode
  logic apb_access, apb_write, apb_read, apb_err, strb_bad;
  logic ring_cfg_ok, ring_log2_ok, tail_ok, head_ok;
  logic [ PTR_W-1:0] wr_ptr;
  logic [APB_DW-1:0] read_data;
  logic wr_ctrl, wr_desc_base, wr_cpl_base, wr_ring_size, wr_desc_tail, wr_cpl_head;
  logic wr_irq_status, wr_irq_enable, wr_wdog, wr_abort, wr_inject;
  logic abort_miss;

  // record buffer
  logic [ROB_DEPTH-1:0] rob_valid_r, rob_valid_nxt;
  logic [ROB_DEPTH-1:0] rob_formed_r, rob_formed_nxt;
  cpl_t rob_rec_r[ROB_DEPTH], rob_rec_nxt[ROB_DEPTH];
  logic [ROB_W:0] rob_head_r, rob_head_nxt;
  logic [ROB_W:0] rob_tail_r, rob_tail_nxt;
  logic rob_room, rob_ready;
  cpl_t rec_out;

  // completion writer
  cpl_state_e cw_state_r, cw_state_nxt;
  logic [AXI_AW-1:0] cw_addr_r, cw_addr_nxt;
  logic cpl_ok, cpl_fail;

  // halt
  logic hang, halt_start, quiet, halt_done;

  // fetch
  logic fetch_issue, fetch_req_pending, fetch_busy;
  logic head_valid, head_formed, pop;
  desc_t head_desc;
  logic [PTR_W-1:0] head_slot;
  err_code_e head_err;
  logic [7:0] head_detail;
  logic fetch_abort_hit, fetch_hang;

  // admission
  logic adm_rec_valid;
  logic [ROB_W-1:0] adm_rec_index;
  cpl_t adm_rec;
  logic job_valid, job_take;
  job_t job;
  logic [ROB_W-1:0] job_rob;
  logic [31:0] job_cycles;
  logic adm_abort_hit, adm_busy;

  // steps
  logic [HALVES-1:0] seq_rec_valid;
  logic [HALVES-1:0][ROB_W-1:0] seq_rec_index;
  cpl_t [HALVES-1:0] seq_rec;
  logic seq_abort_hit, seq_hang, seq_busy;

  function automatic logic [PTR_W-1:0] ring_dist(
      input logic [PTR_W-1:0] from, input logic [PTR_W-1:0] to, input logic [PTR_W-1:0] mask);
    return (to - from) & mask;
  endfunction

  // ring sizes
  assign ring_size = PTR_W'(1) << ring_log2_r;
  assign ptr_mask = PTR_W'(ring_size << 1) - PTR_W'(1);
  assign index_mask = TAG_W'(ring_size - PTR_W'(1));
  assign jobs_in_flight = ring_dist(cpl_tail_r, desc_head_r, ptr_mask);
  assign cpl_used = ring_dist(cpl_head_r, cpl_tail_r, ptr_mask);
  assign cpl_space = cpl_used < ring_size;
  assign fetch_ok = enable_r && !halting_r && !halted_r && desc_head_r != desc_tail_r &&
      jobs_in_flight < ring_size;
  assign head_addr = {
    desc_base_r + (AXI_AW - DESC_LSB)'(desc_head_r[TAG_W-1:0] & index_mask), DESC_LSB'(0)
  };
  assign busy = fetch_busy || (jobs_in_flight != '0 && !halted_r) || cw_state_r != CW_IDLE ||
      halting_r || adm_busy;

  // apb
  assign apb_access = i_psel && i_penable && pready_r;
  assign apb_write = apb_access && i_pwrite;
  assign apb_read = apb_access && !i_pwrite;
  assign strb_bad = i_pstrb != STRB_ALL;
  assign wr_ptr = i_pwdata[PTR_W-1:0] & ptr_mask;
  assign ring_cfg_ok = !enable_r && !busy;
  assign ring_log2_ok = i_pwdata[L_W-1:0] != '0 && 32'(i_pwdata[L_W-1:0]) <= RING_MAX_LOG2;

  // a doorbell may not pass the head that an accepted fetch is about to move
  assign tail_ok = ring_dist(
      desc_head_r, wr_ptr, ptr_mask
  ) <= ring_size && !(fetch_req_pending && wr_ptr == desc_head_r);
  assign head_ok = ring_dist(wr_ptr, cpl_tail_r, ptr_mask) <= ring_size;

  always_comb begin
    apb_err   = 1'b0;
    read_data = '0;
    unique case (i_paddr)
      REG_ID: begin
        apb_err   = i_pwrite;
        read_data = ID_VALUE;
      end
      REG_STATUS: begin
        apb_err   = i_pwrite;
        read_data = {15'd0, jobs_in_flight, 5'd0, halted_r || halting_r, busy, enable_r};
      end
      REG_CTRL: begin
        apb_err   = i_pwrite && strb_bad;
        read_data = 32'(enable_r);
      end
      REG_DESC_BASE: begin
        apb_err   = i_pwrite && (strb_bad || !ring_cfg_ok);
        read_data = {desc_base_r, DESC_LSB'(0)};
      end
      REG_CPL_BASE: begin
        apb_err   = i_pwrite && (strb_bad || !ring_cfg_ok);
        read_data = {cpl_base_r, CPL_LSB'(0)};
      end
      REG_RING_SIZE: begin
        apb_err   = i_pwrite && (strb_bad || !ring_cfg_ok || !ring_log2_ok);
        read_data = 32'(ring_log2_r);
      end
      REG_DESC_TAIL: begin
        apb_err   = i_pwrite && (strb_bad || !tail_ok);
        read_data = 32'(desc_tail_r);
      end
      REG_DESC_HEAD: begin
        apb_err   = i_pwrite;
        read_data = 32'(desc_head_r);
      end
      REG_CPL_HEAD: begin
        apb_err   = i_pwrite && (strb_bad || !head_ok);
        read_data = 32'(cpl_head_r);
      end
      REG_CPL_TAIL: begin
        apb_err   = i_pwrite;
        read_data = 32'(cpl_tail_r);
      end
      REG_IRQ_STATUS: begin
        apb_err   = i_pwrite && strb_bad;
        read_data = 32'({irq_miss_r, irq_fatal_r, cpl_tail_r != cpl_head_r});
      end
      REG_IRQ_ENABLE: begin
        apb_err   = i_pwrite && strb_bad;
        read_data = 32'(irq_enable_r);
      end
      REG_WDOG_LIMIT: begin
        apb_err   = i_pwrite && strb_bad;
        read_data = wdog_limit_r;
      end
      REG_ABORT: begin
        apb_err = i_pwrite && strb_bad;
      end
      REG_ERR_INJECT: begin
        apb_err   = i_pwrite && strb_bad;
        read_data = 32'(inject_r);
      end
      REG_FATAL_INFO: begin
        apb_err   = i_pwrite;
        read_data = {15'd0, fatal_ptr_r, 4'd0, fatal_cause_r};
      end
      REG_FATAL_ADDR: begin
        apb_err   = i_pwrite;
        read_data = fatal_addr_r;
      end
      default: apb_err = 1'b1;
    endcase
  end

  assign wr_ctrl = apb_write && !apb_err && i_paddr == REG_CTRL;
  assign wr_desc_base = apb_write && !apb_err && i_paddr == REG_DESC_BASE;
  assign wr_cpl_base = apb_write && !apb_err && i_paddr == REG_CPL_BASE;
  assign wr_ring_size = apb_write && !apb_err && i_paddr == REG_RING_SIZE;
  assign wr_desc_tail = apb_write && !apb_err && i_paddr == REG_DESC_TAIL;
  assign wr_cpl_head = apb_write && !apb_err && i_paddr == REG_CPL_HEAD;
  assign wr_irq_status = apb_write && !apb_err && i_paddr == REG_IRQ_STATUS;
  assign wr_irq_enable = apb_write && !apb_err && i_paddr == REG_IRQ_ENABLE;
  assign wr_wdog = apb_write && !apb_err && i_paddr == REG_WDOG_LIMIT;
  assign wr_abort = apb_write && !apb_err && i_paddr == REG_ABORT;
  assign wr_inject = apb_write && !apb_err && i_paddr == REG_ERR_INJECT;

  // nothing completes on the bus while reset is asserted
  assign o_pready = pready_r && i_rst_n;
  assign o_pslverr = apb_access && apb_err && i_rst_n;
  assign o_prdata = (apb_read && !apb_err && i_rst_n) ? read_data : '0;
  assign o_irq = irq_r && i_rst_n;

  assign abort_miss = wr_abort && !(fetch_abort_hit || adm_abort_hit || seq_abort_hit);

  // halt
  assign cpl_fail = cw_state_r == CW_RESP && i_cpl_done && i_cpl_err;
  assign hang = fetch_hang || seq_hang;
  assign halt_start = !halting_r && !halted_r && (cpl_fail || hang);
  assign quiet = !fetch_busy && !seq_busy && !adm_busy && cw_state_r == CW_IDLE;
  assign halt_done = halting_r && quiet;

  // record buffer and completion writer
  assign rob_room = (rob_tail_r - rob_head_r) != (ROB_W + 1)'(ROB_DEPTH);
  assign rob_ready = rob_valid_r[rob_head_r[ROB_W-1:0]] && rob_formed_r[rob_head_r[ROB_W-1:0]];
  assign cpl_ok = cw_state_r == CW_RESP && i_cpl_done && !i_cpl_err;

  always_comb begin
    rec_out = rob_rec_r[rob_head_r[ROB_W-1:0]];
    rec_out.phase = !cpl_tail_r[ring_log2_r];
  end

  always_comb begin
    cw_state_nxt = cw_state_r;
    cw_addr_nxt  = cw_addr_r;
    unique case (cw_state_r)
      CW_IDLE: begin
        if (rob_ready && cpl_space && !halting_r && !halted_r && !halt_start) begin
          cw_state_nxt = CW_REQ;
          cw_addr_nxt = {
            cpl_base_r + (AXI_AW - CPL_LSB)'(cpl_tail_r[TAG_W-1:0] & index_mask), CPL_LSB'(0)
          };
        end
      end
      CW_REQ:  if (i_cpl_req_ready) cw_state_nxt = CW_LOW;
      CW_LOW:  if (i_cpl_beat_ready) cw_state_nxt = CW_HIGH;
      CW_HIGH: if (i_cpl_beat_ready) cw_state_nxt = CW_RESP;
      CW_RESP: if (i_cpl_done) cw_state_nxt = CW_IDLE;
      default: cw_state_nxt = CW_IDLE;
    endcase
  end

  assign o_cpl_req_valid = cw_state_r == CW_REQ;
  assign o_cpl_req.addr = cw_addr_r;
  assign o_cpl_req.bytes = BYTES_W'(CPL_BYTES);
  assign o_cpl_beat_valid = cw_state_r == CW_LOW || cw_state_r == CW_HIGH;
  assign o_cpl_beat = cw_state_r == CW_HIGH ? rec_out[2*AXI_DW-1:AXI_DW] : rec_out[AXI_DW-1:0];

  // a completion write is never abandoned, a halt waits for its response
  assign o_cpl_flush = 1'b0;

  always_comb begin
    rob_valid_nxt = rob_valid_r;
    rob_formed_nxt = rob_formed_r;
    rob_rec_nxt = rob_rec_r;
    rob_head_nxt = rob_head_r;
    rob_tail_nxt = rob_tail_r;

    if (pop) begin
      rob_valid_nxt[rob_tail_r[ROB_W-1:0]] = 1'b1;
      rob_formed_nxt[rob_tail_r[ROB_W-1:0]] = 1'b0;
      rob_tail_nxt = rob_tail_r + (ROB_W + 1)'(1);
    end
    if (adm_rec_valid) begin
      rob_formed_nxt[adm_rec_index] = 1'b1;
      rob_rec_nxt[adm_rec_index] = adm_rec;
    end
    for (int h = 0; h < HALVES; h++) begin
      if (seq_rec_valid[h]) begin
        rob_formed_nxt[seq_rec_index[h]] = 1'b1;
        rob_rec_nxt[seq_rec_index[h]] = seq_rec[h];
      end
    end
    if (cpl_ok) begin
      rob_valid_nxt[rob_head_r[ROB_W-1:0]] = 1'b0;
      rob_formed_nxt[rob_head_r[ROB_W-1:0]] = 1'b0;
      rob_head_nxt = rob_head_r + (ROB_W + 1)'(1);
    end

    if (halt_done) begin
      rob_valid_nxt  = '0;
      rob_formed_nxt = '0;
      rob_head_nxt   = '0;
      rob_tail_nxt   = '0;
    end
  end

  // register updates
  always_comb begin
    enable_nxt = wr_ctrl ? i_pwdata[0] : enable_r;
    desc_base_nxt = wr_desc_base ? i_pwdata[AXI_AW-1:DESC_LSB] : desc_base_r;
    cpl_base_nxt = wr_cpl_base ? i_pwdata[AXI_AW-1:CPL_LSB] : cpl_base_r;
    irq_enable_nxt = wr_irq_enable ? i_pwdata[IRQ_W-1:0] : irq_enable_r;
    wdog_limit_nxt = wr_wdog ? i_pwdata : wdog_limit_r;
    ring_log2_nxt = ring_log2_r;
    desc_tail_nxt = wr_desc_tail ? wr_ptr : desc_tail_r;
    cpl_head_nxt = wr_cpl_head ? wr_ptr : cpl_head_r;
    desc_head_nxt = fetch_issue ? (desc_head_r + PTR_W'(1)) & ptr_mask : desc_head_r;
    cpl_tail_nxt = cpl_ok ? (cpl_tail_r + PTR_W'(1)) & ptr_mask : cpl_tail_r;
    halting_nxt = halting_r;
    halted_nxt = halted_r;
    fatal_cause_nxt = fatal_cause_r;
    fatal_ptr_nxt = fatal_ptr_r;
    fatal_addr_nxt = fatal_addr_r;

    // a firmware write loses to a hardware event in the same cycle
    irq_fatal_nxt = irq_fatal_r && !(wr_irq_status && i_pwdata[IRQ_FATAL]);
    irq_miss_nxt = irq_miss_r && !(wr_irq_status && i_pwdata[IRQ_ABORT_MISS]);
    if (abort_miss) irq_miss_nxt = 1'b1;

    // a write that meets the injection takes effect on a later write
    inject_nxt = inject_r;
    if (i_inject_taken) inject_nxt = '0;
    if (wr_inject) inject_nxt = i_pwdata[INJECT_W-1:0];

    // a hung slave may never let the halt drain, so the halt is reported when it starts
    if (halt_start) begin
      halting_nxt = 1'b1;
      if (cpl_fail) fatal_addr_nxt = cw_addr_r;
      irq_fatal_nxt = 1'b1;
      fatal_cause_nxt = cpl_fail ? FATAL_CPL_WRITE : FATAL_BUS_HANG;
      fatal_ptr_nxt = cpl_tail_r;
    end
    if (halt_done) begin
      halting_nxt = 1'b0;
      halted_nxt = 1'b1;
      fatal_ptr_nxt = cpl_tail_r;
    end

    if (wr_ring_size) begin
      ring_log2_nxt = i_pwdata[L_W-1:0];
      desc_tail_nxt = '0;
      desc_head_nxt = '0;
      cpl_head_nxt = '0;
      cpl_tail_nxt = '0;
      halted_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pready_arm_r <= 1'b0;
      pready_r <= 1'b0;
      enable_r <= 1'b0;
      desc_base_r <= '0;
      cpl_base_r <= '0;
      ring_log2_r <= RING_LOG2_RESET;
      desc_tail_r <= '0;
      desc_head_r <= '0;
      cpl_head_r <= '0;
      cpl_tail_r <= '0;
      irq_fatal_r <= 1'b0;
      irq_miss_r <= 1'b0;
      irq_enable_r <= '0;
      wdog_limit_r <= '0;
      inject_r <= '0;
      fatal_cause_r <= FATAL_NONE;
      fatal_ptr_r <= '0;
      fatal_addr_r <= '0;
      halting_r <= 1'b0;
      halted_r <= 1'b0;
      irq_r <= 1'b0;
      cw_state_r <= CW_IDLE;
      cw_addr_r <= '0;
      rob_valid_r <= '0;
      rob_formed_r <= '0;
      rob_head_r <= '0;
      rob_tail_r <= '0;
      for (int i = 0; i < ROB_DEPTH; i++) rob_rec_r[i] <= '0;
    end else begin
      pready_arm_r <= 1'b1;
      pready_r <= pready_arm_r;
      enable_r <= enable_nxt;
      desc_base_r <= desc_base_nxt;
      cpl_base_r <= cpl_base_nxt;
      ring_log2_r <= ring_log2_nxt;
      desc_tail_r <= desc_tail_nxt;
      desc_head_r <= desc_head_nxt;
      cpl_head_r <= cpl_head_nxt;
      cpl_tail_r <= cpl_tail_nxt;
      irq_fatal_r <= irq_fatal_nxt;
      irq_miss_r <= irq_miss_nxt;
      irq_enable_r <= irq_enable_nxt;
      wdog_limit_r <= wdog_limit_nxt;
      inject_r <= inject_nxt;
      fatal_cause_r <= fatal_cause_nxt;
      fatal_ptr_r <= fatal_ptr_nxt;
      fatal_addr_r <= fatal_addr_nxt;
      halting_r <= halting_nxt;
      halted_r <= halted_nxt;
      irq_r <= |({irq_miss_r, irq_fatal_r, cpl_tail_r != cpl_head_r} & irq_enable_r);
      cw_state_r <= cw_state_nxt;
      cw_addr_r <= cw_addr_nxt;
      rob_valid_r <= rob_valid_nxt;
      rob_formed_r <= rob_formed_nxt;
      rob_head_r <= rob_head_nxt;
      rob_tail_r <= rob_tail_nxt;
      rob_rec_r <= rob_rec_nxt;
    end
  end

  assign o_inject_group = ram_group_e'(inject_r);

  wfec_ctrl_fetch u_fetch (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_fetch_ok       (fetch_ok),
      .i_head           (desc_head_r),
      .i_head_addr      (head_addr),
      .i_index_mask     (index_mask),
      .o_issue          (fetch_issue),
      .o_req_pending    (fetch_req_pending),
      .o_busy           (fetch_busy),
      .o_desc_req_valid (o_desc_req_valid),
      .o_desc_req       (o_desc_req),
      .i_desc_req_ready (i_desc_req_ready),
      .i_desc_beat_valid(i_desc_beat_valid),
      .i_desc_beat      (i_desc_beat),
      .o_head_valid     (head_valid),
      .o_head_desc      (head_desc),
      .o_head_slot      (head_slot),
      .o_head_formed    (head_formed),
      .o_head_err       (head_err),
      .o_head_detail    (head_detail),
      .i_pop            (pop),
      .i_abort          (wr_abort),
      .i_abort_index    (i_pwdata[ABORT_W-1:0]),
      .o_abort_hit      (fetch_abort_hit),
      .i_wdog_limit     (wdog_limit_r),
      .o_hang           (fetch_hang),
      .i_halt           (halting_r),
      .i_clear          (halt_done)
  );

  wfec_ctrl_admit #(
      .ROB_W(ROB_W)
  ) u_admit (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_index_mask (index_mask),
      .i_head_valid (head_valid),
      .i_head_desc  (head_desc),
      .i_head_slot  (head_slot),
      .i_head_formed(head_formed),
      .i_head_err   (head_err),
      .i_head_detail(head_detail),
      .o_pop        (pop),
      .i_rob_room   (rob_room),
      .i_rob_tail   (rob_tail_r[ROB_W-1:0]),
      .o_rec_valid  (adm_rec_valid),
      .o_rec_index  (adm_rec_index),
      .o_rec        (adm_rec),
      .o_job_valid  (job_valid),
      .o_job        (job),
      .o_job_rob    (job_rob),
      .o_job_cycles (job_cycles),
      .i_job_take   (job_take),
      .o_chk_start  (o_chk_start),
      .o_chk_kn     (o_chk_kn),
      .o_chk_p0     (o_chk_p0),
      .o_chk_q      (o_chk_q),
      .i_chk_done   (i_chk_done),
      .i_chk_ok     (i_chk_ok),
      .i_chk_detail (i_chk_detail),
      .i_abort      (wr_abort),
      .i_abort_index(i_pwdata[ABORT_W-1:0]),
      .o_abort_hit  (adm_abort_hit),
      .i_freeze     (wr_abort),
      .i_halt       (halting_r),
      .o_busy       (adm_busy)
  );

  wfec_ctrl_seq #(
      .ROB_W (ROB_W),
      .HALVES(HALVES)
  ) u_seq (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_job_valid  (job_valid),
      .i_job        (job),
      .i_job_rob    (job_rob),
      .i_job_cycles (job_cycles),
      .o_job_take   (job_take),
      .o_rec_valid  (seq_rec_valid),
      .o_rec_index  (seq_rec_index),
      .o_rec        (seq_rec),
      .i_abort      (wr_abort),
      .i_abort_index(i_pwdata[ABORT_W-1:0]),
      .o_abort_hit  (seq_abort_hit),
      .i_freeze     (wr_abort),
      .i_wdog_limit (wdog_limit_r),
      .o_hang       (seq_hang),
      .i_halt       (halting_r),
      .i_clear      (halt_done),
      .o_busy       (seq_busy),
      .o_load_start (o_load_start),
      .o_load_job   (o_load_job),
      .o_port_half  (o_port_half),
      .o_load_flush (o_load_flush),
      .i_load_done  (i_load_done),
      .i_load_result(i_load_result),
      .o_exec_start (o_exec_start),
      .o_exec_job   (o_exec_job),
      .o_exec_half  (o_exec_half),
      .o_exec_flush (o_exec_flush),
      .i_exec_done  (i_exec_done),
      .i_exec_result(i_exec_result),
      .o_wb_start   (o_wb_start),
      .o_wb_job     (o_wb_job),
      .o_wb_flush   (o_wb_flush),
      .i_wb_done    (i_wb_done),
      .i_wb_result  (i_wb_result)
  );

  logic [1:0] unused_cpl_resp;
  assign unused_cpl_resp = i_cpl_resp;

`ifndef SYNTHESIS
  logic [ROB_W:0] rob_count;
  assign rob_count = rob_tail_r - rob_head_r;

  // pointer invariants
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   ring_log2_r >= L_W'(1) && 32'(ring_log2_r) <= RING_MAX_LOG2);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   ((desc_tail_r | desc_head_r | cpl_head_r | cpl_tail_r) & ~ptr_mask) == '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ring_dist(
      desc_head_r, desc_tail_r, ptr_mask
  ) <= ring_size);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) jobs_in_flight <= ring_size);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   fetch_issue |-> desc_head_r != desc_tail_r && jobs_in_flight < ring_size);

  // one completion per fetched job, in ring order
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_cpl_req_valid |-> rec_out.tag == (cpl_tail_r[TAG_W-1:0] & index_mask));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cpl_ok |-> cpl_tail_r != desc_head_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_cpl_req_valid |-> cpl_used < ring_size);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !halted_r |-> PTR_W'(rob_count) <= jobs_in_flight);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   pop |-> head_slot == ((cpl_tail_r + PTR_W'(rob_count)) & ptr_mask));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(rob_count) <= ROB_DEPTH);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   adm_rec_valid |-> !rob_formed_r[adm_rec_index] &&
                   (rob_valid_r[adm_rec_index] || pop));
  for (genvar h = 0; h < HALVES; h++) begin : g_rec_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     seq_rec_valid[h] |-> rob_valid_r[seq_rec_index[h]] &&
                     !rob_formed_r[seq_rec_index[h]]);
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     seq_rec_valid[h] && adm_rec_valid |-> seq_rec_index[h] != adm_rec_index);
  end
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   &seq_rec_valid |-> seq_rec_index[0] != seq_rec_index[1]);

  // completion client
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cpl_done |-> cw_state_r == CW_RESP);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_cpl_req_valid && !i_cpl_req_ready |=> o_cpl_req_valid && $stable(
      o_cpl_req
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_cpl_beat_valid && !i_cpl_beat_ready |=>
                   o_cpl_beat_valid && $stable(
      o_cpl_beat
  ));

  // halt
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(halting_r && halted_r));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) halted_r |-> !busy);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (halting_r || halted_r) |-> !fetch_issue);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) halted_r |-> cw_state_r == CW_IDLE);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_ring_size |-> !busy && !enable_r);

  // apb
  assert property (@(posedge i_clk) o_pslverr |-> o_pready);
  assert property (@(posedge i_clk) !i_rst_n |-> !o_pready && !o_irq && o_prdata == '0);
`endif

endmodule

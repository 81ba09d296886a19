module wfec_ctrl_regs
  import wfec_pkg::*;
#(
    parameter int unsigned L_W = 4
) (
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

    // write strobes
    output logic o_wr_ring_size,
    output logic o_wr_abort,
    output logic [7:0] o_abort_index,

    // ring state
    output logic [   L_W-1:0] o_ring_log2,
    output logic [ PTR_W-1:0] o_ring_size,
    output logic [ PTR_W-1:0] o_ptr_mask,
    output logic [ TAG_W-1:0] o_index_mask,
    output logic [ PTR_W-1:0] o_desc_head,
    output logic [ PTR_W-1:0] o_cpl_head,
    output logic [ PTR_W-1:0] o_cpl_tail,
    output logic [ PTR_W-1:0] o_jobs_in_flight,
    output logic [ PTR_W-1:0] o_cpl_used,
    output logic              o_cpl_space,
    output logic [AXI_AW-1:0] o_desc_base,
    output logic [AXI_AW-1:0] o_cpl_base,
    output logic [AXI_AW-1:0] o_tail_addr,

    // fetch
    output logic              o_fetch_ok,
    output logic [AXI_AW-1:0] o_head_addr,
    input  logic              i_fetch_issue,
    input  logic              i_fetch_req_pending,
    input  logic              i_fetch_busy,

    // completion, admission and halt
    input logic                      i_cpl_ok,
    input logic                      i_cpl_idle,
    input logic                      i_adm_busy,
    input logic                      i_abort_miss,
    input logic                      i_halt_start,
    input logic                      i_halting,
    input logic                      i_halted,
    input fatal_cause_e              i_fatal_cause,
    input logic         [ PTR_W-1:0] i_fatal_ptr,
    input logic         [AXI_AW-1:0] i_fatal_addr,

    // watchdog and parity injection
    output logic       [31:0] o_wdog_limit,
    output ram_group_e        o_inject_group,
    input  logic              i_inject_taken
);

  localparam logic [L_W-1:0] RING_LOG2_RESET = L_W'(RING_MAX_LOG2);
  localparam int unsigned DESC_LSB = $clog2(DESC_BYTES);
  localparam int unsigned CPL_LSB = $clog2(CPL_BYTES);
  localparam int unsigned IRQ_W = 3;
  localparam int unsigned INJECT_W = 4;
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
  logic wr_inject_r;
  logic irq_r;

  // ring arithmetic
  logic [PTR_W-1:0] ring_size, ptr_mask;
  logic [TAG_W-1:0] index_mask;
  logic [PTR_W-1:0] jobs_in_flight, cpl_used;
  logic busy;

  // apb decode
  logic apb_access, apb_write, apb_read, apb_err, strb_bad;
  logic ring_cfg_ok, ring_log2_ok, tail_ok, head_ok;
  logic [ PTR_W-1:0] wr_ptr;
  logic [APB_DW-1:0] read_data;
  logic wr_ctrl, wr_desc_base, wr_cpl_base, wr_ring_size, wr_desc_tail, wr_cpl_head;
  logic wr_irq_status, wr_irq_enable, wr_wdog, wr_abort, wr_inject;
  logic abort_sel_r;
  logic [APB_AW-1:0] paddr_r;
  logic read_err;
  logic [7:0] abort_index_r;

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
  assign o_cpl_space = cpl_used < ring_size;
  assign o_fetch_ok = enable_r && !i_halting && !i_halted && desc_head_r != desc_tail_r &&
      jobs_in_flight < ring_size;
  assign o_head_addr = {
    desc_base_r + (AXI_AW - DESC_LSB)'(desc_head_r[TAG_W-1:0] & index_mask), DESC_LSB'(0)
  };
  assign o_tail_addr = {
    cpl_base_r + (AXI_AW - CPL_LSB)'(cpl_tail_r[TAG_W-1:0] & index_mask), CPL_LSB'(0)
  };
  assign busy = i_fetch_busy || (jobs_in_flight != '0 && !i_halted) || !i_cpl_idle ||
      i_halting || i_adm_busy;

  // An APB master holds address, direction, strobes and data from the setup phase through the
  // access phase, so the ABORT write, which holds admission and the step moves and names a job,
  // is decoded from the values of the cycle before. Its only error is a partial strobe.
  always_ff @(posedge i_clk) begin
    abort_sel_r   <= i_paddr == REG_ABORT && i_pstrb == STRB_ALL;
    abort_index_r <= i_pwdata[7:0];
    paddr_r       <= i_paddr;
  end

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
  ) <= ring_size && !(i_fetch_req_pending && wr_ptr == desc_head_r);
  assign head_ok = ring_dist(wr_ptr, cpl_tail_r, ptr_mask) <= ring_size;

  always_comb begin
    apb_err = 1'b0;
    unique case (i_paddr)
      REG_ID: apb_err = i_pwrite;
      REG_STATUS: apb_err = i_pwrite;
      REG_CTRL: apb_err = i_pwrite && strb_bad;
      REG_DESC_BASE: apb_err = i_pwrite && (strb_bad || !ring_cfg_ok);
      REG_CPL_BASE: apb_err = i_pwrite && (strb_bad || !ring_cfg_ok);
      REG_RING_SIZE: apb_err = i_pwrite && (strb_bad || !ring_cfg_ok || !ring_log2_ok);
      REG_DESC_TAIL: apb_err = i_pwrite && (strb_bad || !tail_ok);
      REG_DESC_HEAD: apb_err = i_pwrite;
      REG_CPL_HEAD: apb_err = i_pwrite && (strb_bad || !head_ok);
      REG_CPL_TAIL: apb_err = i_pwrite;
      REG_IRQ_STATUS: apb_err = i_pwrite && strb_bad;
      REG_IRQ_ENABLE: apb_err = i_pwrite && strb_bad;
      REG_WDOG_LIMIT: apb_err = i_pwrite && strb_bad;
      REG_ABORT: apb_err = i_pwrite && strb_bad;
      REG_ERR_INJECT: apb_err = i_pwrite && strb_bad;
      REG_FATAL_INFO: apb_err = i_pwrite;
      REG_FATAL_ADDR: apb_err = i_pwrite;
      default: apb_err = 1'b1;
    endcase
  end

  // Reads decode the address held since the setup phase, so only the handshake lies between
  // the APB inputs and the read data. Reads fail only at an address without a register.
  always_comb begin
    read_err  = 1'b0;
    read_data = '0;
    unique case (paddr_r)
      REG_ID: begin
        read_data = ID_VALUE;
      end
      REG_STATUS: begin
        read_data = {15'd0, jobs_in_flight, 5'd0, i_halted || i_halting, busy, enable_r};
      end
      REG_CTRL: begin
        read_data = 32'(enable_r);
      end
      REG_DESC_BASE: begin
        read_data = {desc_base_r, DESC_LSB'(0)};
      end
      REG_CPL_BASE: begin
        read_data = {cpl_base_r, CPL_LSB'(0)};
      end
      REG_RING_SIZE: begin
        read_data = 32'(ring_log2_r);
      end
      REG_DESC_TAIL: begin
        read_data = 32'(desc_tail_r);
      end
      REG_DESC_HEAD: begin
        read_data = 32'(desc_head_r);
      end
      REG_CPL_HEAD: begin
        read_data = 32'(cpl_head_r);
      end
      REG_CPL_TAIL: begin
        read_data = 32'(cpl_tail_r);
      end
      REG_IRQ_STATUS: begin
        read_data = 32'({irq_miss_r, irq_fatal_r, cpl_tail_r != cpl_head_r});
      end
      REG_IRQ_ENABLE: begin
        read_data = 32'(irq_enable_r);
      end
      REG_WDOG_LIMIT: begin
        read_data = wdog_limit_r;
      end
      REG_ABORT: begin
      end
      REG_ERR_INJECT: begin
        read_data = 32'(inject_r);
      end
      REG_FATAL_INFO: begin
        read_data = {15'd0, i_fatal_ptr, 4'd0, i_fatal_cause};
      end
      REG_FATAL_ADDR: begin
        read_data = i_fatal_addr;
      end
      default: read_err = 1'b1;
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
  assign wr_abort = apb_write && abort_sel_r;
  assign wr_inject = apb_write && !apb_err && i_paddr == REG_ERR_INJECT;

  // nothing completes on the bus while reset is asserted
  assign o_pready = pready_r && i_rst_n;
  assign o_pslverr = apb_access && apb_err && i_rst_n;
  assign o_prdata = (apb_read && !read_err && i_rst_n) ? read_data : '0;
  assign o_irq = irq_r && i_rst_n;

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
    desc_head_nxt = i_fetch_issue ? (desc_head_r + PTR_W'(1)) & ptr_mask : desc_head_r;
    cpl_tail_nxt = i_cpl_ok ? (cpl_tail_r + PTR_W'(1)) & ptr_mask : cpl_tail_r;

    // a firmware write loses to a hardware event in the same cycle
    irq_fatal_nxt = irq_fatal_r && !(wr_irq_status && i_pwdata[IRQ_FATAL]);
    irq_miss_nxt = irq_miss_r && !(wr_irq_status && i_pwdata[IRQ_ABORT_MISS]);
    if (i_abort_miss) irq_miss_nxt = 1'b1;
    if (i_halt_start) irq_fatal_nxt = 1'b1;

    // a write that meets the injection takes effect on a later write
    inject_nxt = inject_r;
    // The units report a take a cycle after it, so a take seen in the cycle after a write
    // belongs to the value written over and leaves the new one armed.
    if (i_inject_taken && !wr_inject_r) inject_nxt = '0;
    if (wr_inject) inject_nxt = i_pwdata[INJECT_W-1:0];

    if (wr_ring_size) begin
      ring_log2_nxt = i_pwdata[L_W-1:0];
      desc_tail_nxt = '0;
      desc_head_nxt = '0;
      cpl_head_nxt  = '0;
      cpl_tail_nxt  = '0;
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
      wr_inject_r <= 1'b0;
      irq_r <= 1'b0;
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
      wr_inject_r <= wr_inject;
      irq_r <= |({irq_miss_r, irq_fatal_r, cpl_tail_r != cpl_head_r} & irq_enable_r);
    end
  end

  assign o_wr_ring_size = wr_ring_size;
  assign o_wr_abort = wr_abort;
  assign o_abort_index = abort_index_r;
  assign o_ring_log2 = ring_log2_r;
  assign o_ring_size = ring_size;
  assign o_ptr_mask = ptr_mask;
  assign o_index_mask = index_mask;
  assign o_desc_head = desc_head_r;
  assign o_cpl_head = cpl_head_r;
  assign o_cpl_tail = cpl_tail_r;
  assign o_jobs_in_flight = jobs_in_flight;
  assign o_cpl_used = cpl_used;
  assign o_desc_base = {desc_base_r, DESC_LSB'(0)};
  assign o_cpl_base = {cpl_base_r, CPL_LSB'(0)};
  assign o_wdog_limit = wdog_limit_r;
  assign o_inject_group = ram_group_e'(inject_r);

`ifndef SYNTHESIS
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
                   i_fetch_issue |-> desc_head_r != desc_tail_r && jobs_in_flight < ring_size);

  // halt and ring configuration
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_halted |-> !busy);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_ring_size |-> !busy && !enable_r);

  // apb, and the decode of the ABORT write from the values of the setup phase
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (i_psel && i_penable) |->
                   $stable(i_paddr) && $stable(i_pwrite) && $stable(i_pstrb) && $stable(i_pwdata));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   wr_abort == (apb_write && !apb_err && i_paddr == REG_ABORT));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) apb_read |-> read_err == apb_err);
  assert property (@(posedge i_clk) o_pslverr |-> o_pready);
  assert property (@(posedge i_clk) !i_rst_n |-> !o_pready && !o_irq && o_prdata == '0);
`endif

endmodule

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
    output logic          [EXEC_UNITS-1:0]      o_exec_start,
    output job_t                                o_exec_job,
    output logic                                o_exec_half,
    output logic                                o_exec_flush,
    input  logic          [EXEC_UNITS-1:0]      i_exec_done,
    input  stage_result_t [EXEC_UNITS-1:0]      i_exec_result,
    input  logic          [EXEC_UNITS-1:0][3:0] i_exec_parity,

    // write-back step, one start and done per unit
    output logic          [WB_UNITS-1:0]      o_wb_start,
    output job_t                              o_wb_job,
    output logic                              o_wb_flush,
    input  logic          [WB_UNITS-1:0]      i_wb_done,
    input  stage_result_t [WB_UNITS-1:0]      i_wb_result,
    input  logic          [WB_UNITS-1:0][3:0] i_wb_parity,

    // read bursts of the job in Load, held once it stops, and their first error responses
    output logic       o_rd_stop,
    input  logic       i_load_err_now,
    input  logic       i_hrd_err_now,
    input  logic [1:0] i_rd_err_resp,

    // error capture of the dma's write clients
    input logic       i_out_err,
    input logic [1:0] i_out_resp,
    input logic       i_out_parity,
    input logic       i_hwr_err,
    input logic [1:0] i_hwr_resp,
    input logic       i_hwr_parity,

    // parity injection
    output ram_group_e o_inject_group,
    input  logic       i_inject_taken
);

  localparam int unsigned ROB_DEPTH = 4;
  localparam int unsigned ROB_W = $clog2(ROB_DEPTH);
  localparam int unsigned HALVES = 2;
  localparam int unsigned L_W = 4;
  localparam int unsigned ABORT_W = 8;

  // ring state
  logic wr_ring_size, wr_abort;
  logic [ABORT_W-1:0] abort_index;
  logic [L_W-1:0] ring_log2;
  logic [PTR_W-1:0] ring_size, ptr_mask;
  logic [TAG_W-1:0] index_mask;
  logic [PTR_W-1:0] desc_head, cpl_head, cpl_tail;
  logic [PTR_W-1:0] jobs_in_flight, cpl_used;
  logic cpl_space;
  logic [AXI_AW-1:0] desc_base, cpl_base, tail_addr;
  logic [31:0] wdog_limit;
  logic abort_miss;

  // completion writer
  logic rob_room;
  logic [ROB_W-1:0] rob_tail;
  logic [ROB_W:0] rob_count;
  logic cpl_ok, cpl_fail, cpl_idle;
  logic [AXI_AW-1:0] cpl_addr;

  // halt
  logic hang, quiet, halt_start, halt_done, halting, halted;
  fatal_cause_e fatal_cause;
  logic [PTR_W-1:0] fatal_ptr;
  logic [AXI_AW-1:0] fatal_addr;

  // fetch
  logic fetch_ok, fetch_issue, fetch_req_pending, fetch_busy;
  logic [AXI_AW-1:0] head_addr;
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
  logic seq_abort_hit, seq_hang, seq_busy, seq_draining;
  logic load_err, wb_err, wb_err_same;
  logic [7:0] load_err_detail, wb_err_detail;
  err_code_e wb_err_code;
  logic [3:0] wb_err_client;

  assign abort_miss = wr_abort && !(fetch_abort_hit || adm_abort_hit || seq_abort_hit);
  assign hang = fetch_hang || seq_hang;
  assign quiet = !fetch_busy && !seq_busy && !adm_busy && cpl_idle;

  wfec_ctrl_regs #(
      .L_W(L_W)
  ) u_regs (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_psel             (i_psel),
      .i_penable          (i_penable),
      .i_pwrite           (i_pwrite),
      .i_paddr            (i_paddr),
      .i_pwdata           (i_pwdata),
      .i_pstrb            (i_pstrb),
      .o_prdata           (o_prdata),
      .o_pready           (o_pready),
      .o_pslverr          (o_pslverr),
      .o_irq              (o_irq),
      .o_wr_ring_size     (wr_ring_size),
      .o_wr_abort         (wr_abort),
      .o_abort_index      (abort_index),
      .o_ring_log2        (ring_log2),
      .o_ring_size        (ring_size),
      .o_ptr_mask         (ptr_mask),
      .o_index_mask       (index_mask),
      .o_desc_head        (desc_head),
      .o_cpl_head         (cpl_head),
      .o_cpl_tail         (cpl_tail),
      .o_jobs_in_flight   (jobs_in_flight),
      .o_cpl_used         (cpl_used),
      .o_cpl_space        (cpl_space),
      .o_desc_base        (desc_base),
      .o_cpl_base         (cpl_base),
      .o_tail_addr        (tail_addr),
      .o_fetch_ok         (fetch_ok),
      .o_head_addr        (head_addr),
      .i_fetch_issue      (fetch_issue),
      .i_fetch_req_pending(fetch_req_pending),
      .i_fetch_busy       (fetch_busy),
      .i_cpl_ok           (cpl_ok),
      .i_cpl_idle         (cpl_idle),
      .i_adm_busy         (adm_busy),
      .i_abort_miss       (abort_miss),
      .i_halt_start       (halt_start),
      .i_halting          (halting),
      .i_halted           (halted),
      .i_fatal_cause      (fatal_cause),
      .i_fatal_ptr        (fatal_ptr),
      .i_fatal_addr       (fatal_addr),
      .o_wdog_limit       (wdog_limit),
      .o_inject_group     (o_inject_group),
      .i_inject_taken     (i_inject_taken)
  );

  wfec_ctrl_halt u_halt (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cpl_fail   (cpl_fail),
      .i_cpl_addr   (cpl_addr),
      .i_hang       (hang),
      .i_quiet      (quiet),
      .i_cpl_tail   (cpl_tail),
      .i_restart    (wr_ring_size),
      .o_halt_start (halt_start),
      .o_halt_done  (halt_done),
      .o_halting    (halting),
      .o_halted     (halted),
      .o_fatal_cause(fatal_cause),
      .o_fatal_ptr  (fatal_ptr),
      .o_fatal_addr (fatal_addr)
  );

  wfec_ctrl_cpl #(
      .ROB_DEPTH(ROB_DEPTH),
      .HALVES   (HALVES),
      .L_W      (L_W)
  ) u_cpl (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_ring_log2     (ring_log2),
      .i_cpl_tail      (cpl_tail),
      .i_index_mask    (index_mask),
      .i_tail_addr     (tail_addr),
      .i_cpl_space     (cpl_space),
      .i_pop           (pop),
      .o_room          (rob_room),
      .o_tail          (rob_tail),
      .o_count         (rob_count),
      .i_adm_rec_valid (adm_rec_valid),
      .i_adm_rec_index (adm_rec_index),
      .i_adm_rec       (adm_rec),
      .i_seq_rec_valid (seq_rec_valid),
      .i_seq_rec_index (seq_rec_index),
      .i_seq_rec       (seq_rec),
      .i_halt_start    (halt_start),
      .i_halting       (halting),
      .i_halted        (halted),
      .i_halt_done     (halt_done),
      .o_ok            (cpl_ok),
      .o_fail          (cpl_fail),
      .o_idle          (cpl_idle),
      .o_addr          (cpl_addr),
      .o_cpl_req_valid (o_cpl_req_valid),
      .o_cpl_req       (o_cpl_req),
      .i_cpl_req_ready (i_cpl_req_ready),
      .o_cpl_beat_valid(o_cpl_beat_valid),
      .o_cpl_beat      (o_cpl_beat),
      .i_cpl_beat_ready(i_cpl_beat_ready),
      .i_cpl_done      (i_cpl_done),
      .i_cpl_err       (i_cpl_err),
      .o_cpl_flush     (o_cpl_flush)
  );

  wfec_ctrl_fetch u_fetch (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_fetch_ok       (fetch_ok),
      .i_head           (desc_head),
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
      .i_abort_index    (abort_index),
      .o_abort_hit      (fetch_abort_hit),
      .i_wdog_limit     (wdog_limit),
      .o_hang           (fetch_hang),
      .i_halt           (halting),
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
      .i_rob_tail   (rob_tail),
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
      .i_abort_index(abort_index),
      .o_abort_hit  (adm_abort_hit),
      .i_freeze     (wr_abort),
      .i_halt       (halting),
      .o_busy       (adm_busy)
  );

  wfec_ctrl_err u_err (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_load_err_now(i_load_err_now),
      .i_hrd_err_now (i_hrd_err_now),
      .i_rd_err_resp (i_rd_err_resp),
      .i_out_err     (i_out_err),
      .i_out_resp    (i_out_resp),
      .i_out_parity  (i_out_parity),
      .i_hwr_err     (i_hwr_err),
      .i_hwr_resp    (i_hwr_resp),
      .i_hwr_parity  (i_hwr_parity),
      .o_load_err    (load_err),
      .o_load_detail (load_err_detail),
      .o_wb_err      (wb_err),
      .o_wb_code     (wb_err_code),
      .o_wb_detail   (wb_err_detail),
      .o_wb_same     (wb_err_same),
      .o_wb_client   (wb_err_client)
  );

  wfec_ctrl_seq #(
      .ROB_W (ROB_W),
      .HALVES(HALVES)
  ) u_seq (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_job_valid      (job_valid),
      .i_job            (job),
      .i_job_rob        (job_rob),
      .i_job_cycles     (job_cycles),
      .o_job_take       (job_take),
      .o_rec_valid      (seq_rec_valid),
      .o_rec_index      (seq_rec_index),
      .o_rec            (seq_rec),
      .i_abort          (wr_abort),
      .i_abort_index    (abort_index),
      .o_abort_hit      (seq_abort_hit),
      .i_freeze         (wr_abort),
      .i_wdog_limit     (wdog_limit),
      .o_hang           (seq_hang),
      .i_halt           (halting),
      .i_clear          (halt_done),
      .o_busy           (seq_busy),
      .o_draining       (seq_draining),
      .o_load_start     (o_load_start),
      .o_load_job       (o_load_job),
      .o_port_half      (o_port_half),
      .o_load_flush     (o_load_flush),
      .o_load_stop      (o_rd_stop),
      .i_load_done      (i_load_done),
      .i_load_result    (i_load_result),
      .i_load_err       (load_err),
      .i_load_err_detail(load_err_detail),
      .o_exec_start     (o_exec_start),
      .o_exec_job       (o_exec_job),
      .o_exec_half      (o_exec_half),
      .o_exec_flush     (o_exec_flush),
      .i_exec_done      (i_exec_done),
      .i_exec_result    (i_exec_result),
      .i_exec_parity    (i_exec_parity),
      .o_wb_start       (o_wb_start),
      .o_wb_job         (o_wb_job),
      .o_wb_flush       (o_wb_flush),
      .i_wb_done        (i_wb_done),
      .i_wb_result      (i_wb_result),
      .i_wb_parity      (i_wb_parity),
      .i_wb_err         (wb_err),
      .i_wb_err_code    (wb_err_code),
      .i_wb_err_detail  (wb_err_detail),
      .i_wb_err_same    (wb_err_same),
      .i_wb_err_client  (wb_err_client)
  );

  logic [1:0] unused_cpl_resp;
  assign unused_cpl_resp = i_cpl_resp;

`ifndef SYNTHESIS
  localparam int unsigned DESC_LSB = $clog2(DESC_BYTES);
  localparam int unsigned CPL_LSB = $clog2(CPL_BYTES);
  localparam int unsigned AGE_W = 8;
  localparam int unsigned ABORT_BOUND = 30;
  localparam int unsigned JOB_BOUND = 64;

  // cross-module invariants
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cpl_ok |-> cpl_tail != desc_head);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_cpl_req_valid |-> cpl_used < ring_size);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !halted |-> PTR_W'(rob_count) <= jobs_in_flight);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   pop |-> head_slot == ((cpl_tail + PTR_W'(rob_count)) & ptr_mask));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (halting || halted) |-> !fetch_issue);

  // ring positions counted at the ports
  logic [PTR_W-1:0] fetched_r, written_r, in_flight, written_used;
  logic [TAG_W-1:0] fetched_index, written_index;
  logic desc_issue, cpl_written, cpl_open, cpl_low_beat_r, cpl_resp_r;
  logic [AXI_AW-1:0] desc_slot_addr, cpl_slot_addr;
  cpl_t low_mask, low_expected;

  assign desc_issue = o_desc_req_valid && i_desc_req_ready;
  assign cpl_written = i_cpl_done && !i_cpl_err;
  assign in_flight = (fetched_r - written_r) & ptr_mask;
  assign written_used = (written_r - cpl_head) & ptr_mask;
  assign fetched_index = fetched_r[TAG_W-1:0] & index_mask;
  assign written_index = written_r[TAG_W-1:0] & index_mask;
  assign desc_slot_addr = desc_base + (AXI_AW'(fetched_index) << DESC_LSB);
  assign cpl_slot_addr = cpl_base + (AXI_AW'(written_index) << CPL_LSB);
  assign cpl_open = o_cpl_req_valid || o_cpl_beat_valid || cpl_resp_r;

  // index and phase of the record, the other fields masked
  always_comb begin
    low_mask = '0;
    low_mask.tag = '1;
    low_mask.phase = 1'b1;
    low_expected = '0;
    low_expected.tag = written_index;
    low_expected.phase = !written_r[ring_log2];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetched_r <= '0;
      written_r <= '0;
      cpl_low_beat_r <= 1'b1;
      cpl_resp_r <= 1'b0;
    end else begin
      if (wr_ring_size) begin
        fetched_r <= '0;
        written_r <= '0;
      end else begin
        if (desc_issue) fetched_r <= (fetched_r + PTR_W'(1)) & ptr_mask;
        if (cpl_written) written_r <= (written_r + PTR_W'(1)) & ptr_mask;
      end
      if (o_cpl_beat_valid && i_cpl_beat_ready) begin
        cpl_low_beat_r <= !cpl_low_beat_r;
        cpl_resp_r <= !cpl_low_beat_r;
      end
      if (i_cpl_done) cpl_resp_r <= 1'b0;
    end
  end

  // descriptors are read in ring order, completions written in the same order, one per job
  a_fetch_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_desc_req_valid |-> o_desc_req.addr == desc_slot_addr && in_flight < ring_size);
  a_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_flight <= ring_size);
  a_cpl_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_cpl_req_valid |-> o_cpl_req.addr == cpl_slot_addr &&
                   o_cpl_req.bytes == BYTES_W'(CPL_BYTES));
  a_cpl_fetched :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   cpl_open |-> in_flight != '0 && written_used < ring_size);
  a_cpl_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_cpl_beat_valid && cpl_low_beat_r |->
                   ($bits(
      cpl_t
  )'(o_cpl_beat) & low_mask) == low_expected);

  // cycles that wait on a bus client, a unit, the checker or firmware are not counted
  logic env_wait, count_ok, job_count, abort_count;
  logic abort_hit, abort_pend_r;
  logic [PTR_W-1:0] abort_ptr, abort_ptr_r;
  logic [AGE_W-1:0] abort_age_r, job_age_r;

  assign env_wait = fetch_busy || adm_busy || (o_cpl_req_valid && !i_cpl_req_ready) ||
      (o_cpl_beat_valid && !i_cpl_beat_ready) || (cpl_resp_r && !i_cpl_done);
  assign count_ok = in_flight != '0 && written_used < ring_size && !wr_abort && !halting &&
      !halted && !env_wait;
  assign job_count = count_ok && !seq_busy;
  assign abort_count = count_ok && !seq_draining && abort_pend_r && written_r == abort_ptr_r;
  assign abort_hit = wr_abort && !abort_miss;
  assign abort_ptr = (written_r +
                      PTR_W'((TAG_W'(abort_index) - written_r[TAG_W-1:0]) & index_mask))
      & ptr_mask;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || wr_ring_size || halting) begin
      abort_pend_r <= 1'b0;
      abort_ptr_r  <= '0;
      abort_age_r  <= '0;
      job_age_r    <= '0;
    end else begin
      if (cpl_written) job_age_r <= '0;
      else if (job_count) job_age_r <= job_age_r + AGE_W'(1);

      if (abort_pend_r && cpl_written && written_r == abort_ptr_r) begin
        abort_pend_r <= 1'b0;
      end else if (!abort_pend_r && abort_hit) begin
        abort_pend_r <= 1'b1;
        abort_ptr_r  <= abort_ptr;
        abort_age_r  <= '0;
      end else if (abort_count) begin
        abort_age_r <= abort_age_r + AGE_W'(1);
      end
    end
  end

  // an abort names a job in flight, and its record is written within the bound
  a_abort_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   abort_hit |-> ((abort_ptr - written_r) & ptr_mask) < in_flight);
  a_abort_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   abort_pend_r |-> abort_age_r < AGE_W'(ABORT_BOUND));
  a_job_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) job_age_r < AGE_W'(JOB_BOUND));

  // The controller takes write-back errors as they are found, so a decoder's write-back result
  // at its done is checked against them: a bus error reports the response that the DMA
  // captured for the output, and a parity group reported early is reported again.
  logic [WB_UNITS-1:0] wb_parity_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wb_parity_seen_r <= '0;
    end else begin
      for (int u = 0; u < WB_UNITS; u++) begin
        if (i_wb_done[u]) wb_parity_seen_r[u] <= 1'b0;
        else if (i_wb_parity[u] != '0) wb_parity_seen_r[u] <= 1'b1;
      end
    end
  end

  for (genvar u = 0; u < WB_UNITS; u++) begin : g_wb_check
    if (u != WB_RATEDM) begin : g_decoder
      a_wb_bus_detail :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
                       i_wb_done[u] && i_wb_result[u].err == ERR_BUS |->
                       i_out_err && i_wb_result[u].err_detail == {2'b00, i_out_resp, CLI_OUT});
    end
    a_wb_parity_kept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     i_wb_done[u] && (wb_parity_seen_r[u] || i_wb_parity[u] != '0) |->
                     i_wb_result[u].err == ERR_PARITY);
  end

  // an Execute unit's parity group reported early is reported again at its done
  logic [EXEC_UNITS-1:0] exec_parity_seen_r;
  logic [EXEC_UNITS-1:0][3:0] exec_group_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      exec_parity_seen_r <= '0;
      exec_group_r <= '0;
    end else begin
      for (int u = 0; u < EXEC_UNITS; u++) begin
        if (i_exec_done[u]) begin
          exec_parity_seen_r[u] <= 1'b0;
        end else if (i_exec_parity[u] != '0 && !exec_parity_seen_r[u]) begin
          exec_parity_seen_r[u] <= 1'b1;
          exec_group_r[u] <= i_exec_parity[u];
        end
      end
    end
  end

  for (genvar u = 0; u < EXEC_UNITS; u++) begin : g_exec_check
    a_exec_parity_kept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     i_exec_done[u] && exec_parity_seen_r[u] |->
                     i_exec_result[u].err == ERR_PARITY &&
                     i_exec_result[u].err_detail == 8'(exec_group_r[u]));
  end

  c_abort_miss :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) abort_miss);
  c_abort_done :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
                  abort_pend_r && cpl_written && written_r == abort_ptr_r);
`endif

endmodule

module wfec_ctrl_fv
  import wfec_pkg::*;
#(
    parameter int unsigned RING_LOG2   = 1,
    parameter int unsigned LATENCY     = 3,
    parameter int unsigned ABORT_BOUND = 30,
    parameter int unsigned JOB_BOUND   = 64
) (
    input logic i_clk,

    // firmware
    input logic              i_psel,
    input logic              i_penable,
    input logic              i_pwrite,
    input logic [APB_AW-1:0] i_paddr,
    input logic [APB_DW-1:0] i_pwdata,

    // bus clients
    input logic         i_desc_req_ready,
    input logic         i_desc_beat_valid,
    input dma_rd_beat_t i_desc_beat,
    input logic         i_cpl_req_ready,
    input logic         i_cpl_beat_ready,
    input logic         i_cpl_done,

    // stage units and checker
    input logic                                i_chk_done,
    input logic                                i_chk_ok,
    input logic          [           3:0]      i_chk_detail,
    input logic                                i_load_done,
    input stage_result_t                       i_load_result,
    input logic          [EXEC_UNITS-1:0]      i_exec_done,
    input stage_result_t [EXEC_UNITS-1:0]      i_exec_result,
    input logic          [EXEC_UNITS-1:0][3:0] i_exec_parity,
    input logic          [  WB_UNITS-1:0]      i_wb_done,
    input stage_result_t [  WB_UNITS-1:0]      i_wb_result,
    input logic          [  WB_UNITS-1:0][3:0] i_wb_parity,

    // error capture of the job clients, free
    input logic       i_load_err_now,
    input logic       i_hrd_err_now,
    input logic [1:0] i_rd_err_resp,
    input logic       i_out_err,
    input logic [1:0] i_out_resp,
    input logic       i_out_parity,
    input logic       i_hwr_err,
    input logic [1:0] i_hwr_resp,
    input logic       i_hwr_parity
);

  localparam int unsigned RING = 1 << RING_LOG2;
  localparam int unsigned P_W = RING_LOG2 + 1;
  localparam int unsigned AGE_W = 8;
  localparam int unsigned DESC_BEATS = DESC_BYTES / AXI_SW;
  localparam int unsigned DESC_LSB = $clog2(DESC_BYTES);
  localparam int unsigned CPL_LSB = $clog2(CPL_BYTES);
  localparam int unsigned UNITS = 1 + EXEC_UNITS + WB_UNITS + 1;
  localparam int unsigned CHK_UNIT = UNITS - 1;

  logic rst_n = 1'b0;

  logic [APB_DW-1:0] prdata;
  logic pready, pslverr, irq;
  logic desc_req_valid;
  dma_req_t desc_req;
  logic cpl_req_valid;
  dma_req_t cpl_req;
  logic cpl_beat_valid;
  logic [AXI_DW-1:0] cpl_beat;
  logic cpl_flush;
  logic chk_start;
  logic [K_W-1:0] chk_kn, chk_p0;
  logic [3:0][K_W-1:0] chk_q;
  logic load_start, port_half, load_flush, rd_stop;
  job_t load_job, exec_job, wb_job;
  logic [EXEC_UNITS-1:0] exec_start;
  logic exec_half, exec_flush;
  logic [WB_UNITS-1:0] wb_start;
  logic wb_flush;
  ram_group_e inject_group;

  wfec_ctrl u_ctrl (
      .i_clk            (i_clk),
      .i_rst_n          (rst_n),
      .i_psel           (i_psel),
      .i_penable        (i_penable),
      .i_pwrite         (i_pwrite),
      .i_paddr          (i_paddr),
      .i_pwdata         (i_pwdata),
      .i_pstrb          (4'b1111),
      .o_prdata         (prdata),
      .o_pready         (pready),
      .o_pslverr        (pslverr),
      .o_irq            (irq),
      .o_desc_req_valid (desc_req_valid),
      .o_desc_req       (desc_req),
      .i_desc_req_ready (i_desc_req_ready),
      .i_desc_beat_valid(i_desc_beat_valid),
      .i_desc_beat      (i_desc_beat),
      .o_cpl_req_valid  (cpl_req_valid),
      .o_cpl_req        (cpl_req),
      .i_cpl_req_ready  (i_cpl_req_ready),
      .o_cpl_beat_valid (cpl_beat_valid),
      .o_cpl_beat       (cpl_beat),
      .i_cpl_beat_ready (i_cpl_beat_ready),
      .i_cpl_done       (i_cpl_done),
      .i_cpl_err        (1'b0),
      .i_cpl_resp       (2'b00),
      .o_cpl_flush      (cpl_flush),
      .o_chk_start      (chk_start),
      .o_chk_kn         (chk_kn),
      .o_chk_p0         (chk_p0),
      .o_chk_q          (chk_q),
      .i_chk_done       (i_chk_done),
      .i_chk_ok         (i_chk_ok),
      .i_chk_detail     (i_chk_detail),
      .o_load_start     (load_start),
      .o_load_job       (load_job),
      .o_port_half      (port_half),
      .o_load_flush     (load_flush),
      .i_load_done      (i_load_done),
      .i_load_result    (i_load_result),
      .o_exec_start     (exec_start),
      .o_exec_job       (exec_job),
      .o_exec_half      (exec_half),
      .o_exec_flush     (exec_flush),
      .i_exec_done      (i_exec_done),
      .i_exec_result    (i_exec_result),
      .i_exec_parity    (i_exec_parity),
      .o_wb_start       (wb_start),
      .o_wb_job         (wb_job),
      .o_wb_flush       (wb_flush),
      .i_wb_done        (i_wb_done),
      .i_wb_result      (i_wb_result),
      .i_wb_parity      (i_wb_parity),
      .i_load_err_now   (i_load_err_now),
      .i_hrd_err_now    (i_hrd_err_now),
      .i_rd_err_resp    (i_rd_err_resp),
      .o_rd_stop        (rd_stop),
      .i_out_err        (i_out_err),
      .i_out_resp       (i_out_resp),
      .i_out_parity     (i_out_parity),
      .i_hwr_err        (i_hwr_err),
      .i_hwr_resp       (i_hwr_resp),
      .i_hwr_parity     (i_hwr_parity),
      .o_inject_group   (inject_group),
      .i_inject_taken   (1'b0)
  );

  always_ff @(posedge i_clk) rst_n <= 1'b1;

  logic [P_W-1:0] fetch_ptr_r, cpl_ptr_r, cpl_head_r, in_flight, cpl_used;
  logic [RING_LOG2-1:0] cpl_index;
  logic ring_space;

  // firmware writes
  logic access, accepted, configured_r;
  logic wr_ring_size, wr_cpl_head, wr_abort;
  logic [7:0] abort_index;

  assign access = i_psel && i_penable && pready;
  assign accepted = access && !pslverr;
  assign wr_ring_size = accepted && i_paddr == REG_RING_SIZE;
  assign wr_cpl_head = accepted && i_paddr == REG_CPL_HEAD;
  assign wr_abort = accepted && i_paddr == REG_ABORT;
  assign abort_index = i_pwdata[7:0];

  // an APB master holds its request from the setup phase through the access phase
  logic pwrite_r;
  logic [APB_AW-1:0] paddr_r;
  logic [APB_DW-1:0] pwdata_r;

  always_ff @(posedge i_clk) begin
    pwrite_r <= i_pwrite;
    paddr_r  <= i_paddr;
    pwdata_r <= i_pwdata;
  end

  always_comb begin
    if (i_psel && i_penable) begin
      assume (i_pwrite == pwrite_r && i_paddr == paddr_r && i_pwdata == pwdata_r);
    end
  end

  // the ring is sized once before anything else, bases stay 0, CPL_HEAD only moves over written records
  always_comb begin
    if (access) begin
      assume (i_pwrite);
      assume (i_paddr == REG_RING_SIZE || i_paddr == REG_CTRL || i_paddr == REG_DESC_TAIL ||
              i_paddr == REG_CPL_HEAD || i_paddr == REG_ABORT);
      assume ((i_paddr == REG_RING_SIZE) == !configured_r);
      if (i_paddr == REG_RING_SIZE) assume (i_pwdata == APB_DW'(RING_LOG2));
      if (i_paddr == REG_CPL_HEAD) assume (P_W'(i_pwdata) - cpl_head_r <= cpl_used);
    end
  end

  // unit answers: exactly one done per start, later than the start, within LATENCY cycles
  logic [UNITS-1:0] start_vec, done_vec, pend_r;
  logic [UNITS-1:0][AGE_W-1:0] wait_r;

  assign start_vec = {chk_start, wb_start, exec_start, load_start};
  assign done_vec  = {i_chk_done, i_wb_done, i_exec_done, i_load_done};

  always_comb begin
    for (int u = 0; u < UNITS; u++) begin
      if (!pend_r[u]) assume (!done_vec[u]);
      if (pend_r[u] && wait_r[u] >= AGE_W'(LATENCY - 1)) assume (done_vec[u]);
    end
    if (i_chk_done && !i_chk_ok) assume (i_chk_detail >= 4'd10 && i_chk_detail <= 4'd13);
    assume (i_load_result.err inside {ERR_NONE, ERR_BUS, ERR_PARITY});
    for (int u = 0; u < EXEC_UNITS; u++) begin
      assume (i_exec_result[u].err inside {ERR_NONE, ERR_BUS, ERR_PARITY});
    end
    for (int u = 0; u < WB_UNITS; u++) begin
      assume (i_wb_result[u].err inside {ERR_NONE, ERR_BUS, ERR_PARITY});
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      pend_r <= '0;
      wait_r <= '0;
    end else begin
      for (int u = 0; u < UNITS; u++) begin
        if (start_vec[u]) begin
          pend_r[u] <= 1'b1;
          wait_r[u] <= '0;
        end else if (done_vec[u]) begin
          pend_r[u] <= 1'b0;
        end else if (pend_r[u]) begin
          wait_r[u] <= wait_r[u] + AGE_W'(1);
        end
      end
    end
  end

  // descriptor client: ready and every beat within LATENCY cycles, beats in request order
  logic [2:0] desc_open_r;
  logic [1:0] desc_beat_r;
  logic [AGE_W-1:0] desc_req_wait_r, desc_beat_wait_r;
  logic desc_issue;

  assign desc_issue = desc_req_valid && i_desc_req_ready;

  always_comb begin
    if (desc_open_r == '0) assume (!i_desc_beat_valid);
    if (i_desc_beat_valid) assume (i_desc_beat.last == (desc_beat_r == 2'(DESC_BEATS - 1)));
    if (desc_req_valid && desc_req_wait_r >= AGE_W'(LATENCY - 1)) assume (i_desc_req_ready);
    if (desc_open_r != '0 && desc_beat_wait_r >= AGE_W'(LATENCY - 1)) assume (i_desc_beat_valid);
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      desc_open_r <= '0;
      desc_beat_r <= '0;
      desc_req_wait_r <= '0;
      desc_beat_wait_r <= '0;
    end else begin
      desc_open_r <= desc_open_r + 3'(desc_issue) - 3'(i_desc_beat_valid && i_desc_beat.last);
      if (i_desc_beat_valid) desc_beat_r <= desc_beat_r + 2'd1;
      desc_req_wait_r <= desc_req_valid && !i_desc_req_ready ? desc_req_wait_r + AGE_W'(1) : '0;
      desc_beat_wait_r <= desc_open_r != '0 && !i_desc_beat_valid ?
          desc_beat_wait_r + AGE_W'(1) : '0;
    end
  end

  // completion client: ready, beats and the OKAY response within LATENCY cycles
  logic [1:0] cpl_beats_r;
  logic [AGE_W-1:0] cpl_wait_r;
  logic cpl_stalled, cpl_written;

  assign cpl_stalled = (cpl_req_valid && !i_cpl_req_ready) ||
      (cpl_beat_valid && !i_cpl_beat_ready) || (cpl_beats_r == 2'd2 && !i_cpl_done);
  assign cpl_written = cpl_beats_r == 2'd2 && i_cpl_done;

  always_comb begin
    if (cpl_beats_r != 2'd2) assume (!i_cpl_done);
    if (cpl_wait_r >= AGE_W'(LATENCY - 1)) begin
      if (cpl_req_valid) assume (i_cpl_req_ready);
      if (cpl_beat_valid) assume (i_cpl_beat_ready);
      if (cpl_beats_r == 2'd2) assume (i_cpl_done);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      cpl_beats_r <= '0;
      cpl_wait_r  <= '0;
    end else begin
      if (cpl_beat_valid && i_cpl_beat_ready) cpl_beats_r <= cpl_beats_r + 2'd1;
      if (cpl_written) cpl_beats_r <= '0;
      cpl_wait_r <= cpl_stalled ? cpl_wait_r + AGE_W'(1) : '0;
    end
  end

  // ring pointers as seen on the buses
  assign in_flight  = fetch_ptr_r - cpl_ptr_r;
  assign cpl_used   = cpl_ptr_r - cpl_head_r;
  assign ring_space = cpl_used < P_W'(RING);
  assign cpl_index  = cpl_ptr_r[RING_LOG2-1:0];

  always_ff @(posedge i_clk) begin
    if (!rst_n || wr_ring_size) begin
      fetch_ptr_r <= '0;
      cpl_ptr_r <= '0;
      cpl_head_r <= '0;
      configured_r <= rst_n;
    end else begin
      if (desc_issue) fetch_ptr_r <= fetch_ptr_r + P_W'(1);
      if (cpl_written) cpl_ptr_r <= cpl_ptr_r + P_W'(1);
      if (wr_cpl_head) cpl_head_r <= i_pwdata[P_W-1:0];
    end
  end

  // abort of a job in flight, timed once it is the oldest and the ring has space
  logic abort_hit;
  logic [P_W-1:0] abort_ptr;
  logic abort_pend_r;
  logic [P_W-1:0] abort_ptr_r;
  logic [AGE_W-1:0] abort_age_r, job_age_r;
  logic counting;

  always_comb begin
    abort_hit = 1'b0;
    abort_ptr = '0;
    for (int k = 0; k < RING; k++) begin
      if (P_W'(k) < in_flight && 8'((cpl_ptr_r + P_W'(k)) & P_W'(RING - 1)) == abort_index) begin
        abort_hit = 1'b1;
        abort_ptr = cpl_ptr_r + P_W'(k);
      end
    end
  end

  // cycles with an ABORT write are not counted, because each one freezes admission and step moves
  assign counting = in_flight != '0 && ring_space && !wr_abort;

  always_ff @(posedge i_clk) begin
    if (!rst_n || wr_ring_size) begin
      abort_pend_r <= 1'b0;
      abort_ptr_r  <= '0;
      abort_age_r  <= '0;
      job_age_r    <= '0;
    end else begin
      if (cpl_written) job_age_r <= '0;
      else if (counting) job_age_r <= job_age_r + AGE_W'(1);

      if (abort_pend_r && cpl_written && cpl_ptr_r == abort_ptr_r) begin
        abort_pend_r <= 1'b0;
      end else if (!abort_pend_r && wr_abort && abort_hit &&
                   !(cpl_written && cpl_ptr_r == abort_ptr)) begin
        abort_pend_r <= 1'b1;
        abort_ptr_r  <= abort_ptr;
        abort_age_r  <= '0;
      end else if (abort_pend_r && cpl_ptr_r == abort_ptr_r && counting) begin
        abort_age_r <= abort_age_r + AGE_W'(1);
      end
    end
  end

  // fetch and completion order, unbounded
  always_ff @(posedge i_clk) begin
    if (rst_n) begin
      assert (cpl_used <= P_W'(RING));
      assert (!cpl_flush);
      if (desc_req_valid) begin
        assert (desc_req.addr == AXI_AW'(fetch_ptr_r[RING_LOG2-1:0]) << DESC_LSB);
        assert (desc_req.bytes == BYTES_W'(DESC_BYTES));
      end
      if (cpl_req_valid || cpl_beat_valid || cpl_beats_r != '0) begin
        assert (ring_space);
      end
      if (cpl_req_valid) begin
        assert (cpl_req.addr == AXI_AW'(cpl_index) << CPL_LSB);
        assert (cpl_req.bytes == BYTES_W'(CPL_BYTES));
      end
      if (cpl_beat_valid && cpl_beats_r == 2'd0) begin
        assert (cpl_beat[31] == !cpl_ptr_r[RING_LOG2]);
      end
      assert ((start_vec & pend_r) == '0);
    end
  end

  // one record per fetched job, and the bounds
`ifndef WFEC_FV_PROVE
  always_ff @(posedge i_clk) begin
    if (rst_n) begin
      assert (in_flight <= P_W'(RING));
      if (desc_req_valid) assert (in_flight < P_W'(RING));
      if (cpl_req_valid || cpl_beat_valid || cpl_beats_r != '0) assert (in_flight != '0);
      if (cpl_beat_valid && cpl_beats_r == 2'd0) assert (cpl_beat[7:0] == 8'(cpl_index));
      assert (job_age_r < AGE_W'(JOB_BOUND));
      assert (!abort_pend_r || abort_age_r < AGE_W'(ABORT_BOUND));
    end
  end
`endif

  always_ff @(posedge i_clk) begin
    if (rst_n) begin
      cover (cpl_written && cpl_ptr_r == P_W'(RING));
      cover (cpl_written && abort_pend_r && cpl_ptr_r == abort_ptr_r);
    end
  end

endmodule

module wfec_iter
  import wfec_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // load step of any job
    input logic i_load_start,

    // execute step
    input  logic                i_start,
    input  job_t                i_job,
    input  logic                i_flush,
    output logic                o_done,
    output stage_result_t       o_result,
    output logic          [3:0] o_parity_group,

    // write-back step
    input  logic                i_wb_start,
    input  job_t                i_wb_job,
    input  logic                i_wb_flush,
    output logic                o_wb_done,
    output stage_result_t       o_wb_result,
    output logic          [3:0] o_wb_parity_group,

    // llr buffer, execute side
    output llr_port_req_t o_buf_req,
    input  llr_port_rsp_t i_buf_rsp,

    // interleaver
    output logic                         o_gen_start,
    output logic                         o_gen_interleaved,
    output logic      [M_W-1:0]          o_gen_m,
    output logic      [K_W-1:0]          o_gen_kn,
    output logic      [K_W-1:0]          o_gen_p0,
    output logic      [    3:0][K_W-1:0] o_gen_q,
    input  logic                         i_gen_valid,
    input  step_tag_t                    i_gen_tag,
    input  logic                         i_gen_last,
    output logic                         o_gen_ready,

    // map processors
    output logic                o_hi_start,
    output logic                o_hi_dec,
    output logic                o_hi_first,
    output logic      [M_W-1:0] o_hi_m,
    output logic                o_siso_flush,
    input  logic                i_hi_done,
    output logic                o_step_valid,
    output siso_in_t            o_step,
    output step_tag_t           o_step_tag,
    input  logic                i_out_valid,
    input  siso_out_t           i_out,
    input  step_tag_t           i_out_tag,
    input  logic                i_siso_parity_err,

    // output write stream
    output logic                  o_out_req_valid,
    output dma_req_t              o_out_req,
    input  logic                  i_out_req_ready,
    output logic                  o_out_beat_valid,
    output logic     [AXI_DW-1:0] o_out_beat,
    input  logic                  i_out_beat_ready,
    input  logic                  i_out_done,
    input  logic                  i_out_err,
    input  logic     [       1:0] i_out_resp,
    input  logic                  i_out_parity,
    output logic                  o_out_flush,

    input  ram_group_e i_inject_group,
    output logic       o_inject_taken
);

  localparam int unsigned HD_BUFS = 3;
  localparam int unsigned BUF_W = 2;
  localparam int unsigned LO_W = $clog2(WORD_ENTRIES);

  typedef logic [WORD_ENTRIES-1:0][LANES-1:0] hd_word_t;

  iter_state_e state_r, state_nxt;
  logic [HI_W-1:0] hi_r, hi_nxt;
  logic [HI_W-1:0] hi_last_r;
  logic hi_active_r;
  logic gen_active_r;
  logic [ADDR_W-1:0] step_r;
  stage_result_t result_r, result_nxt;
  logic [3:0] err_group_r, err_group_nxt;
  logic siso_flush_r;
  logic decoder;

  // job fields
  logic [M_W-1:0] m_r;
  logic [K_W-1:0] kn_r;
  logic [4:0] filler_r;
  logic [K_W-1:0] p0_r;
  logic [3:0][K_W-1:0] q_r;
  logic stop_r;
  logic crc_on_r;

  // hard-decision buffers: two for the running job, one held for write-back, which the
  // write-back in progress reads from wb_buf_r
  logic [BUF_W-1:0] buf_odd_r;
  logic [BUF_W-1:0] buf_even_r;
  logic [BUF_W-1:0] held_r;
  logic [BUF_W-1:0] wb_buf_r;
  logic [BUF_W-1:0] crc_buf_r;
  logic [BUF_W-1:0] write_buf;
  logic pack_busy;

  // crc passes
  logic crc_start;
  logic crc_busy;
  logic crc_done;
  logic crc_ok;
  logic crc_parity_err;
  logic crc_rd_en;
  logic [WADDR_W-1:0] crc_rd_addr;
  logic crc_last_r;

  logic step_fire;
  logic abort;
  logic parity_err_any;
  logic [3:0] err_group_now;

  assign decoder   = !hi_r[0];
  assign write_buf = hi_r[0] ? buf_odd_r : buf_even_r;
  assign step_fire = (state_r == IT_RUN) && gen_active_r && i_gen_valid;

  // parity errors, the lowest group wins within one cycle
  logic [RAM_RD_LAT:0] read_valid_r;
  logic err_sys_r;
  logic err_p1_r;
  logic err_p2_r;
  logic err_extr_r;
  logic err_siso_r;
  logic err_hard_r;
  logic busy;

  assign busy = !(state_r inside {IT_IDLE, IT_DONE});

  always_comb begin
    err_group_now = '0;
    if (err_sys_r) err_group_now = 4'(GRP_LLR_SYS);
    else if (err_p1_r) err_group_now = 4'(GRP_LLR_P1);
    else if (err_p2_r) err_group_now = 4'(GRP_LLR_P2);
    else if (err_extr_r) err_group_now = 4'(GRP_EXTR);
    else if (err_siso_r) err_group_now = 4'(GRP_BOUNDARY);
    else if (err_hard_r) err_group_now = 4'(GRP_HARD);
  end

  assign parity_err_any = (err_group_now != '0);
  assign abort = busy && state_r != IT_DRAIN && (parity_err_any || i_flush);

  // sequencer
  always_comb begin
    state_nxt     = state_r;
    hi_nxt        = hi_r;
    result_nxt    = result_r;
    err_group_nxt = err_group_r;
    crc_start     = 1'b0;
    o_hi_start    = 1'b0;

    case (state_r)
      IT_IDLE: begin
        hi_nxt        = HI_W'(1);
        err_group_nxt = '0;
        if (i_start) state_nxt = IT_HI_START;
      end

      IT_HI_START: begin
        o_hi_start = 1'b1;
        state_nxt  = IT_RUN;
      end

      IT_RUN: begin
        if (i_hi_done) state_nxt = IT_HI_END;
      end

      // pass h-1 must end before pass h starts, it also frees the buffer h+1 writes
      IT_HI_END: begin
        if (!crc_busy) begin
          crc_start = 1'b1;
          if (hi_r == hi_last_r || (stop_r && hi_r >= HI_W'(2) && crc_last_r)) begin
            state_nxt = IT_CRC_WAIT;
          end else begin
            hi_nxt    = hi_r + HI_W'(1);
            state_nxt = IT_HI_START;
          end
        end
      end

      IT_CRC_WAIT: begin
        if (crc_done) begin
          if (stop_r && crc_last_r && crc_ok) begin
            result_nxt             = '0;
            result_nxt.iters_used  = hi_r;
            result_nxt.crc_checked = 1'b1;
            result_nxt.crc_ok      = 1'b1;
            state_nxt              = IT_DONE;
          end else if (hi_r == hi_last_r) begin
            result_nxt             = '0;
            result_nxt.iters_used  = hi_r;
            result_nxt.crc_checked = crc_on_r;
            result_nxt.crc_ok      = crc_on_r && crc_ok;
            state_nxt              = IT_DONE;
          end else begin
            hi_nxt    = hi_r + HI_W'(1);
            state_nxt = IT_HI_START;
          end
        end
      end

      IT_DRAIN: begin
        result_nxt            = '0;
        result_nxt.err        = (err_group_r != '0) ? ERR_PARITY : ERR_NONE;
        result_nxt.err_detail = 8'(err_group_r);
        if (!gen_active_r && read_valid_r == '0) state_nxt = IT_DONE;
      end

      IT_DONE: state_nxt = IT_IDLE;

      default: state_nxt = IT_IDLE;
    endcase

    if (abort) begin
      err_group_nxt = err_group_now;
      state_nxt     = IT_DRAIN;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= IT_IDLE;
      hi_r         <= '0;
      result_r     <= '0;
      err_group_r  <= '0;
      hi_active_r  <= 1'b0;
      siso_flush_r <= 1'b0;
    end else begin
      state_r      <= state_nxt;
      hi_r         <= hi_nxt;
      result_r     <= result_nxt;
      err_group_r  <= err_group_nxt;
      siso_flush_r <= abort && (hi_active_r || o_hi_start);
      if (o_hi_start) hi_active_r <= 1'b1;
      else if (i_hi_done || abort) hi_active_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start && state_r == IT_IDLE) begin
      m_r       <= i_job.m;
      kn_r      <= i_job.kn;
      filler_r  <= i_job.filler;
      p0_r      <= i_job.p0;
      q_r       <= i_job.q;
      stop_r    <= i_job.stop_on_crc;
      crc_on_r  <= (i_job.crc_len != CRC_NONE);
      hi_last_r <= {i_job.max_iter, 1'b0};
    end
  end

  // result of the last finished pass
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      crc_last_r <= 1'b0;
    end else if (state_r == IT_IDLE) begin
      crc_last_r <= 1'b0;
    end else if (crc_done) begin
      crc_last_r <= crc_ok;
    end
  end

  // buffer allocation
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r     <= BUF_W'(2);
      buf_odd_r  <= BUF_W'(0);
      buf_even_r <= BUF_W'(1);
      wb_buf_r   <= BUF_W'(2);
      crc_buf_r  <= BUF_W'(0);
    end else begin
      if (i_start && state_r == IT_IDLE) begin
        buf_odd_r  <= (held_r == BUF_W'(0)) ? BUF_W'(1) : BUF_W'(0);
        buf_even_r <= (held_r == BUF_W'(2)) ? BUF_W'(1) : BUF_W'(2);
      end
      // A job stopped while it waits for its write-back leaves held_r naming a buffer that no
      // one reads. A load that starts while a write-back runs shows that only the write-back's
      // job is left of the older ones, since the two jobs in flight fill both LLR halves.
      if (state_nxt == IT_DONE && state_r != IT_DRAIN) held_r <= write_buf;
      else if (i_load_start && pack_busy) held_r <= wb_buf_r;
      if (i_wb_start) wb_buf_r <= held_r;
      if (crc_start) crc_buf_r <= write_buf;
    end
  end

  // arp stream, drained to its last step on an abort
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gen_active_r <= 1'b0;
    end else if (o_hi_start) begin
      gen_active_r <= 1'b1;
    end else if (gen_active_r && i_gen_valid && o_gen_ready && i_gen_last) begin
      gen_active_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_hi_start) begin
      step_r <= '0;
    end else if (step_fire) begin
      step_r <= step_r + ADDR_W'(1);
    end
  end

  assign o_gen_start       = o_hi_start;
  assign o_gen_interleaved = decoder;
  assign o_gen_m           = m_r;
  assign o_gen_kn          = kn_r;
  assign o_gen_p0          = p0_r;
  assign o_gen_q           = q_r;
  assign o_gen_ready       = gen_active_r && (state_r inside {IT_RUN, IT_DRAIN});

  assign o_hi_dec          = decoder;
  assign o_hi_first        = (hi_r <= HI_W'(2));
  assign o_hi_m            = m_r;
  assign o_siso_flush      = siso_flush_r;

  // step reads and siso results
  logic [RAM_RD_LAT-1:0] pipe_valid;
  logic hard_we;
  logic [ADDR_W-1:0] hard_addr;
  logic [LANES-1:0] hard_bank;
  logic inject_hard;

  wfec_iter_step u_step (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_step_fire   (step_fire),
      .i_decoder     (decoder),
      .i_first_pass  (hi_r == HI_W'(1)),
      .i_step        (step_r),
      .i_gen_tag     (i_gen_tag),
      .i_accept      (state_r == IT_RUN && !abort),
      .i_filler      (filler_r),
      .o_read_valid  (read_valid_r),
      .o_pipe_valid  (pipe_valid),
      .o_buf_req     (o_buf_req),
      .i_buf_rsp     (i_buf_rsp),
      .o_step_valid  (o_step_valid),
      .o_step        (o_step),
      .o_step_tag    (o_step_tag),
      .i_out_valid   (i_out_valid),
      .i_out         (i_out),
      .i_out_tag     (i_out_tag),
      .o_err_sys     (err_sys_r),
      .o_err_p1      (err_p1_r),
      .o_err_p2      (err_p2_r),
      .o_err_extr    (err_extr_r),
      .o_hard_we     (hard_we),
      .o_hard_addr   (hard_addr),
      .o_hard_bank   (hard_bank),
      .o_inject_hard (inject_hard),
      .i_inject_group(i_inject_group),
      .o_inject_taken(o_inject_taken)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_siso_r <= 1'b0;
      err_hard_r <= 1'b0;
    end else begin
      err_siso_r <= busy && i_siso_parity_err;
      err_hard_r <= crc_parity_err;
    end
  end

  // hard-decision buffers, unit a mod 8 of word a div 8, bit per bank
  logic pack_rd_en;
  logic [WADDR_W-1:0] pack_rd_addr;
  logic [HD_BUFS-1:0] hd_en;
  logic [HD_BUFS-1:0] hd_we;
  logic [HD_BUFS-1:0] hd_inject;
  logic [HD_BUFS-1:0][WADDR_W-1:0] hd_addr;
  hd_word_t [HD_BUFS-1:0] hd_rdata;
  logic [HD_BUFS-1:0][WORD_ENTRIES-1:0] hd_rerr;
  logic [WADDR_W-1:0] hard_waddr;
  logic [WORD_ENTRIES-1:0] hard_wmask;
  hd_word_t hard_wdata;

  assign hard_waddr = WADDR_W'(hard_addr >> LO_W);
  assign hard_wmask = WORD_ENTRIES'(1) << hard_addr[LO_W-1:0];
  assign hard_wdata = {WORD_ENTRIES{hard_bank}};

  always_comb begin
    for (int b = 0; b < HD_BUFS; b++) begin
      hd_we[b]     = hard_we && write_buf == BUF_W'(b);
      hd_inject[b] = inject_hard && write_buf == BUF_W'(b);
      hd_en[b]     = hd_we[b];
      hd_addr[b]   = hard_waddr;
      if (!hd_we[b] && crc_rd_en && crc_buf_r == BUF_W'(b)) begin
        hd_en[b]   = 1'b1;
        hd_addr[b] = crc_rd_addr;
      end else if (!hd_we[b] && pack_rd_en && wb_buf_r == BUF_W'(b)) begin
        hd_en[b]   = 1'b1;
        hd_addr[b] = pack_rd_addr;
      end
    end
  end

  for (genvar b = 0; b < HD_BUFS; b++) begin : g_hd
    wfec_ram_sp #(
        .DEPTH (LLR_WORDS),
        .UNITS (WORD_ENTRIES),
        .UNIT_W(LANES)
    ) u_hd_ram (
        .i_clk   (i_clk),
        .i_rst_n (i_rst_n),
        .i_en    (hd_en[b]),
        .i_we    (hd_we[b]),
        .i_addr  (hd_addr[b]),
        .i_wmask (hard_wmask),
        .i_wdata (hard_wdata),
        .i_inject(hd_inject[b]),
        .o_rdata (hd_rdata[b]),
        .o_rerr  (hd_rerr[b])
    );
  end

  // crc of each half-iteration's decisions, during the next one
  wfec_iter_crc u_crc (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_clear     (state_r == IT_DRAIN),
      .i_job_start (i_start && state_r == IT_IDLE),
      .i_crc_len   (i_job.crc_len),
      .i_poly      (i_job.crc_poly),
      .i_m         (i_job.m),
      .i_k         (i_job.k),
      .i_pass_start(crc_start),
      .o_busy      (crc_busy),
      .o_rd_en     (crc_rd_en),
      .o_rd_addr   (crc_rd_addr),
      .i_rd_data   (hd_rdata[crc_buf_r]),
      .i_rd_err    (hd_rerr[crc_buf_r]),
      .o_pass_done (crc_done),
      .o_pass_ok   (crc_ok),
      .o_parity_err(crc_parity_err)
  );

  wfec_iter_pack u_pack (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_start         (i_wb_start),
      .i_job           (i_wb_job),
      .i_flush         (i_wb_flush),
      .o_done          (o_wb_done),
      .o_result        (o_wb_result),
      .o_busy          (pack_busy),
      .o_parity_group  (o_wb_parity_group),
      .o_rd_en         (pack_rd_en),
      .o_rd_addr       (pack_rd_addr),
      .i_rd_data       (hd_rdata[wb_buf_r]),
      .i_rd_err        (hd_rerr[wb_buf_r]),
      .o_out_req_valid (o_out_req_valid),
      .o_out_req       (o_out_req),
      .i_out_req_ready (i_out_req_ready),
      .o_out_beat_valid(o_out_beat_valid),
      .o_out_beat      (o_out_beat),
      .i_out_beat_ready(i_out_beat_ready),
      .i_out_done      (i_out_done),
      .i_out_err       (i_out_err),
      .i_out_resp      (i_out_resp),
      .i_out_parity    (i_out_parity),
      .o_out_flush     (o_out_flush)
  );

  assign o_done = (state_r == IT_DONE);
  assign o_result = o_done ? result_r : '0;

  // The group is shown while the stream drains, well ahead of the done, so that the controller
  // can stop the job in the cycle the error is known.
  assign o_parity_group = (state_r == IT_DRAIN) ? err_group_r : '0;

  logic unused_inputs;
  assign unused_inputs = ^i_job;

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == IT_IDLE);
  // a new job needs both unheld buffers, so the write-back two jobs back must be over
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_start |-> !pack_busy || wb_buf_r == held_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wb_start |-> !pack_busy);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   pack_busy && busy |-> wb_buf_r != buf_odd_r && wb_buf_r != buf_even_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   crc_rd_en |-> !(hard_we && write_buf == crc_buf_r));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_hi_start |-> !hard_we && !gen_active_r && pipe_valid == '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_out_valid && state_r == IT_RUN |-> 32'(i_out_tag.addr) < 32'(m_r));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   step_fire |-> 32'(i_gen_tag.addr) < 32'(m_r) && 32'(step_r) < 32'(m_r));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   step_fire |-> i_gen_last == (32'(step_r) == 32'(m_r) - 1));
`endif

endmodule

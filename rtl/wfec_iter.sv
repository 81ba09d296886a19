module wfec_iter
  import wfec_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // execute step
    input  logic          i_start,
    input  job_t          i_job,
    input  logic          i_flush,
    output logic          o_done,
    output stage_result_t o_result,

    // write-back step
    input  logic          i_wb_start,
    input  job_t          i_wb_job,
    input  logic          i_wb_flush,
    output logic          o_wb_done,
    output stage_result_t o_wb_result,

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

  // hard-decision buffers: two for the running job, one held for write-back
  logic [BUF_W-1:0] buf_odd_r;
  logic [BUF_W-1:0] buf_even_r;
  logic [BUF_W-1:0] held_r;
  logic [BUF_W-1:0] wb_buf_r;
  logic [BUF_W-1:0] crc_buf_r;
  logic [BUF_W-1:0] write_buf;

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
      if (state_nxt == IT_DONE && state_r != IT_DRAIN) held_r <= write_buf;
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

  // step reads: sys and extrinsic at the tag address, parity at the step
  logic [ADDR_W-1:0] gen_addr;
  logic read_extr;

  assign gen_addr  = i_gen_tag.addr;
  assign read_extr = step_fire && (hi_r != HI_W'(1));

  always_comb begin
    o_buf_req = '0;
    o_buf_req[RAM_SYS].en = step_fire;
    o_buf_req[RAM_SYS].addr = (step_fire) ? WADDR_W'(gen_addr >> LO_W) : '0;
    o_buf_req[RAM_P1].en = step_fire && !decoder;
    o_buf_req[RAM_P1].addr = (step_fire && !decoder) ? WADDR_W'(step_r >> LO_W) : '0;
    o_buf_req[RAM_P2].en = step_fire && decoder;
    o_buf_req[RAM_P2].addr = (step_fire && decoder) ? WADDR_W'(step_r >> LO_W) : '0;
  end

  logic [RAM_RD_LAT-1:0] pipe_valid_r;
  logic [RAM_RD_LAT-1:0] pipe_extr_r;
  step_tag_t [RAM_RD_LAT-1:0] pipe_tag_r;
  logic [RAM_RD_LAT-1:0][LO_W-1:0] pipe_step_lo_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pipe_valid_r <= '0;
    end else begin
      pipe_valid_r <= {pipe_valid_r[RAM_RD_LAT-2:0], step_fire};
    end
  end

  always_ff @(posedge i_clk) begin
    pipe_extr_r    <= {pipe_extr_r[RAM_RD_LAT-2:0], read_extr};
    pipe_tag_r     <= {pipe_tag_r[RAM_RD_LAT-2:0], i_gen_tag};
    pipe_step_lo_r <= {pipe_step_lo_r[RAM_RD_LAT-2:0], step_r[LO_W-1:0]};
  end

  // extrinsic RAM, one unit per bank
  logic extr_we;
  logic [ADDR_W-1:0] extr_waddr;
  logic [LANES-1:0][EXT_W-1:0] extr_wdata;
  logic [LANES-1:0][EXT_W-1:0] extr_rdata;
  logic [LANES-1:0] extr_rerr;
  logic inject_extr;

  wfec_ram_2p #(
      .DEPTH (MMAX),
      .UNITS (LANES),
      .UNIT_W(EXT_W)
  ) u_extr_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (extr_we),
      .i_waddr(extr_waddr),
      .i_wmask('1),
      .i_wdata(extr_wdata),
      .i_inject(inject_extr),
      .i_re   (read_extr),
      .i_raddr(gen_addr),
      .o_rdata(extr_rdata),
      .o_rerr (extr_rerr)
  );

  // read crossbar, lane s takes bank[s] of the sys and extrinsic words
  llr_rsp_t par_rsp;
  step_tag_t data_tag;
  logic [LO_W-1:0] data_addr_lo;
  logic [LO_W-1:0] data_step_lo;
  logic data_valid;
  logic data_extr;
  siso_in_t step_nxt;
  logic sys_err;
  logic par_err;
  logic extr_err;

  assign data_valid   = pipe_valid_r[RAM_RD_LAT-1];
  assign data_extr    = pipe_extr_r[RAM_RD_LAT-1];
  assign data_tag     = pipe_tag_r[RAM_RD_LAT-1];
  assign data_addr_lo = data_tag.addr[LO_W-1:0];
  assign data_step_lo = pipe_step_lo_r[RAM_RD_LAT-1];
  assign par_rsp      = decoder ? i_buf_rsp[RAM_P2] : i_buf_rsp[RAM_P1];

  always_comb begin
    sys_err  = 1'b0;
    par_err  = 1'b0;
    extr_err = 1'b0;
    for (int s = 0; s < LANES; s++) begin
      step_nxt.sys[s] = i_buf_rsp[RAM_SYS].rdata[{data_tag.bank[s], data_addr_lo}];
      step_nxt.par[s] = par_rsp.rdata[{2'(s), data_step_lo}];
      step_nxt.apri[s] = data_extr ? extr_rdata[data_tag.bank[s]] : '0;
      sys_err = sys_err | i_buf_rsp[RAM_SYS].rerr[{data_tag.bank[s], data_addr_lo}];
      par_err = par_err | par_rsp.rerr[{2'(s), data_step_lo}];
      extr_err = extr_err | (data_extr && extr_rerr[s]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_step_valid <= 1'b0;
      read_valid_r <= '0;
      err_sys_r    <= 1'b0;
      err_p1_r     <= 1'b0;
      err_p2_r     <= 1'b0;
      err_extr_r   <= 1'b0;
      err_siso_r   <= 1'b0;
      err_hard_r   <= 1'b0;
    end else begin
      o_step_valid <= data_valid && state_r == IT_RUN && !abort;
      read_valid_r <= {pipe_valid_r, step_fire};
      err_sys_r    <= data_valid && sys_err;
      err_p1_r     <= data_valid && par_err && !decoder;
      err_p2_r     <= data_valid && par_err && decoder;
      err_extr_r   <= data_valid && extr_err;
      err_siso_r   <= busy && i_siso_parity_err;
      err_hard_r   <= crc_parity_err;
    end
  end

  always_ff @(posedge i_clk) begin
    o_step     <= step_nxt;
    o_step_tag <= data_tag;
  end

  // siso results, registered before the inverse crossbar
  logic out_valid_r;
  siso_out_t out_r;
  step_tag_t out_tag_r;
  logic out_filler;
  logic [LANES-1:0] hard_bank;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else begin
      out_valid_r <= i_out_valid && state_r == IT_RUN && !abort;
    end
  end

  always_ff @(posedge i_clk) begin
    out_r     <= i_out;
    out_tag_r <= i_out_tag;
  end

  // filler, bank 0 below F
  assign out_filler = (out_tag_r.addr < ADDR_W'(filler_r));

  always_comb begin
    extr_wdata = '0;
    hard_bank  = '0;
    for (int b = 0; b < LANES; b++) begin
      for (int s = 0; s < LANES; s++) begin
        if (out_tag_r.bank[s] == 2'(b)) begin
          extr_wdata[b] = extr_wdata[b] | out_r.extr[s];
          hard_bank[b]  = hard_bank[b] | out_r.hard[s];
        end
      end
    end
    if (out_filler) begin
      extr_wdata[0] = EXT_MAX;
      hard_bank[0]  = 1'b0;
    end
  end

  assign extr_we    = out_valid_r;
  assign extr_waddr = out_tag_r.addr;

  // parity injection, one write access only
  logic inject_armed_r;
  logic inject_hard;
  logic hard_we;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inject_armed_r <= 1'b1;
    end else begin
      inject_armed_r <= !o_inject_taken;
    end
  end

  assign hard_we        = out_valid_r;
  assign inject_extr    = extr_we && inject_armed_r && i_inject_group == GRP_EXTR;
  assign inject_hard    = hard_we && inject_armed_r && i_inject_group == GRP_HARD;
  assign o_inject_taken = inject_extr || inject_hard;

  // hard-decision buffers, unit a mod 8 of word a div 8, bit per bank
  logic pack_rd_en;
  logic [WADDR_W-1:0] pack_rd_addr;
  logic pack_busy;
  logic [HD_BUFS-1:0] hd_en;
  logic [HD_BUFS-1:0] hd_we;
  logic [HD_BUFS-1:0] hd_inject;
  logic [HD_BUFS-1:0][WADDR_W-1:0] hd_addr;
  hd_word_t [HD_BUFS-1:0] hd_rdata;
  logic [HD_BUFS-1:0][WORD_ENTRIES-1:0] hd_rerr;
  logic [WADDR_W-1:0] hard_waddr;
  logic [WORD_ENTRIES-1:0] hard_wmask;
  hd_word_t hard_wdata;

  assign hard_waddr = WADDR_W'(out_tag_r.addr >> LO_W);
  assign hard_wmask = WORD_ENTRIES'(1) << out_tag_r.addr[LO_W-1:0];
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
      .o_out_flush     (o_out_flush)
  );

  assign o_done   = (state_r == IT_DONE);
  assign o_result = o_done ? result_r : '0;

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
                   o_hi_start |-> !out_valid_r && !gen_active_r && pipe_valid_r == '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_out_valid && state_r == IT_RUN |-> 32'(i_out_tag.addr) < 32'(m_r));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   step_fire |-> 32'(gen_addr) < 32'(m_r) && 32'(step_r) < 32'(m_r));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   step_fire |-> i_gen_last == (32'(step_r) == 32'(m_r) - 1));
`endif

endmodule

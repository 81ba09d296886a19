module wfec_vit
  import wfec_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // execute step
    input  logic                i_start,
    input  job_t                i_job,
    input  logic                i_flush,
    output logic                o_done,
    output stage_result_t       o_result,
    output logic          [3:0] o_parity_group,

    // write-back step
    input  logic          i_wb_start,
    input  job_t          i_wb_job,
    input  logic          i_wb_flush,
    output logic          o_wb_done,
    output stage_result_t o_wb_result,

    // llr buffer, execute side
    output llr_port_req_t o_buf_req,
    input  llr_port_rsp_t i_buf_rsp,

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

  localparam int unsigned STATE_W = $clog2(CC_STATES);
  localparam int unsigned GROUPS = CC_STATES / CC_ACS;
  localparam int unsigned GROUP_W = $clog2(GROUPS);
  localparam int unsigned DEC_W = CC_ACS;
  localparam int unsigned DEC_BIT_W = $clog2(DEC_W);
  localparam int unsigned STEP_W = $clog2(CC_KMAX);
  localparam int unsigned SURV_DEPTH = CC_KMAX * GROUPS;
  localparam int unsigned SURV_AW = $clog2(SURV_DEPTH);
  localparam int unsigned LO_W = $clog2(WORD_ENTRIES);
  localparam int unsigned ENTRY_W = $clog2(LLR_ENTRIES);
  localparam int unsigned OUT_BUFS = 2;
  localparam logic [GROUP_W-1:0] LAST_GROUP = GROUP_W'(GROUPS - 1);

  typedef logic [STATE_W-1:0] state_t;

  vit_state_e state_r, state_nxt;
  logic [GROUP_W-1:0] group_r, group_nxt;
  logic [STEP_W-1:0] step_r, step_nxt;
  logic [HI_W-1:0] pass_r, pass_nxt;
  logic first_step_r, first_step_nxt;
  logic feeding_r, feeding_nxt;
  logic tb_ok_r, tb_ok_nxt;
  state_t end_state_r, end_state_nxt;
  stage_result_t result_r, result_nxt;

  // job fields
  logic [STEP_W-1:0] last_step_r;
  logic [3:0] max_iter_r;
  logic rate3_r;
  logic [2:0][STATE_W:0] gen_r;
  logic clear_r;

  logic busy;
  logic fault;
  logic abort;
  logic llr_err;
  logic [3:0] llr_err_group;
  logic surv_err;
  logic acs_run;
  logic acs_en;
  logic fetch;
  logic [STEP_W-1:0] fetch_step;

  // search results
  logic best_done;
  state_t best_state;
  logic best_bites;
  logic bite_any;
  state_t bite_state;

  // traceback
  logic [STEP_W:0] rd_count_r;
  logic [STEP_W-1:0] rd_step_r;
  logic [STEP_W-1:0] proc_step_r;
  state_t tb_state_r;
  logic tb_read;
  logic tb_last;
  logic [GROUP_W-1:0] tb_group;

  assign busy  = !(state_r inside {VIT_IDLE, VIT_DONE});
  assign fault = busy && (llr_err || surv_err);
  assign abort = fault || (busy && i_flush);

  // sequencer
  always_comb begin
    state_nxt      = state_r;
    group_nxt      = group_r;
    step_nxt       = step_r;
    pass_nxt       = pass_r;
    first_step_nxt = first_step_r;
    feeding_nxt    = feeding_r;
    tb_ok_nxt      = tb_ok_r;
    end_state_nxt  = end_state_r;
    result_nxt     = result_r;

    case (state_r)
      VIT_IDLE: begin
        group_nxt      = '0;
        step_nxt       = '0;
        pass_nxt       = HI_W'(1);
        first_step_nxt = 1'b1;
        if (i_start) state_nxt = VIT_PREP;
      end

      // first step's llrs, timed like a step without acs
      VIT_PREP: begin
        group_nxt = group_r + GROUP_W'(1);
        if (group_r == LAST_GROUP) state_nxt = VIT_RUN;
      end

      VIT_RUN: begin
        group_nxt = group_r + GROUP_W'(1);
        if (group_r == LAST_GROUP) begin
          first_step_nxt = 1'b0;
          step_nxt       = step_r + STEP_W'(1);
          if (step_r == last_step_r) begin
            step_nxt    = '0;
            feeding_nxt = 1'b1;
            state_nxt   = VIT_SEARCH;
          end
        end
      end

      VIT_SEARCH: begin
        if (feeding_r) begin
          group_nxt = group_r + GROUP_W'(1);
          if (group_r == LAST_GROUP) feeding_nxt = 1'b0;
        end
        if (best_done) begin
          if (best_bites) begin
            end_state_nxt = best_state;
            tb_ok_nxt     = 1'b1;
            state_nxt     = VIT_TRACE;
          end else if (pass_r == HI_W'(max_iter_r)) begin
            end_state_nxt = bite_any ? bite_state : best_state;
            tb_ok_nxt     = bite_any;
            state_nxt     = VIT_TRACE;
          end else begin
            pass_nxt       = pass_r + HI_W'(1);
            first_step_nxt = 1'b1;
            state_nxt      = VIT_PREP;
          end
        end
      end

      VIT_TRACE: begin
        if (tb_last) begin
          result_nxt            = '0;
          result_nxt.iters_used = pass_r;
          result_nxt.tb_ok      = tb_ok_r;
          state_nxt             = VIT_DONE;
        end
      end

      VIT_DONE: state_nxt = VIT_IDLE;

      default: state_nxt = VIT_IDLE;
    endcase

    // stop at once, nothing of this unit is outstanding on the bus
    if (abort) begin
      result_nxt = '0;
      if (llr_err) begin
        result_nxt.err        = ERR_PARITY;
        result_nxt.err_detail = 8'(llr_err_group);
      end else if (surv_err) begin
        result_nxt.err        = ERR_PARITY;
        result_nxt.err_detail = 8'(GRP_SURVIVOR);
      end
      state_nxt = VIT_DONE;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= VIT_IDLE;
      group_r      <= '0;
      step_r       <= '0;
      pass_r       <= '0;
      first_step_r <= 1'b0;
      feeding_r    <= 1'b0;
      tb_ok_r      <= 1'b0;
      end_state_r  <= '0;
      result_r     <= '0;
    end else begin
      state_r      <= state_nxt;
      group_r      <= group_nxt;
      step_r       <= step_nxt;
      pass_r       <= pass_nxt;
      first_step_r <= first_step_nxt;
      feeding_r    <= feeding_nxt;
      tb_ok_r      <= tb_ok_nxt;
      end_state_r  <= end_state_nxt;
      result_r     <= result_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start && state_r == VIT_IDLE) begin
      last_step_r <= STEP_W'(i_job.k - K_W'(1));
      max_iter_r  <= i_job.max_iter;
      rate3_r     <= i_job.cc_rate;
      gen_r[0]    <= i_job.g0;
      gen_r[1]    <= i_job.g1;
      gen_r[2]    <= i_job.cc_rate ? i_job.g2 : '0;
    end
  end

  // The metric array is a layout part of its own, so its clear and generators come from flops,
  // a cycle after the start. The first acs cycle is at least a group later.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_r <= 1'b0;
    end else begin
      clear_r <= i_start && state_r == VIT_IDLE;
    end
  end

  // llr reads, one step ahead of the acs, never past the end of the pass
  logic [RAM_RD_LAT-1:0] fetch_valid_r;
  logic [RAM_RD_LAT-1:0][LO_W-1:0] fetch_lo_r;
  logic llr_valid_r;
  logic [LLR_RAMS-1:0][LLR_W-1:0] llr_r;
  logic [LLR_RAMS-1:0] llr_rerr_r;

  // The request is decided a cycle ahead from the sequencer's next state, so the port is driven
  // from flops and the fault gate alone. A flush does not gate it, so that no path runs from the
  // flush input to the port. The read of that cycle is dropped, because the unit has left
  // VIT_PREP and VIT_RUN before its data returns.
  logic fetch_due_r;
  logic [STEP_W-1:0] fetch_step_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_due_r  <= 1'b0;
      fetch_step_r <= STEP_W'(1);
    end else begin
      fetch_due_r <= group_nxt == '0 &&
          (state_nxt == VIT_PREP || (state_nxt == VIT_RUN && step_nxt != last_step_r));
      fetch_step_r <= (state_nxt == VIT_PREP) ? '0 : step_nxt + STEP_W'(1);
    end
  end

  assign fetch_step = fetch_step_r;
  assign fetch = fetch_due_r && !fault;

  always_comb begin
    o_buf_req = '0;
    for (int j = 0; j < LLR_RAMS; j++) begin
      if (fetch && (j < 2 || rate3_r)) begin
        o_buf_req[j].en   = 1'b1;
        o_buf_req[j].addr = WADDR_W'(fetch_step >> LO_W);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_valid_r <= '0;
      llr_valid_r   <= 1'b0;
    end else begin
      fetch_valid_r <= {fetch_valid_r[RAM_RD_LAT-2:0], fetch};
      llr_valid_r   <= fetch_valid_r[RAM_RD_LAT-1] && (state_r inside {VIT_PREP, VIT_RUN});
    end
  end

  // lane 0 entries only, p2 unused at rate 1/2
  always_ff @(posedge i_clk) begin
    fetch_lo_r <= {fetch_lo_r[RAM_RD_LAT-2:0], fetch_step[LO_W-1:0]};
    for (int j = 0; j < LLR_RAMS; j++) begin
      if (j < 2 || rate3_r) begin
        llr_r[j]      <= i_buf_rsp[j].rdata[ENTRY_W'(fetch_lo_r[RAM_RD_LAT-1])];
        llr_rerr_r[j] <= i_buf_rsp[j].rerr[ENTRY_W'(fetch_lo_r[RAM_RD_LAT-1])];
      end else begin
        llr_r[j]      <= '0;
        llr_rerr_r[j] <= 1'b0;
      end
    end
  end

  always_comb begin
    llr_err_group = '0;
    if (llr_rerr_r[RAM_SYS]) llr_err_group = 4'(GRP_LLR_SYS);
    else if (llr_rerr_r[RAM_P1]) llr_err_group = 4'(GRP_LLR_P1);
    else if (llr_rerr_r[RAM_P2]) llr_err_group = 4'(GRP_LLR_P2);
  end

  assign llr_err = llr_valid_r && busy && llr_rerr_r != '0;

  // path metrics and acs
  // The acs and the search select their group a cycle ahead. Their select comes from a flop that
  // counts one group ahead, which is exact in every cycle that comes before an acs or search cycle.
  logic [GROUP_W-1:0] group_ahead_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      group_ahead_r <= GROUP_W'(1);
    end else begin
      group_ahead_r <= group_nxt + GROUP_W'(1);
    end
  end

  logic [DEC_W-1:0] dec;

  // The abort stays out of the acs enable, which reaches every metric flop. A step taken in the
  // cycle of an abort is never read, because the next job clears the metrics.
  assign acs_run = state_r == VIT_RUN;
  assign acs_en  = acs_run && !abort;

  // metric array and best state search
  wfec_vit_metric #(
      .STATE_W(STATE_W),
      .UNITS  (CC_ACS)
  ) u_metric (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_clear     (clear_r),
      .i_gen       (gen_r),
      .i_bm_load   (llr_valid_r && busy),
      .i_llr       (llr_r),
      .i_acs       (acs_run),
      .i_group     (group_r),
      .i_next_group(group_ahead_r),
      .i_first_step(first_step_r),
      .o_dec       (dec),
      .i_search    (state_r == VIT_SEARCH && feeding_r),
      .o_best_done (best_done),
      .o_best      (best_state),
      .o_best_bites(best_bites),
      .o_bite_any  (bite_any),
      .o_bite_state(bite_state)
  );

  // survivor RAM, decisions registered before the write
  logic dec_valid_r;
  logic [DEC_W-1:0] dec_r;
  logic [SURV_AW-1:0] dec_addr_r;
  logic surv_en;
  logic [SURV_AW-1:0] surv_addr;
  logic [DEC_W-1:0] surv_rdata;
  logic surv_rerr;
  logic inject_taken_r;
  logic inject_armed_r;
  logic inject_surv;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dec_valid_r <= 1'b0;
    end else begin
      dec_valid_r <= acs_en;
    end
  end

  always_ff @(posedge i_clk) begin
    dec_r      <= dec;
    dec_addr_r <= {step_r, group_r};
  end

  // The taken flag is registered so that no path runs from the group input to the port. The
  // controller clears the group a cycle after the flag, so the cycle after a take is skipped.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inject_armed_r <= 1'b1;
      inject_taken_r <= 1'b0;
    end else begin
      inject_armed_r <= !inject_surv;
      inject_taken_r <= inject_surv;
    end
  end

  assign inject_surv = dec_valid_r && inject_armed_r && i_inject_group == GRP_SURVIVOR;
  assign o_inject_taken = inject_taken_r;

  assign tb_group = (rd_count_r == '0) ? end_state_r[6:5] :
                    (rd_count_r == (STEP_W + 1)'(1)) ? end_state_r[5:4] :
                    (rd_count_r == (STEP_W + 1)'(2)) ? end_state_r[4:3] : tb_state_r[3:2];
  assign surv_en = dec_valid_r || tb_read;
  assign surv_addr = dec_valid_r ? dec_addr_r : {rd_step_r, tb_group};

  wfec_ram_sp #(
      .DEPTH (SURV_DEPTH),
      .UNITS (1),
      .UNIT_W(DEC_W)
  ) u_surv_ram (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_en    (surv_en),
      .i_we    (dec_valid_r),
      .i_addr  (surv_addr),
      .i_wmask (1'b1),
      .i_wdata (dec_r),
      .i_inject(inject_surv),
      .o_rdata (surv_rdata),
      .o_rerr  (surv_rerr)
  );

  // traceback, a read three steps ahead of the decision it feeds
  logic [RAM_RD_LAT-1:0] tb_pipe_r;
  logic word_valid_r;
  logic [DEC_W-1:0] word_r;
  logic word_err_r;
  logic tb_bit;
  logic [OUT_BUFS-1:0][CC_KMAX-1:0] out_bits_r;

  assign tb_read  = (state_r == VIT_TRACE) && !abort && rd_count_r <= (STEP_W + 1)'(last_step_r);
  assign tb_bit   = word_r[{tb_state_r[STATE_W-1], tb_state_r[DEC_BIT_W-2:0]}];
  assign tb_last  = word_valid_r && proc_step_r == '0;
  assign surv_err = word_valid_r && word_err_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tb_pipe_r    <= '0;
      word_valid_r <= 1'b0;
    end else begin
      tb_pipe_r    <= {tb_pipe_r[RAM_RD_LAT-2:0], tb_read};
      word_valid_r <= tb_pipe_r[RAM_RD_LAT-1] && state_r == VIT_TRACE && !abort;
    end
  end

  always_ff @(posedge i_clk) begin
    word_r     <= surv_rdata;
    word_err_r <= surv_rerr;
  end

  always_ff @(posedge i_clk) begin
    if (state_r != VIT_TRACE) begin
      rd_count_r  <= '0;
      rd_step_r   <= last_step_r;
      proc_step_r <= last_step_r;
      tb_state_r  <= end_state_nxt;
    end else begin
      if (tb_read) begin
        rd_count_r <= rd_count_r + (STEP_W + 1)'(1);
        rd_step_r  <= rd_step_r - STEP_W'(1);
      end
      if (word_valid_r) begin
        proc_step_r <= proc_step_r - STEP_W'(1);
        tb_state_r  <= {tb_state_r[STATE_W-2:0], tb_bit};
      end
    end
  end

  // output buffers: one filled by the running job, one held for write-back
  logic exec_buf_r;
  logic held_r;
  logic wb_buf_r;
  logic wb_busy;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      exec_buf_r <= 1'b1;
      held_r     <= 1'b0;
      wb_buf_r   <= 1'b0;
    end else begin
      if (i_start && state_r == VIT_IDLE) exec_buf_r <= !held_r;
      if (tb_last && !abort) held_r <= exec_buf_r;
      if (i_wb_start) wb_buf_r <= held_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (word_valid_r && state_r == VIT_TRACE) begin
      out_bits_r[exec_buf_r][proc_step_r] <= tb_state_r[STATE_W-1];
    end
  end

  wfec_vit_wb u_wb (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_start         (i_wb_start),
      .i_job           (i_wb_job),
      .i_flush         (i_wb_flush),
      .o_done          (o_wb_done),
      .o_result        (o_wb_result),
      .o_busy          (wb_busy),
      .i_bits          (out_bits_r[wb_buf_r]),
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

  assign o_done = (state_r == VIT_DONE);
  assign o_result = o_done ? result_r : '0;

  // The group is shown in the cycle the error is found, ahead of the done, so that the
  // controller takes it before an abort or a watchdog expiry of the next cycle.
  assign o_parity_group = !fault ? '0 : llr_err ? llr_err_group : 4'(GRP_SURVIVOR);

  logic unused_inputs;
  assign unused_inputs = ^i_job;

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == VIT_IDLE);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wb_start |-> !wb_busy);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_start |-> 32'(i_job.k) >= CC_KMIN && 32'(i_job.k) <= CC_KMAX &&
                   i_job.max_iter != '0 && i_job.max_iter <= 4'd4);
  // the running job never writes the buffer under write-back
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   wb_busy && state_r == VIT_TRACE |-> wb_buf_r != exec_buf_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(dec_valid_r && tb_read));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   llr_valid_r && busy |-> group_r == LAST_GROUP);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   acs_en && group_r == '0 && step_r != '0 |-> !first_step_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   word_valid_r && tb_read |-> proc_step_r == rd_step_r + STEP_W'(3));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |=> !o_done);
  // the search gets every group up to the last unless the job stops
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   state_r == VIT_SEARCH && feeding_r && group_r != LAST_GROUP && !abort |=>
                   state_r == VIT_SEARCH && feeding_r && group_r == $past(
      group_r
  ) + 1'b1);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   fetch_due_r == (group_r == '0 &&
                   (state_r == VIT_PREP || (state_r == VIT_RUN && step_r != last_step_r))));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   fetch_step_r == ((state_r == VIT_PREP) ? '0 : step_r + STEP_W'(1)));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pass_r <= HI_W'(4));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   state_r inside {VIT_PREP, VIT_RUN} || (state_r == VIT_SEARCH && feeding_r) |->
                   group_nxt == group_ahead_r);

  // best survivor bites, per pass
  logic search_end;
  assign search_end = state_r == VIT_SEARCH && best_done;

  wfec_vit_cov_bite_pass1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      search_end && best_bites && pass_r == HI_W'(1));

  wfec_vit_cov_bite_pass2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      search_end && best_bites && pass_r == HI_W'(2));

  wfec_vit_cov_bite_pass3 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      search_end && best_bites && pass_r == HI_W'(3));

  wfec_vit_cov_bite_pass4 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      search_end && best_bites && pass_r == HI_W'(4));

  // best survivor still does not bite after the last pass
  wfec_vit_cov_no_bite :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      search_end && !best_bites && pass_r == HI_W'(max_iter_r));
`endif

endmodule

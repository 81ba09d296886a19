module wfec_enc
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
    output logic                         o_gen_ready
);

  localparam int unsigned LO_W = $clog2(WORD_ENTRIES);
  localparam int unsigned CNT_W = LO_W + 1;

  // what a read in flight is for
  typedef struct packed {
    logic valid;
    logic last;
    logic [1:0] lane;
    logic [WADDR_W-1:0] word;
    logic [CNT_W-1:0] count;
    logic [LO_W-1:0] copy_entry;
    logic [LANES-1:0][1:0] copy_bank;
    logic [ADDR_W-1:0] copy_step;
  } flight_t;

  enc_state_e state_r, state_nxt;

  // job constants
  logic turbo_r;
  logic rate3_r;
  logic [2:0][8:0] poly_r;
  logic [M_W-1:0] m_r;
  logic [K_W-1:0] kn_r;
  logic [K_W-1:0] p0_r;
  logic [3:0][K_W-1:0] q_r;
  logic [WADDR_W-1:0] last_word_r;
  logic [1:0] last_lane_r;
  logic [CNT_W-1:0] tail_r;
  logic [5:0] fold_r;
  logic [2:0] kn_mod7_r;

  // walk over lane words
  logic [1:0] walk_lane_r, walk_lane_nxt;
  logic [WADDR_W-1:0] walk_word_r, walk_word_nxt;
  logic walk_end_r, walk_end_nxt;
  logic walk_odd_r, walk_odd_nxt;
  logic walk_last;
  logic issue;
  logic gen_take;
  logic copy_active_r, copy_active_nxt;
  logic [ADDR_W-1:0] copy_step_r, copy_step_nxt;

  // read pipeline
  flight_t issue_info;
  flight_t [RAM_RD_LAT-1:0] flight_r;
  flight_t stage_r;
  logic [WORD_ENTRIES-1:0] sys_bits_r;
  logic [WORD_ENTRIES-1:0] p2_bits_r;
  logic [LANES-1:0] copy_bits_r;
  logic sys_err_r;
  logic p2_err_r;
  logic [WORD_ENTRIES-1:0] sys_bits;
  logic [WORD_ENTRIES-1:0] p2_bits;
  logic [LANES-1:0] copy_bits;
  logic sys_err;
  logic p2_err;
  logic pipe_busy;

  // code bits
  logic [WORD_ENTRIES-1:0] parity1;
  logic [WORD_ENTRIES-1:0] parity2;
  logic [2:0][WORD_ENTRIES-1:0] cc_out;
  logic seed_end;
  logic closure_fail;
  logic [LANES-1:0][WORD_ENTRIES-1:0] gather_r, gather_nxt;

  // errors
  logic stop_now;
  logic fault;
  logic parity_hit;
  err_code_e err_r, err_nxt;
  logic [7:0] err_detail_r, err_detail_nxt;
  logic done_r, done_nxt;
  logic closure_check_r;

  function automatic logic [CNT_W-1:0] word_tail(input logic [LO_W-1:0] low);
    return (low == '0) ? CNT_W'(WORD_ENTRIES) : CNT_W'(low);
  endfunction

  // job start
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      turbo_r     <= 1'b0;
      rate3_r     <= 1'b0;
      poly_r      <= '0;
      m_r         <= '0;
      kn_r        <= '0;
      p0_r        <= '0;
      q_r         <= '0;
      last_word_r <= '0;
      last_lane_r <= '0;
      tail_r      <= '0;
    end else if (i_start) begin
      turbo_r <= (i_job.opcode == OP_TC_ENC);
      rate3_r <= i_job.cc_rate;
      poly_r  <= {i_job.g2, i_job.g1, i_job.g0};
      m_r     <= i_job.m;
      kn_r    <= i_job.kn;
      p0_r    <= i_job.p0;
      q_r     <= i_job.q;
      if (i_job.opcode == OP_TC_ENC) begin
        last_word_r <= WADDR_W'((i_job.m - M_W'(1)) >> LO_W);
        last_lane_r <= 2'(LANES - 1);
        tail_r      <= word_tail(i_job.m[LO_W-1:0]);
      end else begin
        last_word_r <= WADDR_W'((i_job.k - K_W'(1)) >> LO_W);
        last_lane_r <= '0;
        tail_r      <= word_tail(i_job.k[LO_W-1:0]);
      end
    end
  end

  // kn mod 7 by octal digit sums
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fold_r    <= '0;
      kn_mod7_r <= '0;
    end else begin
      if (i_start) begin
        fold_r <= 6'(i_job.kn[2:0]) + 6'(i_job.kn[5:3]) + 6'(i_job.kn[8:6]) +
            6'(i_job.kn[11:9]) + 6'(i_job.kn[12]);
      end
      if (state_r == ENC_MOD7) begin
        kn_mod7_r <= mod7_small(4'(fold_r[2:0]) + 4'(fold_r[5:3]));
      end
    end
  end

  function automatic logic [2:0] mod7_small(input logic [3:0] v);
    return (v >= 4'd14) ? 3'(v - 4'd14) : (v >= 4'd7) ? 3'(v - 4'd7) : 3'(v);
  endfunction

  // word walk, one lane after the other
  assign walk_last = (walk_word_r == last_word_r) && (walk_lane_r == last_lane_r);

  always_comb begin
    issue = 1'b0;
    unique case (state_r)
      ENC_RUN1: issue = !walk_end_r;
      ENC_RUN2, ENC_CC_RUN: issue = !walk_end_r && !walk_odd_r;
      ENC_SEED: issue = !walk_end_r;
      default: issue = 1'b0;
    endcase
    if (fault) issue = 1'b0;
  end

  always_comb begin
    walk_lane_nxt = walk_lane_r;
    walk_word_nxt = walk_word_r;
    walk_end_nxt  = walk_end_r;
    walk_odd_nxt  = issue;
    if (issue) begin
      if (state_r == ENC_SEED) begin
        walk_word_nxt = walk_word_r + WADDR_W'(1);
        walk_end_nxt  = (walk_word_r == last_word_r);
      end else if (walk_last) begin
        walk_end_nxt = 1'b1;
      end else if (walk_word_r == last_word_r) begin
        walk_word_nxt = '0;
        walk_lane_nxt = walk_lane_r + 2'd1;
      end else begin
        walk_word_nxt = walk_word_r + WADDR_W'(1);
      end
    end
    if (state_nxt != state_r) begin
      walk_lane_nxt = '0;
      walk_word_nxt = '0;
      walk_end_nxt  = 1'b0;
      walk_odd_nxt  = 1'b0;
    end

    // the seed reads the two last words of lane 0
    if (i_start) walk_word_nxt = WADDR_W'((i_job.k - K_W'(1)) >> LO_W) - WADDR_W'(1);
  end

  // interleaved copy of the block into p2
  assign gen_take = (state_r == ENC_COPY) && copy_active_r && i_gen_valid && !fault;

  always_comb begin
    copy_active_nxt = copy_active_r;
    copy_step_nxt   = copy_step_r;
    if (gen_take) begin
      copy_step_nxt = copy_step_r + ADDR_W'(1);
      if (i_gen_last) copy_active_nxt = 1'b0;
    end
    if (o_gen_start) begin
      copy_active_nxt = 1'b1;
      copy_step_nxt   = '0;
    end
    if (stop_now) copy_active_nxt = 1'b0;
  end

  // read requests
  always_comb begin
    issue_info = '0;
    o_buf_req  = '0;
    if (gen_take) begin
      issue_info.valid        = 1'b1;
      issue_info.last         = i_gen_last;
      issue_info.copy_entry   = i_gen_tag.addr[LO_W-1:0];
      issue_info.copy_bank    = i_gen_tag.bank;
      issue_info.copy_step    = copy_step_r;
      o_buf_req[RAM_SYS].en   = 1'b1;
      o_buf_req[RAM_SYS].addr = WADDR_W'(i_gen_tag.addr >> LO_W);
    end else if (issue) begin
      issue_info.valid = 1'b1;
      issue_info.last  = (state_r == ENC_SEED) ? (walk_word_r == last_word_r) : walk_last;
      issue_info.lane  = walk_lane_r;
      issue_info.word  = walk_word_r;
      issue_info.count = (walk_word_r == last_word_r) ? tail_r : CNT_W'(WORD_ENTRIES);
      o_buf_req[RAM_SYS].en   = 1'b1;
      o_buf_req[RAM_SYS].addr = walk_word_r;
      o_buf_req[RAM_P2].en    = turbo_r;
      o_buf_req[RAM_P2].addr  = turbo_r ? walk_word_r : '0;
    end

    // writes land on odd walk cycles, so they never meet a read of the same ram
    if (stage_r.valid && !fault) begin
      unique case (state_r)
        ENC_COPY: begin
          if (stage_r.copy_step[LO_W-1:0] == '1 || stage_r.last) begin
            o_buf_req[RAM_P2].en   = 1'b1;
            o_buf_req[RAM_P2].we   = 1'b1;
            o_buf_req[RAM_P2].addr = WADDR_W'(stage_r.copy_step >> LO_W);
            for (int s = 0; s < LANES; s++) begin
              for (int x = 0; x < WORD_ENTRIES; x++) begin
                o_buf_req[RAM_P2].wmask[s*WORD_ENTRIES+x] = (LO_W'(x) <= stage_r.copy_step[LO_W-1:0]);
                o_buf_req[RAM_P2].wdata[s*WORD_ENTRIES+x] = LLR_W'(gather_nxt[s][x]);
              end
            end
          end
        end
        ENC_RUN2: begin
          for (int r = RAM_P1; r <= RAM_P2; r++) begin
            o_buf_req[r].en   = 1'b1;
            o_buf_req[r].we   = 1'b1;
            o_buf_req[r].addr = stage_r.word;
            for (int x = 0; x < WORD_ENTRIES; x++) begin
              o_buf_req[r].wmask[32'(stage_r.lane)*WORD_ENTRIES+x] = CNT_W'(x) < stage_r.count;
              o_buf_req[r].wdata[32'(stage_r.lane)*WORD_ENTRIES+x] =
                  LLR_W'((r == RAM_P1) ? parity1[x] : parity2[x]);
            end
          end
        end
        ENC_CC_RUN: begin
          for (int r = 0; r < LLR_RAMS; r++) begin
            o_buf_req[r].en   = (r != RAM_P2) || rate3_r;
            o_buf_req[r].we   = o_buf_req[r].en;
            o_buf_req[r].addr = o_buf_req[r].en ? stage_r.word : '0;
            for (int x = 0; x < WORD_ENTRIES; x++) begin
              o_buf_req[r].wmask[x] = o_buf_req[r].en && (CNT_W'(x) < stage_r.count);
              o_buf_req[r].wdata[x] = o_buf_req[r].en ? LLR_W'(cc_out[r][x]) : '0;
            end
          end
        end
        default: ;
      endcase
    end
  end

  // response select, then a register before any logic
  always_comb begin
    sys_bits  = '0;
    p2_bits   = '0;
    copy_bits = '0;
    sys_err   = 1'b0;
    p2_err    = 1'b0;
    if (flight_r[RAM_RD_LAT-1].valid) begin
      if (state_r == ENC_COPY) begin
        for (int s = 0; s < LANES; s++) begin
          copy_bits[s] = i_buf_rsp[RAM_SYS].rdata[32'(flight_r[RAM_RD_LAT-1].copy_bank[s]) *
              WORD_ENTRIES + 32'(flight_r[RAM_RD_LAT-1].copy_entry)][0];
          sys_err |= i_buf_rsp[RAM_SYS].rerr[32'(flight_r[RAM_RD_LAT-1].copy_bank[s]) *
              WORD_ENTRIES + 32'(flight_r[RAM_RD_LAT-1].copy_entry)];
        end
      end else begin
        for (int x = 0; x < WORD_ENTRIES; x++) begin
          sys_bits[x] = i_buf_rsp[RAM_SYS].rdata[32'(flight_r[RAM_RD_LAT-1].lane) *
              WORD_ENTRIES + x][0];
          p2_bits[x] = i_buf_rsp[RAM_P2].rdata[32'(flight_r[RAM_RD_LAT-1].lane)*WORD_ENTRIES+x][0];
          if (CNT_W'(x) < flight_r[RAM_RD_LAT-1].count) begin
            sys_err |= i_buf_rsp[RAM_SYS].rerr[32'(flight_r[RAM_RD_LAT-1].lane)*WORD_ENTRIES+x];
            p2_err |= turbo_r &&
                i_buf_rsp[RAM_P2].rerr[32'(flight_r[RAM_RD_LAT-1].lane) * WORD_ENTRIES + x];
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flight_r    <= '0;
      stage_r     <= '0;
      sys_bits_r  <= '0;
      p2_bits_r   <= '0;
      copy_bits_r <= '0;
      sys_err_r   <= 1'b0;
      p2_err_r    <= 1'b0;
    end else begin
      flight_r    <= {flight_r[RAM_RD_LAT-2:0], issue_info};
      stage_r     <= flight_r[RAM_RD_LAT-1];
      sys_bits_r  <= sys_bits;
      p2_bits_r   <= p2_bits;
      copy_bits_r <= copy_bits;
      sys_err_r   <= sys_err;
      p2_err_r    <= p2_err;
      if (stop_now) begin
        flight_r <= '0;
        stage_r  <= '0;
      end
    end
  end

  always_comb begin
    pipe_busy = stage_r.valid;
    for (int i = 0; i < RAM_RD_LAT; i++) pipe_busy |= flight_r[i].valid;
  end

  // interleaved bits gathered per word
  always_comb begin
    gather_nxt = gather_r;
    if (state_r == ENC_COPY && stage_r.valid) begin
      for (int s = 0; s < LANES; s++) begin
        gather_nxt[s][stage_r.copy_step[LO_W-1:0]] = copy_bits_r[s];
      end
    end
  end

  // both constituents and the convolutional register
  assign seed_end = (state_r == ENC_SEED) && !pipe_busy && walk_end_r;

  wfec_enc_trellis #(
      .CNT_W(CNT_W)
  ) u_trellis (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_start       (i_start),
      .i_state       (state_r),
      .i_stage_valid (stage_r.valid),
      .i_stage_count (stage_r.count),
      .i_sys_bits    (sys_bits_r),
      .i_p2_bits     (p2_bits_r),
      .i_seed_end    (seed_end),
      .i_turbo       (turbo_r),
      .i_kn_mod7     (kn_mod7_r),
      .i_poly        (poly_r),
      .i_tail        (tail_r),
      .o_parity1     (parity1),
      .o_parity2     (parity2),
      .o_cc_out      (cc_out),
      .i_check       (closure_check_r),
      .o_closure_fail(closure_fail)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gather_r      <= '0;
      walk_lane_r   <= '0;
      walk_word_r   <= '0;
      walk_end_r    <= 1'b0;
      walk_odd_r    <= 1'b0;
      copy_active_r <= 1'b0;
      copy_step_r   <= '0;
    end else begin
      gather_r      <= gather_nxt;
      walk_lane_r   <= walk_lane_nxt;
      walk_word_r   <= walk_word_nxt;
      walk_end_r    <= walk_end_nxt;
      walk_odd_r    <= walk_odd_nxt;
      copy_active_r <= copy_active_nxt;
      copy_step_r   <= copy_step_nxt;
    end
  end

  // parity errors on consumed entries, systematic first
  // The requests are gated by the unit's own fault only, so that no path runs from the flush
  // input to the buffer port. What a flushed job reads or writes in that cycle goes to its own
  // half, and the pipeline is cleared behind it.
  assign parity_hit = stage_r.valid && (sys_err_r || p2_err_r);
  assign fault      = (state_r != ENC_IDLE) && (state_r != ENC_DONE) && parity_hit;
  assign stop_now   = fault || ((state_r != ENC_IDLE) && (state_r != ENC_DONE) && i_flush);

  // step sequence
  always_comb begin
    state_nxt      = state_r;
    err_nxt        = err_r;
    err_detail_nxt = err_detail_r;
    done_nxt       = 1'b0;
    unique case (state_r)
      ENC_IDLE: begin
        if (i_start) begin
          state_nxt      = (i_job.opcode == OP_TC_ENC) ? ENC_MOD7 : ENC_SEED;
          err_nxt        = ERR_NONE;
          err_detail_nxt = '0;
        end
      end
      ENC_MOD7: state_nxt = ENC_COPY;
      ENC_COPY: if (!copy_active_r && !o_gen_start && !pipe_busy) state_nxt = ENC_RUN1;
      ENC_RUN1: if (walk_end_r && !pipe_busy) state_nxt = ENC_CIRC;
      ENC_CIRC: state_nxt = ENC_RUN2;
      ENC_RUN2: if (walk_end_r && !pipe_busy) state_nxt = ENC_FINISH;
      ENC_SEED: if (walk_end_r && !pipe_busy) state_nxt = ENC_CC_RUN;
      ENC_CC_RUN: if (walk_end_r && !pipe_busy) state_nxt = ENC_FINISH;
      ENC_FINISH: state_nxt = ENC_DONE;
      ENC_DONE: begin
        state_nxt = ENC_IDLE;
        done_nxt  = 1'b1;
      end
      default: state_nxt = ENC_IDLE;
    endcase
    if (stop_now) begin
      state_nxt = ENC_DONE;
      if (fault && err_r == ERR_NONE) begin
        err_nxt        = ERR_PARITY;
        err_detail_nxt = 8'(sys_err_r ? GRP_LLR_SYS : GRP_LLR_P2);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r         <= ENC_IDLE;
      err_r           <= ERR_NONE;
      err_detail_r    <= '0;
      done_r          <= 1'b0;
      closure_check_r <= 1'b0;
    end else begin
      state_r         <= state_nxt;
      err_r           <= err_nxt;
      err_detail_r    <= err_detail_nxt;
      done_r          <= done_nxt;
      closure_check_r <= (state_r == ENC_FINISH);
    end
  end

  // interleaver stream
  assign o_gen_start       = (state_r == ENC_MOD7) && !stop_now;
  assign o_gen_interleaved = o_gen_start;
  assign o_gen_m           = o_gen_start ? m_r : '0;
  assign o_gen_kn          = o_gen_start ? kn_r : '0;
  assign o_gen_p0          = o_gen_start ? p0_r : '0;
  assign o_gen_q           = o_gen_start ? q_r : '0;
  assign o_gen_ready       = (state_r == ENC_COPY) && copy_active_r && !stop_now;

  assign o_done            = done_r;
  always_comb begin
    o_result = '0;
    o_result.err = err_r;
    o_result.err_detail = err_detail_r;
  end

  // The group is shown in the cycle the error is found, two cycles ahead of the done, so that
  // the controller takes it before an abort or a watchdog expiry of those cycles.
  assign o_parity_group = fault ? 4'(sys_err_r ? GRP_LLR_SYS : GRP_LLR_P2) : '0;

  logic unused_inputs;
  assign unused_inputs = ^{i_job, stage_r.copy_entry, stage_r.copy_bank};

  // second runs and the convolutional register end in their start state
`ifdef FORMAL
  wfec_enc_closure_fv :
  assert property (@(posedge i_clk) !(i_rst_n && closure_fail));
`endif

`ifndef SYNTHESIS
  wfec_enc_closure :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) closure_check_r |-> !closure_fail);

  wfec_enc_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == ENC_IDLE);

  wfec_enc_copy_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      gen_take |-> i_gen_last == (32'(copy_step_r) == 32'(m_r) - 1));

  wfec_enc_copy_addr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      gen_take |-> 32'(i_gen_tag.addr) < 32'(m_r));

  // a read and a write never meet on one ram
  for (genvar r = 0; r < LLR_RAMS; r++) begin : g_port_check
    wfec_enc_one_access :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_buf_req[r].we |-> o_buf_req[r].en && !(issue && (r == RAM_SYS || turbo_r)) &&
            !(gen_take && r == RAM_SYS));
  end

  wfec_enc_kn_native :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == ENC_CIRC) |-> kn_mod7_r != '0);
`endif

endmodule

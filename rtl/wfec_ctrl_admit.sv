module wfec_ctrl_admit
  import wfec_pkg::*;
#(
    parameter int unsigned ROB_W = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [TAG_W-1:0] i_index_mask,

    // oldest fetched descriptor
    input  logic                  i_head_valid,
    input  desc_t                 i_head_desc,
    input  logic      [PTR_W-1:0] i_head_slot,
    input  logic                  i_head_formed,
    input  err_code_e             i_head_err,
    input  logic      [      7:0] i_head_detail,
    output logic                  o_pop,

    // record buffer
    input  logic             i_rob_room,
    input  logic [ROB_W-1:0] i_rob_tail,
    output logic             o_rec_valid,
    output logic [ROB_W-1:0] o_rec_index,
    output cpl_t             o_rec,

    // accepted job
    output logic             o_job_valid,
    output job_t             o_job,
    output logic [ROB_W-1:0] o_job_rob,
    output logic [     31:0] o_job_cycles,
    input  logic             i_job_take,

    // interleaver check
    output logic                    o_chk_start,
    output logic [K_W-1:0]          o_chk_kn,
    output logic [K_W-1:0]          o_chk_p0,
    output logic [    3:0][K_W-1:0] o_chk_q,
    input  logic                    i_chk_done,
    input  logic                    i_chk_ok,
    input  logic [    3:0]          i_chk_detail,

    // abort and halt
    input  logic       i_abort,
    input  logic [7:0] i_abort_index,
    output logic       o_abort_hit,
    input  logic       i_freeze,
    input  logic       i_halt,
    output logic       o_busy
);

  localparam int unsigned CHECKS = 14;
  localparam int unsigned CHECK_LAST_STATIC = 9;
  localparam int unsigned Q_LO_LSB = 0;
  localparam int unsigned Q_HI_LSB = 16;
  localparam int unsigned G_W = 9;
  localparam int unsigned CC_ITER_MAX = 4;
  localparam logic [31:0] CYCLES_MAX = '1;

  // reserved bits per opcode, words 0 to 4
  localparam logic [31:0] RSV_TC_DEC_W2 = 32'hC000_8000;
  localparam logic [31:0] RSV_TC_ENC_W0 = 32'hFFFF_FFF8;
  localparam logic [31:0] RSV_TC_ENC_W2 = 32'hE000_8000;
  localparam logic [31:0] RSV_TC_W3 = 32'hE000_E000;
  localparam logic [31:0] RSV_TC_W4 = 32'hE000_E000;
  localparam logic [31:0] RSV_CC_DEC_W0 = 32'hFFFF_FF08;
  localparam logic [31:0] RSV_CC_ENC_W0 = 32'hFFFF_FFF8;
  localparam logic [31:0] RSV_ENC_CC_W1 = 32'hE000_0000;
  localparam logic [31:0] RSV_CC_W2 = 32'hFFFF_0000;
  localparam logic [31:0] RSV_CC_W3 = 32'hF800_0000;

  adm_state_e state_r, state_nxt;
  job_t job_r, job_nxt;
  logic [CHECKS:1] fails_r, fails_nxt;
  logic [ROB_W-1:0] rob_r, rob_nxt;
  logic [31:0] cycles_r, cycles_nxt;
  logic aborted_r, aborted_nxt;
  logic chk_start_r, chk_start_nxt;
  logic chk_busy_r, chk_busy_nxt;

  job_t head_job;
  logic [CHECKS:1] head_fails;
  logic turbo;
  logic reject;
  logic [7:0] reject_detail;
  logic [7:0] first_fail;
  logic [K_W-1:0] native;

  function automatic logic is_turbo(input opcode_e op);
    return op == OP_TC_DEC || op == OP_TC_ENC;
  endfunction

  function automatic logic is_conv(input opcode_e op);
    return op == OP_CC_DEC || op == OP_CC_ENC;
  endfunction

  // field extraction; fields of the other code family are zeroed
  function automatic job_t decode(input desc_t d, input logic [PTR_W-1:0] slot,
                                  input logic [TAG_W-1:0] mask);
    job_t j;
    j = '0;
    j.tag = slot[TAG_W-1:0] & mask;
    j.slot = slot;
    j.opcode = opcode_e'(d[0][D0_OPCODE_LSB+:3]);
    j.err = ERR_NONE;
    j.harq_en = d[0][D0_HARQ_EN];
    j.max_iter = d[0][D0_ITER_LSB+:4];
    j.crc_poly = d[0][D0_POLY_LSB+:CRC_MAX];
    j.k = d[1][D1_K_LSB+:K_W];
    j.e = d[1][D1_E_LSB+:E_W];
    j.crc_len = crc_len_e'(d[1][D1_CRC_LEN_LSB+:2]);
    j.stop_on_crc = d[1][D1_STOP];
    j.rv_start = d[2][D2_RV_LSB+:NCB_W];
    j.harq_first = d[2][D2_HARQ_FIRST];
    if (is_turbo(j.opcode)) begin
      j.p0   = d[2][D2_P0_LSB+:K_W];
      j.q[0] = d[3][Q_LO_LSB+:K_W];
      j.q[1] = d[3][Q_HI_LSB+:K_W];
      j.q[2] = d[4][Q_LO_LSB+:K_W];
      j.q[3] = d[4][Q_HI_LSB+:K_W];
    end else begin
      j.cc_rate = d[2][D2_CC_RATE];
      j.g0 = d[3][D3_G0_LSB+:G_W];
      j.g1 = d[3][D3_G1_LSB+:G_W];
      j.g2 = d[3][D3_G2_LSB+:G_W];
    end
    j.src_addr  = d[5];
    j.out_addr  = d[6];
    j.harq_addr = d[7];
    return j;
  endfunction

  function automatic logic reserved_set(input logic [4:0][31:0] d);
    logic [31:0] hit;
    unique case (d[0][D0_OPCODE_LSB+:3])
      OP_TC_DEC: hit = (d[2] & RSV_TC_DEC_W2) | (d[3] & RSV_TC_W3) | (d[4] & RSV_TC_W4);
      OP_TC_ENC:
      hit = (d[0] & RSV_TC_ENC_W0) | (d[1] & RSV_ENC_CC_W1) | (d[2] & RSV_TC_ENC_W2) |
          (d[3] & RSV_TC_W3) | (d[4] & RSV_TC_W4);
      OP_CC_DEC:
      hit = (d[0] & RSV_CC_DEC_W0) | (d[1] & RSV_ENC_CC_W1) | (d[2] & RSV_CC_W2) |
          (d[3] & RSV_CC_W3);
      OP_CC_ENC:
      hit = (d[0] & RSV_CC_ENC_W0) | (d[1] & RSV_ENC_CC_W1) | (d[2] & RSV_CC_W2) |
          (d[3] & RSV_CC_W3);
      default: hit = '0;
    endcase
    return hit != '0;
  endfunction

  function automatic logic [7:0] lowest(input logic [CHECKS:1] f);
    logic [7:0] n;
    n = '0;
    for (int i = CHECKS; i >= 1; i--) begin
      if (f[i]) n = 8'(i);
    end
    return n;
  endfunction

  function automatic cpl_t record(input logic [TAG_W-1:0] tag, input opcode_e op,
                                  input err_code_e err, input logic [7:0] detail,
                                  input logic [31:0] cycles);
    cpl_t r;
    r = '0;
    r.tag = tag;
    r.opcode = op;
    r.err = err;
    r.err_detail = detail;
    r.cycles = cycles;
    return r;
  endfunction

  // checks that need neither Kn nor the interleaver checker
  assign head_job = decode(i_head_desc, i_head_slot, i_index_mask);

  always_comb begin
    logic turbo_job;
    logic conv_job;
    turbo_job = is_turbo(head_job.opcode);
    conv_job = is_conv(head_job.opcode);
    head_fails = '0;
    head_fails[1] = i_head_desc[0][D0_OPCODE_LSB+2];
    head_fails[2] = reserved_set(i_head_desc[4:0]);
    head_fails[3] = turbo_job ? (32'(head_job.k) < KMIN || 32'(head_job.k) > KMAX) :
        (32'(head_job.k) < CC_KMIN || 32'(head_job.k) > CC_KMAX);
    head_fails[4] = head_job.e == '0;
    head_fails[6] = (head_job.opcode == OP_TC_DEC && head_job.max_iter == '0) ||
        (head_job.opcode == OP_CC_DEC &&
         (head_job.max_iter == '0 || 32'(head_job.max_iter) > CC_ITER_MAX));
    head_fails[7] = head_job.opcode == OP_TC_DEC &&
        (head_job.crc_len == 2'd3 || (head_job.stop_on_crc && head_job.crc_len == CRC_NONE) ||
         (head_job.crc_len == CRC_16 && head_job.crc_poly[CRC_MAX-1:16] != '0));
    head_fails[8] = head_job.src_addr[2:0] != '0 || head_job.out_addr[2:0] != '0 ||
        (head_job.harq_en && head_job.harq_addr[2:0] != '0);
    head_fails[9] = head_job.opcode == OP_TC_DEC && head_job.harq_first && !head_job.harq_en;
    head_fails[14] = conv_job && (head_job.g0 == '0 || head_job.g1 == '0 ||
                                  (head_job.cc_rate ? head_job.g2 == '0 : head_job.g2 != '0));
  end

  assign turbo  = is_turbo(job_r.opcode);
  assign native = native_size(job_r.k);

  // lowest failing check, without the interleaver and, for turbo jobs, the configuration
  always_comb begin
    logic [CHECKS:1] f;
    f = fails_r;
    f[3] = fails_r[3] || (turbo && 32'(job_r.kn) > KMAX);
    f[5] = job_r.rv_start >= job_r.ncb;
    if (turbo) f[CHECKS:CHECK_LAST_STATIC+1] = '0;
    first_fail = lowest(f);
  end

  always_comb begin
    state_nxt = state_r;
    job_nxt = job_r;
    fails_nxt = fails_r;
    rob_nxt = rob_r;
    cycles_nxt = cycles_r;
    chk_start_nxt = 1'b0;
    chk_busy_nxt = chk_busy_r;
    o_pop = 1'b0;
    o_rec_valid = 1'b0;
    o_rec_index = rob_r;
    o_rec = '0;
    reject = 1'b0;
    reject_detail = '0;

    if (state_r != ADM_IDLE && cycles_r != CYCLES_MAX) cycles_nxt = cycles_r + 32'd1;
    if (i_chk_done) chk_busy_nxt = 1'b0;

    unique case (state_r)
      ADM_IDLE: begin
        if (i_head_valid && i_rob_room && !i_freeze && !i_halt) begin
          o_pop = 1'b1;
          if (i_head_formed) begin
            o_rec_valid = 1'b1;
            o_rec_index = i_rob_tail;
            o_rec = record(
              i_head_slot[TAG_W-1:0] & i_index_mask,
              opcode_e'(i_head_desc[0][D0_OPCODE_LSB+:3]),
              i_head_err,
              i_head_detail,
              '0
            );
          end else begin
            job_nxt = head_job;
            fails_nxt = head_fails;
            rob_nxt = i_rob_tail;
            cycles_nxt = '0;
            state_nxt = ADM_NATIVE;
          end
        end
      end

      // sizes
      ADM_NATIVE: begin
        if (turbo) begin
          job_nxt.kn = native;
          job_nxt.filler = 5'(native - job_r.k);
          job_nxt.m = native[K_W-1:2];
        end else begin
          job_nxt.kn = job_r.k;
          job_nxt.m  = M_W'(job_r.k);
        end
        state_nxt = ADM_SIZE;
      end

      // Ncb = 3 * Kn - F = 2 * Kn + K
      ADM_SIZE: begin
        if (turbo) begin
          job_nxt.ncb = NCB_W'({job_r.kn, 1'b0}) + NCB_W'(job_r.k);
        end else if (job_r.cc_rate) begin
          job_nxt.ncb = NCB_W'({job_r.k, 1'b0}) + NCB_W'(job_r.k);
        end else begin
          job_nxt.ncb = NCB_W'({job_r.k, 1'b0});
        end
        state_nxt = ADM_CHECK;
      end

      ADM_CHECK: begin
        if (first_fail != '0) begin
          reject = 1'b1;
          reject_detail = first_fail;
        end else if (turbo) begin
          if (!chk_busy_r) begin
            chk_start_nxt = 1'b1;
            chk_busy_nxt = 1'b1;
            state_nxt = ADM_INTERLEAVER;
          end
        end else begin
          state_nxt = ADM_READY;
        end
      end

      ADM_INTERLEAVER: begin
        if (i_chk_done) begin
          if (!i_chk_ok) begin
            reject = 1'b1;
            reject_detail = 8'(i_chk_detail);
          end else begin
            state_nxt = ADM_READY;
          end
        end
      end

      ADM_READY: begin
        if (i_job_take) state_nxt = ADM_IDLE;
      end

      default: state_nxt = ADM_IDLE;
    endcase

    // an aborted job forms its record one cycle after the abort
    if (state_r != ADM_IDLE && aborted_r) begin
      reject = 1'b0;
      o_rec_valid = 1'b1;
      o_rec = record(job_r.tag, job_r.opcode, ERR_ABORT, 8'h00, cycles_r);
      state_nxt = ADM_IDLE;
    end else if (reject) begin
      o_rec_valid = 1'b1;
      o_rec = record(job_r.tag, job_r.opcode, ERR_ILLEGAL, reject_detail, cycles_r);
      state_nxt = ADM_IDLE;
    end

    if (i_halt) begin
      o_pop = 1'b0;
      o_rec_valid = 1'b0;
      state_nxt = ADM_IDLE;
    end
  end

  always_comb begin
    aborted_nxt = aborted_r;
    if (state_r != ADM_IDLE && aborted_r) aborted_nxt = 1'b0;
    if (o_abort_hit) aborted_nxt = 1'b1;
    if (i_halt) aborted_nxt = 1'b0;
  end

  assign o_abort_hit = i_abort && !i_halt && state_r != ADM_IDLE && !aborted_r && !reject &&
      8'(job_r.tag) == i_abort_index;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ADM_IDLE;
      job_r <= '0;
      fails_r <= '0;
      rob_r <= '0;
      cycles_r <= '0;
      aborted_r <= 1'b0;
      chk_start_r <= 1'b0;
      chk_busy_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      job_r <= job_nxt;
      fails_r <= fails_nxt;
      rob_r <= rob_nxt;
      cycles_r <= cycles_nxt;
      aborted_r <= aborted_nxt;
      chk_start_r <= chk_start_nxt;
      chk_busy_r <= chk_busy_nxt;
    end
  end

  assign o_job_valid = state_r == ADM_READY && !aborted_r;
  assign o_job = job_r;
  assign o_job_rob = rob_r;
  assign o_job_cycles = cycles_r;

  assign o_chk_start = chk_start_r;
  assign o_chk_kn = job_r.kn;
  assign o_chk_p0 = job_r.p0;
  assign o_chk_q = job_r.q;
  assign o_busy = chk_busy_r;

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_chk_done |-> chk_busy_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_chk_start |-> !i_chk_done);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_chk_done && !i_chk_ok |-> i_chk_detail >= 4'd10 && i_chk_detail <= 4'd13);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_job_take |-> o_job_valid);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pop |-> i_head_valid && i_rob_room);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_rec_valid && o_rec.err == ERR_ILLEGAL |->
                   o_rec.err_detail >= 8'd1 && o_rec.err_detail <= 8'(CHECKS));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_job_valid |-> job_r.err == ERR_NONE && job_r.rv_start < job_r.ncb);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_job_valid && turbo |-> job_r.m == M_W'(job_r.kn >> 2) &&
                   job_r.kn == job_r.k + K_W'(job_r.filler));

  c_illegal_admit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_rec_valid && reject && !i_halt &&
                  state_r == ADM_CHECK);
  c_illegal_interleaver :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_rec_valid && reject && !i_halt &&
                  state_r == ADM_INTERLEAVER);
  c_abort_admit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_abort_hit);
`endif

endmodule

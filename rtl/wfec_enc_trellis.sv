module wfec_enc_trellis
  import wfec_pkg::*;
#(
    parameter int unsigned CNT_W = $clog2(WORD_ENTRIES) + 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // step and stage of the read pipeline
    input logic                          i_start,
    input enc_state_e                    i_state,
    input logic                          i_stage_valid,
    input logic       [       CNT_W-1:0] i_stage_count,
    input logic       [WORD_ENTRIES-1:0] i_sys_bits,
    input logic       [WORD_ENTRIES-1:0] i_p2_bits,
    input logic                          i_seed_end,

    // job constants
    input logic                  i_turbo,
    input logic [      2:0]      i_kn_mod7,
    input logic [      2:0][8:0] i_poly,
    input logic [CNT_W-1:0]      i_tail,

    // code bits of the stage
    output logic [WORD_ENTRIES-1:0]                   o_parity1,
    output logic [WORD_ENTRIES-1:0]                   o_parity2,
    output logic [             2:0][WORD_ENTRIES-1:0] o_cc_out,

    // end-state check one cycle after the finish
    input  logic i_check,
    output logic o_closure_fail
);

  localparam int unsigned CC_REG_W = 8;
  localparam int unsigned CC_WIN_W = 2 * WORD_ENTRIES;

  logic [2:0] state1_r, state1_nxt;
  logic [2:0] state2_r, state2_nxt;
  logic [2:0] start1_r, start1_nxt;
  logic [2:0] start2_r, start2_nxt;
  logic [2:0] circ1;
  logic [2:0] circ2;
  logic [2:0] adv1;
  logic [2:0] adv2;
  logic [CC_REG_W-1:0] cc_reg_r, cc_reg_nxt;
  logic [CC_REG_W-1:0] cc_start_r, cc_start_nxt;
  logic [CC_WIN_W-1:0] cc_win_r, cc_win_nxt;
  logic [CC_REG_W-1:0] cc_adv;

  // constituent over up to eight bits
  function automatic logic [WORD_ENTRIES+2:0] constituent(
      input logic [2:0] state, input logic [WORD_ENTRIES-1:0] bits, input logic [CNT_W-1:0] count);
    logic [2:0] s;
    logic [WORD_ENTRIES-1:0] parity;
    logic a;
    s = state;
    parity = '0;
    for (int i = 0; i < WORD_ENTRIES; i++) begin
      if (CNT_W'(i) < count) begin
        a = bits[i] ^ s[1] ^ s[0];
        parity[i] = a ^ s[2] ^ s[0];
        s = {a, s[2], s[1]};
      end
    end
    return {s, parity};
  endfunction

  // both constituents
  assign {adv1, o_parity1} = constituent(state1_r, i_sys_bits, i_stage_count);
  assign {adv2, o_parity2} = constituent(state2_r, i_p2_bits, i_stage_count);

  wfec_enc_circ u_circ1 (
      .i_kn_mod7(i_kn_mod7),
      .i_state  (state1_r),
      .o_state  (circ1)
  );

  wfec_enc_circ u_circ2 (
      .i_kn_mod7(i_kn_mod7),
      .i_state  (state2_r),
      .o_state  (circ2)
  );

  // convolutional outputs, bit t + i sees {u(t + i) .. u(t + i - 8)}
  always_comb begin
    logic [CC_WIN_W-1:0] window;
    window   = {i_sys_bits, cc_reg_r};
    o_cc_out = '0;
    for (int j = 0; j < 3; j++) begin
      for (int i = 0; i < WORD_ENTRIES; i++) begin
        o_cc_out[j][i] = ^(i_poly[j] & window[i+:CC_REG_W+1]);
      end
    end
    cc_adv = window[i_stage_count+:CC_REG_W];
  end

  always_comb begin
    state1_nxt   = state1_r;
    state2_nxt   = state2_r;
    start1_nxt   = start1_r;
    start2_nxt   = start2_r;
    cc_reg_nxt   = cc_reg_r;
    cc_start_nxt = cc_start_r;
    cc_win_nxt   = cc_win_r;
    if (i_stage_valid) begin
      unique case (i_state)
        ENC_RUN1, ENC_RUN2: begin
          state1_nxt = adv1;
          state2_nxt = adv2;
        end
        ENC_SEED: cc_win_nxt = {i_sys_bits, cc_win_r[CC_WIN_W-1-:WORD_ENTRIES]};
        ENC_CC_RUN: cc_reg_nxt = cc_adv;
        default: ;
      endcase
    end
    if (i_state == ENC_CIRC) begin
      state1_nxt = circ1;
      state2_nxt = circ2;
      start1_nxt = circ1;
      start2_nxt = circ2;
    end

    // the register starts as {b(K-1) .. b(K-8)}, the top of the two last words
    if (i_seed_end) begin
      cc_reg_nxt   = cc_win_r[i_tail+:CC_REG_W];
      cc_start_nxt = cc_win_r[i_tail+:CC_REG_W];
    end
    if (i_start) begin
      state1_nxt = '0;
      state2_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state1_r   <= '0;
      state2_r   <= '0;
      start1_r   <= '0;
      start2_r   <= '0;
      cc_reg_r   <= '0;
      cc_start_r <= '0;
      cc_win_r   <= '0;
    end else begin
      state1_r   <= state1_nxt;
      state2_r   <= state2_nxt;
      start1_r   <= start1_nxt;
      start2_r   <= start2_nxt;
      cc_reg_r   <= cc_reg_nxt;
      cc_start_r <= cc_start_nxt;
      cc_win_r   <= cc_win_nxt;
    end
  end

  // second runs and the convolutional register end in their start state
  assign o_closure_fail = i_check && (i_turbo ?
      (state1_r != start1_r || state2_r != start2_r) : (cc_reg_r != cc_start_r));

`ifndef SYNTHESIS
  wfec_enc_trellis_seed_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_seed_end |-> i_state == ENC_SEED && !i_stage_valid);
`endif

endmodule

module wfec_siso_acs
  import wfec_pkg::*;
#(
    parameter bit BACKWARD = 1'b0,
    parameter int unsigned LSA_W = EXT_W + 1
) (
    input  tc_metrics_t                           i_metric,
    input  logic        [    LSA_W-1:0]           i_lsa,
    input  logic        [    LLR_W-1:0]           i_lp,
    output tc_metrics_t                           o_metric,
    output logic        [TC_STATES-1:0][SM_W-1:0] o_diff
);

  logic [1:0][1:0][SM_W-1:0] gamma;
  logic [TC_STATES-1:0][1:0][SM_W-1:0] candidate;

  // branch metrics by (u, p), modulo the metric width
  always_comb begin
    gamma[0][0] = SM_W'($signed(i_lsa)) + SM_W'($signed(i_lp));
    gamma[0][1] = SM_W'($signed(i_lsa));
    gamma[1][0] = SM_W'($signed(i_lp));
    gamma[1][1] = '0;
  end

  // candidates: forward over the two predecessors (by r3), backward over u
  always_comb begin
    for (int state = 0; state < TC_STATES; state++) begin
      for (int branch = 0; branch < 2; branch++) begin
        logic [2:0] code;
        logic bit_u;
        logic bit_a;
        logic bit_p;
        logic [2:0] other;
        code = 3'(state);
        if (BACKWARD) begin
          bit_u = branch[0];
          bit_a = bit_u ^ code[1] ^ code[0];
          bit_p = bit_a ^ code[2] ^ code[0];
          other = {bit_a, code[2], code[1]};
        end else begin
          bit_u = code[2] ^ code[0] ^ branch[0];
          bit_p = code[2] ^ code[1] ^ branch[0];
          other = {code[1], code[0], branch[0]};
        end
        candidate[state][branch] = i_metric[other] + gamma[bit_u][bit_p];
      end
    end
  end

  // modulo compare, x >= y when (x - y) mod 2**SM_W is in the lower half
  always_comb begin
    for (int state = 0; state < TC_STATES; state++) begin
      o_diff[state]   = candidate[state][0] - candidate[state][1];
      o_metric[state] = o_diff[state][SM_W-1] ? candidate[state][1] : candidate[state][0];
    end
  end

endmodule

module wfec_siso_spread_fv
  import wfec_pkg::*;
#(
    parameter bit BACKWARD = 1'b0,
    parameter int unsigned ROW = 0
) (
    input tc_metrics_t             i_metric,
    input logic        [LLR_W-1:0] i_sys,
    input logic        [LLR_W-1:0] i_par,
    input logic        [EXT_W-1:0] i_apri
);

  localparam int unsigned LSA_W = EXT_W + 1;
  localparam int unsigned WIDE_W = APP_W;
  localparam int BRANCH_SPAN = 125;
  localparam int SPREAD_MAX = 3 * BRANCH_SPAN;
  localparam int DIFF_MAX = SPREAD_MAX + BRANCH_SPAN;

  typedef logic signed [WIDE_W-1:0] wide_t;

  logic [LSA_W-1:0] lsa;
  tc_metrics_t metric_nxt;
  logic [TC_STATES-1:0][SM_W-1:0] diff;
  wide_t [TC_STATES-1:0] relative_now;
  wide_t [TC_STATES-1:0] relative_next;
  wide_t [1:0][1:0] gamma;
  wide_t [TC_STATES-1:0] true_diff;

  assign lsa = LSA_W'($signed(i_sys)) + LSA_W'($signed(i_apri));

  wfec_siso_acs #(
      .BACKWARD(BACKWARD),
      .LSA_W   (LSA_W)
  ) u_acs (
      .i_metric(i_metric),
      .i_lsa   (lsa),
      .i_lp    (i_par),
      .o_metric(metric_nxt),
      .o_diff  (diff)
  );

  // metrics relative to state 0, and the exact compare differences
  always_comb begin
    gamma[0][0] = WIDE_W'($signed(lsa)) + WIDE_W'($signed(i_par));
    gamma[0][1] = WIDE_W'($signed(lsa));
    gamma[1][0] = WIDE_W'($signed(i_par));
    gamma[1][1] = '0;
    for (int state = 0; state < TC_STATES; state++) begin
      logic signed [SM_W-1:0] delta;
      delta = i_metric[state] - i_metric[0];
      relative_now[state] = WIDE_W'(delta);
      delta = metric_nxt[state] - metric_nxt[0];
      relative_next[state] = WIDE_W'(delta);
    end
    for (int state = 0; state < TC_STATES; state++) begin
      logic  [2:0] code;
      wide_t [1:0] cand;
      code = 3'(state);
      for (int branch = 0; branch < 2; branch++) begin
        logic bit_a;
        bit_a = branch[0] ^ code[1] ^ code[0];
        if (BACKWARD) begin
          cand[branch] = relative_now[{bit_a, code[2], code[1]}] +
              gamma[branch[0]][bit_a^code[2]^code[0]];
        end else begin
          cand[branch] = relative_now[{code[1], code[0], branch[0]}] +
              gamma[code[2]^code[0]^branch[0]][code[2]^code[1]^branch[0]];
        end
      end
      true_diff[state] = cand[0] - cand[1];
    end
  end

  // states whose last k register bits differ stay within k * 125 of each other,
  // a refinement of the spread bound that holds from one step to the next
  function automatic wide_t pair_bound(input int unsigned i, input int unsigned j);
    logic [2:0] delta;
    int steps;
    delta = 3'(i ^ j);
    if (BACKWARD) begin
      steps = delta[2] ? 3 : delta[1] ? 2 : delta[0] ? 1 : 0;
    end else begin
      steps = delta[0] ? 3 : delta[1] ? 2 : delta[2] ? 1 : 0;
    end
    return WIDE_W'(steps * BRANCH_SPAN);
  endfunction

  // state 0 is pinned at zero to keep the solver fast, which the shift tasks allow
  always_comb begin
    assume ($signed(i_sys) >= -$signed(LLR_MAX));
    assume ($signed(i_par) >= -$signed(LLR_MAX));
    assume ($signed(i_apri) >= -$signed(EXT_MAX));
    assume (i_metric[0] == '0);
    for (int i = 0; i < TC_STATES; i++) begin
      for (int j = 0; j < TC_STATES; j++) begin
        assume (relative_now[i] - relative_now[j] <= pair_bound(i, j));
      end
    end
  end

  // one row of pair bounds per task, with the compare range
  always_comb begin
    for (int i = 0; i < TC_STATES; i++) begin
      assert (true_diff[i] <= WIDE_W'(DIFF_MAX));
      assert (true_diff[i] >= -WIDE_W'(DIFF_MAX));
      assert (SM_W'(true_diff[i]) == diff[i]);
      assert (relative_next[ROW] - relative_next[i] <= pair_bound(ROW, i));
      assert (relative_next[ROW] - relative_next[i] <= WIDE_W'(SPREAD_MAX));
    end
  end

endmodule

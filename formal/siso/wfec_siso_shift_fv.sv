module wfec_siso_shift_fv
  import wfec_pkg::*;
#(
    parameter bit BACKWARD = 1'b0,
    parameter int unsigned LSA_W = EXT_W + 1
) (
    input tc_metrics_t             i_metric,
    input logic        [ SM_W-1:0] i_shift,
    input logic        [LSA_W-1:0] i_lsa,
    input logic        [LLR_W-1:0] i_par
);

  tc_metrics_t shifted;
  tc_metrics_t plain_out;
  tc_metrics_t shifted_out;
  logic [TC_STATES-1:0][SM_W-1:0] plain_diff;
  logic [TC_STATES-1:0][SM_W-1:0] shifted_diff;

  always_comb begin
    for (int state = 0; state < TC_STATES; state++) begin
      shifted[state] = i_metric[state] + i_shift;
    end
  end

  wfec_siso_acs #(
      .BACKWARD(BACKWARD),
      .LSA_W   (LSA_W)
  ) u_plain (
      .i_metric(i_metric),
      .i_lsa   (i_lsa),
      .i_lp    (i_par),
      .o_metric(plain_out),
      .o_diff  (plain_diff)
  );

  wfec_siso_acs #(
      .BACKWARD(BACKWARD),
      .LSA_W   (LSA_W)
  ) u_shifted (
      .i_metric(shifted),
      .i_lsa   (i_lsa),
      .i_lp    (i_par),
      .o_metric(shifted_out),
      .o_diff  (shifted_diff)
  );

  // same decisions, outputs moved by the same constant
  always_comb begin
    for (int state = 0; state < TC_STATES; state++) begin
      assert (shifted_diff[state] == plain_diff[state]);
      assert (shifted_out[state] == plain_out[state] + i_shift);
    end
  end

endmodule

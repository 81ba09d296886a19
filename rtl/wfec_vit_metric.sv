module wfec_vit_metric
  import wfec_pkg::*;
#(
    parameter int unsigned STATE_W = 8,
    parameter int unsigned UNITS   = 64,
    parameter int unsigned GROUP_W = STATE_W - $clog2(UNITS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // metric array
    input  logic                          i_clear,
    input  logic [        2:0][STATE_W:0] i_gen,
    input  logic                          i_bm_load,
    input  logic [        2:0][LLR_W-1:0] i_llr,
    input  logic                          i_acs,
    input  logic [GROUP_W-1:0]            i_group,
    input  logic [GROUP_W-1:0]            i_next_group,
    input  logic                          i_first_step,
    output logic [  UNITS-1:0]            o_dec,

    // best state search over the old metrics
    input  logic               i_search,
    output logic               o_best_done,
    output logic [STATE_W-1:0] o_best,
    output logic               o_best_bites,
    output logic               o_bite_any,
    output logic [STATE_W-1:0] o_bite_state
);

  localparam int unsigned STATES = 1 << STATE_W;

  logic [STATES-1:0][PM_W-1:0] metric;
  logic [STATES-1:0][STATE_W-1:0] tag;
  logic [UNITS-1:0][PM_W-1:0] group_metric;
  logic [UNITS-1:0][PM_W-1:0] diff;

  wfec_vit_acs #(
      .STATE_W(STATE_W),
      .UNITS  (UNITS)
  ) u_acs (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_clear       (i_clear),
      .i_gen         (i_gen),
      .i_bm_load     (i_bm_load),
      .i_llr         (i_llr),
      .i_acs         (i_acs),
      .i_group       (i_group),
      .i_next_group  (i_next_group),
      .i_first_step  (i_first_step),
      .o_dec         (o_dec),
      .o_metric      (metric),
      .o_tag         (tag),
      .o_group_metric(group_metric),
      .o_diff        (diff)
  );

  wfec_vit_best #(
      .STATE_W(STATE_W),
      .UNITS  (UNITS)
  ) u_best (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_valid       (i_search),
      .i_group       (i_group),
      .i_group_metric(group_metric),
      .i_tag         (tag),
      .o_done        (o_best_done),
      .o_best        (o_best),
      .o_best_bites  (o_best_bites),
      .o_bite_any    (o_bite_any),
      .o_bite_state  (o_bite_state)
  );

  logic unused_metrics;
  assign unused_metrics = ^{metric, diff};

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_search |-> group_metric == metric[int'(i_group)*UNITS+:UNITS]);
`endif

endmodule

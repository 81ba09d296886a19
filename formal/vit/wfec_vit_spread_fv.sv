module wfec_vit_spread_fv
  import wfec_pkg::*;
#(
    parameter int unsigned STATE_W = 4,
    parameter int unsigned UNITS   = 8
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic [2:0][STATE_W:0] i_gen,
    input logic [2:0][LLR_W-1:0] i_llr,
    input logic                  i_first_step
);

  localparam int unsigned STATES = 1 << STATE_W;
  localparam int unsigned GROUP_W = STATE_W - $clog2(UNITS);
  localparam logic [GROUP_W-1:0] LAST_GROUP = '1;
  localparam int unsigned WIDE_W = PM_W + 2;
  localparam int BM_SPAN = 3 * int'(LLR_MAX);
  localparam int SPREAD_MAX = 744;
  localparam int DIFF_MAX = SPREAD_MAX + BM_SPAN;

  typedef logic signed [WIDE_W-1:0] wide_t;

  // formal start, the only value taken from the initial state
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  // llrs in range, reset first
  always_comb begin
    if (init_r) assume (!i_rst_n);
    for (int j = 0; j < 3; j++) begin
      assume ($signed(i_llr[j]) >= -$signed(LLR_MAX));
    end
  end

  // steps back to back, as in a pass
  logic [GROUP_W-1:0] group_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) group_r <= '0;
    else group_r <= group_r + GROUP_W'(1);
  end

  logic [UNITS-1:0] dec;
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
      .i_clear       (!i_rst_n),
      .i_gen         (i_gen),
      .i_bm_load     (!i_rst_n || group_r == LAST_GROUP),
      .i_llr         (i_llr),
      .i_acs         (i_rst_n),
      .i_group       (group_r),
      .i_next_group  (i_rst_n ? group_r + GROUP_W'(1) : '0),
      .i_first_step  (i_first_step),
      .o_dec         (dec),
      .o_metric      (metric),
      .o_tag         (tag),
      .o_group_metric(group_metric),
      .o_diff        (diff)
  );

  // States that agree in their oldest p bits share an ancestor p steps back, so they lie within
  // (STATE_W - p) branch spans. The bound on every pair makes the property inductive, but it
  // is tight, so only the induction task checks it.
  function automatic int pair_bound(input int unsigned i, input int unsigned j);
    int steps;
    steps = 0;
    for (int p = int'(STATE_W) - 1; p >= 0; p--) begin
      if (((i ^ j) >> p) & 1) steps = int'(STATE_W) - p;
    end
    return steps * BM_SPAN;
  endfunction

  wide_t [STATES-1:0] rel;
  wide_t low;
  wide_t high;

  always_comb begin
    low  = '0;
    high = '0;
    for (int s = 0; s < STATES; s++) begin
      rel[s] = WIDE_W'($signed(PM_W'(metric[s] - metric[0])));
      if (rel[s] < low) low = rel[s];
      if (rel[s] > high) high = rel[s];
    end
  end

  // pair bounds, spread and compare range
  always_comb begin
    if (!init_r && i_rst_n) begin
`ifdef WFEC_PAIR_BOUNDS
      for (int i = 0; i < STATES; i++) begin
        for (int j = i + 1; j < STATES; j++) begin
          assert ($signed(PM_W'(metric[i] - metric[j])) <= $signed(PM_W'(pair_bound(i, j))));
          assert ($signed(PM_W'(metric[i] - metric[j])) >= -$signed(PM_W'(pair_bound(i, j))));
        end
      end
      // the group metrics, selected a cycle ahead, are those of the running group
      assert (group_metric == metric[int'(group_r)*UNITS+:UNITS]);
`endif
      assert (high - low <= WIDE_W'(SPREAD_MAX));
      for (int unit = 0; unit < UNITS; unit++) begin
        assert ($signed(diff[unit]) <= $signed(PM_W'(DIFF_MAX)));
        assert ($signed(diff[unit]) >= -$signed(PM_W'(DIFF_MAX)));
      end
    end
  end

  logic unused_outputs;
  assign unused_outputs = ^{dec, tag, group_metric};

endmodule

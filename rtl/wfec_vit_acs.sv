module wfec_vit_acs
  import wfec_pkg::*;
#(
    parameter int unsigned STATE_W = 8,
    parameter int unsigned UNITS   = 64,
    parameter int unsigned STATES  = 1 << STATE_W,
    parameter int unsigned GROUP_W = STATE_W - $clog2(UNITS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // job start: metrics to zero, generators taken
    input logic                  i_clear,
    input logic [2:0][STATE_W:0] i_gen,

    // branch metric table of the next step
    input logic                  i_bm_load,
    input logic [2:0][LLR_W-1:0] i_llr,

    // one group of states a cycle
    input  logic                            i_acs,
    input  logic [GROUP_W-1:0]              i_group,
    input  logic [GROUP_W-1:0]              i_next_group,
    input  logic                            i_first_step,
    output logic [  UNITS-1:0]              o_dec,
    output logic [ STATES-1:0][   PM_W-1:0] o_metric,
    output logic [ STATES-1:0][STATE_W-1:0] o_tag,
    output logic [  UNITS-1:0][   PM_W-1:0] o_group_metric,
    output logic [  UNITS-1:0][   PM_W-1:0] o_diff
);

  localparam int unsigned BFLY = UNITS / 2;
  localparam int unsigned BFLY_W = $clog2(BFLY);
  localparam int unsigned UNIT_W = $clog2(UNITS);
  localparam int unsigned GROUPS = 1 << GROUP_W;
  localparam int unsigned CODES = 8;
  localparam int unsigned BM_W = 8;
  localparam logic [GROUP_W-1:0] LAST_GROUP = GROUP_W'(GROUPS - 1);

  typedef logic [PM_W-1:0] metric_t;
  typedef logic [STATE_W-1:0] state_t;

  logic [2:0][STATE_W:0] gen_r;
  logic [UNITS-1:0][1:0][2:0] unit_code_r;
  logic [CODES-1:0][BM_W-1:0] bm_r;
  logic [CODES-1:0][BM_W-1:0] group_bm_r;

  metric_t [STATES-1:0] old_metric_r;
  state_t [STATES-1:0] old_tag_r;
  metric_t [STATES-1:0] new_metric_r;
  state_t [STATES-1:0] new_tag_r;
  metric_t [UNITS-1:0] group_metric_r;

  metric_t [UNITS-1:0] acs_metric;
  state_t [UNITS-1:0] acs_tag;
  logic [2:0][STATE_W:0] gen_nxt;
  logic [CODES-1:0][BM_W-1:0] bm_load;
  logic [CODES-1:0][BM_W-1:0] bm_nxt;
  logic [2:0] group_code_nxt;
  logic [CODES-1:0][BM_W-1:0] group_bm_nxt;
  metric_t [UNITS-1:0] turn_metric;
  metric_t [UNITS-1:0] group_metric_nxt;

  // generators, and the code words of every unit apart from the group bits
  always_ff @(posedge i_clk) begin
    if (i_clear) begin
      gen_r <= i_gen;
      for (int unit = 0; unit < UNITS; unit++) begin
        for (int j = 0; j < 3; j++) begin
          logic code;
          code = ^(i_gen[j][BFLY_W:1] & BFLY_W'(unit)) ^ (unit[BFLY_W] & i_gen[j][STATE_W]);
          unit_code_r[unit][0][j] <= code;
          unit_code_r[unit][1][j] <= code ^ i_gen[j][0];
        end
      end
    end
  end

  // branch metrics of the eight code words
  always_comb begin
    for (int c = 0; c < CODES; c++) begin
      logic signed [BM_W-1:0] sum;
      sum = '0;
      for (int j = 0; j < 3; j++) begin
        if (!c[j]) sum = sum + BM_W'($signed(i_llr[j]));
      end
      bm_load[c] = BM_W'(sum);
    end
  end

  assign bm_nxt = i_bm_load ? bm_load : bm_r;

  always_ff @(posedge i_clk) begin
    bm_r <= bm_nxt;
  end

  // The group's metrics and branch metrics are selected a cycle ahead, from the group that
  // follows, to keep the group decode off the compare path. The group after the last one is
  // group 0, whose old metrics come from the new bank when the banks turn over. The selection
  // needs to be right only ahead of an acs cycle, or ahead of a cycle that reads the group
  // metrics.
  assign gen_nxt = i_clear ? i_gen : gen_r;

  always_comb begin
    for (int j = 0; j < 3; j++) begin
      group_code_nxt[j] = ^(gen_nxt[j][STATE_W-1:BFLY_W+1] & i_next_group);
    end
    for (int c = 0; c < CODES; c++) begin
      group_bm_nxt[c] = bm_nxt[3'(c)^group_code_nxt];
    end
  end

  always_comb begin
    for (int i = 0; i < UNITS; i++) begin
      state_t state;
      state = state_t'(i);
      if (state[STATE_W-2:BFLY_W] == LAST_GROUP) begin
        turn_metric[i] = acs_metric[{state[STATE_W-1], state[BFLY_W-1:0]}];
      end else begin
        turn_metric[i] = new_metric_r[i];
      end
      group_metric_nxt[i] = old_metric_r[{i_next_group, UNIT_W'(i)}];
    end
    if (i_clear) group_metric_nxt = '0;
    else if (i_acs && i_group == LAST_GROUP) group_metric_nxt = turn_metric;
  end

  always_ff @(posedge i_clk) begin
    group_bm_r     <= group_bm_nxt;
    group_metric_r <= group_metric_nxt;
  end

  // butterflies: old states {x, b} feed new states {u, x}
  always_comb begin
    for (int b = 0; b < BFLY; b++) begin
      logic [STATE_W-2:0] x;
      state_t pred0, pred1;
      metric_t metric0, metric1;
      state_t tag0, tag1;
      x = {i_group, BFLY_W'(b)};
      pred0 = {x, 1'b0};
      pred1 = {x, 1'b1};
      metric0 = group_metric_r[{BFLY_W'(b), 1'b0}];
      metric1 = group_metric_r[{BFLY_W'(b), 1'b1}];
      tag0 = i_first_step ? pred0 : old_tag_r[pred0];
      tag1 = i_first_step ? pred1 : old_tag_r[pred1];

      for (int u = 0; u < 2; u++) begin
        metric_t cand0, cand1, diff;
        int unsigned unit;
        unit = u * BFLY + b;
        cand0 = metric0 + PM_W'($signed(group_bm_r[unit_code_r[unit][0]]));
        cand1 = metric1 + PM_W'($signed(group_bm_r[unit_code_r[unit][1]]));
        diff = cand0 - cand1;

        // survivor S0 on a tie
        o_dec[unit] = diff[PM_W-1];
        o_diff[unit] = diff;
        acs_metric[unit] = diff[PM_W-1] ? cand1 : cand0;
        acs_tag[unit] = diff[PM_W-1] ? tag1 : tag0;
      end
    end
  end

  // new bank for all but the last group, which goes straight to the old bank
  always_ff @(posedge i_clk) begin
    if (i_acs && i_group != LAST_GROUP) begin
      for (int unit = 0; unit < UNITS; unit++) begin
        state_t next;
        next = {unit[BFLY_W], i_group, unit[BFLY_W-1:0]};
        new_metric_r[next] <= acs_metric[unit];
        new_tag_r[next] <= acs_tag[unit];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_clear) begin
      old_metric_r <= '0;
    end else if (i_acs && i_group == LAST_GROUP) begin
      for (int s = 0; s < STATES; s++) begin
        state_t state;
        state = state_t'(s);
        if (state[STATE_W-2:BFLY_W] == LAST_GROUP) begin
          old_metric_r[s] <= acs_metric[{state[STATE_W-1], state[BFLY_W-1:0]}];
          old_tag_r[s] <= acs_tag[{state[STATE_W-1], state[BFLY_W-1:0]}];
        end else begin
          old_metric_r[s] <= new_metric_r[s];
          old_tag_r[s] <= new_tag_r[s];
        end
      end
    end
  end

  assign o_metric = old_metric_r;
  assign o_tag = old_tag_r;
  assign o_group_metric = group_metric_r;

`ifndef SYNTHESIS
  localparam int BM_SPAN = 3 * int'(LLR_MAX);
  localparam int SPREAD_MAX = int'(STATE_W) * BM_SPAN;
  localparam int DIFF_MAX = SPREAD_MAX + BM_SPAN;

  logic metrics_valid_r;
  int spread;
  int diff_peak;
  logic [2:0] group_code;
  logic group_bm_ok;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      metrics_valid_r <= 1'b0;
    end else if (i_clear) begin
      metrics_valid_r <= 1'b1;
    end
  end

  always_comb begin
    for (int j = 0; j < 3; j++) begin
      group_code[j] = ^(gen_r[j][STATE_W-1:BFLY_W+1] & i_group);
    end
    group_bm_ok = 1'b1;
    for (int c = 0; c < CODES; c++) begin
      if (group_bm_r[c] != bm_r[3'(c)^group_code]) group_bm_ok = 1'b0;
    end
  end

  // spread relative to state 0, exact while it stays below half the modulo range
  always_comb begin
    int low, high;
    low  = 0;
    high = 0;
    for (int s = 1; s < STATES; s++) begin
      metric_t rel;
      rel = old_metric_r[s] - old_metric_r[0];
      if (int'($signed(rel)) < low) low = int'($signed(rel));
      if (int'($signed(rel)) > high) high = int'($signed(rel));
    end
    spread = high - low;
    diff_peak = 0;
    for (int unit = 0; unit < UNITS; unit++) begin
      int d;
      d = int'($signed(o_diff[unit]));
      if (d < 0) d = -d;
      if (d > diff_peak) diff_peak = d;
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) metrics_valid_r |-> spread <= SPREAD_MAX);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   metrics_valid_r && i_acs |-> diff_peak <= DIFF_MAX);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bm_load |-> !i_acs || i_group == LAST_GROUP);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clear |-> !i_acs);

  // selection a cycle ahead
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_acs && i_group == LAST_GROUP |-> i_next_group == '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   metrics_valid_r && i_acs |->
                   group_metric_r == old_metric_r[int'(i_group)*UNITS+:UNITS]);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) metrics_valid_r && i_acs |-> group_bm_ok);
`endif

endmodule

module wfec_vit_best
  import wfec_pkg::*;
#(
    parameter int unsigned STATE_W = 8,
    parameter int unsigned UNITS   = 64,
    parameter int unsigned STATES  = 1 << STATE_W,
    parameter int unsigned GROUP_W = STATE_W - $clog2(UNITS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // one group of old metrics a cycle, groups in increasing order, metrics of the group only
    input logic                            i_valid,
    input logic [GROUP_W-1:0]              i_group,
    input logic [  UNITS-1:0][   PM_W-1:0] i_group_metric,
    input logic [ STATES-1:0][STATE_W-1:0] i_tag,

    output logic               o_done,
    output logic [STATE_W-1:0] o_best,
    output logic               o_best_bites,
    output logic               o_bite_any,
    output logic [STATE_W-1:0] o_bite_state
);

  localparam int unsigned LEVELS = $clog2(UNITS);
  localparam int unsigned UNIT_W = LEVELS;
  localparam int unsigned STAGES = (LEVELS + 1) / 2;
  localparam logic [GROUP_W-1:0] LAST_GROUP = '1;

  typedef struct packed {
    logic [PM_W-1:0]    metric;
    logic [STATE_W-1:0] state;
    logic               bites;
  } entry_t;

  // modulo compare, the left entry wins a tie
  function automatic logic left_wins(input logic [PM_W-1:0] left, input logic [PM_W-1:0] right);
    logic [PM_W-1:0] diff;
    diff = left - right;
    return !diff[PM_W-1];
  endfunction

  function automatic entry_t pick_best(input entry_t left, input entry_t right);
    return left_wins(left.metric, right.metric) ? left : right;
  endfunction

  function automatic entry_t pick_bite(input entry_t left, input entry_t right);
    return (left.bites && (!right.bites || left_wins(left.metric, right.metric))) ? left : right;
  endfunction

  // leaves in state order
  entry_t [UNITS-1:0] leaf;

  always_comb begin
    for (int unit = 0; unit < UNITS; unit++) begin
      logic [STATE_W-1:0] state;
      state = {i_group, UNIT_W'(unit)};
      leaf[unit].metric = i_group_metric[unit];
      leaf[unit].state = state;
      leaf[unit].bites = (i_tag[state] == state);
    end
  end

  // two levels of compare between registers
  for (genvar level = 1; level <= LEVELS; level++) begin : g_level
    localparam int unsigned NODES = UNITS >> level;
    localparam bit REGISTERED = ((LEVELS - level) % 2) == 0;

    entry_t [2*NODES-1:0] best_in;
    entry_t [2*NODES-1:0] bite_in;
    entry_t [  NODES-1:0] best_win;
    entry_t [  NODES-1:0] bite_win;
    entry_t [  NODES-1:0] best_out;
    entry_t [  NODES-1:0] bite_out;

    if (level == 1) begin : g_leaves
      assign best_in = leaf;
      assign bite_in = leaf;
    end else begin : g_inner
      assign best_in = g_level[level-1].best_out;
      assign bite_in = g_level[level-1].bite_out;
    end

    always_comb begin
      for (int n = 0; n < NODES; n++) begin
        best_win[n] = pick_best(best_in[2*n], best_in[2*n+1]);
        bite_win[n] = pick_bite(bite_in[2*n], bite_in[2*n+1]);
      end
    end

    if (REGISTERED) begin : g_reg
      always_ff @(posedge i_clk) begin
        best_out <= best_win;
        bite_out <= bite_win;
      end
    end else begin : g_comb
      assign best_out = best_win;
      assign bite_out = bite_win;
    end
  end

  entry_t best_root;
  entry_t bite_root;
  assign best_root = g_level[LEVELS].best_out[0];
  assign bite_root = g_level[LEVELS].bite_out[0];

  logic [STAGES-1:0] valid_r;
  logic [STAGES-1:0] first_r;
  logic [STAGES-1:0] last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-2:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    first_r <= {first_r[STAGES-2:0], i_group == '0};
    last_r  <= {last_r[STAGES-2:0], i_group == LAST_GROUP};
  end

  // groups arrive in state order, so the earlier group keeps a tie
  entry_t best_acc_r;
  entry_t bite_acc_r;
  logic   done_r;

  always_ff @(posedge i_clk) begin
    if (valid_r[STAGES-1]) begin
      if (first_r[STAGES-1]) begin
        best_acc_r <= best_root;
        bite_acc_r <= bite_root;
      end else begin
        best_acc_r <= pick_best(best_acc_r, best_root);
        bite_acc_r <= pick_bite(bite_acc_r, bite_root);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r <= 1'b0;
    end else begin
      done_r <= valid_r[STAGES-1] && last_r[STAGES-1];
    end
  end

  assign o_done       = done_r;
  assign o_best       = best_acc_r.state;
  assign o_best_bites = best_acc_r.bites;
  assign o_bite_any   = bite_acc_r.bites;
  assign o_bite_state = bite_acc_r.state;

`ifndef SYNTHESIS
  // Groups come in order from the first. A stop can end the stream before the last group, so
  // the feeder checks that an unstopped search is back to back.
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && !$past(
      i_valid
  ) |-> i_group == '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && $past(
      i_valid
  ) |-> i_group == $past(
      i_group
  ) + 1'b1);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_valid && i_group == LAST_GROUP |=> !i_valid);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_done && o_best_bites |-> o_bite_any && o_bite_state == o_best);
`endif

endmodule

module wfec_dmd_acq_sched
  import wfec_dmd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic [CHANNELS-1:0]             i_req,
    input logic [CHANNELS-1:0][TIME_W-1:0] i_deadline,
    input logic [CHANNELS-1:0]             i_stop,
    input logic                            i_idle,

    output logic                o_take,
    output logic [    CH_W-1:0] o_take_ch,
    output logic [CHANNELS-1:0] o_taken
);

  logic [CHANNELS-1:0] req_r;
  logic [CHANNELS-1:0][CHANNELS-1:0] before_r;
  logic [CHANNELS-1:0] eligible;
  logic [CHANNELS-1:0] win;

  // pairwise order, earlier deadline first and the lower channel on a tie
  always_ff @(posedge i_clk) begin
    for (int a = 0; a < CHANNELS; a++) begin
      for (int b = 0; b < CHANNELS; b++) begin
        logic signed [TIME_W-1:0] diff;
        diff = i_deadline[a] - i_deadline[b];
        before_r[a][b] <= diff < 0 || (diff == 0 && a < b);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) req_r <= '0;
    else req_r <= i_req;
  end

  // a request is compared from its second cycle, when its order bits are valid
  assign eligible = i_req & req_r & ~i_stop;

  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      win[c] = eligible[c];
      for (int d = 0; d < CHANNELS; d++) begin
        if (d != c && eligible[d] && !before_r[c][d]) win[c] = 1'b0;
      end
    end
  end

  always_comb begin
    o_take_ch = '0;
    for (int c = 0; c < CHANNELS; c++) begin
      if (win[c]) o_take_ch = CH_W'(c);
    end
  end

  assign o_take  = i_idle && |win;
  assign o_taken = i_idle ? win : '0;

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(win));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |eligible |-> |win);

  // a take goes to a request in its second cycle, never to a stopped channel, and to the earliest
  // deadline with the lower channel on a tie
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_take == (o_taken != '0));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_take |-> i_idle && o_taken[o_take_ch]);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_idle && (i_req & $past(
      i_req
  ) & ~i_stop) != '0 |-> o_take);

  for (genvar c = 0; c < CHANNELS; c++) begin : g_order
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_taken[c] |-> i_req[c] && $past(
        i_req[c]
    ) && !i_stop[c]);
    for (genvar d = 0; d < CHANNELS; d++) begin : g_other
      if (d != c) begin : g_pair
        assert property (@(posedge i_clk) disable iff (!i_rst_n) o_taken[c] && i_req[d] && $past(
            i_req[d]
        ) && !i_stop[d] |-> $signed(
            i_deadline[c] - i_deadline[d]
        ) < 0 || (i_deadline[c] == i_deadline[d] && c < d));
      end
    end
  end
`endif

endmodule

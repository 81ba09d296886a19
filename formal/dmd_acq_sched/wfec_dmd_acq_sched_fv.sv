module wfec_dmd_acq_sched_fv
  import wfec_dmd_pkg::*;
(
    input logic i_clk,

    input logic [CHANNELS-1:0]             i_req,
    input logic [CHANNELS-1:0][TIME_W-1:0] i_deadline,
    input logic [CHANNELS-1:0]             i_stop,
    input logic                            i_idle
);

  logic rst_n = 1'b0;
  logic take;
  logic [CH_W-1:0] take_ch;
  logic [CHANNELS-1:0] taken;

  wfec_dmd_acq_sched u_sched (
      .i_clk     (i_clk),
      .i_rst_n   (rst_n),
      .i_req     (i_req),
      .i_deadline(i_deadline),
      .i_stop    (i_stop),
      .i_idle    (i_idle),
      .o_take    (take),
      .o_take_ch (take_ch),
      .o_taken   (taken)
  );

  always_ff @(posedge i_clk) rst_n <= 1'b1;

  logic [CHANNELS-1:0] req_r, taken_r, stop_r;
  logic [CHANNELS-1:0][TIME_W-1:0] deadline_r;
  logic [CHANNELS-1:0] eligible;

  always_ff @(posedge i_clk) begin
    req_r      <= rst_n ? i_req : '0;
    taken_r    <= rst_n ? taken : '0;
    stop_r     <= rst_n ? i_stop : '0;
    deadline_r <= i_deadline;
  end

  // the tracker: a request holds its deadline, and falls after a take or a stop
  always_comb begin
    if (!rst_n) assume (i_req == '0);
    for (int c = 0; c < CHANNELS; c++) begin
      if (req_r[c] && i_req[c]) assume (i_deadline[c] == deadline_r[c]);
      if (taken_r[c] || stop_r[c]) assume (!i_req[c]);
    end
  end

  // Deadlines of waiting bursts lie within 2**30 cycles of one another. Pairs within 2**31 can
  // still form a cycle with three or more channels, so no order would exist.
  always_comb begin
    for (int a = 0; a < CHANNELS; a++) begin
      for (int b = 0; b < CHANNELS; b++) begin
        logic [TIME_W-1:0] diff;
        diff = i_deadline[a] - i_deadline[b];
        if (i_req[a] && i_req[b])
          assume (diff[TIME_W-1:TIME_W-2] == 2'b00 || diff[TIME_W-1:TIME_W-2] == 2'b11);
      end
    end
  end

  assign eligible = i_req & req_r & ~i_stop;

  function automatic logic earlier(input int unsigned a, input int unsigned b);
    logic signed [TIME_W-1:0] diff;
    diff = i_deadline[a] - i_deadline[b];
    return diff < 0 || (diff == 0 && a < b);
  endfunction

  always_ff @(posedge i_clk) begin
    if (rst_n) begin
      assert (take == (taken != '0));
      assert ((taken & (taken - 1'b1)) == '0);
      assert (!take || taken[take_ch]);
      assert (!take || i_idle);
      assert (!i_idle || eligible == '0 || take);
      for (int c = 0; c < CHANNELS; c++) begin
        if (taken[c]) begin
          assert (eligible[c]);
          assert (!i_stop[c]);
          for (int d = 0; d < CHANNELS; d++) begin
            if (d != c && eligible[d]) assert (earlier(c, d));
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (rst_n) begin
      cover (taken[0] && eligible[CHANNELS-1] && i_deadline[0] == i_deadline[CHANNELS-1]);
      cover (taken[0] && eligible[CHANNELS-1] && i_deadline[0][TIME_W-1] != i_deadline[CHANNELS-1][TIME_W-1]);
    end
  end

endmodule

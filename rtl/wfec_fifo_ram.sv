module wfec_fifo_ram #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 64,
    parameter int unsigned CW    = $clog2(DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,

    input  logic             i_push,
    input  logic [WIDTH-1:0] i_wdata,
    input  logic             i_inject,
    input  logic             i_pop,
    output logic [WIDTH-1:0] o_rdata,
    output logic             o_rerr,
    output logic             o_empty,
    output logic             o_full,
    output logic [   CW-1:0] o_count
);

  localparam int unsigned PW = $clog2(DEPTH);

  // two cycles of read latency and one word at the head
  localparam int unsigned LATENCY = 2;
  localparam int unsigned PREFETCH = 4;
  localparam int unsigned QW = $clog2(PREFETCH);
  localparam int unsigned QCW = $clog2(PREFETCH + 1);

  typedef struct packed {
    logic             err;
    logic [WIDTH-1:0] data;
  } entry_t;

  logic [PW-1:0] wr_ptr_r, wr_ptr_nxt;
  logic [PW-1:0] rd_ptr_r, rd_ptr_nxt;
  logic [CW-1:0] stored_r, stored_nxt;
  logic [CW-1:0] count_r, count_nxt;
  logic [LATENCY-1:0] inflight_r, inflight_nxt;
  logic [QW-1:0] head_r, head_nxt;
  logic [QW-1:0] tail_r, tail_nxt;
  logic [QCW-1:0] queued_r, queued_nxt;
  entry_t queue_r[PREFETCH];

  logic bypass;
  logic ram_we;
  logic ram_re;
  logic arrive;
  logic queue_push;
  logic [QCW:0] reserved;
  logic [WIDTH-1:0] ram_rdata;
  logic ram_rerr;
  entry_t queue_in;

  function automatic logic [PW-1:0] bump(input logic [PW-1:0] p);
    return (32'(p) == DEPTH - 1) ? '0 : p + PW'(1);
  endfunction

  // words in the queue and on their way to it
  assign reserved = (QCW + 1)'(queued_r) + (QCW + 1)'($countones(inflight_r));

  // a push into an empty store goes straight to the queue, older words come first otherwise
  assign bypass = i_push && stored_r == '0 && inflight_r == '0 && 32'(queued_r) < PREFETCH;
  assign ram_we = i_push && !bypass && !i_clear;
  assign ram_re = stored_r != '0 && 32'(reserved) < PREFETCH;
  assign arrive = inflight_r[LATENCY-1];
  assign queue_push = (bypass || arrive) && !i_clear;

  wfec_ram_2p #(
      .DEPTH      (DEPTH),
      .UNITS      (1),
      .UNIT_W     (WIDTH),
      .WRITE_WHOLE(1'b1)
  ) u_ram (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_we    (ram_we),
      .i_waddr (wr_ptr_r),
      .i_wmask (1'b1),
      .i_wdata (i_wdata),
      .i_inject(i_inject),
      .i_re    (ram_re),
      .i_raddr (rd_ptr_r),
      .o_rdata (ram_rdata),
      .o_rerr  (ram_rerr)
  );

  // bypassed words take the injected error as the store would have
  always_comb begin
    if (arrive) begin
      queue_in = '{err: ram_rerr, data: ram_rdata};
    end else begin
      queue_in = '{err: i_inject, data: i_wdata};
    end
  end

  // pointers and counts
  always_comb begin
    wr_ptr_nxt   = wr_ptr_r;
    rd_ptr_nxt   = rd_ptr_r;
    stored_nxt   = stored_r;
    count_nxt    = count_r;
    inflight_nxt = {inflight_r[LATENCY-2:0], ram_re};
    head_nxt     = head_r;
    tail_nxt     = tail_r;
    queued_nxt   = queued_r;

    if (ram_we) begin
      wr_ptr_nxt = bump(wr_ptr_r);
      stored_nxt = stored_nxt + CW'(1);
    end
    if (ram_re) begin
      rd_ptr_nxt = bump(rd_ptr_r);
      stored_nxt = stored_nxt - CW'(1);
    end
    if (queue_push) begin
      tail_nxt   = tail_r + QW'(1);
      queued_nxt = queued_nxt + QCW'(1);
    end
    if (i_pop) begin
      head_nxt   = head_r + QW'(1);
      queued_nxt = queued_nxt - QCW'(1);
    end
    if (i_push && !i_pop) count_nxt = count_r + CW'(1);
    if (!i_push && i_pop) count_nxt = count_r - CW'(1);

    if (i_clear) begin
      wr_ptr_nxt   = '0;
      rd_ptr_nxt   = '0;
      stored_nxt   = '0;
      count_nxt    = '0;
      inflight_nxt = '0;
      head_nxt     = '0;
      tail_nxt     = '0;
      queued_nxt   = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r   <= '0;
      rd_ptr_r   <= '0;
      stored_r   <= '0;
      count_r    <= '0;
      inflight_r <= '0;
      head_r     <= '0;
      tail_r     <= '0;
      queued_r   <= '0;
    end else begin
      wr_ptr_r   <= wr_ptr_nxt;
      rd_ptr_r   <= rd_ptr_nxt;
      stored_r   <= stored_nxt;
      count_r    <= count_nxt;
      inflight_r <= inflight_nxt;
      head_r     <= head_nxt;
      tail_r     <= tail_nxt;
      queued_r   <= queued_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (queue_push) queue_r[tail_r] <= queue_in;
  end

  assign o_rdata = queue_r[head_r].data;
  assign o_rerr  = queue_r[head_r].err;
  assign o_empty = queued_r == '0;
  assign o_full  = 32'(count_r) == DEPTH;
  assign o_count = count_r;

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> (!o_full || i_pop));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> !o_empty);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count_r) <= DEPTH);

  // every word is in the store, on its way or queued
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   32'(count_r) == 32'(stored_r) + 32'(reserved));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(reserved) <= PREFETCH);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(bypass && arrive));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   queue_push |-> 32'(queued_r) < PREFETCH || i_pop);
`endif

  if (DEPTH < 2) begin : g_depth_check
    $error("wfec_fifo_ram DEPTH must be at least 2");
  end

endmodule

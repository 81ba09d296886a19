module wfec_dma_wrc
  import wfec_pkg::*;
#(
    parameter int unsigned DEPTH = 32,
    parameter int unsigned LEN_W = $clog2(AXI_MAX_BEATS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // client
    input  logic                  i_req_valid,
    input  dma_req_t              i_req,
    output logic                  o_req_ready,
    input  logic                  i_beat_valid,
    input  logic     [AXI_DW-1:0] i_beat,
    output logic                  o_beat_ready,
    output logic                  o_done,
    output logic                  o_err,
    output logic     [       1:0] o_resp,
    output logic                  o_parity,
    input  logic                  i_flush,
    input  logic                  i_inject,
    output logic                  o_inject_taken,

    // burst issue
    output logic              o_burst_valid,
    output logic [AXI_AW-1:0] o_burst_addr,
    output logic [ LEN_W-1:0] o_burst_len,
    output logic [AXI_SW-1:0] o_burst_strb,
    input  logic              i_burst_take,

    // write data and response
    input  logic              i_data_pop,
    output logic [AXI_DW-1:0] o_data,
    output logic              o_data_drop,
    input  logic              i_resp_valid,
    input  logic [       1:0] i_resp
);

  localparam int unsigned BEAT_LSB = $clog2(AXI_SW);
  localparam int unsigned BEAT_W = BYTES_W - BEAT_LSB + 1;
  localparam int unsigned CW = $clog2(DEPTH + 1);
  localparam int unsigned BURSTS_W = $clog2(AXI_MAX_WR + 1);
  localparam int unsigned PARITY_UNIT_W = 32;

  logic active_r, active_nxt;
  logic flushing_r, flushing_nxt;
  logic [BEAT_W-1:0] accept_left_r, accept_left_nxt;
  logic [CW-1:0] unclaimed_r, unclaimed_nxt;
  logic [BURSTS_W-1:0] bursts_r, bursts_nxt;
  logic [BEAT_LSB-1:0] tail_r, tail_nxt;
  logic err_r, err_nxt;
  logic [1:0] resp_r, resp_nxt;
  logic parity_r, parity_nxt;
  logic done_r, done_nxt;

  logic accept;
  logic flush;
  logic stopping;
  logic push;
  logic clear;
  logic split_busy;
  logic split_final;
  logic fifo_empty;
  logic fifo_rerr;
  logic fifo_full;
  logic [CW-1:0] fifo_count;
  logic [BEAT_W-1:0] req_beats;

  assign accept = i_req_valid && o_req_ready;

  // a flush that meets the done pulse finds the request already ended
  assign flush = i_flush && !done_r;
  assign o_req_ready = !active_r && !flushing_r;

  // an error response or a failed word ends the request once its issued bursts are answered
  assign stopping = active_r && (err_r || parity_r);
  assign req_beats = BEAT_W'((32'(i_req.bytes) + AXI_SW - 1) >> BEAT_LSB);

  wfec_dma_split #(
      .LEN_W(LEN_W)
  ) u_split (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_load (accept),
      .i_req  (i_req),
      .i_take (i_burst_take),
      .i_stop (flush || stopping),
      .o_busy (split_busy),
      .o_addr (o_burst_addr),
      .o_len  (o_burst_len),
      .o_final(split_final)
  );

  // beat buffer
  assign o_beat_ready = active_r && !flushing_r && !stopping && accept_left_r != '0 && !fifo_full;
  assign push = i_beat_valid && o_beat_ready;

  wfec_dma_fifo #(
      .WIDTH (AXI_DW),
      .DEPTH (DEPTH),
      .UNIT_W(PARITY_UNIT_W)
  ) u_fifo (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_clear (clear),
      .i_push  (push),
      .i_wdata (i_beat),
      .i_inject(i_inject),
      .i_pop   (i_data_pop),
      .o_rdata (o_data),
      .o_rerr  (fifo_rerr),
      .o_empty (fifo_empty),
      .o_full  (fifo_full),
      .o_count (fifo_count)
  );

  assign o_inject_taken = i_inject && push;

  // from a word with bad parity to the end of the request every beat goes out without strobes
  assign o_data_drop = fifo_rerr || parity_r;

  // a burst goes out only once all its beats are buffered
  assign o_burst_valid = split_busy && !flushing_r && !stopping &&
      (32'(unclaimed_r) > 32'(o_burst_len));

  always_comb begin
    o_burst_strb = '1;
    if (split_final && tail_r != '0) o_burst_strb = ~(AXI_SW'('1) << tail_r);
  end

  // request state
  always_comb begin
    active_nxt = active_r;
    flushing_nxt = flushing_r;
    accept_left_nxt = accept_left_r;
    unclaimed_nxt = unclaimed_r;
    bursts_nxt = bursts_r;
    tail_nxt = tail_r;
    err_nxt = err_r;
    resp_nxt = resp_r;
    parity_nxt = parity_r;
    done_nxt = 1'b0;
    clear = 1'b0;

    if (push) begin
      accept_left_nxt = accept_left_r - BEAT_W'(1);
      unclaimed_nxt   = unclaimed_nxt + CW'(1);
    end
    if (i_burst_take) begin
      unclaimed_nxt = unclaimed_nxt - CW'(o_burst_len) - CW'(1);
      bursts_nxt = bursts_nxt + BURSTS_W'(1);
    end
    if (i_resp_valid) bursts_nxt = bursts_nxt - BURSTS_W'(1);

    if (i_resp_valid && i_resp[1] && !err_r) begin
      err_nxt  = 1'b1;
      resp_nxt = i_resp;
    end
    if (i_data_pop && fifo_rerr) parity_nxt = 1'b1;

    if (accept) begin
      active_nxt = 1'b1;
      accept_left_nxt = req_beats;
      tail_nxt = i_req.bytes[BEAT_LSB-1:0];
      err_nxt = 1'b0;
      resp_nxt = 2'b00;
      parity_nxt = 1'b0;
    end

    if (flush) flushing_nxt = 1'b1;

    if (active_r && !flushing_r && !flush && bursts_r == '0 &&
        (stopping || (accept_left_r == '0 && !split_busy))) begin
      active_nxt = 1'b0;
      accept_left_nxt = '0;
      unclaimed_nxt = '0;
      clear = 1'b1;
      done_nxt = 1'b1;
    end

    // beats of issued bursts have left by the time their responses are in, so
    // whatever is still buffered was never issued and is dropped here
    if (flushing_r && bursts_r == '0) begin
      flushing_nxt = 1'b0;
      active_nxt = 1'b0;
      accept_left_nxt = '0;
      unclaimed_nxt = '0;
      clear = 1'b1;
      done_nxt = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      flushing_r <= 1'b0;
      accept_left_r <= '0;
      unclaimed_r <= '0;
      bursts_r <= '0;
      tail_r <= '0;
      err_r <= 1'b0;
      resp_r <= 2'b00;
      parity_r <= 1'b0;
      done_r <= 1'b0;
    end else begin
      active_r <= active_nxt;
      flushing_r <= flushing_nxt;
      accept_left_r <= accept_left_nxt;
      unclaimed_r <= unclaimed_nxt;
      bursts_r <= bursts_nxt;
      tail_r <= tail_nxt;
      err_r <= err_nxt;
      resp_r <= resp_nxt;
      parity_r <= parity_nxt;
      done_r <= done_nxt;
    end
  end

  assign o_done = done_r;
  assign o_err    = err_r;
  assign o_resp   = resp_r;
  assign o_parity = parity_r;

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) unclaimed_r <= fifo_count);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_data_pop |-> !fifo_empty);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_data_pop && fifo_rerr |=> parity_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_resp_valid |-> bursts_r != '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_burst_take |-> 32'(bursts_r) < AXI_MAX_WR);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   accept |-> 32'(i_req.bytes) <= DEPTH * AXI_SW || DEPTH >= AXI_MAX_BEATS);
`endif

endmodule

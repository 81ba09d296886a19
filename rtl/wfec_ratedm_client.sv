module wfec_ratedm_client
  import wfec_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // step control
    input  logic i_start,
    input  logic i_request,
    input  logic i_stop,
    input  logic i_halt,
    output logic o_pending,
    output logic o_busy,
    output logic o_busy_next,
    output logic o_issued,

    // request
    input  logic                   i_enable,
    input  logic     [ AXI_AW-1:0] i_addr,
    input  logic     [BYTES_W-1:0] i_bytes,
    output logic                   o_req_valid,
    output dma_req_t               o_req,
    input  logic                   i_req_ready,
    input  logic                   i_done,
    output logic                   o_flush
);

  logic pending_r, pending_nxt;
  logic busy_r, busy_nxt;
  logic issued_r, issued_nxt;
  logic flush_sent_r, flush_sent_nxt;

  // a stopped request is flushed once, then drained until done
  assign o_flush = i_halt && busy_r && !flush_sent_r;

  always_comb begin
    pending_nxt    = pending_r;
    busy_nxt       = busy_r;
    issued_nxt     = issued_r;
    flush_sent_nxt = flush_sent_r;

    if (pending_r && i_req_ready) begin
      pending_nxt = 1'b0;
      busy_nxt    = 1'b1;
      issued_nxt  = 1'b1;
    end
    if (i_done) busy_nxt = 1'b0;

    if (i_start) begin
      pending_nxt    = 1'b0;
      busy_nxt       = 1'b0;
      issued_nxt     = 1'b0;
      flush_sent_nxt = 1'b0;
    end
    if (i_request) pending_nxt = 1'b1;
    if (i_stop) pending_nxt = 1'b0;
    if (o_flush) flush_sent_nxt = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r    <= 1'b0;
      busy_r       <= 1'b0;
      issued_r     <= 1'b0;
      flush_sent_r <= 1'b0;
    end else begin
      pending_r    <= pending_nxt;
      busy_r       <= busy_nxt;
      issued_r     <= issued_nxt;
      flush_sent_r <= flush_sent_nxt;
    end
  end

  assign o_pending   = pending_r;
  assign o_busy      = busy_r;
  assign o_busy_next = busy_nxt;
  assign o_issued    = issued_r;

  assign o_req_valid = pending_r && i_enable;
  assign o_req.addr  = o_req_valid ? i_addr : '0;
  assign o_req.bytes = o_req_valid ? i_bytes : '0;

`ifndef SYNTHESIS
  wfec_ratedm_client_req_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (pending_r && !i_req_ready && !i_stop) |=> pending_r);

  wfec_ratedm_client_done_after_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_done |-> busy_r);

  wfec_ratedm_client_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !busy_r && !pending_r);
`endif

endmodule

module wfec_dma_rdc
  import wfec_pkg::*;
#(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned LEN_W = $clog2(AXI_MAX_BEATS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // client
    input  logic               i_req_valid,
    input  dma_req_t           i_req,
    input  logic               i_raw,
    output logic               o_req_ready,
    output logic               o_beat_valid,
    output dma_rd_beat_t       o_beat,
    input  logic               i_beat_ready,
    output logic               o_done,
    output logic               o_err,
    output logic         [1:0] o_resp,
    input  logic               i_flush,
    input  logic               i_inject,
    output logic               o_inject_taken,
    output logic               o_err_now,

    // burst issue
    output logic              o_burst_valid,
    output logic [AXI_AW-1:0] o_burst_addr,
    output logic [ LEN_W-1:0] o_burst_len,
    output logic              o_burst_final,
    input  logic              i_burst_stop,
    input  logic              i_burst_take,

    // returning beats
    input logic              i_rx_valid,
    input logic [AXI_DW-1:0] i_rx_data,
    input logic [       1:0] i_rx_resp,
    input logic              i_rx_last,
    input logic              i_rx_end
);

  localparam int unsigned CW = $clog2(DEPTH + 1);
  localparam int unsigned BURSTS_W = $clog2(AXI_MAX_RD + 1);
  localparam int unsigned TAG_BITS = 3;
  localparam int unsigned BYTE_W = 8;
  localparam logic [LLR_W-1:0] LLR_MIN_RAW = {1'b1, {(LLR_W - 1) {1'b0}}};

  logic active_r, active_nxt;
  logic flushing_r, flushing_nxt;
  logic raw_r, raw_nxt;
  logic [CW-1:0] credit_r, credit_nxt;
  logic [BURSTS_W-1:0] bursts_r, bursts_nxt;
  logic err_r, err_nxt;
  logic [1:0] resp_r, resp_nxt;
  logic done_r, done_nxt;

  logic accept;
  logic flush;
  logic push;
  logic pop;
  logic split_busy;
  logic data_empty;
  logic data_full;
  logic [CW-1:0] data_count;
  logic [AXI_DW-1:0] rx_word;
  logic [TAG_BITS-1:0] rx_tag;
  logic [TAG_BITS-1:0] beat_tag;
  logic beat_parity;

  // byte to sign-extended 6-bit llr, -32 read as -31
  function automatic logic [AXI_DW-1:0] unpack_llr(input logic [AXI_DW-1:0] bytes);
    logic [LLR_W-1:0] llr;
    for (int b = 0; b < AXI_SW; b++) begin
      llr = bytes[b*BYTE_W+:LLR_W];
      if (llr == LLR_MIN_RAW) llr = -LLR_MAX;
      unpack_llr[b*BYTE_W+:BYTE_W] = {{(BYTE_W - LLR_W) {llr[LLR_W-1]}}, llr};
    end
  endfunction

  assign accept = i_req_valid && o_req_ready;

  // a flush that meets the done pulse finds the request already ended
  assign flush = i_flush && !done_r;
  assign o_req_ready = !active_r && !flushing_r;

  wfec_dma_split #(
      .LEN_W(LEN_W)
  ) u_split (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_load (accept),
      .i_req  (i_req),
      .i_take (i_burst_take),
      .i_stop (flush),
      .o_busy (split_busy),
      .o_addr (o_burst_addr),
      .o_len  (o_burst_len),
      .o_final(o_burst_final)
  );

  // space is reserved at issue, so every returning beat has a slot
  assign o_burst_valid = split_busy && !flushing_r && !i_burst_stop &&
      (32'(credit_r) + 32'(o_burst_len) < DEPTH);

  // receive
  assign push = i_rx_valid && !flushing_r && !flush;
  assign rx_word = raw_r ? i_rx_data : unpack_llr(i_rx_data);
  assign rx_tag = {i_rx_last, i_rx_resp};

  wfec_fifo_ram #(
      .WIDTH(AXI_DW + TAG_BITS),
      .DEPTH(DEPTH)
  ) u_data (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_clear (flush),
      .i_push  (push),
      .i_wdata ({rx_tag, rx_word}),
      .i_inject(i_inject),
      .i_pop   (pop),
      .o_rdata ({beat_tag, o_beat.data}),
      .o_rerr  (beat_parity),
      .o_empty (data_empty),
      .o_full  (data_full),
      .o_count (data_count)
  );

  assign o_inject_taken = i_inject && push;

  // deliver, an error response came first and hides a parity error on the same word
  assign o_beat_valid = !data_empty && !flushing_r;
  assign o_beat.last = beat_tag[2];
  assign o_beat.err = beat_tag[1] || beat_parity;
  assign o_beat.parity = beat_parity && !beat_tag[1];
  assign o_beat.resp = beat_tag[1:0];
  assign pop = o_beat_valid && i_beat_ready;

  // request state
  always_comb begin
    active_nxt = active_r;
    flushing_nxt = flushing_r;
    raw_nxt = raw_r;
    credit_nxt = credit_r;
    bursts_nxt = bursts_r;
    err_nxt = err_r;
    resp_nxt = resp_r;
    done_nxt = 1'b0;

    if (i_burst_take) begin
      credit_nxt = credit_nxt + CW'(o_burst_len) + CW'(1);
      bursts_nxt = bursts_nxt + BURSTS_W'(1);
    end
    if (pop) credit_nxt = credit_nxt - CW'(1);
    if (i_rx_end) bursts_nxt = bursts_nxt - BURSTS_W'(1);

    // parity errors reach the client on the beat only
    if (i_rx_valid && i_rx_resp[1] && !err_r) begin
      err_nxt  = 1'b1;
      resp_nxt = i_rx_resp;
    end

    if (accept) begin
      active_nxt = 1'b1;
      raw_nxt = i_raw;
      err_nxt = 1'b0;
      resp_nxt = 2'b00;
    end

    if (flush) flushing_nxt = 1'b1;
    if (flush || flushing_r) credit_nxt = '0;

    if (active_r && !flushing_r && !flush && !split_busy && credit_r == '0) begin
      active_nxt = 1'b0;
      done_nxt   = 1'b1;
    end

    // flushed data is dropped, so only the burst count has to drain
    if (flushing_r && bursts_r == '0) begin
      flushing_nxt = 1'b0;
      active_nxt = 1'b0;
      done_nxt = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      flushing_r <= 1'b0;
      raw_r <= 1'b0;
      credit_r <= '0;
      bursts_r <= '0;
      err_r <= 1'b0;
      resp_r <= 2'b00;
      done_r <= 1'b0;
    end else begin
      active_r <= active_nxt;
      flushing_r <= flushing_nxt;
      raw_r <= raw_nxt;
      credit_r <= credit_nxt;
      bursts_r <= bursts_nxt;
      err_r <= err_nxt;
      resp_r <= resp_nxt;
      done_r <= done_nxt;
    end
  end

  assign o_done = done_r;
  assign o_err = err_r;
  assign o_resp = resp_r;

  // first error response of the request, in the cycle after its handshake
  assign o_err_now = i_rx_valid && i_rx_resp[1] && !err_r;

`ifndef SYNTHESIS
  // no beat to a client without room
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> !data_full);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !flushing_r |-> data_count <= credit_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(credit_r) <= DEPTH);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rx_valid |-> active_r || flushing_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rx_end |-> i_rx_valid);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rx_end |-> bursts_r != '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_burst_take |-> 32'(bursts_r) < AXI_MAX_RD);

  // the error capture holds an error response, which the rate de-matcher reports
  assert property (@(posedge i_clk) disable iff (!i_rst_n) err_r |-> resp_r[1]);
`endif

  if (DEPTH < AXI_MAX_BEATS) begin : g_depth_check
    $error("wfec_dma_rdc DEPTH must hold a full burst");
  end

endmodule

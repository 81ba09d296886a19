module wfec_vit_wb
  import wfec_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // write-back step
    input  logic          i_start,
    input  job_t          i_job,
    input  logic          i_flush,
    output logic          o_done,
    output stage_result_t o_result,
    output logic          o_busy,

    // held output buffer
    input logic [CC_KMAX-1:0] i_bits,

    // output write stream
    output logic                  o_out_req_valid,
    output dma_req_t              o_out_req,
    input  logic                  i_out_req_ready,
    output logic                  o_out_beat_valid,
    output logic     [AXI_DW-1:0] o_out_beat,
    input  logic                  i_out_beat_ready,
    input  logic                  i_out_done,
    input  logic                  i_out_err,
    input  logic     [       1:0] i_out_resp,
    input  logic                  i_out_parity,
    output logic                  o_out_flush
);

  localparam int unsigned BEATS_MAX = CC_KMAX / AXI_DW;
  localparam int unsigned BEAT_W = $clog2(BEATS_MAX + 1);
  localparam int unsigned BIT_W = $clog2(AXI_DW);

  wb_state_e state_r;
  logic [3:0] parity_group;
  logic launch;
  logic stream_end;

  logic [K_W-1:0] k_r;
  logic [BEAT_W-1:0] beats;
  logic [BEAT_W-1:0] beat_index_r;
  logic [AXI_DW-1:0] beat_r;
  logic beat_valid_r;
  logic beat_load;
  logic beat_fire;
  logic [AXI_DW-1:0] beat_next;

  assign beats = BEAT_W'((k_r + K_W'(AXI_DW - 1)) >> BIT_W);
  assign beat_fire = (state_r == WB_STREAM) && beat_valid_r && i_out_beat_ready;
  assign beat_load = launch || (beat_fire && beat_index_r != beats);

  // a flush in the cycle of the last beat still flushes
  assign stream_end = beat_fire && beat_index_r == beats && !i_flush;

  // next beat, bits at and above K cleared
  always_comb begin
    logic [BEAT_W-1:0] index;
    logic [K_W-1:0] remaining;
    index = (state_r == WB_REQ) ? '0 : beat_index_r;
    remaining = k_r - (K_W'(index) << BIT_W);
    beat_next = i_bits[AXI_DW*32'(index[BEAT_W-2:0])+:AXI_DW];
    if (remaining < K_W'(AXI_DW)) beat_next = beat_next & ~({AXI_DW{1'b1}} << remaining[BIT_W-1:0]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_valid_r <= 1'b0;
      beat_index_r <= '0;
    end else if (beat_load) begin
      beat_valid_r <= 1'b1;
      beat_index_r <= ((state_r == WB_REQ) ? '0 : beat_index_r) + BEAT_W'(1);
    end else if (state_r != WB_STREAM || beat_fire) begin
      beat_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat_load) beat_r <= beat_next;
  end

  wfec_out_client u_client (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_start         (i_start),
      .i_job           (i_job),
      .i_flush         (i_flush),
      .o_done          (o_done),
      .o_result        (o_result),
      .o_busy          (o_busy),
      .o_parity_group  (parity_group),
      .o_state         (state_r),
      .o_launch        (launch),
      .o_k             (k_r),
      .i_beat_valid    (beat_valid_r),
      .i_beat          (beat_r),
      .i_end           (stream_end),
      .i_parity_err    (1'b0),
      .o_out_req_valid (o_out_req_valid),
      .o_out_req       (o_out_req),
      .i_out_req_ready (i_out_req_ready),
      .o_out_beat_valid(o_out_beat_valid),
      .o_out_beat      (o_out_beat),
      .i_out_beat_ready(i_out_beat_ready),
      .i_out_done      (i_out_done),
      .i_out_err       (i_out_err),
      .i_out_resp      (i_out_resp),
      .i_out_parity    (i_out_parity),
      .o_out_flush     (o_out_flush)
  );

  // the held bits carry no parity of their own
  logic unused_parity;
  assign unused_parity = ^parity_group;

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_out_req_valid |-> 32'(k_r) >= CC_KMIN && 32'(k_r) <= CC_KMAX);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   beat_fire |-> beat_index_r >= BEAT_W'(1) && beat_index_r <= beats);
`endif

endmodule

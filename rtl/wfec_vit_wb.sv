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
    output logic                  o_out_flush
);

  localparam int unsigned BEATS_MAX = CC_KMAX / AXI_DW;
  localparam int unsigned BEAT_W = $clog2(BEATS_MAX + 1);
  localparam int unsigned BIT_W = $clog2(AXI_DW);

  wb_state_e state_r, state_nxt;
  logic flush_pending_r, flush_pending_nxt;
  logic bus_err_r, bus_err_nxt;
  logic [1:0] resp_r, resp_nxt;

  logic [K_W-1:0] k_r;
  logic [AXI_AW-1:0] out_addr_r;
  logic [BEAT_W-1:0] beats;
  logic [BEAT_W-1:0] beat_index_r;
  logic [AXI_DW-1:0] beat_r;
  logic beat_valid_r;
  logic beat_load;
  logic beat_fire;
  logic [AXI_DW-1:0] beat_next;

  assign beats = BEAT_W'((k_r + K_W'(AXI_DW - 1)) >> BIT_W);
  assign beat_fire = (state_r == WB_STREAM) && beat_valid_r && i_out_beat_ready;
  assign beat_load = ((state_r == WB_REQ) && i_out_req_ready && !flush_pending_nxt) ||
      (beat_fire && beat_index_r != beats);

  always_comb begin
    state_nxt         = state_r;
    flush_pending_nxt = flush_pending_r;
    bus_err_nxt       = bus_err_r;
    resp_nxt          = resp_r;
    o_out_flush       = 1'b0;

    case (state_r)
      WB_IDLE: begin
        flush_pending_nxt = 1'b0;
        bus_err_nxt       = 1'b0;
        resp_nxt          = '0;
        if (i_start) state_nxt = WB_REQ;
      end

      // the request is held until taken, then flushed if asked meanwhile
      WB_REQ: begin
        if (i_flush) flush_pending_nxt = 1'b1;
        if (i_out_req_ready) state_nxt = flush_pending_nxt ? WB_FLUSH : WB_STREAM;
      end

      WB_STREAM: begin
        if (beat_fire && beat_index_r == beats) state_nxt = WB_WAIT;
        if (i_flush) state_nxt = WB_FLUSH;
      end

      WB_FLUSH: begin
        o_out_flush = 1'b1;
        state_nxt   = WB_WAIT;
      end

      WB_WAIT: state_nxt = WB_WAIT;

      WB_DONE: state_nxt = WB_IDLE;

      default: state_nxt = WB_IDLE;
    endcase

    // an error response ends the request early
    if (i_out_done && state_r inside {WB_STREAM, WB_FLUSH, WB_WAIT}) begin
      bus_err_nxt = i_out_err;
      resp_nxt    = i_out_resp;
      state_nxt   = WB_DONE;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r         <= WB_IDLE;
      flush_pending_r <= 1'b0;
      bus_err_r       <= 1'b0;
      resp_r          <= '0;
    end else begin
      state_r         <= state_nxt;
      flush_pending_r <= flush_pending_nxt;
      bus_err_r       <= bus_err_nxt;
      resp_r          <= resp_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start && state_r == WB_IDLE) begin
      k_r        <= i_job.k;
      out_addr_r <= i_job.out_addr;
    end
  end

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

  // client and step outputs, zero when idle
  assign o_out_req_valid  = (state_r == WB_REQ);
  assign o_out_req.addr   = (state_r == WB_REQ) ? out_addr_r : '0;
  assign o_out_req.bytes  = (state_r == WB_REQ) ? BYTES_W'(k_r + K_W'(7)) >> 3 : '0;
  assign o_out_beat_valid = beat_valid_r && (state_r == WB_STREAM);
  assign o_out_beat       = o_out_beat_valid ? beat_r : '0;

  assign o_done           = (state_r == WB_DONE);
  assign o_busy           = (state_r != WB_IDLE);

  always_comb begin
    o_result = '0;
    if (o_done && bus_err_r) begin
      o_result.err        = ERR_BUS;
      o_result.err_detail = {2'b00, resp_r, CLI_OUT};
    end
  end

  logic unused_inputs;
  assign unused_inputs = ^i_job;

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == WB_IDLE);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_out_req_valid && !i_out_req_ready |=> o_out_req_valid);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_out_beat_valid && !i_out_beat_ready && !i_flush && !i_out_done
                   |=> o_out_beat_valid && $stable(
      o_out_beat
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_out_req_valid |-> 32'(k_r) >= CC_KMIN && 32'(k_r) <= CC_KMAX);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   beat_fire |-> beat_index_r >= BEAT_W'(1) && beat_index_r <= beats);
`endif

endmodule

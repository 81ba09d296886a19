module wfec_out_client
  import wfec_pkg::*;
#(
    parameter ram_group_e PARITY_GROUP = GRP_HARD
) (
    input logic i_clk,
    input logic i_rst_n,

    // write-back step
    input  logic                i_start,
    input  job_t                i_job,
    input  logic                i_flush,
    output logic                o_done,
    output stage_result_t       o_result,
    output logic                o_busy,
    output logic          [3:0] o_parity_group,

    // stream source
    output wb_state_e              o_state,
    output logic                   o_launch,
    output logic      [   K_W-1:0] o_k,
    input  logic                   i_beat_valid,
    input  logic      [AXI_DW-1:0] i_beat,
    input  logic                   i_end,
    input  logic                   i_parity_err,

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

  wb_state_e state_r, state_nxt;
  logic flush_pending_r, flush_pending_nxt;
  logic parity_r, parity_nxt;
  logic bus_err_r, bus_err_nxt;
  logic buf_parity_r, buf_parity_nxt;
  logic [1:0] resp_r, resp_nxt;

  logic [K_W-1:0] k_r;
  logic [AXI_AW-1:0] out_addr_r;

  always_comb begin
    state_nxt         = state_r;
    flush_pending_nxt = flush_pending_r;
    parity_nxt        = parity_r;
    bus_err_nxt       = bus_err_r;
    buf_parity_nxt    = buf_parity_r;
    resp_nxt          = resp_r;
    o_out_flush       = 1'b0;

    case (state_r)
      WB_IDLE: begin
        flush_pending_nxt = 1'b0;
        parity_nxt        = 1'b0;
        bus_err_nxt       = 1'b0;
        buf_parity_nxt    = 1'b0;
        resp_nxt          = '0;
        if (i_start) state_nxt = WB_REQ;
      end

      // a request, once valid, is held until taken, then flushed if needed
      WB_REQ: begin
        if (i_flush) flush_pending_nxt = 1'b1;
        if (i_out_req_ready) state_nxt = (flush_pending_nxt) ? WB_FLUSH : WB_STREAM;
      end

      // a finished stream is never flushed
      WB_STREAM: begin
        if (i_flush) state_nxt = WB_FLUSH;
        if (i_parity_err) begin
          parity_nxt = 1'b1;
          state_nxt  = WB_FLUSH;
        end
        if (i_end) state_nxt = WB_WAIT;
      end

      WB_FLUSH: begin
        o_out_flush = 1'b1;
        state_nxt   = WB_WAIT;
      end

      WB_WAIT: state_nxt = WB_WAIT;

      WB_DONE: state_nxt = WB_IDLE;

      default: state_nxt = WB_IDLE;
    endcase

    // done is taken in any state after the request, in case the client ends it early
    if (i_out_done && state_r inside {WB_STREAM, WB_FLUSH, WB_WAIT}) begin
      bus_err_nxt = i_out_err;
      buf_parity_nxt = i_out_parity;
      resp_nxt    = i_out_resp;
      state_nxt   = WB_DONE;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r         <= WB_IDLE;
      flush_pending_r <= 1'b0;
      parity_r        <= 1'b0;
      bus_err_r       <= 1'b0;
      buf_parity_r    <= 1'b0;
      resp_r          <= '0;
    end else begin
      state_r         <= state_nxt;
      flush_pending_r <= flush_pending_nxt;
      parity_r        <= parity_nxt;
      bus_err_r       <= bus_err_nxt;
      buf_parity_r    <= buf_parity_nxt;
      resp_r          <= resp_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start && state_r == WB_IDLE) begin
      k_r        <= i_job.k;
      out_addr_r <= i_job.out_addr;
    end
  end

  assign o_state  = state_r;
  assign o_launch = (state_r == WB_REQ) && i_out_req_ready && !flush_pending_nxt;
  assign o_k      = k_r;

  // client and step outputs, zero when idle
  logic [K_W-1:0] out_bytes;
  assign out_bytes        = (k_r + K_W'(7)) >> 3;

  assign o_out_req_valid  = (state_r == WB_REQ);
  assign o_out_req.addr   = (state_r == WB_REQ) ? out_addr_r : '0;
  assign o_out_req.bytes  = (state_r == WB_REQ) ? BYTES_W'(out_bytes) : '0;
  assign o_out_beat_valid = i_beat_valid && (state_r == WB_STREAM);
  assign o_out_beat       = o_out_beat_valid ? i_beat : '0;

  assign o_done           = (state_r == WB_DONE);
  assign o_busy           = (state_r != WB_IDLE);
  assign o_parity_group   = (parity_r && state_r != WB_IDLE) ? 4'(PARITY_GROUP) : '0;

  always_comb begin
    o_result = '0;
    if (o_done) begin
      if (parity_r) begin
        o_result.err        = ERR_PARITY;
        o_result.err_detail = 8'(PARITY_GROUP);
      end else if (buf_parity_r) begin
        o_result.err        = ERR_PARITY;
        o_result.err_detail = 8'(GRP_DMA_WR);
      end else if (bus_err_r) begin
        o_result.err        = ERR_BUS;
        o_result.err_detail = {2'b00, resp_r, CLI_OUT};
      end
    end
  end

  logic unused_inputs;
  assign unused_inputs = ^i_job;

`ifndef SYNTHESIS
  wfec_out_client_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == WB_IDLE);

  wfec_out_client_req_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_out_req_valid && !i_out_req_ready |=> o_out_req_valid);

  wfec_out_client_beat_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_out_beat_valid && !i_out_beat_ready && !i_flush && !i_parity_err && !i_out_done
      |=> o_out_beat_valid && $stable(
      o_out_beat
  ));
`endif

endmodule

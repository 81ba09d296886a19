module wfec_vit_wb_miter
  import wfec_pkg::*;
(
    input logic               i_clk,
    input logic               i_rst_n,
    input logic               i_start,
    input job_t               i_job,
    input logic               i_flush,
    input logic [CC_KMAX-1:0] i_bits,
    input logic               i_out_req_ready,
    input logic               i_out_beat_ready,
    input logic               i_out_done,
    input logic               i_out_err,
    input logic [        1:0] i_out_resp,
    input logic               i_out_parity
);

  localparam int unsigned BEAT_W = $clog2(CC_KMAX / AXI_DW + 1);

  typedef struct packed {
    logic              done;
    stage_result_t     result;
    logic              busy;
    logic              out_req_valid;
    dma_req_t          out_req;
    logic              out_beat_valid;
    logic [AXI_DW-1:0] out_beat;
    logic              out_flush;
  } wb_out_t;

  wb_out_t gold;
  wb_out_t mutant;

  wfec_vit_wb u_gold (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_start         (i_start),
      .i_job           (i_job),
      .i_flush         (i_flush),
      .o_done          (gold.done),
      .o_result        (gold.result),
      .o_busy          (gold.busy),
      .i_bits          (i_bits),
      .o_out_req_valid (gold.out_req_valid),
      .o_out_req       (gold.out_req),
      .i_out_req_ready (i_out_req_ready),
      .o_out_beat_valid(gold.out_beat_valid),
      .o_out_beat      (gold.out_beat),
      .i_out_beat_ready(i_out_beat_ready),
      .i_out_done      (i_out_done),
      .i_out_err       (i_out_err),
      .i_out_resp      (i_out_resp),
      .i_out_parity    (i_out_parity),
      .o_out_flush     (gold.out_flush)
  );

  // the mutant as written, or as Verilator reads it
`ifdef WFEC_VERILATOR_READ
  `define WFEC_MUTANT wfec_vit_wb_m34_read
`else
  `define WFEC_MUTANT wfec_vit_wb_m34
`endif

  `WFEC_MUTANT u_mutant (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_start         (i_start),
      .i_job           (i_job),
      .i_flush         (i_flush),
      .o_done          (mutant.done),
      .o_result        (mutant.result),
      .o_busy          (mutant.busy),
      .i_bits          (i_bits),
      .o_out_req_valid (mutant.out_req_valid),
      .o_out_req       (mutant.out_req),
      .i_out_req_ready (i_out_req_ready),
      .o_out_beat_valid(mutant.out_beat_valid),
      .o_out_beat      (mutant.out_beat),
      .i_out_beat_ready(i_out_beat_ready),
      .i_out_done      (i_out_done),
      .i_out_err       (i_out_err),
      .i_out_resp      (i_out_resp),
      .i_out_parity    (i_out_parity),
      .o_out_flush     (mutant.out_flush)
  );

  `undef WFEC_MUTANT

  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  // reset first, the two copies powering up in any state
  always_comb begin
    if (init_r) assume (!i_rst_n);
  end

  // A job taken has K from 1 to CC_KMAX. Admission already limits a convolutional job to CC_KMIN
  // to CC_KMAX and wfec_vit asserts that range at its start. With K of 0 or above CC_KMAX the beat
  // count wraps, the stream runs on past the block, and the two selects read different bits.
`ifndef WFEC_VERILATOR_READ
  always_comb begin
    if (i_start && u_gold.state_r == WB_IDLE) begin
      assume (32'(i_job.k) >= 1 && 32'(i_job.k) <= CC_KMAX);
    end
  end
`endif

  // same state in both copies
  always_comb begin
    if (!init_r) begin
      assert (u_gold.u_client.state_r == u_mutant.u_client.state_r);
      assert (u_gold.u_client.flush_pending_r == u_mutant.u_client.flush_pending_r);
      assert (u_gold.u_client.parity_r == u_mutant.u_client.parity_r);
      assert (u_gold.u_client.bus_err_r == u_mutant.u_client.bus_err_r);
      assert (u_gold.u_client.buf_parity_r == u_mutant.u_client.buf_parity_r);
      assert (u_gold.u_client.resp_r == u_mutant.u_client.resp_r);
      assert (u_gold.beat_index_r == u_mutant.beat_index_r);
      assert (u_gold.beat_valid_r == u_mutant.beat_valid_r);
      if (u_gold.beat_valid_r) assert (u_gold.beat_r == u_mutant.beat_r);
      if (u_gold.state_r != WB_IDLE) begin
        assert (u_gold.u_client.k_r == u_mutant.u_client.k_r);
        assert (u_gold.u_client.out_addr_r == u_mutant.u_client.out_addr_r);
      end
    end
  end

`ifndef WFEC_VERILATOR_READ
  always_comb begin
    if (!init_r) begin
      if (u_gold.state_r != WB_IDLE) begin
        assert (32'(u_gold.u_client.k_r) >= 1 && 32'(u_gold.u_client.k_r) <= CC_KMAX);
      end
      if (u_gold.state_r == WB_STREAM) begin
        assert (u_gold.beat_index_r >= BEAT_W'(1) && u_gold.beat_index_r <= u_gold.beats);
      end
    end
  end

  // The mutant never loads a beat through an index with the top bit set, so the proof holds for
  // any reading of the out-of-range select.
  always_comb begin
    if (!init_r && u_mutant.beat_load && u_mutant.state_r != WB_REQ) begin
      assert (!u_mutant.beat_index_r[BEAT_W-1]);
    end
  end
`endif

  // every output
  always_comb begin
    if (!init_r) assert (gold == mutant);
  end

endmodule

module wfec_out_client_miter
  import wfec_pkg::*;
(
    input logic              i_clk,
    input logic              i_rst_n,
    input logic              i_start,
    input job_t              i_job,
    input logic              i_flush,
    input logic              i_beat_valid,
    input logic [AXI_DW-1:0] i_beat,
    input logic              i_end,
    input logic              i_parity_err,
    input logic              i_out_req_ready,
    input logic              i_out_beat_ready,
    input logic              i_out_done,
    input logic              i_out_err,
    input logic [       1:0] i_out_resp,
    input logic              i_out_parity
);

  typedef struct packed {
    logic              done;
    stage_result_t     result;
    logic              busy;
    logic [3:0]        parity_group;
    wb_state_e         state;
    logic              launch;
    logic [K_W-1:0]    k;
    logic              out_req_valid;
    dma_req_t          out_req;
    logic              out_beat_valid;
    logic [AXI_DW-1:0] out_beat;
    logic              out_flush;
  } client_out_t;

  client_out_t gold;
  client_out_t mutant;

  wfec_out_client u_gold (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_start         (i_start),
      .i_job           (i_job),
      .i_flush         (i_flush),
      .o_done          (gold.done),
      .o_result        (gold.result),
      .o_busy          (gold.busy),
      .o_parity_group  (gold.parity_group),
      .o_state         (gold.state),
      .o_launch        (gold.launch),
      .o_k             (gold.k),
      .i_beat_valid    (i_beat_valid),
      .i_beat          (i_beat),
      .i_end           (i_end),
      .i_parity_err    (i_parity_err),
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

  wfec_out_client_m31 u_mutant (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_start         (i_start),
      .i_job           (i_job),
      .i_flush         (i_flush),
      .o_done          (mutant.done),
      .o_result        (mutant.result),
      .o_busy          (mutant.busy),
      .o_parity_group  (mutant.parity_group),
      .o_state         (mutant.state),
      .o_launch        (mutant.launch),
      .o_k             (mutant.k),
      .i_beat_valid    (i_beat_valid),
      .i_beat          (i_beat),
      .i_end           (i_end),
      .i_parity_err    (i_parity_err),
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

  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  // Both copies power up in the same state. The job registers have no reset, o_k shows them from
  // the start, and a start in the reset cycle loads them by the power-up state.
  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
      assume (u_gold.state_r == u_mutant.state_r);
      assume (u_gold.flush_pending_r == u_mutant.flush_pending_r);
      assume (u_gold.parity_r == u_mutant.parity_r);
      assume (u_gold.bus_err_r == u_mutant.bus_err_r);
      assume (u_gold.buf_parity_r == u_mutant.buf_parity_r);
      assume (u_gold.resp_r == u_mutant.resp_r);
      assume (u_gold.k_r == u_mutant.k_r);
      assume (u_gold.out_addr_r == u_mutant.out_addr_r);
    end
  end

`ifndef WFEC_MITER_OUTPUTS_ONLY
  // same state, and the same response wherever it is read
  always_comb begin
    if (!init_r) begin
      assert (u_gold.state_r == u_mutant.state_r);
      assert (u_gold.flush_pending_r == u_mutant.flush_pending_r);
      assert (u_gold.parity_r == u_mutant.parity_r);
      assert (u_gold.bus_err_r == u_mutant.bus_err_r);
      assert (u_gold.buf_parity_r == u_mutant.buf_parity_r);
      assert (u_gold.k_r == u_mutant.k_r);
      assert (u_gold.out_addr_r == u_mutant.out_addr_r);
      if (u_gold.state_r == WB_DONE) assert (u_gold.resp_r == u_mutant.resp_r);
    end
  end
`endif

  // every output
  always_comb begin
    if (!init_r) assert (gold == mutant);
  end

endmodule

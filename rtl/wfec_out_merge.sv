module wfec_out_merge
  import wfec_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // owners of the output stream
    input logic                  i_iter_req_valid,
    input dma_req_t              i_iter_req,
    input logic                  i_iter_beat_valid,
    input logic     [AXI_DW-1:0] i_iter_beat,
    input logic                  i_iter_flush,
    input logic                  i_vit_req_valid,
    input dma_req_t              i_vit_req,
    input logic                  i_vit_beat_valid,
    input logic     [AXI_DW-1:0] i_vit_beat,
    input logic                  i_vit_flush,
    input logic                  i_rdm_req_valid,
    input dma_req_t              i_rdm_req,
    input logic                  i_rdm_beat_valid,
    input logic     [AXI_DW-1:0] i_rdm_beat,
    input logic                  i_rdm_flush,

    // dma output client
    output logic                  o_req_valid,
    output dma_req_t              o_req,
    output logic                  o_beat_valid,
    output logic     [AXI_DW-1:0] o_beat,
    output logic                  o_flush
);

  // owners are idle at zero, so the stream is their OR
  assign o_req_valid  = i_iter_req_valid | i_vit_req_valid | i_rdm_req_valid;
  assign o_req        = i_iter_req | i_vit_req | i_rdm_req;
  assign o_beat_valid = i_iter_beat_valid | i_vit_beat_valid | i_rdm_beat_valid;
  assign o_beat       = i_iter_beat | i_vit_beat | i_rdm_beat;
  assign o_flush      = i_iter_flush | i_vit_flush | i_rdm_flush;

`ifndef SYNTHESIS
  wfec_out_merge_one_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {i_iter_req_valid, i_vit_req_valid, i_rdm_req_valid}
  ));

  wfec_out_merge_one_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {i_iter_beat_valid, i_vit_beat_valid, i_rdm_beat_valid}
  ));
`endif

endmodule

module wfec_inject_merge (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_buf,
    input  logic i_siso,
    input  logic i_iter,
    input  logic i_vit,
    input  logic i_dma,
    output logic o_taken
);

  assign o_taken = i_buf | i_siso | i_iter | i_vit | i_dma;

`ifndef SYNTHESIS
  // a parity group lies in one unit, so one unit takes an injection
  wfec_inject_merge_one_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {i_buf, i_siso, i_iter, i_vit, i_dma}
  ));
`endif

endmodule

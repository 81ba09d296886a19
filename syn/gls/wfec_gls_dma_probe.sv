module wfec_gls_dma_probe ();

  logic o_hwr_done;
  logic o_out_done;

  assign o_hwr_done = 1'b0;
  assign o_out_done = 1'b0;

endmodule

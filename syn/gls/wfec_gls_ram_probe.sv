module wfec_gls_ram_probe
  import wfec_pkg::*;
();

  if (1) begin : g_flops
    logic [WORD_ENTRIES-1:0][LANES:0] mem[LLR_WORDS];
  end

endmodule

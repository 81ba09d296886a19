module wfec_exec_merge
  import wfec_pkg::*;
(
    input  logic          i_clk,
    input  logic          i_rst_n,
    input  llr_port_req_t i_iter_req,
    input  llr_port_req_t i_vit_req,
    input  llr_port_req_t i_enc_req,
    output llr_port_req_t o_req
);

  // execute masters drive zero when idle
  assign o_req = i_iter_req | i_vit_req | i_enc_req;

`ifndef SYNTHESIS
  logic [LLR_RAMS-1:0] iter_en, vit_en, enc_en;

  always_comb begin
    for (int r = 0; r < LLR_RAMS; r++) begin
      iter_en[r] = i_iter_req[r].en;
      vit_en[r]  = i_vit_req[r].en;
      enc_en[r]  = i_enc_req[r].en;
    end
  end

  wfec_exec_merge_one_master :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({|iter_en, |vit_en, |enc_en}));
`endif

endmodule

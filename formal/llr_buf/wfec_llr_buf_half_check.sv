module wfec_llr_buf_half_check
  import wfec_pkg::*;
(
    input logic          i_clk,
    input logic          i_rst_n,
    input logic          i_exec_half,
    input llr_port_req_t i_exec_req
);

  logic exec_read;

  always_comb begin
    exec_read = 1'b0;
    for (int r = 0; r < LLR_RAMS; r++) exec_read |= i_exec_req[r].en && !i_exec_req[r].we;
  end

  // the execute half holds for the cycle after every execute read
  wfec_llr_buf_exec_half_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) exec_read |=> $stable(i_exec_half));

endmodule

bind wfec_llr_buf wfec_llr_buf_half_check u_half_check (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_exec_half(i_exec_half),
    .i_exec_req (i_exec_req)
);

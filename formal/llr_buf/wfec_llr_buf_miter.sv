module wfec_llr_buf_miter
  import wfec_pkg::*;
(
    input logic          i_clk,
    input logic          i_rst_n,
    input logic          i_port_half,
    input logic          i_exec_half,
    input llr_load_req_t i_port_req,
    input logic          i_port_cancel,
    input llr_port_req_t i_exec_req,
    input ram_group_e    i_inject_group
);

  llr_port_rsp_t port_rsp_gold;
  llr_port_rsp_t exec_rsp_gold;
  logic inject_taken_gold;
  llr_port_rsp_t port_rsp_mutant;
  llr_port_rsp_t exec_rsp_mutant;
  logic inject_taken_mutant;

  wfec_llr_buf u_gold (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_port_half   (i_port_half),
      .i_exec_half   (i_exec_half),
      .i_port_req    (i_port_req),
      .i_port_cancel (i_port_cancel),
      .o_port_rsp    (port_rsp_gold),
      .i_exec_req    (i_exec_req),
      .o_exec_rsp    (exec_rsp_gold),
      .i_inject_group(i_inject_group),
      .o_inject_taken(inject_taken_gold)
  );

  wfec_llr_buf_m28_read u_mutant (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_port_half   (i_port_half),
      .i_exec_half   (i_exec_half),
      .i_port_req    (i_port_req),
      .i_port_cancel (i_port_cancel),
      .o_port_rsp    (port_rsp_mutant),
      .i_exec_req    (i_exec_req),
      .o_exec_rsp    (exec_rsp_mutant),
      .i_inject_group(i_inject_group),
      .o_inject_taken(inject_taken_mutant)
  );

  // execute reads in flight, and the half of the previous cycle
  logic [LLR_RAMS-1:0] exec_read;
  logic [RAM_RD_LAT-1:0][LLR_RAMS-1:0] exec_read_r;
  logic exec_half_r;

  always_comb begin
    for (int r = 0; r < LLR_RAMS; r++) exec_read[r] = i_exec_req[r].en && !i_exec_req[r].we;
  end

  always_ff @(posedge i_clk) begin
    exec_half_r <= i_exec_half;
    if (!i_rst_n) exec_read_r <= '0;
    else exec_read_r <= {exec_read_r[RAM_RD_LAT-2:0], exec_read};
  end

  // the environment keeps the execute half for the cycle after a read
  always_comb begin
    if (i_rst_n && exec_read_r[0] != '0) assume (i_exec_half == exec_half_r);
  end

  // Both copies start with the same RAM contents and registers, and they must stay the same. The
  // state equality is asserted, so that the induction step can use it.
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
      assume (u_gold.exec_half_r == u_mutant.exec_half_r);
      assume (u_gold.port_half_r == u_mutant.port_half_r);
      assume (u_gold.port_req_half_r == u_mutant.port_req_half_r);
      assume (u_gold.port_en_r == u_mutant.port_en_r);
      assume (u_gold.port_req_r == u_mutant.port_req_r);
      assume (u_gold.inject_taken_r == u_mutant.inject_taken_r);
    end else begin
      assert (u_gold.exec_half_r == u_mutant.exec_half_r);
      assert (u_gold.port_half_r == u_mutant.port_half_r);
      assert (u_gold.port_req_half_r == u_mutant.port_req_half_r);
      assert (u_gold.port_en_r == u_mutant.port_en_r);
      assert (u_gold.port_req_r == u_mutant.port_req_r);
      assert (u_gold.inject_taken_r == u_mutant.inject_taken_r);
    end
  end

  for (genvar h = 0; h < 2; h++) begin : g_half
    for (genvar r = 0; r < LLR_RAMS; r++) begin : g_ram
      always_comb begin
        if (init_r) begin
          assume (u_gold.g_half[h].g_ram[r].u_ram.u_tile.out_r ==
                  u_mutant.g_half[h].g_ram[r].u_ram.u_tile.out_r);
          assume (u_gold.g_half[h].g_ram[r].u_ram.u_tile.array_q ==
                  u_mutant.g_half[h].g_ram[r].u_ram.u_tile.array_q);
          for (int w = 0; w < LLR_WORDS; w++) begin
            assume (u_gold.g_half[h].g_ram[r].u_ram.g_flops.mem[w] ==
                    u_mutant.g_half[h].g_ram[r].u_ram.g_flops.mem[w]);
          end
        end else begin
          assert (u_gold.g_half[h].g_ram[r].u_ram.u_tile.out_r ==
                  u_mutant.g_half[h].g_ram[r].u_ram.u_tile.out_r);
          assert (u_gold.g_half[h].g_ram[r].u_ram.u_tile.array_q ==
                  u_mutant.g_half[h].g_ram[r].u_ram.u_tile.array_q);
          for (int w = 0; w < LLR_WORDS; w++) begin
            assert (u_gold.g_half[h].g_ram[r].u_ram.g_flops.mem[w] ==
                    u_mutant.g_half[h].g_ram[r].u_ram.g_flops.mem[w]);
          end
        end
      end
    end
  end

  // every response a read asked for, and everything else, is the same
  always_comb begin
    if (!init_r) begin
      assert (port_rsp_gold == port_rsp_mutant);
      assert (inject_taken_gold == inject_taken_mutant);
      for (int r = 0; r < LLR_RAMS; r++) begin
        if (exec_read_r[RAM_RD_LAT-1][r]) assert (exec_rsp_gold[r] == exec_rsp_mutant[r]);
      end
    end
  end

endmodule

module wfec_enc_fv
  import wfec_pkg::*;
(
    input logic                     i_clk,
    input logic                     turbo,
    input logic      [K_W-1:0]      k,
    input logic      [K_W-1:0]      kn,
    input logic                     rate3,
    input logic      [    2:0][8:0] g,
    input logic                     gen_valid,
    input step_tag_t                gen_tag
);

  logic rst_n = 1'b0;
  logic started = 1'b0;
  logic held = 1'b0;
  logic turbo_held;
  logic [K_W-1:0] k_held;
  logic [K_W-1:0] kn_held;
  logic rate3_held;
  logic [2:0][8:0] g_held;
  logic start;
  job_t job;
  logic done;
  stage_result_t result;
  llr_port_req_t exec_req;
  llr_port_rsp_t exec_rsp;
  llr_port_rsp_t port_rsp;
  logic inject_taken;
  logic gen_start;
  logic gen_interleaved;
  logic [M_W-1:0] gen_m;
  logic [K_W-1:0] gen_kn;
  logic [K_W-1:0] gen_p0;
  logic [3:0][K_W-1:0] gen_q;
  logic gen_ready;
  logic gen_active = 1'b0;
  logic [ADDR_W-1:0] gen_step = '0;

  // job parameters are free but constant
  always_ff @(posedge i_clk) begin
    held       <= 1'b1;
    turbo_held <= turbo;
    k_held     <= k;
    kn_held    <= kn;
    rate3_held <= rate3;
    g_held     <= g;
  end

  always_comb begin
    if (held) begin
      assume (turbo == turbo_held);
      assume (k == k_held);
      assume (kn == kn_held);
      assume (rate3 == rate3_held);
      assume (g == g_held);
    end
  end

  // native turbo sizes up to the reduced maximum, convolutional blocks in lane 0
  always_comb begin
    assume (kn == K_W'(16) || kn == K_W'(32) || kn == K_W'(48) || kn == K_W'(64));
    assume (k >= K_W'(9) && k <= K_W'(16));
  end

  always_comb begin
    job = '0;
    job.opcode = turbo ? OP_TC_ENC : OP_CC_ENC;
    job.k = k;
    job.kn = kn;
    job.m = M_W'(kn >> 2);
    job.cc_rate = rate3;
    job.g0 = g[0];
    job.g1 = g[1];
    job.g2 = g[2];
  end

  assign start = rst_n && !started;

  always_ff @(posedge i_clk) begin
    rst_n <= 1'b1;
    if (start) started <= 1'b1;
  end

  // any interleaver stream: free valid and tag, last at step m - 1
  always_ff @(posedge i_clk) begin
    if (gen_start) begin
      gen_active <= 1'b1;
      gen_step   <= '0;
    end else if (gen_active && gen_valid && gen_ready) begin
      gen_step <= gen_step + ADDR_W'(1);
      if (32'(gen_step) == 32'(kn >> 2) - 1) gen_active <= 1'b0;
    end
  end

  always_comb begin
    assume (32'(gen_tag.addr) < 32'(kn >> 2));
  end

  wfec_enc u_enc (
      .i_clk            (i_clk),
      .i_rst_n          (rst_n),
      .i_start          (start),
      .i_job            (job),
      .i_flush          (1'b0),
      .o_done           (done),
      .o_result         (result),
      .o_buf_req        (exec_req),
      .i_buf_rsp        (exec_rsp),
      .o_gen_start      (gen_start),
      .o_gen_interleaved(gen_interleaved),
      .o_gen_m          (gen_m),
      .o_gen_kn         (gen_kn),
      .o_gen_p0         (gen_p0),
      .o_gen_q          (gen_q),
      .i_gen_valid      (gen_active && gen_valid),
      .i_gen_tag        (gen_tag),
      .i_gen_last       (gen_active && 32'(gen_step) == 32'(kn >> 2) - 1),
      .o_gen_ready      (gen_ready)
  );

  wfec_llr_buf u_buf (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n),
      .i_port_half   (1'b0),
      .i_exec_half   (1'b1),
      .i_port_req    ('0),
      .o_port_rsp    (port_rsp),
      .i_exec_req    (exec_req),
      .o_exec_rsp    (exec_rsp),
      .i_inject_group(GRP_NONE),
      .o_inject_taken(inject_taken)
  );

  // a clean run of either encoder must be reachable
  always_ff @(posedge i_clk) begin
    if (rst_n) begin
      cover (done && result.err == ERR_NONE && turbo && kn == K_W'(64));
      cover (done && result.err == ERR_NONE && !turbo && rate3);
    end
  end

  logic unused;
  assign unused = ^{port_rsp, inject_taken, gen_interleaved, gen_m, gen_kn, gen_p0, gen_q};

endmodule

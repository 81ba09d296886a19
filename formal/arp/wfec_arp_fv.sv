module wfec_arp_fv
  import wfec_pkg::*;
(
    input logic                    i_clk,
    input logic                    i_gen_ready,
    input logic [K_W-1:0]          kn,
    input logic [K_W-1:0]          p0,
    input logic [    3:0][K_W-1:0] q
);

  logic held = 1'b0;
  logic [K_W-1:0] kn_held;
  logic [K_W-1:0] p0_held;
  logic [3:0][K_W-1:0] q_held;

  logic rst_n = 1'b0;
  logic chk_started = 1'b0;
  logic accepted = 1'b0;
  logic gen_started = 1'b0;
  logic chk_start;
  logic gen_start;
  logic chk_done;
  logic chk_ok;
  logic [3:0] chk_detail;
  logic gen_valid;
  step_tag_t gen_tag;
  logic gen_last;

  // parameters are free but constant for the whole run
  always_ff @(posedge i_clk) begin
    held    <= 1'b1;
    kn_held <= kn;
    p0_held <= p0;
    q_held  <= q;
  end

  always_comb begin
    if (held) begin
      assume (kn == kn_held);
      assume (p0 == p0_held);
      assume (q == q_held);
    end
  end

  // native sizes up to the reduced maximum
  always_comb begin
    assume (kn[3:0] == 4'd0);
    assume (kn >= K_W'(48));
    assume (32'(kn) <= KMAX);
    assume (kn != K_W'(112) && kn != K_W'(224));
  end

  // check first, then stream only an accepted set
  assign chk_start = rst_n && !chk_started;
  assign gen_start = accepted && !gen_started;

  always_ff @(posedge i_clk) begin
    rst_n <= 1'b1;
    if (chk_start) chk_started <= 1'b1;
    if (rst_n && chk_started && chk_done && chk_ok) accepted <= 1'b1;
    if (gen_start) gen_started <= 1'b1;
  end

  wfec_arp u_arp (
      .i_clk            (i_clk),
      .i_rst_n          (rst_n),
      .i_chk_start      (chk_start),
      .i_chk_kn         (kn),
      .i_chk_p0         (p0),
      .i_chk_q          (q),
      .o_chk_done       (chk_done),
      .o_chk_ok         (chk_ok),
      .o_chk_detail     (chk_detail),
      .i_gen_start      (gen_start),
      .i_gen_interleaved(1'b1),
      .i_gen_m          (M_W'(kn >> 2)),
      .i_gen_kn         (kn),
      .i_gen_p0         (p0),
      .i_gen_q          (q),
      .o_gen_valid      (gen_valid),
      .o_gen_tag        (gen_tag),
      .o_gen_last       (gen_last),
      .i_gen_ready      (i_gen_ready)
  );

  // four distinct banks in every presented step
  always_ff @(posedge i_clk) begin
    if (rst_n && gen_valid) begin
      assert (gen_tag.bank[0] != gen_tag.bank[1]);
      assert (gen_tag.bank[0] != gen_tag.bank[2]);
      assert (gen_tag.bank[0] != gen_tag.bank[3]);
      assert (gen_tag.bank[1] != gen_tag.bank[2]);
      assert (gen_tag.bank[1] != gen_tag.bank[3]);
      assert (gen_tag.bank[2] != gen_tag.bank[3]);
    end
  end

  // the stream must be reachable
  always_ff @(posedge i_clk) begin
    if (rst_n) cover (gen_valid && gen_last);
  end

endmodule

module wfec_arp
  import wfec_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // parameter check
    input  logic                    i_chk_start,
    input  logic [K_W-1:0]          i_chk_kn,
    input  logic [K_W-1:0]          i_chk_p0,
    input  logic [    3:0][K_W-1:0] i_chk_q,
    output logic                    o_chk_done,
    output logic                    o_chk_ok,
    output logic [    3:0]          o_chk_detail,

    // address stream, natural or interleaved
    input  logic                         i_gen_start,
    input  logic                         i_gen_interleaved,
    input  logic      [M_W-1:0]          i_gen_m,
    input  logic      [K_W-1:0]          i_gen_kn,
    input  logic      [K_W-1:0]          i_gen_p0,
    input  logic      [    3:0][K_W-1:0] i_gen_q,
    output logic                         o_gen_valid,
    output step_tag_t                    o_gen_tag,
    output logic                         o_gen_last,
    input  logic                         i_gen_ready
);

  localparam int unsigned CHK_CNT_W = 6;
  localparam logic [3:0] CHK_STEP = 4'd10;
  localparam logic [3:0] CHK_GCD = 4'd11;
  localparam logic [3:0] CHK_Q = 4'd12;
  localparam logic [3:0] CHK_BANKS = 4'd13;

  // checker state
  logic chk_busy_r, chk_busy_nxt;
  logic [K_W-1:0] gcd_a_r, gcd_a_nxt;
  logic [K_W-1:0] gcd_b_r, gcd_b_nxt;
  logic fail_step_r, fail_step_nxt;
  logic fail_q_r, fail_q_nxt;
  logic fail_banks_r, fail_banks_nxt;
  logic chk_done_r, chk_done_nxt;
  logic chk_ok_r, chk_ok_nxt;
  logic [3:0] chk_detail_r, chk_detail_nxt;
  logic gcd_finish;
  logic gcd_coprime;
  logic [3:0][1:0] bank_of_q;

  // generator state
  logic gen_run_r, gen_run_nxt;
  logic [K_W-1:0] kn_r, kn_nxt;
  logic [K_W-1:0] p0_r, p0_nxt;
  logic [3:0][K_W-1:0] q_r, q_nxt;
  logic [M_W-1:0] m_r, m_nxt;
  logic [K_W-1:0] m2_r, m2_nxt;
  logic [K_W-1:0] m3_r, m3_nxt;
  logic [M_W-1:0] step_r, step_nxt;
  logic [K_W-1:0] acc_r, acc_nxt;
  logic pi_valid_r, pi_valid_nxt;
  logic pi_last_r, pi_last_nxt;
  logic [K_W-1:0] pi_r, pi_nxt;
  logic out_valid_r, out_valid_nxt;
  logic out_last_r, out_last_nxt;
  step_tag_t out_tag_r, out_tag_nxt;
  logic advance;
  logic issue;
  logic [K_W:0] acc_sum;
  logic [K_W:0] acc_wrap;
  logic [K_W:0] pi_sum;
  logic [K_W:0] pi_wrap;
  logic [1:0] lane;
  logic [K_W-1:0] lane_base;

  // checks 10, 12 and 13 at start
  always_comb begin
    for (int i = 0; i < 4; i++) begin
      bank_of_q[i] = 2'(i_chk_p0[1:0] * 2'(i)) + i_chk_q[i][1:0];
    end
    fail_q_nxt = 1'b0;
    for (int i = 0; i < 4; i++) begin
      if (i_chk_q[i] >= i_chk_kn) fail_q_nxt = 1'b1;
    end
    fail_banks_nxt = 1'b0;
    for (int i = 0; i < 4; i++) begin
      for (int j = i + 1; j < 4; j++) begin
        if (bank_of_q[i] == bank_of_q[j]) fail_banks_nxt = 1'b1;
      end
    end
    fail_step_nxt = !i_chk_p0[0] || (i_chk_p0 >= i_chk_kn);
    if (!i_chk_start) begin
      fail_q_nxt = fail_q_r;
      fail_banks_nxt = fail_banks_r;
      fail_step_nxt = fail_step_r;
    end
  end

  // binary gcd, one reduction a cycle
  always_comb begin
    gcd_finish  = 1'b0;
    gcd_coprime = 1'b0;
    gcd_a_nxt   = gcd_a_r;
    gcd_b_nxt   = gcd_b_r;
    if (gcd_a_r == '0 || gcd_b_r == '0) begin
      gcd_finish  = 1'b1;
      gcd_coprime = ((gcd_a_r | gcd_b_r) == K_W'(1));
    end else if (gcd_a_r == gcd_b_r) begin
      gcd_finish  = 1'b1;
      gcd_coprime = (gcd_a_r == K_W'(1));
    end else if (!gcd_a_r[0] && !gcd_b_r[0]) begin
      gcd_finish = 1'b1;
    end else if (!gcd_a_r[0]) begin
      gcd_a_nxt = gcd_a_r >> 1;
    end else if (!gcd_b_r[0]) begin
      gcd_b_nxt = gcd_b_r >> 1;
    end else if (gcd_a_r > gcd_b_r) begin
      gcd_a_nxt = (gcd_a_r - gcd_b_r) >> 1;
    end else begin
      gcd_b_nxt = (gcd_b_r - gcd_a_r) >> 1;
    end
    if (i_chk_start) begin
      gcd_a_nxt = i_chk_p0;
      gcd_b_nxt = i_chk_kn;
    end
  end

  // verdict, lowest failing check first
  always_comb begin
    chk_busy_nxt   = chk_busy_r;
    chk_done_nxt   = 1'b0;
    chk_ok_nxt     = chk_ok_r;
    chk_detail_nxt = chk_detail_r;
    if (chk_busy_r && gcd_finish) begin
      chk_busy_nxt = 1'b0;
      chk_done_nxt = 1'b1;
      chk_ok_nxt   = 1'b0;
      if (fail_step_r) chk_detail_nxt = CHK_STEP;
      else if (!gcd_coprime) chk_detail_nxt = CHK_GCD;
      else if (fail_q_r) chk_detail_nxt = CHK_Q;
      else if (fail_banks_r) chk_detail_nxt = CHK_BANKS;
      else begin
        chk_ok_nxt     = 1'b1;
        chk_detail_nxt = '0;
      end
    end
    if (i_chk_start) begin
      chk_busy_nxt = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chk_busy_r   <= 1'b0;
      gcd_a_r      <= '0;
      gcd_b_r      <= '0;
      fail_step_r  <= 1'b0;
      fail_q_r     <= 1'b0;
      fail_banks_r <= 1'b0;
      chk_done_r   <= 1'b0;
      chk_ok_r     <= 1'b0;
      chk_detail_r <= '0;
    end else begin
      chk_busy_r   <= chk_busy_nxt;
      gcd_a_r      <= gcd_a_nxt;
      gcd_b_r      <= gcd_b_nxt;
      fail_step_r  <= fail_step_nxt;
      fail_q_r     <= fail_q_nxt;
      fail_banks_r <= fail_banks_nxt;
      chk_done_r   <= chk_done_nxt;
      chk_ok_r     <= chk_ok_nxt;
      chk_detail_r <= chk_detail_nxt;
    end
  end

  assign o_chk_done   = chk_done_r;
  assign o_chk_ok     = chk_ok_r;
  assign o_chk_detail = chk_detail_r;

  // generator parameters, natural order runs as p0 = 1 and q = 0
  always_comb begin
    kn_nxt = kn_r;
    p0_nxt = p0_r;
    q_nxt  = q_r;
    m_nxt  = m_r;
    m2_nxt = m2_r;
    m3_nxt = m3_r;
    if (i_gen_start) begin
      m_nxt  = i_gen_m;
      m2_nxt = K_W'(i_gen_m) << 1;
      m3_nxt = K_W'(i_gen_m) + (K_W'(i_gen_m) << 1);
      if (i_gen_interleaved) begin
        kn_nxt = i_gen_kn;
        p0_nxt = i_gen_p0;
        q_nxt  = i_gen_q;
      end else begin
        kn_nxt = K_W'(i_gen_m) << 2;
        p0_nxt = K_W'(1);
        q_nxt  = '0;
      end
    end
  end

  assign advance = !out_valid_r || i_gen_ready;
  assign issue   = gen_run_r && advance;

  // step counter and p0 * t mod kn
  always_comb begin
    acc_sum     = {1'b0, acc_r} + {1'b0, p0_r};
    acc_wrap    = acc_sum - {1'b0, kn_r};
    gen_run_nxt = gen_run_r;
    step_nxt    = step_r;
    acc_nxt     = acc_r;
    if (issue) begin
      step_nxt = step_r + M_W'(1);
      acc_nxt  = acc_wrap[K_W] ? acc_sum[K_W-1:0] : acc_wrap[K_W-1:0];
      if (step_r == m_r - M_W'(1)) gen_run_nxt = 1'b0;
    end
    if (i_gen_start) begin
      gen_run_nxt = 1'b1;
      step_nxt    = '0;
      acc_nxt     = '0;
    end
  end

  // stage 1, add q(t mod 4)
  always_comb begin
    pi_sum       = {1'b0, acc_r} + {1'b0, q_r[step_r[1:0]]};
    pi_wrap      = pi_sum - {1'b0, kn_r};
    pi_valid_nxt = pi_valid_r;
    pi_last_nxt  = pi_last_r;
    pi_nxt       = pi_r;
    if (advance) begin
      pi_valid_nxt = issue;
      pi_last_nxt  = (step_r == m_r - M_W'(1));
      pi_nxt       = pi_wrap[K_W] ? pi_sum[K_W-1:0] : pi_wrap[K_W-1:0];
    end
    if (i_gen_start) begin
      pi_valid_nxt = 1'b0;
    end
  end

  // stage 2, segment by compare with m, 2m and 3m
  always_comb begin
    if (pi_r >= m3_r) begin
      lane      = 2'd3;
      lane_base = m3_r;
    end else if (pi_r >= m2_r) begin
      lane      = 2'd2;
      lane_base = m2_r;
    end else if (pi_r >= K_W'(m_r)) begin
      lane      = 2'd1;
      lane_base = K_W'(m_r);
    end else begin
      lane      = 2'd0;
      lane_base = '0;
    end

    out_valid_nxt = out_valid_r;
    out_last_nxt  = out_last_r;
    out_tag_nxt   = out_tag_r;
    if (advance) begin
      out_valid_nxt    = pi_valid_r;
      out_last_nxt     = pi_last_r;
      out_tag_nxt.addr = ADDR_W'(pi_r - lane_base);
      for (int s = 0; s < LANES; s++) begin
        out_tag_nxt.bank[s] = lane + 2'(p0_r[1:0] * 2'(s));
      end
    end
    if (i_gen_start) begin
      out_valid_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gen_run_r   <= 1'b0;
      kn_r        <= '0;
      p0_r        <= '0;
      q_r         <= '0;
      m_r         <= '0;
      m2_r        <= '0;
      m3_r        <= '0;
      step_r      <= '0;
      acc_r       <= '0;
      pi_valid_r  <= 1'b0;
      pi_last_r   <= 1'b0;
      pi_r        <= '0;
      out_valid_r <= 1'b0;
      out_last_r  <= 1'b0;
      out_tag_r   <= '0;
    end else begin
      gen_run_r   <= gen_run_nxt;
      kn_r        <= kn_nxt;
      p0_r        <= p0_nxt;
      q_r         <= q_nxt;
      m_r         <= m_nxt;
      m2_r        <= m2_nxt;
      m3_r        <= m3_nxt;
      step_r      <= step_nxt;
      acc_r       <= acc_nxt;
      pi_valid_r  <= pi_valid_nxt;
      pi_last_r   <= pi_last_nxt;
      pi_r        <= pi_nxt;
      out_valid_r <= out_valid_nxt;
      out_last_r  <= out_last_nxt;
      out_tag_r   <= out_tag_nxt;
    end
  end

  assign o_gen_valid = out_valid_r;
  assign o_gen_tag   = out_tag_r;
  assign o_gen_last  = out_last_r;

`ifndef SYNTHESIS
  logic [CHK_CNT_W-1:0] chk_cycles_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_chk_start) chk_cycles_r <= '0;
    else if (chk_busy_r) chk_cycles_r <= chk_cycles_r + CHK_CNT_W'(1);
  end

  wfec_arp_chk_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      chk_busy_r |-> (chk_cycles_r < CHK_CNT_W'(62)));

  wfec_arp_chk_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_chk_start |-> !chk_busy_r);

  wfec_arp_banks_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_gen_valid |-> (o_gen_tag.bank[0] != o_gen_tag.bank[1]) &&
          (o_gen_tag.bank[0] != o_gen_tag.bank[2]) && (o_gen_tag.bank[0] != o_gen_tag.bank[3]) &&
          (o_gen_tag.bank[1] != o_gen_tag.bank[2]) && (o_gen_tag.bank[1] != o_gen_tag.bank[3]) &&
          (o_gen_tag.bank[2] != o_gen_tag.bank[3]));

  wfec_arp_addr_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_gen_valid |-> (32'(o_gen_tag.addr) < 32'(m_r)));

  wfec_arp_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_gen_valid && !i_gen_ready && !i_gen_start) |=> (o_gen_valid && $stable(
      o_gen_tag
  )));
`endif

endmodule

module wfec_ratedm_trk
  import wfec_pkg::*;
#(
    parameter int unsigned SLOTS = AXI_DW / 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // job
    input logic             i_start,
    input job_t             i_job,
    input logic [NCB_W-1:0] i_first_pos,
    input logic [NCB_W-1:0] i_ncb,
    input logic [      4:0] i_filler,

    // steps
    input  logic                         i_init,
    input  logic                         i_pass_end,
    input  logic                         i_take,
    output logic                         o_ready,
    output logic [SLOTS-1:0][       1:0] o_ram,
    output logic [SLOTS-1:0][       1:0] o_lane,
    output logic [SLOTS-1:0][ADDR_W-1:0] o_addr
);

  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam logic [1:0] SEL_SYS = 2'(RAM_SYS);
  localparam logic [1:0] SEL_P1 = 2'(RAM_P1);
  localparam logic [1:0] SEL_P2 = 2'(RAM_P2);
  localparam logic [10:0] THIRD_SCALE = 11'd683;

  // job constants
  logic conv_r;
  logic rate3_r;
  logic [NCB_W-1:0] sys_len_r;
  logic [ADDR_W-1:0] m_r;
  logic [K_W-1:0] m2_r;
  logic [K_W-1:0] m3_r;
  logic [NCB_W-1:0] rv_start_r;

  // position trackers, slot i holds llr 8n + i
  logic [SLOTS-1:0][NCB_W-1:0] trk_pos_r, trk_pos_nxt;
  logic [SLOTS-1:0][1:0] trk_ram_r, trk_ram_nxt;
  logic [SLOTS-1:0][1:0] trk_lane_r, trk_lane_nxt;
  logic [SLOTS-1:0][ADDR_W-1:0] trk_addr_r, trk_addr_nxt;

  // tracker initialization
  logic [SLOT_W:0] init_count_r, init_count_nxt;
  logic [NCB_W-1:0] init_pos_r, init_pos_nxt;
  logic init_a_valid_r;
  logic [SLOT_W-1:0] init_a_slot_r;
  logic [NCB_W-1:0] init_a_pos_r;
  logic [K_W-1:0] init_a_bit_r;
  logic [1:0] init_a_ram_r;
  logic init_b_valid_r;
  logic [SLOT_W-1:0] init_b_slot_r;
  logic [NCB_W-1:0] init_b_pos_r;
  logic [1:0] init_b_ram_r;
  logic [1:0] init_b_lane_r;
  logic [ADDR_W-1:0] init_b_addr_r;
  logic [K_W-1:0] init_a_bit;
  logic [1:0] init_a_ram;
  logic [NCB_W:0] init_pos_inc;
  logic [NCB_W:0] init_pos_wrap;
  logic [NCB_W:0] init_par;
  logic [21:0] init_third;
  logic [1:0] init_b_lane;
  logic [ADDR_W-1:0] init_b_addr;
  logic [1:0] init_b_ram;
  logic [1:0] init_rest;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      conv_r     <= 1'b0;
      rate3_r    <= 1'b0;
      sys_len_r  <= '0;
      m_r        <= '0;
      m2_r       <= '0;
      m3_r       <= '0;
      rv_start_r <= '0;
    end else if (i_start) begin
      conv_r     <= (i_job.opcode == OP_CC_DEC);
      rate3_r    <= i_job.cc_rate;
      sys_len_r  <= NCB_W'(i_job.kn) - NCB_W'(i_job.filler);
      m_r        <= ADDR_W'(i_job.m);
      m2_r       <= K_W'(i_job.m) << 1;
      m3_r       <= K_W'(i_job.m) + (K_W'(i_job.m) << 1);
      rv_start_r <= i_job.rv_start;
    end
  end

  // tracker init stage a, position to bit and ram
  always_comb begin
    init_par   = {1'b0, init_pos_r} - {1'b0, sys_len_r};
    init_third = 22'(init_pos_r[10:0]) * 22'(THIRD_SCALE);
    if (conv_r && rate3_r) begin
      init_a_bit = K_W'(init_third[21:11]);
      init_a_ram = 2'd0;
    end else if (conv_r) begin
      init_a_bit = K_W'(init_pos_r >> 1);
      init_a_ram = {1'b0, init_pos_r[0]};
    end else if (init_par[NCB_W]) begin
      init_a_bit = K_W'(init_pos_r) + K_W'(i_filler);
      init_a_ram = SEL_SYS;
    end else begin
      init_a_bit = K_W'(init_par >> 1);
      init_a_ram = init_par[0] ? SEL_P2 : SEL_P1;
    end
    init_pos_inc  = {1'b0, init_pos_r} + (NCB_W + 1)'(1);
    init_pos_wrap = init_pos_inc - {1'b0, i_ncb};
  end

  // tracker init stage b, bit to lane and address
  always_comb begin
    init_rest   = 2'(init_a_pos_r - NCB_W'(init_a_bit_r) - (NCB_W'(init_a_bit_r) << 1));
    init_b_ram  = init_a_ram_r;
    init_b_lane = 2'd0;
    init_b_addr = ADDR_W'(init_a_bit_r);
    if (conv_r) begin
      if (rate3_r) init_b_ram = init_rest;
    end else if (init_a_bit_r >= m3_r) begin
      init_b_lane = 2'd3;
      init_b_addr = ADDR_W'(init_a_bit_r - m3_r);
    end else if (init_a_bit_r >= m2_r) begin
      init_b_lane = 2'd2;
      init_b_addr = ADDR_W'(init_a_bit_r - m2_r);
    end else if (init_a_bit_r >= K_W'(m_r)) begin
      init_b_lane = 2'd1;
      init_b_addr = ADDR_W'(init_a_bit_r - K_W'(m_r));
    end
  end

  always_comb begin
    init_count_nxt = init_count_r;
    init_pos_nxt   = init_pos_r;
    if (i_init && init_count_r < (SLOT_W + 1)'(SLOTS)) begin
      init_count_nxt = init_count_r + (SLOT_W + 1)'(1);
      init_pos_nxt   = init_pos_wrap[NCB_W] ? init_pos_inc[NCB_W-1:0] : init_pos_wrap[NCB_W-1:0];
    end
    if (i_pass_end) begin
      init_count_nxt = '0;
      init_pos_nxt   = rv_start_r;
    end
    if (i_start) begin
      init_count_nxt = '0;
      init_pos_nxt   = i_first_pos;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_count_r   <= '0;
      init_pos_r     <= '0;
      init_a_valid_r <= 1'b0;
      init_a_slot_r  <= '0;
      init_a_pos_r   <= '0;
      init_a_bit_r   <= '0;
      init_a_ram_r   <= '0;
      init_b_valid_r <= 1'b0;
      init_b_slot_r  <= '0;
      init_b_pos_r   <= '0;
      init_b_ram_r   <= '0;
      init_b_lane_r  <= '0;
      init_b_addr_r  <= '0;
    end else begin
      init_count_r   <= init_count_nxt;
      init_pos_r     <= init_pos_nxt;
      init_a_valid_r <= i_init && (init_count_r < (SLOT_W + 1)'(SLOTS));
      init_a_slot_r  <= SLOT_W'(init_count_r);
      init_a_pos_r   <= init_pos_r;
      init_a_bit_r   <= init_a_bit;
      init_a_ram_r   <= init_a_ram;
      init_b_valid_r <= init_a_valid_r;
      init_b_slot_r  <= init_a_slot_r;
      init_b_pos_r   <= init_a_pos_r;
      init_b_ram_r   <= init_b_ram;
      init_b_lane_r  <= init_b_lane;
      init_b_addr_r  <= init_b_addr;
    end
  end

  // tracker step by one group
  always_comb begin
    logic [NCB_W:0] pos_inc;
    logic [NCB_W:0] pos_wrap;
    logic [NCB_W:0] pos_par;
    logic wrap;
    logic to_par;
    logic [ADDR_W:0] addr_inc;
    logic [ADDR_W:0] addr_carry;
    logic [ADDR_W:0] fill_pos;
    logic [ADDR_W:0] fill_carry;
    logic [2:0] head;
    logic [2:0] phase;

    trk_pos_nxt  = trk_pos_r;
    trk_ram_nxt  = trk_ram_r;
    trk_lane_nxt = trk_lane_r;
    trk_addr_nxt = trk_addr_r;
    for (int i = 0; i < SLOTS; i++) begin
      pos_inc = {1'b0, trk_pos_r[i]} + (NCB_W + 1)'(SLOTS);
      pos_wrap = pos_inc - {1'b0, i_ncb};
      pos_par = pos_inc - {1'b0, sys_len_r};
      wrap = !pos_wrap[NCB_W];
      to_par = !wrap && trk_ram_r[i] == SEL_SYS && !pos_par[NCB_W];
      head = pos_wrap[2:0];
      addr_inc = {1'b0, trk_addr_r[i]} + ((trk_ram_r[i] == SEL_SYS) ? (ADDR_W + 1)'(8) :
                                                                       (ADDR_W + 1)'(4));
      addr_carry = addr_inc - {1'b0, m_r};
      fill_pos = (ADDR_W + 1)'(i_filler) + (ADDR_W + 1)'(head);
      fill_carry = fill_pos - {1'b0, m_r};
      phase = {1'b0, trk_ram_r[i]} + 3'd2;

      if (i_take) begin
        trk_pos_nxt[i] = wrap ? pos_wrap[NCB_W-1:0] : pos_inc[NCB_W-1:0];
        if (conv_r) begin
          trk_lane_nxt[i] = 2'd0;
          if (wrap && rate3_r) begin
            trk_ram_nxt[i]  = (head >= 3'd6) ? 2'(head - 3'd6) :
                              (head >= 3'd3) ? 2'(head - 3'd3) : 2'(head);
            trk_addr_nxt[i] = (head >= 3'd6) ? ADDR_W'(2) : (head >= 3'd3) ? ADDR_W'(1) : '0;
          end else if (wrap) begin
            trk_ram_nxt[i]  = {1'b0, head[0]};
            trk_addr_nxt[i] = ADDR_W'(head[2:1]);
          end else if (rate3_r) begin
            trk_ram_nxt[i]  = (phase >= 3'd3) ? 2'(phase - 3'd3) : 2'(phase);
            trk_addr_nxt[i] = trk_addr_r[i] + ((phase >= 3'd3) ? ADDR_W'(3) : ADDR_W'(2));
          end else begin
            trk_addr_nxt[i] = trk_addr_r[i] + ADDR_W'(4);
          end
        end else if (wrap) begin
          trk_ram_nxt[i] = SEL_SYS;
          if (fill_carry[ADDR_W]) begin
            trk_lane_nxt[i] = 2'd0;
            trk_addr_nxt[i] = fill_pos[ADDR_W-1:0];
          end else begin
            trk_lane_nxt[i] = 2'd1;
            trk_addr_nxt[i] = fill_carry[ADDR_W-1:0];
          end
        end else if (to_par) begin
          trk_ram_nxt[i]  = pos_par[0] ? SEL_P2 : SEL_P1;
          trk_lane_nxt[i] = 2'd0;
          trk_addr_nxt[i] = ADDR_W'(pos_par[2:1]);
        end else if (!addr_carry[ADDR_W]) begin
          trk_lane_nxt[i] = trk_lane_r[i] + 2'd1;
          trk_addr_nxt[i] = addr_carry[ADDR_W-1:0];
        end else begin
          trk_addr_nxt[i] = addr_inc[ADDR_W-1:0];
        end
      end
    end

    if (init_b_valid_r) begin
      trk_pos_nxt[init_b_slot_r]  = init_b_pos_r;
      trk_ram_nxt[init_b_slot_r]  = init_b_ram_r;
      trk_lane_nxt[init_b_slot_r] = init_b_lane_r;
      trk_addr_nxt[init_b_slot_r] = init_b_addr_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trk_pos_r  <= '0;
      trk_ram_r  <= '0;
      trk_lane_r <= '0;
      trk_addr_r <= '0;
    end else begin
      trk_pos_r  <= trk_pos_nxt;
      trk_ram_r  <= trk_ram_nxt;
      trk_lane_r <= trk_lane_nxt;
      trk_addr_r <= trk_addr_nxt;
    end
  end

  assign o_ready = init_count_r == (SLOT_W + 1)'(SLOTS) && !init_a_valid_r && !init_b_valid_r;
  assign o_ram   = trk_ram_r;
  assign o_lane  = trk_lane_r;
  assign o_addr  = trk_addr_r;

  logic unused_bits;
  assign unused_bits = ^{i_job, init_third[10:0]};

`ifndef SYNTHESIS
  wfec_ratedm_trk_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) init_count_r <= (SLOT_W + 1)'(SLOTS));

  // a step never meets a write from the initialization pipeline
  wfec_ratedm_trk_step_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> !init_b_valid_r);

  // start position by quarter of ncb, decoding jobs
  logic cov_decode;
  logic [31:0] cov_rv4;
  logic [31:0] cov_ncb;
  logic [1:0] cov_quarter;

  assign cov_decode = i_start && i_job.opcode != OP_TC_ENC && i_job.opcode != OP_CC_ENC;
  assign cov_rv4 = 4 * 32'(i_job.rv_start);
  assign cov_ncb = 32'(i_job.ncb);

  always_comb begin
    cov_quarter = 2'd0;
    if (cov_rv4 >= cov_ncb) cov_quarter = 2'd1;
    if (cov_rv4 >= 2 * cov_ncb) cov_quarter = 2'd2;
    if (cov_rv4 >= 3 * cov_ncb) cov_quarter = 2'd3;
  end

  wfec_ratedm_cov_rv_q0 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cov_decode && cov_quarter == 2'd0);
  wfec_ratedm_cov_rv_q1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cov_decode && cov_quarter == 2'd1);
  wfec_ratedm_cov_rv_q2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cov_decode && cov_quarter == 2'd2);
  wfec_ratedm_cov_rv_q3 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cov_decode && cov_quarter == 2'd3);
`endif

endmodule

module wfec_dmd_ddc_lane
  import wfec_dmd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic i_enable,
    input logic i_restart,

    input logic                    i_take,
    input logic signed [SMP_W-1:0] i_smp_i,
    input logic signed [SMP_W-1:0] i_smp_q,
    input logic        [NCO_W-1:0] i_nco,

    input logic [   R_W-1:0] i_r,
    input logic [GAIN_W-1:0] i_gain,

    output logic    o_valid,
    output dmd_iq_t o_smp
);

  localparam int unsigned RAILS = 2;
  localparam int unsigned PROD_W = SMP_W + SINE_W;
  localparam int unsigned MIX_SUM_W = PROD_W + 1;
  localparam int unsigned ROUND_W = CIC_W + 1;
  localparam int unsigned SCALE_W = GAIN_V_W + GAIN_MANT_W + 1;
  localparam int unsigned COUNT_W = R_W - 1;

  typedef logic signed [SMP_W-1:0] smp_t;
  typedef logic signed [SINE_W-1:0] sine_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [MIX_W-1:0] mix_t;
  typedef logic signed [CIC_W-1:0] cic_t;
  typedef logic signed [ROUND_W-1:0] round_t;
  typedef logic signed [GAIN_V_W-1:0] scaled_t;
  typedef logic signed [SCALE_W-1:0] scale_t;

  // nco and table
  logic [NCO_W-1:0] phase_r;
  logic [NCO_TABLE_BITS-1:0] table_addr;
  logic [NCO_QUARTER_W-1:0] table_index;
  logic [SINE_W-2:0] table_low;
  logic [SINE_W-2:0] table_high;

  logic valid_a_r;
  logic [1:0] quadrant_a_r;
  logic [SINE_W-2:0] low_a_r;
  logic [SINE_W-2:0] high_a_r;
  smp_t [RAILS-1:0] smp_a_r;

  // sine and cosine
  logic valid_b_r;
  sine_t sine_nxt;
  sine_t cosine_nxt;
  sine_t sine_b_r;
  sine_t cosine_b_r;
  smp_t [RAILS-1:0] smp_b_r;

  // mixer
  logic valid_c_r;
  prod_t ii_c_r;
  prod_t qs_c_r;
  prod_t qc_c_r;
  prod_t is_c_r;
  logic signed [MIX_SUM_W-1:0] mix_sum[RAILS];
  logic valid_d_r;
  mix_t [RAILS-1:0] mix_d_r;

  // cic
  cic_t integ_r[RAILS][CIC_STAGES];
  logic [COUNT_W-1:0] count_r;
  logic decimate;
  logic comb_go_r;
  cic_t delay_r[RAILS][CIC_STAGES];
  cic_t comb_r[RAILS][CIC_STAGES];
  logic [CIC_STAGES-1:0] comb_valid_r;
  cic_t comb_in[RAILS][CIC_STAGES];

  // gain
  logic [GAIN_SHIFT_W-1:0] shift;
  logic [GAIN_MANT_W-1:0] mantissa;
  round_t half;
  logic valid_j_r;
  round_t rounded_j_r[RAILS];
  logic valid_k_r;
  scaled_t scaled_k_r[RAILS];
  logic valid_l_r;
  scale_t product_l_r[RAILS];
  logic valid_m_r;
  dmd_iq_t out_r;

  function automatic scaled_t saturate_scaled(input round_t value);
    if (value > round_t'((2 ** (GAIN_V_W - 1)) - 1)) begin
      return scaled_t'((2 ** (GAIN_V_W - 1)) - 1);
    end
    if (value < -round_t'(2 ** (GAIN_V_W - 1))) begin
      return scaled_t'(-(2 ** (GAIN_V_W - 1)));
    end
    return scaled_t'(value);
  endfunction

  function automatic logic signed [IQ_W-1:0] saturate_out(input scale_t value);
    if (value > scale_t'((2 ** (IQ_W - 1)) - 1)) begin
      return IQ_W'((2 ** (IQ_W - 1)) - 1);
    end
    if (value < -scale_t'(2 ** (IQ_W - 1))) begin
      return IQ_W'(-(2 ** (IQ_W - 1)));
    end
    return IQ_W'(value);
  endfunction

  // table lookup
  assign table_addr  = phase_r[NCO_W-1-:NCO_TABLE_BITS];
  assign table_index = table_addr[NCO_QUARTER_W-1:0];

  wfec_dmd_ddc_sine u_sine_low (
      .i_addr (table_index),
      .o_value(table_low)
  );

  wfec_dmd_ddc_sine u_sine_high (
      .i_addr (~table_index),
      .o_value(table_high)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r   <= '0;
      valid_a_r <= 1'b0;
    end else begin
      valid_a_r <= i_take && i_enable;
      if (i_restart) begin
        phase_r <= '0;
      end else if (i_take && i_enable) begin
        phase_r <= phase_r + i_nco;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    quadrant_a_r <= table_addr[NCO_TABLE_BITS-1-:2];
    low_a_r      <= table_low;
    high_a_r     <= table_high;
    smp_a_r[0]   <= i_smp_i;
    smp_a_r[1]   <= i_smp_q;
  end

  // quadrant symmetry
  always_comb begin
    sine_t low_value;
    sine_t high_value;
    low_value  = sine_t'({1'b0, low_a_r});
    high_value = sine_t'({1'b0, high_a_r});
    unique case (quadrant_a_r)
      2'd0: begin
        sine_nxt   = low_value;
        cosine_nxt = high_value;
      end
      2'd1: begin
        sine_nxt   = high_value;
        cosine_nxt = -low_value;
      end
      2'd2: begin
        sine_nxt   = -low_value;
        cosine_nxt = -high_value;
      end
      default: begin
        sine_nxt   = -high_value;
        cosine_nxt = low_value;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_b_r <= 1'b0;
      valid_c_r <= 1'b0;
      valid_d_r <= 1'b0;
    end else begin
      valid_b_r <= valid_a_r && i_enable;
      valid_c_r <= valid_b_r && i_enable;
      valid_d_r <= valid_c_r && i_enable;
    end
  end

  always_ff @(posedge i_clk) begin
    sine_b_r   <= sine_nxt;
    cosine_b_r <= cosine_nxt;
    smp_b_r    <= smp_a_r;
  end

  // products, then sums with round half up
  always_ff @(posedge i_clk) begin
    ii_c_r <= smp_b_r[0] * cosine_b_r;
    qs_c_r <= smp_b_r[1] * sine_b_r;
    qc_c_r <= smp_b_r[1] * cosine_b_r;
    is_c_r <= smp_b_r[0] * sine_b_r;
  end

  assign mix_sum[0] = MIX_SUM_W'(ii_c_r) + MIX_SUM_W'(qs_c_r) + MIX_SUM_W'(2 ** (MIX_SHIFT - 1));
  assign mix_sum[1] = MIX_SUM_W'(qc_c_r) - MIX_SUM_W'(is_c_r) + MIX_SUM_W'(2 ** (MIX_SHIFT - 1));

  always_ff @(posedge i_clk) begin
    for (int rail = 0; rail < RAILS; rail++) begin
      mix_d_r[rail] <= mix_t'(mix_sum[rail] >>> MIX_SHIFT);
    end
  end

  // integrators, all from their old values
  assign decimate = (count_r == COUNT_W'(i_r - R_W'(1)));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r   <= '0;
      comb_go_r <= 1'b0;
    end else begin
      comb_go_r <= valid_d_r && i_enable && decimate;
      if (i_restart) begin
        count_r <= '0;
      end else if (valid_d_r && i_enable) begin
        count_r <= decimate ? '0 : count_r + COUNT_W'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) begin
      for (int rail = 0; rail < RAILS; rail++) begin
        for (int stage = 0; stage < CIC_STAGES; stage++) begin
          integ_r[rail][stage] <= '0;
        end
      end
    end else if (valid_d_r && i_enable) begin
      for (int rail = 0; rail < RAILS; rail++) begin
        integ_r[rail][0] <= integ_r[rail][0] + CIC_W'(mix_d_r[rail]);
        for (int stage = 1; stage < CIC_STAGES; stage++) begin
          integ_r[rail][stage] <= integ_r[rail][stage] + integ_r[rail][stage-1];
        end
      end
    end
  end

  // combs, one pipeline stage each
  always_comb begin
    for (int rail = 0; rail < RAILS; rail++) begin
      comb_in[rail][0] = integ_r[rail][CIC_STAGES-1];
      for (int stage = 1; stage < CIC_STAGES; stage++) begin
        comb_in[rail][stage] = comb_r[rail][stage-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      comb_valid_r <= '0;
    end else begin
      comb_valid_r[0] <= comb_go_r && i_enable;
      for (int stage = 1; stage < CIC_STAGES; stage++) begin
        comb_valid_r[stage] <= comb_valid_r[stage-1] && i_enable;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) begin
      for (int rail = 0; rail < RAILS; rail++) begin
        for (int stage = 0; stage < CIC_STAGES; stage++) begin
          delay_r[rail][stage] <= '0;
        end
      end
    end else begin
      for (int stage = 0; stage < CIC_STAGES; stage++) begin
        if ((stage == 0) ? comb_go_r : comb_valid_r[stage-1]) begin
          for (int rail = 0; rail < RAILS; rail++) begin
            delay_r[rail][stage] <= comb_in[rail][stage];
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int rail = 0; rail < RAILS; rail++) begin
      for (int stage = 0; stage < CIC_STAGES; stage++) begin
        comb_r[rail][stage] <= comb_in[rail][stage] - delay_r[rail][stage];
      end
    end
  end

  // gain: rounded shift, saturate, multiply, round, saturate
  assign shift    = i_gain[GAIN_W-1-:GAIN_SHIFT_W];
  assign mantissa = i_gain[GAIN_MANT_W-1:0];
  assign half     = (shift == '0) ? '0 : round_t'(1) <<< (shift - GAIN_SHIFT_W'(1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_j_r <= 1'b0;
      valid_k_r <= 1'b0;
      valid_l_r <= 1'b0;
      valid_m_r <= 1'b0;
    end else begin
      valid_j_r <= comb_valid_r[CIC_STAGES-1] && i_enable;
      valid_k_r <= valid_j_r && i_enable;
      valid_l_r <= valid_k_r && i_enable;
      valid_m_r <= valid_l_r && i_enable;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int rail = 0; rail < RAILS; rail++) begin
      rounded_j_r[rail] <= round_t'(comb_r[rail][CIC_STAGES-1]) + half;
      scaled_k_r[rail]  <= saturate_scaled(rounded_j_r[rail] >>> shift);
      product_l_r[rail] <= scale_t'(scaled_k_r[rail]) * scale_t'({1'b0, mantissa});
    end
    out_r.i <= saturate_out((product_l_r[0] + scale_t'(2 ** (GAIN_FRAC - 1))) >>> GAIN_FRAC);
    out_r.q <= saturate_out((product_l_r[1] + scale_t'(2 ** (GAIN_FRAC - 1))) >>> GAIN_FRAC);
  end

  assign o_valid = valid_m_r && i_enable;
  assign o_smp   = out_r;

`ifndef SYNTHESIS
  // the enable edge finds the lane empty
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_restart |-> !(valid_a_r || valid_b_r || valid_c_r || valid_d_r || comb_go_r
                                   || (|comb_valid_r) || valid_j_r || valid_k_r || valid_l_r
                                   || valid_m_r));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_enable |-> (i_r >= R_W'(R_MIN) && i_r <= R_W'(R_MAX)));
  // outputs at least R_MIN cycles apart
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   valid_m_r |=> !valid_m_r [* (R_MIN - 1)]);
`endif

endmodule

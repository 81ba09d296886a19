module wfec_dmd_acq_est
  import wfec_dmd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                            i_start,
    input logic                            i_clear,
    input logic         [     ACQ_SEG_W:0] i_groups,
    input logic         [ACQ_METRIC_W-1:0] i_metric,
    input logic         [ACQ_METRIC_W-1:0] i_metric_prev,
    input logic         [ACQ_METRIC_W-1:0] i_metric_next,
    input logic         [   ACQ_POW_W-1:0] i_power,
    input dmd_acq_seg_t [    ACQ_SEGS-1:0] i_segs,

    output logic                          o_done,
    output logic signed [            5:0] o_frac,
    output logic signed [ANGLE_OUT_W-1:0] o_freq,
    output logic signed [ANGLE_OUT_W-1:0] o_phase,
    output logic        [           15:0] o_amp,
    output logic        [           15:0] o_esn0,
    output logic        [     GAIN_W-1:0] o_gain
);

  localparam int unsigned PROD_W = 2 * CORDIC_W;
  localparam int unsigned FREQ_W = 2 * ACQ_T_W + 2;
  localparam int unsigned MUL_A_W = 32;
  localparam int unsigned MUL_B_W = 18;
  localparam int unsigned MUL_B_HALF = MUL_B_W / 2;
  localparam int unsigned MUL_W = MUL_A_W + MUL_B_W;
  localparam int unsigned HORNER_SHIFT = 14;
  localparam int unsigned AMP_SHIFT = 16;
  localparam int unsigned PW_SHIFT = 22;
  localparam int unsigned A2_SHIFT = 8;
  localparam int unsigned NOISE_W = 26;
  localparam int unsigned EXP_W = 5;
  localparam int unsigned RCP_ENTRIES = 256;
  localparam int unsigned RCP_W = 16;
  localparam int unsigned DIV_W = ACQ_METRIC_W + 7;
  localparam int unsigned SHIFT_W = $clog2(CORDIC_W + 1);
  localparam logic signed [CORDIC_W-1:0] CORDIC_ONE = CORDIC_W'(9949);
  localparam logic [MUL_B_W-1:0] GAIN_SCALE = MUL_B_W'(46341);
  localparam logic [15:0] SAT16 = 16'hFFFF;

  typedef logic signed [CORDIC_W-1:0] cval_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [FREQ_W-1:0] freq_t;

  typedef enum logic [4:0] {
    EST_IDLE,
    EST_FREQ,
    EST_FREQ_WAIT,
    EST_FREQ_NORM,
    EST_FREQ_VEC,
    EST_ROT,
    EST_HORNER,
    EST_HORNER_WAIT,
    EST_X_NORM,
    EST_X_VEC,
    EST_AMP,
    EST_A2,
    EST_PW,
    EST_NOISE,
    EST_RCP,
    EST_ESN0,
    EST_GAIN_A,
    EST_GAIN_K,
    EST_DONE
  } est_state_e;

  // nbits(max(|x|, |y|)) is nbits(|x| | |y|)
  function automatic logic [FREQ_W-1:0] vector_span(input freq_t x, input freq_t y);
    return (x < 0 ? FREQ_W'(-x) : FREQ_W'(x)) | (y < 0 ? FREQ_W'(-y) : FREQ_W'(y));
  endfunction

  // reciprocal table, round(2^24 / (2i + 513))
  logic [RCP_ENTRIES-1:0][RCP_W-1:0] rcp_table;

  for (genvar n = 0; n < RCP_ENTRIES; n++) begin : g_rcp
    assign rcp_table[n] = RCP_W'(((1 << 25) / (2 * n + 513) + 1) / 2);
  end

  est_state_e state_r, state_nxt;
  logic [ACQ_SEG_W:0] step_r, step_nxt;
  logic busy_wait_r, busy_wait_nxt;
  logic primed_r, primed_nxt;

  // complex multiplier, products one cycle after the operands
  cval_t cm_a_re_r, cm_a_im_r, cm_b_re_r, cm_b_im_r;
  logic cm_go_r, cm_go_nxt;
  logic cm_valid_r;
  logic cm_mixed_r;
  logic cm_conj_r, cm_conj_nxt;
  prod_t cm_rr_r, cm_ii_r, cm_ri_r, cm_ir_r;
  prod_t cm_re_r, cm_im_r;
  cval_t cm_a_re_nxt, cm_a_im_nxt, cm_b_re_nxt, cm_b_im_nxt;

  always_ff @(posedge i_clk) begin
    cm_a_re_r <= cm_a_re_nxt;
    cm_a_im_r <= cm_a_im_nxt;
    cm_b_re_r <= cm_b_re_nxt;
    cm_b_im_r <= cm_b_im_nxt;
    cm_rr_r   <= PROD_W'(cm_a_re_r) * PROD_W'(cm_b_re_r);
    cm_ii_r   <= PROD_W'(cm_a_im_r) * PROD_W'(cm_b_im_r);
    cm_ri_r   <= PROD_W'(cm_a_re_r) * PROD_W'(cm_b_im_r);
    cm_ir_r   <= PROD_W'(cm_a_im_r) * PROD_W'(cm_b_re_r);
    cm_conj_r <= cm_conj_nxt;
    cm_re_r   <= cm_conj_r ? cm_rr_r + cm_ii_r : cm_rr_r - cm_ii_r;
    cm_im_r   <= cm_conj_r ? cm_ir_r - cm_ri_r : cm_ri_r + cm_ir_r;
  end

  // scalar multiplier in two stages
  logic [MUL_A_W-1:0] sm_a_r, sm_a_nxt;
  logic [MUL_B_W-1:0] sm_b_r, sm_b_nxt;
  logic sm_go_r, sm_go_nxt;
  logic sm_half_r;
  logic sm_valid_r;
  logic [MUL_A_W+MUL_B_HALF-1:0] sm_lo_r, sm_hi_r;
  logic [MUL_W-1:0] sm_prod_r;

  always_ff @(posedge i_clk) begin
    sm_a_r <= sm_a_nxt;
    sm_b_r <= sm_b_nxt;
    sm_lo_r <= (MUL_A_W + MUL_B_HALF)'(sm_a_r) * (MUL_A_W + MUL_B_HALF)'(sm_b_r[MUL_B_HALF-1:0]);
    sm_hi_r <= (MUL_A_W + MUL_B_HALF)'(sm_a_r) *
        (MUL_A_W + MUL_B_HALF)'(sm_b_r[MUL_B_W-1:MUL_B_HALF]);
    sm_prod_r <= MUL_W'(sm_lo_r) + (MUL_W'(sm_hi_r) << MUL_B_HALF);
  end

  // cordic
  logic cordic_start;
  logic cordic_rotate;
  cval_t cordic_x_in, cordic_y_in;
  logic signed [ANGLE_W-1:0] cordic_z_in;
  logic cordic_busy;
  logic cordic_done;
  cval_t cordic_x, cordic_y;
  logic signed [ANGLE_W-1:0] cordic_z;
  logic signed [ANGLE_OUT_W-1:0] cordic_angle;

  wfec_dmd_acq_cordic u_cordic (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_start (cordic_start),
      .i_rotate(cordic_rotate),
      .i_x     (cordic_x_in),
      .i_y     (cordic_y_in),
      .i_z     (cordic_z_in),
      .o_busy  (cordic_busy),
      .o_done  (cordic_done),
      .o_x     (cordic_x),
      .o_y     (cordic_y),
      .o_z     (cordic_z)
  );

  assign cordic_angle = ANGLE_OUT_W'((cordic_z + ANGLE_W'(8)) >>> (ANGLE_W - ANGLE_OUT_W));

  // estimator registers
  freq_t freq_re_r, freq_re_nxt;
  freq_t freq_im_r, freq_im_nxt;
  freq_t vec_re_r, vec_re_nxt;
  freq_t vec_im_r, vec_im_nxt;
  logic [SHIFT_W:0] vec_shift_r, vec_shift_nxt;
  logic [FREQ_W-1:0] vec_span_r, vec_span_nxt;
  logic signed [ANGLE_OUT_W-1:0] theta_r, theta_nxt;
  logic signed [ANGLE_OUT_W-1:0] psi_r, psi_nxt;
  cval_t cos_r, cos_nxt;
  cval_t sin_r, sin_nxt;
  cval_t x_re_r, x_re_nxt;
  cval_t x_im_r, x_im_nxt;
  logic [15:0] amp_r, amp_nxt;
  logic [ACQ_SPOW_W-1:0] a2_r, a2_nxt;
  logic [NOISE_W-1:0] pw_r, pw_nxt;
  logic [NOISE_W-1:0] noise_r, noise_nxt;
  logic [EXP_W-1:0] exp_r, exp_nxt;
  logic [RCP_W-1:0] rcp_r, rcp_nxt;
  logic [15:0] esn0_r, esn0_nxt;
  logic [GAIN_W-1:0] gain_r, gain_nxt;
  logic done_r, done_nxt;

  // per-state arithmetic
  logic [SHIFT_W:0] norm_bits;
  logic [SHIFT_W:0] norm_shift;
  cval_t norm_re_r;
  cval_t norm_im_r;
  logic [SHIFT_W:0] norm_shift_r;
  cval_t horner_re;
  cval_t horner_im;
  logic [MUL_W+4-AMP_SHIFT:0] amp_round;
  logic signed [NOISE_W:0] noise_diff;
  logic [NOISE_W-1:0] noise_pick;
  logic [EXP_W-1:0] noise_exp;
  logic [7:0] noise_index;
  logic [MUL_W:0] esn0_full;
  logic [MUL_W:0] gain_full;
  logic [MUL_B_W-1:0] amp_scale;
  logic [MUL_B_W-1:0] length_scale;

  // block shift into the cordic range, registered
  always_comb begin
    norm_bits = '0;
    for (int b = 0; b < FREQ_W; b++) begin
      if (vec_span_r[b]) norm_bits = (SHIFT_W + 1)'(b + 1);
    end
  end
  assign norm_shift = norm_bits > (SHIFT_W + 1)'(CORDIC_IN_W) ?
      norm_bits - (SHIFT_W + 1)'(CORDIC_IN_W) : '0;

  always_ff @(posedge i_clk) begin
    norm_re_r <= CORDIC_W'(vec_re_r >>> norm_shift);
    norm_im_r <= CORDIC_W'(vec_im_r >>> norm_shift);
    norm_shift_r <= norm_shift;
  end

  assign horner_re = CORDIC_W'((cm_re_r + prod_t'(1 << (HORNER_SHIFT - 1))) >>> HORNER_SHIFT);
  assign horner_im = CORDIC_W'((cm_im_r + prod_t'(1 << (HORNER_SHIFT - 1))) >>> HORNER_SHIFT);

  assign amp_round = (MUL_W + 5 - AMP_SHIFT)'((((MUL_W + 5)'(sm_prod_r) << vec_shift_r) +
                                              (MUL_W + 5)'(1 << (AMP_SHIFT - 1))) >> AMP_SHIFT);

  assign noise_diff = $signed((NOISE_W + 1)'(pw_r)) - $signed((NOISE_W + 1)'(a2_r));
  always_comb begin
    noise_pick = pw_r >> 10;
    if (noise_diff > $signed((NOISE_W + 1)'(noise_pick))) noise_pick = NOISE_W'(noise_diff);
    if (noise_pick == '0) noise_pick = NOISE_W'(1);
  end

  always_comb begin
    noise_exp = '0;
    for (int b = 0; b < NOISE_W; b++) begin
      if (noise_r[b]) noise_exp = EXP_W'(b);
    end
  end
  assign noise_index = 8'(((NOISE_W + 8)'(noise_r) << 8) >> exp_r);

  assign esn0_full = ((MUL_W + 1)'(sm_prod_r) + ((MUL_W + 1)'(1) << (6 + 32'(exp_r)))) >>
      (7 + 32'(exp_r));
  assign gain_full = ((MUL_W + 1)'(sm_prod_r) + ((MUL_W + 1)'(1) << (18 + 32'(exp_r)))) >>
      (19 + 32'(exp_r));

  always_comb begin
    case (i_groups)
      (ACQ_SEG_W + 1)'(2): begin
        amp_scale = MUL_B_W'(56281);
        length_scale = MUL_B_W'(131072);
      end
      (ACQ_SEG_W + 1)'(3): begin
        amp_scale = MUL_B_W'(37521);
        length_scale = MUL_B_W'(87381);
      end
      default: begin
        amp_scale = MUL_B_W'(28141);
        length_scale = MUL_B_W'(65536);
      end
    endcase
  end

  // sequence
  always_comb begin
    state_nxt = state_r;
    step_nxt = step_r;
    busy_wait_nxt = busy_wait_r;
    done_nxt = 1'b0;
    cm_go_nxt = 1'b0;
    sm_go_nxt = 1'b0;
    cm_a_re_nxt = cm_a_re_r;
    cm_a_im_nxt = cm_a_im_r;
    cm_b_re_nxt = cm_b_re_r;
    cm_b_im_nxt = cm_b_im_r;
    cm_conj_nxt = cm_conj_r;
    sm_a_nxt = sm_a_r;
    sm_b_nxt = sm_b_r;
    cordic_start = 1'b0;
    cordic_rotate = 1'b0;
    cordic_x_in = norm_re_r;
    cordic_y_in = norm_im_r;
    cordic_z_in = '0;
    freq_re_nxt = freq_re_r;
    freq_im_nxt = freq_im_r;
    vec_re_nxt = vec_re_r;
    vec_im_nxt = vec_im_r;
    vec_shift_nxt = vec_shift_r;
    vec_span_nxt = vec_span_r;
    primed_nxt = 1'b0;
    theta_nxt = theta_r;
    psi_nxt = psi_r;
    cos_nxt = cos_r;
    sin_nxt = sin_r;
    x_re_nxt = x_re_r;
    x_im_nxt = x_im_r;
    amp_nxt = amp_r;
    a2_nxt = a2_r;
    pw_nxt = pw_r;
    noise_nxt = noise_r;
    exp_nxt = exp_r;
    rcp_nxt = rcp_r;
    esn0_nxt = esn0_r;
    gain_nxt = gain_r;

    unique case (state_r)
      EST_IDLE: begin
        if (i_start) begin
          state_nxt = EST_FREQ;
          step_nxt = (ACQ_SEG_W + 1)'(1);
          freq_re_nxt = '0;
          freq_im_nxt = '0;
        end
      end

      // products of consecutive segments
      EST_FREQ: begin
        cm_a_re_nxt = CORDIC_W'(i_segs[step_r].re);
        cm_a_im_nxt = CORDIC_W'(i_segs[step_r].im);
        cm_b_re_nxt = CORDIC_W'(i_segs[step_r-1].re);
        cm_b_im_nxt = CORDIC_W'(i_segs[step_r-1].im);
        cm_conj_nxt = 1'b1;
        cm_go_nxt   = 1'b1;
        state_nxt   = EST_FREQ_WAIT;
      end

      EST_FREQ_WAIT: begin
        if (cm_mixed_r) begin
          freq_re_nxt = freq_re_r + FREQ_W'(cm_re_r);
          freq_im_nxt = freq_im_r + FREQ_W'(cm_im_r);
          if (step_r == i_groups - 1'b1) begin
            state_nxt = EST_FREQ_NORM;
          end else begin
            step_nxt  = step_r + 1'b1;
            state_nxt = EST_FREQ;
          end
        end
      end

      EST_FREQ_NORM: begin
        vec_re_nxt = freq_re_r;
        vec_im_nxt = freq_im_r;
        vec_span_nxt = vector_span(freq_re_r, freq_im_r);
        state_nxt = EST_FREQ_VEC;
        busy_wait_nxt = 1'b0;
      end

      EST_FREQ_VEC: begin
        if (!busy_wait_r && !primed_r) begin
          primed_nxt = 1'b1;
        end else if (!busy_wait_r) begin
          cordic_start  = 1'b1;
          busy_wait_nxt = 1'b1;
        end else if (cordic_done) begin
          theta_nxt = cordic_angle;
          busy_wait_nxt = 1'b0;
          state_nxt = EST_ROT;
        end
      end

      // cosine and sine of -theta
      EST_ROT: begin
        if (!busy_wait_r) begin
          cordic_start  = 1'b1;
          cordic_rotate = 1'b1;
          cordic_x_in   = CORDIC_ONE;
          cordic_y_in   = '0;
          cordic_z_in   = -ANGLE_W'({theta_r, 4'b0000});
          busy_wait_nxt = 1'b1;
        end else if (cordic_done) begin
          cos_nxt = cordic_x;
          sin_nxt = cordic_y;
          busy_wait_nxt = 1'b0;
          x_re_nxt = CORDIC_W'(i_segs[i_groups-1'b1].re);
          x_im_nxt = CORDIC_W'(i_segs[i_groups-1'b1].im);
          step_nxt = i_groups - 1'b1;
          state_nxt = EST_HORNER;
        end
      end

      // coherent sum from the last segment down
      EST_HORNER: begin
        cm_a_re_nxt = x_re_r;
        cm_a_im_nxt = x_im_r;
        cm_b_re_nxt = cos_r;
        cm_b_im_nxt = sin_r;
        cm_conj_nxt = 1'b0;
        cm_go_nxt = 1'b1;
        step_nxt = step_r - 1'b1;
        state_nxt = EST_HORNER_WAIT;
      end

      EST_HORNER_WAIT: begin
        if (cm_mixed_r) begin
          x_re_nxt  = CORDIC_W'(i_segs[step_r].re) + CORDIC_W'(horner_re);
          x_im_nxt  = CORDIC_W'(i_segs[step_r].im) + CORDIC_W'(horner_im);
          state_nxt = (step_r == '0) ? EST_X_NORM : EST_HORNER;
        end
      end

      EST_X_NORM: begin
        vec_re_nxt = FREQ_W'(x_re_r);
        vec_im_nxt = FREQ_W'(x_im_r);
        vec_span_nxt = vector_span(FREQ_W'(x_re_r), FREQ_W'(x_im_r));
        state_nxt = EST_X_VEC;
        busy_wait_nxt = 1'b0;
      end

      EST_X_VEC: begin
        if (!busy_wait_r && !primed_r) begin
          primed_nxt = 1'b1;
        end else if (!busy_wait_r) begin
          cordic_start  = 1'b1;
          busy_wait_nxt = 1'b1;
          vec_shift_nxt = norm_shift_r;
        end else if (cordic_done) begin
          psi_nxt = cordic_angle;
          sm_a_nxt = MUL_A_W'(cordic_x);
          sm_b_nxt = amp_scale;
          sm_go_nxt = 1'b1;
          busy_wait_nxt = 1'b0;
          state_nxt = EST_AMP;
        end
      end

      // amplitude, then the powers
      EST_AMP: begin
        if (sm_valid_r) begin
          amp_nxt   = (|amp_round[MUL_W+4-AMP_SHIFT:16]) ? SAT16 : amp_round[15:0];
          sm_a_nxt  = MUL_A_W'(amp_nxt);
          sm_b_nxt  = MUL_B_W'(amp_nxt);
          sm_go_nxt = 1'b1;
          state_nxt = EST_A2;
        end
      end

      EST_A2: begin
        if (sm_valid_r) begin
          a2_nxt = ACQ_SPOW_W'(sm_prod_r >> A2_SHIFT);
          sm_a_nxt = MUL_A_W'(i_power);
          sm_b_nxt = length_scale;
          sm_go_nxt = 1'b1;
          state_nxt = EST_PW;
        end
      end

      EST_PW: begin
        if (sm_valid_r) begin
          pw_nxt = NOISE_W'(sm_prod_r >> PW_SHIFT);
          state_nxt = EST_NOISE;
        end
      end

      EST_NOISE: begin
        noise_nxt = noise_pick;
        state_nxt = EST_RCP;
      end

      EST_RCP: begin
        exp_nxt = noise_exp;
        state_nxt = EST_ESN0;
        busy_wait_nxt = 1'b0;
      end

      EST_ESN0: begin
        if (!busy_wait_r) begin
          rcp_nxt = rcp_table[noise_index];
          sm_a_nxt = MUL_A_W'(a2_r);
          sm_b_nxt = MUL_B_W'(rcp_nxt);
          sm_go_nxt = 1'b1;
          busy_wait_nxt = 1'b1;
        end else if (sm_valid_r) begin
          esn0_nxt = (|esn0_full[MUL_W:16]) ? SAT16 : esn0_full[15:0];
          sm_a_nxt = MUL_A_W'(amp_r);
          sm_b_nxt = MUL_B_W'(rcp_r);
          sm_go_nxt = 1'b1;
          busy_wait_nxt = 1'b0;
          state_nxt = EST_GAIN_A;
        end
      end

      EST_GAIN_A: begin
        if (sm_valid_r) begin
          sm_a_nxt  = MUL_A_W'(sm_prod_r);
          sm_b_nxt  = GAIN_SCALE;
          sm_go_nxt = 1'b1;
          state_nxt = EST_GAIN_K;
        end
      end

      EST_GAIN_K: begin
        if (sm_valid_r) begin
          gain_nxt  = (|gain_full[MUL_W:GAIN_W]) ? '1 : gain_full[GAIN_W-1:0];
          state_nxt = EST_DONE;
        end
      end

      EST_DONE: begin
        done_nxt  = 1'b1;
        state_nxt = EST_IDLE;
      end

      default: state_nxt = EST_IDLE;
    endcase

    if (i_clear) state_nxt = EST_IDLE;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= EST_IDLE;
      step_r <= '0;
      busy_wait_r <= 1'b0;
      primed_r <= 1'b0;
      cm_go_r <= 1'b0;
      cm_valid_r <= 1'b0;
      cm_mixed_r <= 1'b0;
      sm_go_r <= 1'b0;
      sm_half_r <= 1'b0;
      sm_valid_r <= 1'b0;
      done_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      step_r <= step_nxt;
      busy_wait_r <= busy_wait_nxt;
      primed_r <= primed_nxt;
      cm_go_r <= cm_go_nxt;
      cm_valid_r <= cm_go_r;
      cm_mixed_r <= cm_valid_r;
      sm_go_r <= sm_go_nxt;
      sm_half_r <= sm_go_r;
      sm_valid_r <= sm_half_r;
      done_r <= done_nxt && !i_clear;
    end
  end

  always_ff @(posedge i_clk) begin
    freq_re_r <= freq_re_nxt;
    freq_im_r <= freq_im_nxt;
    vec_re_r <= vec_re_nxt;
    vec_im_r <= vec_im_nxt;
    vec_shift_r <= vec_shift_nxt;
    vec_span_r <= vec_span_nxt;
    theta_r <= theta_nxt;
    psi_r <= psi_nxt;
    cos_r <= cos_nxt;
    sin_r <= sin_nxt;
    x_re_r <= x_re_nxt;
    x_im_r <= x_im_nxt;
    amp_r <= amp_nxt;
    a2_r <= a2_nxt;
    pw_r <= pw_nxt;
    noise_r <= noise_nxt;
    exp_r <= exp_nxt;
    rcp_r <= rcp_nxt;
    esn0_r <= esn0_nxt;
    gain_r <= gain_nxt;
  end

  // fractional timing, restoring division with the quotient clipped to 16
  localparam int unsigned QUOT_W = 5;

  logic div_busy_r, div_busy_nxt;
  logic div_ready_r, div_ready_nxt;
  logic [1:0] div_phase_r, div_phase_nxt;
  logic [2:0] div_bit_r, div_bit_nxt;
  logic signed [ACQ_METRIC_W+2:0] div_den_r, div_den_nxt;
  logic [ACQ_METRIC_W:0] div_diff_r, div_diff_nxt;
  logic div_up_r, div_up_nxt;
  logic [DIV_W-1:0] div_rem_r, div_rem_nxt;
  logic [DIV_W-1:0] div_twice_r, div_twice_nxt;
  logic [QUOT_W-1:0] div_quot_r, div_quot_nxt;
  logic [DIV_W-1:0] div_trial;

  assign div_trial = div_twice_r << div_bit_r;

  always_comb begin
    div_busy_nxt = div_busy_r;
    div_ready_nxt = div_ready_r;
    div_phase_nxt = div_phase_r;
    div_bit_nxt = div_bit_r;
    div_den_nxt = div_den_r;
    div_diff_nxt = div_diff_r;
    div_up_nxt = div_up_r;
    div_rem_nxt = div_rem_r;
    div_twice_nxt = div_twice_r;
    div_quot_nxt = div_quot_r;
    if (i_start) begin
      div_busy_nxt = 1'b1;
      div_ready_nxt = 1'b0;
      div_phase_nxt = 2'd0;
      div_den_nxt = (ACQ_METRIC_W + 3)'({i_metric, 1'b0}) - (ACQ_METRIC_W + 3)'(i_metric_prev) -
          (ACQ_METRIC_W + 3)'(i_metric_next);
      div_up_nxt = i_metric_next >= i_metric_prev;
      div_diff_nxt = i_metric_next >= i_metric_prev ?
          (ACQ_METRIC_W + 1)'(i_metric_next - i_metric_prev) :
          (ACQ_METRIC_W + 1)'(i_metric_prev - i_metric_next);
      div_quot_nxt = '0;
    end else if (div_busy_r) begin
      unique case (div_phase_r)
        2'd0: begin
          div_rem_nxt   = (DIV_W'(div_diff_r) << 5) + DIV_W'(div_den_r);
          div_twice_nxt = DIV_W'(div_den_r) << 1;
          div_phase_nxt = 2'd1;
          if (div_den_r <= 0) begin
            div_busy_nxt  = 1'b0;
            div_ready_nxt = 1'b1;
          end
        end
        2'd1: begin
          div_bit_nxt   = 3'd3;
          div_phase_nxt = 2'd2;
          if (div_rem_r >= (div_twice_r << 4)) begin
            div_quot_nxt  = QUOT_W'(FRAC_MAX);
            div_busy_nxt  = 1'b0;
            div_ready_nxt = 1'b1;
          end
        end
        default: begin
          if (div_rem_r >= div_trial) begin
            div_rem_nxt = div_rem_r - div_trial;
            div_quot_nxt[div_bit_r] = 1'b1;
          end
          div_bit_nxt = div_bit_r - 3'd1;
          if (div_bit_r == '0) begin
            div_busy_nxt  = 1'b0;
            div_ready_nxt = 1'b1;
          end
        end
      endcase
    end
    if (i_clear) div_busy_nxt = 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      div_busy_r  <= 1'b0;
      div_ready_r <= 1'b0;
      div_phase_r <= '0;
      div_bit_r   <= '0;
    end else begin
      div_busy_r  <= div_busy_nxt;
      div_ready_r <= div_ready_nxt;
      div_phase_r <= div_phase_nxt;
      div_bit_r   <= div_bit_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    div_den_r <= div_den_nxt;
    div_diff_r <= div_diff_nxt;
    div_up_r <= div_up_nxt;
    div_rem_r <= div_rem_nxt;
    div_twice_r <= div_twice_nxt;
    div_quot_r <= div_quot_nxt;
  end

  // results
  logic signed [ANGLE_OUT_W-1:0] phase_turn;

  assign phase_turn = ANGLE_OUT_W'(($signed(
      (ANGLE_OUT_W + 3)'(i_groups - 1'b1)
  ) * (ANGLE_OUT_W + 3)'(theta_r) + (ANGLE_OUT_W + 3)'(1)) >>> 1);

  assign o_done = done_r;
  assign o_frac = div_up_r ? 6'(div_quot_r) : -6'(div_quot_r);
  assign o_freq = theta_r;
  assign o_phase = psi_r + phase_turn;
  assign o_amp = amp_r;
  assign o_esn0 = esn0_r;
  assign o_gain = gain_r;

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cordic_start |-> !cordic_busy);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) done_r |-> div_ready_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_start |-> state_r == EST_IDLE && !div_busy_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cm_go_r |-> !cm_valid_r);
`endif

endmodule

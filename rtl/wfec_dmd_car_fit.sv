module wfec_dmd_car_fit
  import wfec_dmd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic       i_point_valid,
    input  car_point_t i_point,
    output logic       o_point_pop,

    input car_par_t [CHANNELS-1:0] i_par,
    input logic [CHANNELS-1:0] i_epoch,
    input logic [CHANNELS-1:0] i_stop,

    output logic                      o_state_valid,
    output logic       [    CH_W-1:0] o_state_ch,
    output car_state_t                o_state,
    input  logic       [CHANNELS-1:0] i_state_ready
);

  localparam int unsigned XY_W = CAR_SUM_W + 3;
  localparam int unsigned FIT_STEPS = 14;
  localparam int unsigned D_W = CAR_ANG_W + 2;
  localparam int unsigned SD_W = CAR_ANG_W + 3;
  localparam int unsigned NS_W = CAR_ANG_W + 4;
  localparam int unsigned GAIN_TAB_W = 17;
  localparam int unsigned DIV_NUM_W = 26;
  localparam int unsigned DIV_DEN_W = PP_W + 2;
  localparam int unsigned HELD = 3;
  localparam logic signed [CAR_PAIR_W-1:0] P_LIMIT = CAR_PAIR_W'(2 ** (CAR_SUM_W - 1));

  typedef enum logic [3:0] {
    F_IDLE,
    F_CORDIC,
    F_UWSEG,
    F_UWFIN,
    F_DIV,
    F_INIT,
    F_BLK,
    F_PAIR,
    F_NORM,
    F_REFINE,
    F_REC,
    F_REC2,
    F_STATE,
    F_PUSH,
    F_WAIT
  } fit_state_e;

  typedef logic [CAR_N_CAP:0][GAIN_TAB_W-1:0] gain_table_t;

  function automatic gain_table_t alpha_table();
    gain_table_t table_out;
    table_out = '0;
    for (int n = 2; n <= CAR_N_CAP; n++) begin
      table_out[n] = GAIN_TAB_W'(((2 ** 17) * (2 * n - 1) + n * (n + 1)) / (2 * n * (n + 1)));
    end
    return table_out;
  endfunction

  function automatic gain_table_t beta_table();
    gain_table_t table_out;
    table_out = '0;
    for (int n = 2; n <= CAR_N_CAP; n++) begin
      table_out[n] = GAIN_TAB_W'((6 * (2 ** 16) + n * (n + 1)) / (2 * n * (n + 1)));
    end
    return table_out;
  endfunction

  localparam gain_table_t ALPHA = alpha_table();
  localparam gain_table_t BETA = beta_table();

  localparam logic [FIT_STEPS-1:0][CAR_ANG_W-1:0] ATAN = {
    16'd1,
    16'd3,
    16'd5,
    16'd10,
    16'd20,
    16'd41,
    16'd81,
    16'd163,
    16'd326,
    16'd651,
    16'd1297,
    16'd2555,
    16'd4836,
    16'd8192
  };

  fit_state_e state_r, state_nxt;
  fit_state_e ret_r, ret_nxt;
  fit_state_e wait_ret_r, wait_ret_nxt;

  // per-channel fit state
  logic [CAR_PH_W-1:0] th_r[CHANNELS];
  logic [CAR_PH_W-1:0] th_nxt[CHANNELS];
  logic signed [CAR_WB_W-1:0] wb_r[CHANNELS];
  logic signed [CAR_WB_W-1:0] wb_nxt[CHANNELS];
  logic [CAR_ANG_W-1:0] angle_first_r[CHANNELS];
  logic [CAR_ANG_W-1:0] angle_first_nxt[CHANNELS];
  logic [CAR_ANG_W-1:0] angle_prev_r[CHANNELS];
  logic [CAR_ANG_W-1:0] angle_prev_nxt[CHANNELS];
  logic signed [D_W-1:0] d_r[CHANNELS];
  logic signed [D_W-1:0] d_nxt[CHANNELS];
  logic signed [SD_W-1:0] sd_r[CHANNELS];
  logic signed [SD_W-1:0] sd_nxt[CHANNELS];
  logic signed [NS_W-1:0] ns_r[CHANNELS];
  logic signed [NS_W-1:0] ns_nxt[CHANNELS];
  logic [HELD-1:0][CAR_ANG_W-1:0] held_r[CHANNELS];
  logic [HELD-1:0][CAR_ANG_W-1:0] held_nxt[CHANNELS];
  logic signed [CAR_SUM_W-1:0] prev_re_r[CHANNELS];
  logic signed [CAR_SUM_W-1:0] prev_re_nxt[CHANNELS];
  logic signed [CAR_SUM_W-1:0] prev_im_r[CHANNELS];
  logic signed [CAR_SUM_W-1:0] prev_im_nxt[CHANNELS];
  logic signed [CAR_PAIR_W-1:0] pair_re_r[CHANNELS];
  logic signed [CAR_PAIR_W-1:0] pair_re_nxt[CHANNELS];
  logic signed [CAR_PAIR_W-1:0] pair_im_r[CHANNELS];
  logic signed [CAR_PAIR_W-1:0] pair_im_nxt[CHANNELS];
  logic [CAR_RS_W-1:0] rs_r[CHANNELS];
  logic [CAR_RS_W-1:0] rs_nxt[CHANNELS];
  logic [CAR_POS_W-1:0] centre_r[CHANNELS];
  logic [CAR_POS_W-1:0] centre_nxt[CHANNELS];
  logic err_r[CHANNELS];
  logic err_nxt[CHANNELS];

  // engine registers
  car_point_t point_r, point_nxt;
  logic signed [XY_W-1:0] x_r, x_nxt;
  logic signed [XY_W-1:0] y_r, y_nxt;
  logic [CAR_ANG_W-1:0] ang_r, ang_nxt;
  logic [3:0] step_r, step_nxt;
  logic [CAR_PH_W-1:0] uw_th_r, uw_th_nxt;
  logic signed [CAR_FREQ_W-1:0] uw_freq_r, uw_freq_nxt;
  logic [DIV_DEN_W-1:0] remainder_r, remainder_nxt;
  logic [DIV_NUM_W-1:0] quotient_r, quotient_nxt;
  logic [4:0] bit_r, bit_nxt;
  logic [CAR_BLK_W-1:0] rec_r, rec_nxt;
  logic rec_batch_r, rec_batch_nxt;
  logic signed [CAR_PH_W-1:0] e_r, e_nxt;
  logic [CAR_PH_W-1:0] pr_r, pr_nxt;
  logic signed [CAR_PAIR_W-1:0] norm_re_r, norm_re_nxt;
  logic signed [CAR_PAIR_W-1:0] norm_im_r, norm_im_nxt;
  logic hold_r, hold_nxt;
  car_state_t push_r, push_nxt;
  fit_state_e push_ret_r, push_ret_nxt;

  logic [CH_W-1:0] ch;
  logic [UW_LEN_W-1:0] uw_len;
  logic [PL_W-1:0] pl;
  logic [PP_W:0] spacing;
  logic [1:0] ahead;
  logic no_pilots;
  logic [2:0] segments;
  logic [1:0] jmax;
  logic signed [XY_W-1:0] x_shift;
  logic signed [XY_W-1:0] y_shift;
  logic [CAR_ANG_W-1:0] angle;
  logic [5:0] gain_idx;
  logic signed [CAR_ANG_W-1:0] seg_step;
  logic signed [D_W-1:0] d_new;
  logic signed [NS_W-1:0] d_weighted;
  logic signed [SD_W+17:0] sd_prod;
  logic signed [NS_W+18:0] ns_prod;
  logic signed [CAR_FREQ_W+8:0] lead_prod;
  logic signed [CAR_FREQ_W+13:0] spacing_prod;
  logic signed [2*CAR_SUM_W-1:0] pair_prod;
  logic signed [CAR_PH_W+GAIN_TAB_W:0] alpha_prod;
  logic signed [CAR_PH_W+GAIN_TAB_W:0] beta_prod;
  logic signed [CAR_WB_W+CAR_RS_W:0] freq_prod;

  // every product is registered, so its consumer runs a cycle after the operands settle
  logic signed [SD_W+17:0] sd_prod_r;
  logic signed [NS_W+18:0] ns_prod_r;
  logic signed [CAR_FREQ_W+8:0] lead_prod_r;
  logic signed [CAR_FREQ_W+13:0] spacing_prod_r;
  logic signed [2*CAR_SUM_W-1:0] pair_prod_r;
  logic signed [CAR_PH_W+GAIN_TAB_W:0] alpha_prod_r;
  logic signed [CAR_PH_W+GAIN_TAB_W:0] beta_prod_r;
  logic signed [CAR_WB_W+CAR_RS_W:0] freq_prod_r;
  logic [CAR_PH_W-1:0] pred;
  logic wide_p;
  logic hold;
  logic [CAR_PH_W-1:0] gap;
  logic [DIV_NUM_W-1:0] num;
  logic [DIV_DEN_W-1:0] den;
  logic [DIV_DEN_W:0] trial;

  assign ch = point_r.ch;
  assign uw_len = i_par[ch].uw_len;
  assign pl = i_par[ch].pl;
  assign spacing = i_par[ch].spacing;
  assign ahead = i_par[ch].ahead;
  assign no_pilots = i_par[ch].no_pilots;
  assign segments = 3'(uw_len >> 4);
  assign jmax = (ahead == 2'd0) ? 2'd1 : ahead;

  // cordic step
  assign x_shift = x_r >>> step_r;
  assign y_shift = y_r >>> step_r;

  // recursion gains and the angle of block rec_r
  assign gain_idx = (rec_r >= CAR_BLK_W'(CAR_N_CAP - 1)) ? 6'(CAR_N_CAP) : 6'(rec_r + 1'b1);
  assign angle = (rec_batch_r && rec_r <= CAR_BLK_W'(HELD)) ? held_r[ch][rec_r[1:0]-2'd1] : ang_r;

  // uw unwrap and weighting
  assign seg_step = CAR_ANG_W'(ang_r - angle_prev_r[ch]);
  assign d_new = d_r[ch] + D_W'(seg_step);
  always_comb begin
    d_weighted = '0;
    unique case (segments)
      3'd2: d_weighted = (point_r.seg == 2'd0) ? -NS_W'(d_new) : NS_W'(d_new);
      3'd3: begin
        if (point_r.seg == 2'd0) d_weighted = -NS_W'(d_new);
        else if (point_r.seg == 2'd2) d_weighted = NS_W'(d_new);
      end
      default: begin
        unique case (point_r.seg)
          2'd0: d_weighted = -(NS_W'(d_new) <<< 1) - NS_W'(d_new);
          2'd1: d_weighted = -NS_W'(d_new);
          2'd2: d_weighted = NS_W'(d_new);
          default: d_weighted = (NS_W'(d_new) <<< 1) + NS_W'(d_new);
        endcase
      end
    endcase
  end

  // products
  always_comb begin
    logic [16:0] mean_k;
    logic [16:0] slope_k;
    unique case (segments)
      3'd2: begin
        mean_k  = 17'd32768;
        slope_k = 17'd65536;
      end
      3'd3: begin
        mean_k  = 17'd21845;
        slope_k = 17'd32768;
      end
      default: begin
        mean_k  = 17'd16384;
        slope_k = 17'd6554;
      end
    endcase
    sd_prod = sd_r[ch] * $signed({1'b0, mean_k});
    ns_prod = ns_r[ch] * $signed({1'b0, slope_k});
    lead_prod = uw_freq_r * $signed({2'b0, uw_len - UW_LEN_W'(pl)});
    spacing_prod = uw_freq_r * $signed({1'b0, spacing});
    alpha_prod = e_r * $signed({1'b0, ALPHA[gain_idx]});
    beta_prod = e_r * $signed({1'b0, BETA[gain_idx]});
    freq_prod = wb_r[ch] * $signed({1'b0, rs_r[ch]});
    unique case (step_r[1:0])
      2'd0: pair_prod = point_r.re * prev_re_r[ch];
      2'd1: pair_prod = point_r.im * prev_im_r[ch];
      2'd2: pair_prod = point_r.im * prev_re_r[ch];
      default: pair_prod = point_r.re * prev_im_r[ch];
    endcase
  end

  assign hold = (point_r.blk < CAR_BLK_W'(jmax)) && !point_r.blk_last;
  assign gap = {ang_r, 4'd0} - CAR_PH_W'(wb_r[ch]);
  assign num = (DIV_NUM_W'(1) << 25) + DIV_NUM_W'(spacing);
  assign den = {spacing, 1'b0};
  assign trial = {remainder_r, num[bit_r]};

  assign pred = th_r[ch] + CAR_PH_W'(wb_r[ch]);
  assign wide_p = (norm_re_r >= P_LIMIT) || (norm_re_r < -P_LIMIT) || (norm_im_r >= P_LIMIT) ||
      (norm_im_r < -P_LIMIT);

  always_comb begin
    state_nxt = state_r;
    ret_nxt = ret_r;
    th_nxt = th_r;
    wb_nxt = wb_r;
    angle_first_nxt = angle_first_r;
    angle_prev_nxt = angle_prev_r;
    d_nxt = d_r;
    sd_nxt = sd_r;
    ns_nxt = ns_r;
    held_nxt = held_r;
    prev_re_nxt = prev_re_r;
    prev_im_nxt = prev_im_r;
    pair_re_nxt = pair_re_r;
    pair_im_nxt = pair_im_r;
    rs_nxt = rs_r;
    centre_nxt = centre_r;
    err_nxt = err_r;
    point_nxt = point_r;
    x_nxt = x_r;
    y_nxt = y_r;
    ang_nxt = ang_r;
    step_nxt = step_r;
    uw_th_nxt = uw_th_r;
    uw_freq_nxt = uw_freq_r;
    remainder_nxt = remainder_r;
    quotient_nxt = quotient_r;
    bit_nxt = bit_r;
    rec_nxt = rec_r;
    rec_batch_nxt = rec_batch_r;
    e_nxt = e_r;
    pr_nxt = pr_r;
    norm_re_nxt = norm_re_r;
    norm_im_nxt = norm_im_r;
    hold_nxt = hold_r;
    push_nxt = push_r;
    push_ret_nxt = push_ret_r;
    wait_ret_nxt = wait_ret_r;
    o_point_pop = 1'b0;
    o_state_valid = 1'b0;

    unique case (state_r)
      F_IDLE: begin
        if (i_point_valid) begin
          o_point_pop = 1'b1;
          point_nxt   = i_point;
          if (i_point.epoch == i_epoch[i_point.ch] && !i_stop[i_point.ch]) begin
            x_nxt = (i_point.re < 0) ? -XY_W'(i_point.re) : XY_W'(i_point.re);
            y_nxt = (i_point.re < 0) ? -XY_W'(i_point.im) : XY_W'(i_point.im);
            ang_nxt = (i_point.re < 0) ? 16'd32768 : 16'd0;
            step_nxt = '0;
            ret_nxt = i_point.pilot ? F_BLK : F_UWSEG;
            state_nxt = F_CORDIC;
          end
        end
      end

      F_CORDIC: begin
        if (y_r >= 0) begin
          x_nxt   = x_r + y_shift;
          y_nxt   = y_r - x_shift;
          ang_nxt = ang_r + ATAN[step_r];
        end else begin
          x_nxt   = x_r - y_shift;
          y_nxt   = y_r + x_shift;
          ang_nxt = ang_r - ATAN[step_r];
        end
        step_nxt = step_r + 1'b1;
        if (32'(step_r) == FIT_STEPS - 1) begin
          step_nxt  = '0;
          state_nxt = ret_r;
        end
      end

      F_UWSEG: begin
        angle_prev_nxt[ch] = ang_r;
        if (point_r.seg == 2'd0) begin
          angle_first_nxt[ch] = ang_r;
          d_nxt[ch] = '0;
          sd_nxt[ch] = '0;
          ns_nxt[ch] = '0;
          err_nxt[ch] = point_r.err;
        end else begin
          d_nxt[ch]   = d_new;
          sd_nxt[ch]  = sd_r[ch] + SD_W'(d_new);
          ns_nxt[ch]  = ns_r[ch] + d_weighted;
          err_nxt[ch] = err_r[ch] || point_r.err;
        end
        wait_ret_nxt = F_UWFIN;
        state_nxt = point_r.seg_last ? F_WAIT : F_IDLE;
      end

      F_UWFIN: begin
        uw_th_nxt = {angle_first_r[ch], 4'd0} + CAR_PH_W'((sd_prod_r + (1 <<< 11)) >>> 12);
        uw_freq_nxt = CAR_FREQ_W'((ns_prod_r + (1 <<< 7)) >>> 8);
        remainder_nxt = '0;
        quotient_nxt = '0;
        bit_nxt = 5'(DIV_NUM_W - 1);
        if (no_pilots || ahead == 2'd0) begin
          push_nxt.th = {angle_first_r[ch], 4'd0} + CAR_PH_W'((sd_prod_r + (1 <<< 11)) >>> 12);
          push_nxt.freq = CAR_FREQ_W'((ns_prod_r + (1 <<< 7)) >>> 8);
          push_nxt.centre = CAR_POS_W'(uw_len) - 1'b1;
          push_nxt.err = err_r[ch];
          push_nxt.final_state = no_pilots;
          push_ret_nxt = no_pilots ? F_IDLE : F_DIV;
          state_nxt = F_PUSH;
        end else begin
          state_nxt = F_DIV;
        end
      end

      // rs = floor((2^25 + S) / (2 S)), one quotient bit a cycle
      F_DIV: begin
        if (trial >= {1'b0, den}) begin
          remainder_nxt = DIV_DEN_W'(trial - {1'b0, den});
          quotient_nxt[bit_r] = 1'b1;
        end else begin
          remainder_nxt = DIV_DEN_W'(trial);
        end
        bit_nxt = bit_r - 1'b1;
        if (bit_r == '0) state_nxt = F_INIT;
      end

      F_INIT: begin
        th_nxt[ch] = uw_th_r + CAR_PH_W'((lead_prod_r + (1 <<< 8)) >>> 9);
        wb_nxt[ch] = CAR_WB_W'((spacing_prod_r + (1 <<< 7)) >>> 8);
        rs_nxt[ch] = CAR_RS_W'(quotient_r);
        centre_nxt[ch] = CAR_POS_W'({uw_len, 1'b0}) - CAR_POS_W'(pl) - 1'b1;
        pair_re_nxt[ch] = '0;
        pair_im_nxt[ch] = '0;
        state_nxt = F_IDLE;
      end

      F_BLK: begin
        hold_nxt = hold;
        centre_nxt[ch] = centre_r[ch] + CAR_POS_W'({spacing, 1'b0});
        err_nxt[ch] = err_r[ch] || point_r.err;
        if (point_r.blk <= CAR_BLK_W'(HELD) && point_r.blk != '0) begin
          held_nxt[ch][point_r.blk[1:0]-2'd1] = ang_r;
        end
        step_nxt = '0;
        if (point_r.blk <= CAR_BLK_W'(jmax)) begin
          if (point_r.blk >= CAR_BLK_W'(2)) begin
            state_nxt = F_PAIR;
          end else if (hold) begin
            prev_re_nxt[ch] = point_r.re;
            prev_im_nxt[ch] = point_r.im;
            state_nxt = F_IDLE;
          end else begin
            rec_nxt = CAR_BLK_W'(1);
            rec_batch_nxt = 1'b1;
            state_nxt = F_REC;
          end
        end else begin
          rec_nxt = point_r.blk;
          rec_batch_nxt = 1'b0;
          state_nxt = F_REC;
        end
      end

      // P += B(j) conj(B(j-1)), each product added a cycle after it is formed
      F_PAIR: begin
        unique case (step_r)
          4'd1: pair_re_nxt[ch] = pair_re_r[ch] + CAR_PAIR_W'(pair_prod_r);
          4'd2: pair_re_nxt[ch] = pair_re_r[ch] + CAR_PAIR_W'(pair_prod_r);
          4'd3: pair_im_nxt[ch] = pair_im_r[ch] + CAR_PAIR_W'(pair_prod_r);
          4'd4: pair_im_nxt[ch] = pair_im_r[ch] - CAR_PAIR_W'(pair_prod_r);
          default: ;
        endcase
        step_nxt = step_r + 1'b1;
        if (step_r == 4'd4) begin
          step_nxt = '0;
          norm_re_nxt = pair_re_r[ch];
          norm_im_nxt = pair_im_r[ch] - CAR_PAIR_W'(pair_prod_r);
          prev_re_nxt[ch] = point_r.re;
          prev_im_nxt[ch] = point_r.im;
          state_nxt = hold_r ? F_IDLE : F_NORM;
        end
      end

      F_NORM: begin
        if (wide_p) begin
          norm_re_nxt = norm_re_r >>> 1;
          norm_im_nxt = norm_im_r >>> 1;
        end else begin
          x_nxt = (norm_re_r < 0) ? -XY_W'(norm_re_r) : XY_W'(norm_re_r);
          y_nxt = (norm_re_r < 0) ? -XY_W'(norm_im_r) : XY_W'(norm_im_r);
          ang_nxt = (norm_re_r < 0) ? 16'd32768 : 16'd0;
          step_nxt = '0;
          ret_nxt = F_REFINE;
          state_nxt = F_CORDIC;
        end
      end

      F_REFINE: begin
        wb_nxt[ch] = wb_r[ch] + CAR_WB_W'($signed(gap));
        rec_nxt = CAR_BLK_W'(1);
        rec_batch_nxt = 1'b1;
        state_nxt = F_REC;
      end

      F_REC: begin
        pr_nxt = pred;
        e_nxt = $signed({angle, 4'd0} - pred);
        wait_ret_nxt = F_REC2;
        state_nxt = F_WAIT;
      end

      F_REC2: begin
        th_nxt[ch] = pr_r + CAR_PH_W'((alpha_prod_r + (1 <<< 14)) >>> 15);
        wb_nxt[ch] = wb_r[ch] + CAR_WB_W'((beta_prod_r + (1 <<< 14)) >>> 15);
        rec_nxt = rec_r + 1'b1;
        state_nxt = F_REC;
        if (!rec_batch_r || rec_r == point_r.blk) begin
          wait_ret_nxt = F_STATE;
          state_nxt = F_WAIT;
        end
      end

      F_STATE: begin
        push_nxt.th = th_r[ch];
        push_nxt.freq = CAR_FREQ_W'((freq_prod_r + (1 <<< 15)) >>> 16);
        push_nxt.centre = centre_r[ch];
        push_nxt.err = err_r[ch];
        push_nxt.final_state = point_r.blk_last;
        push_ret_nxt = F_IDLE;
        state_nxt = F_PUSH;
      end

      F_PUSH: begin
        o_state_valid = 1'b1;
        if (i_state_ready[ch]) state_nxt = push_ret_r;
      end

      F_WAIT: state_nxt = wait_ret_r;

      default: state_nxt = F_IDLE;
    endcase

    // a stop abandons the point in hand and writes nothing
    if (state_r != F_IDLE && i_stop[ch]) begin
      state_nxt = F_IDLE;
      o_state_valid = 1'b0;
      th_nxt = th_r;
      wb_nxt = wb_r;
      angle_first_nxt = angle_first_r;
      angle_prev_nxt = angle_prev_r;
      d_nxt = d_r;
      sd_nxt = sd_r;
      ns_nxt = ns_r;
      held_nxt = held_r;
      prev_re_nxt = prev_re_r;
      prev_im_nxt = prev_im_r;
      pair_re_nxt = pair_re_r;
      pair_im_nxt = pair_im_r;
      rs_nxt = rs_r;
      centre_nxt = centre_r;
      err_nxt = err_r;
    end
  end

  assign o_state_ch = ch;
  assign o_state = push_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= F_IDLE;
      ret_r <= F_IDLE;
      wait_ret_r <= F_IDLE;
      push_ret_r <= F_IDLE;
      point_r <= '0;
    end else begin
      state_r <= state_nxt;
      ret_r <= ret_nxt;
      wait_ret_r <= wait_ret_nxt;
      push_ret_r <= push_ret_nxt;
      point_r <= point_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    th_r <= th_nxt;
    wb_r <= wb_nxt;
    angle_first_r <= angle_first_nxt;
    angle_prev_r <= angle_prev_nxt;
    d_r <= d_nxt;
    sd_r <= sd_nxt;
    ns_r <= ns_nxt;
    held_r <= held_nxt;
    prev_re_r <= prev_re_nxt;
    prev_im_r <= prev_im_nxt;
    pair_re_r <= pair_re_nxt;
    pair_im_r <= pair_im_nxt;
    rs_r <= rs_nxt;
    centre_r <= centre_nxt;
    err_r <= err_nxt;
    x_r <= x_nxt;
    y_r <= y_nxt;
    ang_r <= ang_nxt;
    step_r <= step_nxt;
    uw_th_r <= uw_th_nxt;
    uw_freq_r <= uw_freq_nxt;
    remainder_r <= remainder_nxt;
    quotient_r <= quotient_nxt;
    bit_r <= bit_nxt;
    rec_r <= rec_nxt;
    rec_batch_r <= rec_batch_nxt;
    e_r <= e_nxt;
    pr_r <= pr_nxt;
    norm_re_r <= norm_re_nxt;
    norm_im_r <= norm_im_nxt;
    hold_r <= hold_nxt;
    push_r <= push_nxt;
    sd_prod_r <= sd_prod;
    ns_prod_r <= ns_prod;
    lead_prod_r <= lead_prod;
    spacing_prod_r <= spacing_prod;
    pair_prod_r <= pair_prod;
    alpha_prod_r <= alpha_prod;
    beta_prod_r <= beta_prod;
    freq_prod_r <= freq_prod;
  end

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_point_pop |-> i_point_valid);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == F_BLK |-> point_r.blk != '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_state_valid && !i_state_ready[ch] && !i_stop[ch] |=> o_state_valid && $stable(
      o_state
  ));
`endif

endmodule

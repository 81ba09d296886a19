module wfec_dmd_acq_corr
  import wfec_dmd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                    i_start,
    input logic                    i_clear,
    input logic [    W_W-1:0]      i_w,
    input logic [ACQ_SEG_W:0]      i_groups,
    input logic [ UW_MAX-1:0][1:0] i_uw,
    input logic [  THR_W-1:0]      i_threshold,

    input  logic          i_pair_valid,
    input  dmd_iq_t [1:0] i_pair,
    output logic          o_pair_ready,

    output logic                            o_done,
    output logic                            o_found,
    output logic         [     ACQ_K_W-1:0] o_kw,
    output logic         [ACQ_METRIC_W-1:0] o_metric,
    output logic         [ACQ_METRIC_W-1:0] o_thr,
    output logic         [ACQ_METRIC_W-1:0] o_metric_prev,
    output logic         [ACQ_METRIC_W-1:0] o_metric_next,
    output logic         [   ACQ_POW_W-1:0] o_power,
    output dmd_acq_seg_t [    ACQ_SEGS-1:0] o_segs
);

  localparam int unsigned TAPS = ACQ_SEG;
  localparam int unsigned QUADS = TAPS / 4;
  localparam int unsigned THR_FULL_W = THR_W + ACQ_POW_W;
  localparam int unsigned THR_HALF = THR_W / 2;
  localparam int unsigned THR_PART_W = THR_HALF + ACQ_POW_W;

  typedef logic [ACQ_METRIC_W-1:0] metric_t;
  typedef logic signed [ACQ_PART_W-1:0] part_t;
  typedef logic [ACQ_POW_W-1:0] power_t;

  // sample power, (i^2 + q^2) >> 8
  function automatic logic [ACQ_SPOW_W-1:0] sample_power(input dmd_iq_t s);
    logic signed [2*IQ_W-1:0] wide_i;
    logic signed [2*IQ_W-1:0] wide_q;
    logic [2*IQ_W-1:0] energy;
    wide_i = (2 * IQ_W)'(s.i);
    wide_q = (2 * IQ_W)'(s.q);
    energy = wide_i * wide_i + wide_q * wide_q;
    return ACQ_SPOW_W'(energy >> ACQ_SPOW_SHIFT);
  endfunction

  // burst sizes, copied at the start
  logic [ACQ_PAIRS_W-1:0] length;
  logic [ACQ_PAIRS_W-1:0] pairs_total;
  logic [ACQ_K_W-1:0] last_k;
  logic [ACQ_K_W-1:0] last_pair;

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      length <= ACQ_PAIRS_W'(i_groups) * ACQ_PAIRS_W'(ACQ_SEG);
      pairs_total <= ACQ_PAIRS_W'(2 * i_w) + ACQ_PAIRS_W'(i_groups) * ACQ_PAIRS_W'(ACQ_SEG) +
          ACQ_PAIRS_W'(1);
      last_k <= ACQ_K_W'(4 * i_w + 2);
      last_pair <= ACQ_K_W'(2 * i_w + 1);
    end
  end

  // input stages, the second one carries the sample powers
  logic s1_valid_r, s1_valid_nxt;
  logic s2_valid_r, s2_valid_nxt;
  dmd_iq_t [1:0] s1_pair_r;
  dmd_iq_t [1:0] s2_pair_r;
  logic [1:0][ACQ_SPOW_W-1:0] s2_power_r;
  logic s1_move;
  logic shift;

  assign s1_move = s1_valid_r && (!s2_valid_r || shift);
  assign o_pair_ready = !s1_valid_r || s1_move;

  always_comb begin
    s1_valid_nxt = s1_valid_r;
    s2_valid_nxt = s2_valid_r;
    if (shift) s2_valid_nxt = 1'b0;
    if (s1_move) begin
      s2_valid_nxt = 1'b1;
      s1_valid_nxt = 1'b0;
    end
    if (i_pair_valid && o_pair_ready) s1_valid_nxt = 1'b1;
    if (i_start || i_clear) begin
      s1_valid_nxt = 1'b0;
      s2_valid_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_pair_valid && o_pair_ready) s1_pair_r <= i_pair;
    if (s1_move) begin
      s2_pair_r <= s1_pair_r;
      s2_power_r[0] <= sample_power(s1_pair_r[0]);
      s2_power_r[1] <= sample_power(s1_pair_r[1]);
    end
  end

  // issue order: candidate 2i from the even line, 2i + 1 from the odd line
  logic [ACQ_PAIRS_W-1:0] pairs_r, pairs_nxt;
  logic iss_valid_r, iss_valid_nxt;
  logic iss_odd_r, iss_odd_nxt;
  logic [ACQ_SEG_W-1:0] iss_seg_r, iss_seg_nxt;
  logic [ACQ_K_W-1:0] iss_pair_r, iss_pair_nxt;
  logic iss_seg_last;
  logic iss_skip_odd;
  logic iss_last;
  logic full;

  assign iss_seg_last = 32'(iss_seg_r) == 32'(i_groups) - 1;
  assign iss_skip_odd = iss_pair_r == last_pair;
  assign iss_last = iss_valid_r && iss_seg_last && (iss_odd_r || iss_skip_odd);
  assign full = pairs_r >= length;
  assign shift = s2_valid_r && pairs_r < pairs_total && (!iss_valid_r || iss_last);

  always_comb begin
    pairs_nxt = pairs_r;
    iss_valid_nxt = iss_valid_r;
    iss_odd_nxt = iss_odd_r;
    iss_seg_nxt = iss_seg_r;
    iss_pair_nxt = iss_pair_r;
    if (iss_valid_r) begin
      if (!iss_seg_last) begin
        iss_seg_nxt = iss_seg_r + ACQ_SEG_W'(1);
      end else if (!iss_odd_r && !iss_skip_odd) begin
        iss_odd_nxt = 1'b1;
        iss_seg_nxt = '0;
      end else begin
        iss_valid_nxt = 1'b0;
      end
    end
    if (shift) begin
      pairs_nxt = pairs_r + ACQ_PAIRS_W'(1);
      iss_valid_nxt = pairs_r + ACQ_PAIRS_W'(1) >= length;
      iss_odd_nxt = 1'b0;
      iss_seg_nxt = '0;
      iss_pair_nxt = ACQ_K_W'(pairs_r + ACQ_PAIRS_W'(1) - length);
    end
    if (i_start || i_clear) begin
      pairs_nxt = '0;
      iss_valid_nxt = 1'b0;
    end
  end

  // delay lines, newest pair at index 0
  dmd_iq_t [UW_MAX-1:0] even_r;
  dmd_iq_t [UW_MAX-1:0] odd_r;

  always_ff @(posedge i_clk) begin
    if (shift) begin
      even_r <= {even_r[UW_MAX-2:0], s2_pair_r[0]};
      odd_r  <= {odd_r[UW_MAX-2:0], s2_pair_r[1]};
    end
  end

  // running powers over the last L pairs
  // The oldest pair is registered before its power is taken, because the select on length and
  // the squares do not fit one cycle. Shifts that drop a pair are at least four cycles apart.
  dmd_iq_t [1:0] oldest_r;
  logic [1:0][ACQ_SPOW_W-1:0] oldest_power_r;
  power_t even_power_r, even_power_nxt;
  power_t odd_power_r, odd_power_nxt;

  always_ff @(posedge i_clk) begin
    oldest_r[0] <= even_r[length-1];
    oldest_r[1] <= odd_r[length-1];
    oldest_power_r[0] <= sample_power(oldest_r[0]);
    oldest_power_r[1] <= sample_power(oldest_r[1]);
  end

  always_comb begin
    even_power_nxt = even_power_r;
    odd_power_nxt  = odd_power_r;
    if (shift) begin
      even_power_nxt = even_power_r + power_t'(s2_power_r[0]) -
          (full ? power_t'(oldest_power_r[0]) : '0);
      odd_power_nxt = odd_power_r + power_t'(s2_power_r[1]) -
          (full ? power_t'(oldest_power_r[1]) : '0);
    end
    if (i_start || i_clear) begin
      even_power_nxt = '0;
      odd_power_nxt  = '0;
    end
  end

  // issue: taps of one segment
  logic [ACQ_SEG_W-1:0] seg_back;
  dmd_iq_t [TAPS-1:0] taps;
  logic [TAPS-1:0][1:0] uw_taps;

  assign seg_back = ACQ_SEG_W'(32'(i_groups) - 1 - 32'(iss_seg_r));

  always_comb begin
    for (int r = 0; r < TAPS; r++) begin
      taps[r] = iss_odd_r ? odd_r[TAPS*seg_back+r] : even_r[TAPS*seg_back+r];
      uw_taps[r] = i_uw[TAPS*iss_seg_r+TAPS-1-r];
    end
  end

  logic r1_valid_r;
  logic r1_first_r;
  logic r1_last_r;
  logic [ACQ_SEG_W-1:0] r1_seg_r;
  logic [ACQ_K_W-1:0] r1_k_r;
  power_t r1_power_r;
  dmd_iq_t [TAPS-1:0] r1_taps_r;
  logic [TAPS-1:0][1:0] r1_uw_r;

  always_ff @(posedge i_clk) begin
    r1_taps_r <= taps;
    r1_uw_r <= uw_taps;
    r1_first_r <= iss_seg_r == '0;
    r1_last_r <= iss_seg_last;
    r1_seg_r <= iss_seg_r;
    r1_k_r <= ACQ_K_W'({iss_pair_r, iss_odd_r});
    r1_power_r <= iss_odd_r ? odd_power_r : even_power_r;
  end

  // sign additions, four taps at a time
  part_t [QUADS-1:0] part_re;
  part_t [QUADS-1:0] part_im;

  always_comb begin
    for (int n = 0; n < QUADS; n++) begin
      part_re[n] = '0;
      part_im[n] = '0;
      for (int r = 4 * n; r < 4 * n + 4; r++) begin
        part_t yi;
        part_t yq;
        yi = ACQ_PART_W'(r1_taps_r[r].i);
        yq = ACQ_PART_W'(r1_taps_r[r].q);
        part_re[n] = part_re[n] + (r1_uw_r[r][0] ? -yi : yi) + (r1_uw_r[r][1] ? -yq : yq);
        part_im[n] = part_im[n] + (r1_uw_r[r][0] ? -yq : yq) + (r1_uw_r[r][1] ? yi : -yi);
      end
    end
  end

  logic r2_valid_r;
  logic r2_first_r;
  logic r2_last_r;
  logic [ACQ_SEG_W-1:0] r2_seg_r;
  logic [ACQ_K_W-1:0] r2_k_r;
  power_t r2_power_r;
  part_t [QUADS-1:0] r2_re_r;
  part_t [QUADS-1:0] r2_im_r;

  always_ff @(posedge i_clk) begin
    r2_re_r <= part_re;
    r2_im_r <= part_im;
    r2_first_r <= r1_first_r;
    r2_last_r <= r1_last_r;
    r2_seg_r <= r1_seg_r;
    r2_k_r <= r1_k_r;
    r2_power_r <= r1_power_r;
  end

  // segment sums rounded to 16 bits, threshold partial products
  logic signed [ACQ_SUM_W-1:0] sum_re;
  logic signed [ACQ_SUM_W-1:0] sum_im;

  always_comb begin
    sum_re = ACQ_SUM_W'(1 << (ACQ_ROUND - 1));
    sum_im = ACQ_SUM_W'(1 << (ACQ_ROUND - 1));
    for (int n = 0; n < QUADS; n++) begin
      sum_re = sum_re + ACQ_SUM_W'(r2_re_r[n]);
      sum_im = sum_im + ACQ_SUM_W'(r2_im_r[n]);
    end
  end

  logic r3_valid_r;
  logic r3_first_r;
  logic r3_last_r;
  logic [ACQ_SEG_W-1:0] r3_seg_r;
  logic [ACQ_K_W-1:0] r3_k_r;
  power_t r3_power_r;
  dmd_acq_seg_t r3_seg_sum_r;
  logic [THR_PART_W-1:0] r3_thr_lo_r;
  logic [THR_PART_W-1:0] r3_thr_hi_r;

  always_ff @(posedge i_clk) begin
    r3_seg_sum_r.re <= ACQ_T_W'(sum_re >>> ACQ_ROUND);
    r3_seg_sum_r.im <= ACQ_T_W'(sum_im >>> ACQ_ROUND);
    r3_thr_lo_r <= THR_PART_W'(i_threshold[THR_HALF-1:0]) * THR_PART_W'(r2_power_r);
    r3_thr_hi_r <= THR_PART_W'(i_threshold[THR_W-1:THR_HALF]) * THR_PART_W'(r2_power_r);
    r3_first_r <= r2_first_r;
    r3_last_r <= r2_last_r;
    r3_seg_r <= r2_seg_r;
    r3_k_r <= r2_k_r;
    r3_power_r <= r2_power_r;
  end

  // squares and the threshold product
  logic [THR_FULL_W-ACQ_THR_SHIFT-1:0] thr_shifted;

  assign thr_shifted = (THR_FULL_W - ACQ_THR_SHIFT)'((THR_FULL_W'(r3_thr_lo_r) +
                                                      (THR_FULL_W'(r3_thr_hi_r) << THR_HALF)) >>
                                                     ACQ_THR_SHIFT);

  logic r4_valid_r;
  logic r4_first_r;
  logic r4_last_r;
  logic [ACQ_SEG_W-1:0] r4_seg_r;
  logic [ACQ_K_W-1:0] r4_k_r;
  power_t r4_power_r;
  dmd_acq_seg_t r4_seg_sum_r;
  logic [ACQ_SQ_W-1:0] r4_square_r;
  metric_t r4_thr_r;

  logic signed [2*ACQ_T_W-1:0] wide_re;
  logic signed [2*ACQ_T_W-1:0] wide_im;

  assign wide_re = (2 * ACQ_T_W)'(r3_seg_sum_r.re);
  assign wide_im = (2 * ACQ_T_W)'(r3_seg_sum_r.im);

  always_ff @(posedge i_clk) begin
    r4_square_r <= ACQ_SQ_W'(wide_re * wide_re + wide_im * wide_im);
    r4_thr_r <= (|thr_shifted[THR_FULL_W-ACQ_THR_SHIFT-1:ACQ_METRIC_W]) ? '1 :
        thr_shifted[ACQ_METRIC_W-1:0];
    r4_seg_sum_r <= r3_seg_sum_r;
    r4_first_r <= r3_first_r;
    r4_last_r <= r3_last_r;
    r4_seg_r <= r3_seg_r;
    r4_k_r <= r3_k_r;
    r4_power_r <= r3_power_r;
  end

  // metric accumulation
  metric_t acc_r;
  metric_t acc_sum;
  dmd_acq_seg_t [ACQ_SEGS-1:0] segs_r;
  logic c_valid_r;
  logic [ACQ_K_W-1:0] c_k_r;
  metric_t c_metric_r;
  metric_t c_thr_r;
  power_t c_power_r;

  assign acc_sum = (r4_first_r ? '0 : acc_r) + metric_t'(r4_square_r);

  always_ff @(posedge i_clk) begin
    if (r4_valid_r) begin
      acc_r <= acc_sum;
      segs_r[r4_seg_r] <= r4_seg_sum_r;
    end
    c_k_r <= r4_k_r;
    c_metric_r <= acc_sum;
    c_thr_r <= r4_thr_r;
    c_power_r <= r4_power_r;
  end

  // decision and winner
  logic inner;
  logic detected;
  logic better;
  logic top_better;
  logic found_r, found_nxt;
  logic capture_r, capture_nxt;
  logic top_valid_r, top_valid_nxt;
  logic done_r, done_nxt;
  logic [ACQ_K_W-1:0] best_k_r;
  metric_t best_metric_r;
  metric_t best_thr_r;
  metric_t best_prev_r;
  metric_t best_next_r;
  power_t best_power_r;
  dmd_acq_seg_t [ACQ_SEGS-1:0] best_segs_r;
  metric_t top_metric_r;
  metric_t top_thr_r;
  metric_t prev_metric_r;

  assign inner = c_k_r != '0 && c_k_r != last_k;
  // a candidate whose threshold is zero has no signal power and is never detected
  assign detected = inner && c_thr_r != '0 && c_metric_r >= c_thr_r;
  assign better = detected && (!found_r || c_metric_r > best_metric_r);
  assign top_better = inner && (!top_valid_r || c_metric_r > top_metric_r);

  always_comb begin
    found_nxt = found_r;
    capture_nxt = capture_r;
    top_valid_nxt = top_valid_r;
    done_nxt = 1'b0;
    if (c_valid_r) begin
      capture_nxt = better;
      if (better) found_nxt = 1'b1;
      if (top_better) top_valid_nxt = 1'b1;
      done_nxt = c_k_r == last_k;
    end
    if (i_start || i_clear) begin
      found_nxt = 1'b0;
      capture_nxt = 1'b0;
      top_valid_nxt = 1'b0;
      done_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (c_valid_r) begin
      prev_metric_r <= c_metric_r;
      if (capture_r) best_next_r <= c_metric_r;
      if (better) begin
        best_k_r <= c_k_r;
        best_metric_r <= c_metric_r;
        best_thr_r <= c_thr_r;
        best_prev_r <= prev_metric_r;
        best_power_r <= c_power_r;
        best_segs_r <= segs_r;
      end
      if (top_better) begin
        top_metric_r <= c_metric_r;
        top_thr_r <= c_thr_r;
      end
    end
  end

  // control state
  logic flush;

  assign flush = i_start || i_clear;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
      pairs_r <= '0;
      iss_valid_r <= 1'b0;
      iss_odd_r <= 1'b0;
      iss_seg_r <= '0;
      iss_pair_r <= '0;
      even_power_r <= '0;
      odd_power_r <= '0;
      r1_valid_r <= 1'b0;
      r2_valid_r <= 1'b0;
      r3_valid_r <= 1'b0;
      r4_valid_r <= 1'b0;
      c_valid_r <= 1'b0;
      found_r <= 1'b0;
      capture_r <= 1'b0;
      top_valid_r <= 1'b0;
      done_r <= 1'b0;
    end else begin
      s1_valid_r <= s1_valid_nxt;
      s2_valid_r <= s2_valid_nxt;
      pairs_r <= pairs_nxt;
      iss_valid_r <= iss_valid_nxt;
      iss_odd_r <= iss_odd_nxt;
      iss_seg_r <= iss_seg_nxt;
      iss_pair_r <= iss_pair_nxt;
      even_power_r <= even_power_nxt;
      odd_power_r <= odd_power_nxt;
      r1_valid_r <= iss_valid_r && !flush;
      r2_valid_r <= r1_valid_r && !flush;
      r3_valid_r <= r2_valid_r && !flush;
      r4_valid_r <= r3_valid_r && !flush;
      c_valid_r <= r4_valid_r && r4_last_r && !flush;
      found_r <= found_nxt;
      capture_r <= capture_nxt;
      top_valid_r <= top_valid_nxt;
      done_r <= done_nxt;
    end
  end

  assign o_done = done_r;
  assign o_found = found_r;
  assign o_kw = found_r ? best_k_r : '0;
  assign o_metric = found_r ? best_metric_r : top_metric_r;
  assign o_thr = found_r ? best_thr_r : top_thr_r;
  assign o_metric_prev = best_prev_r;
  assign o_metric_next = best_next_r;
  assign o_power = best_power_r;
  assign o_segs = best_segs_r;

`ifndef SYNTHESIS
  // a dropping shift reads the oldest power, two stages behind the delay lines
  logic [1:0] shift_past_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) shift_past_r <= '0;
    else shift_past_r <= {shift_past_r[0], shift};
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) shift && full |-> shift_past_r == '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) c_valid_r |-> c_k_r <= last_k);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   iss_valid_r |-> i_groups >= 2 && 32'(i_groups) <= ACQ_SEGS);
`endif

endmodule

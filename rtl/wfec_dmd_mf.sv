module wfec_dmd_mf
  import wfec_dmd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic [ CHANNELS-1:0]                           i_ch_enable,
    input logic [ CHANNELS-1:0][  CSET_W-1:0]             i_ch_cset,
    input logic [COEF_SETS-1:0][MF_COEFS-1:0][COEF_W-1:0] i_coef,

    input logic     i_ddc_valid,
    input dmd_smp_t i_ddc_smp,

    output logic        o_mf_valid,
    output dmd_mf_smp_t o_mf_smp,

    input  logic i_inject_arm,
    output logic o_inject_taken
);

  localparam int unsigned IQ_BITS = $bits(dmd_iq_t);
  localparam int unsigned PAIR_W = 2 * IQ_BITS;
  localparam int unsigned QUEUE_PW = $clog2(MF_QUEUE_DEPTH);
  localparam int unsigned QUEUE_CW = $clog2(MF_QUEUE_DEPTH + 1);
  localparam int unsigned RAILS = 2;
  localparam int unsigned HALF = MF_COEFS / 2;

  typedef logic signed [IQ_W-1:0] iq_t;
  typedef logic signed [MF_SUM_W-1:0] sum_t;
  typedef logic signed [MF_PROD_W-1:0] prod_t;
  typedef logic signed [MF_ACC_W-1:0] acc_t;
  typedef logic signed [COEF_W-1:0] coef_t;

  // one stored pair, the older sample in the low half
  typedef struct packed {
    dmd_iq_t newer;
    dmd_iq_t older;
  } pair_t;

  // per-channel state
  logic [CHANNELS-1:0] enable_r;
  logic [CHANNELS-1:0] restart;
  logic [CHANNELS-1:0] half_r;
  dmd_iq_t [CHANNELS-1:0] stage_r;
  logic [CHANNELS-1:0][MF_PAIR_AW-1:0] position_r;
  logic [CHANNELS-1:0][MF_PAIR_AW-1:0] fill_r;
  logic take;
  logic push;

  // pair queue
  logic [MF_QUEUE_DEPTH-1:0] live_r;
  logic [CH_W-1:0] queue_ch_r[MF_QUEUE_DEPTH];
  pair_t queue_pair_r[MF_QUEUE_DEPTH];
  logic [QUEUE_PW-1:0] wr_ptr_r;
  logic [QUEUE_PW-1:0] rd_ptr_r;
  logic [QUEUE_CW-1:0] count_r;
  logic gap_r;
  logic pop;
  logic start;
  logic [CH_W-1:0] head_ch;

  // read and write of the delay lines
  logic valid_1_r;
  logic [CH_W-1:0] ch_1_r;
  pair_t pair_1_r;
  logic [MF_PAIR_AW-1:0] position_1_r;
  logic [MF_PAIR_AW-1:0] fill_1_r;
  logic valid_2_r;
  logic [CH_W-1:0] ch_2_r;
  pair_t pair_2_r;
  logic [MF_PAIR_AW-1:0] position_2_r;
  logic [MF_PAIR_AW-1:0] fill_2_r;
  logic [MF_PAIRS-1:0] bank_we;
  logic [MF_PAIRS-1:0][PAIR_W-1:0] bank_data;
  logic [MF_PAIRS-1:0] bank_err;
  logic inject;

  // window, sums, products, accumulation
  pair_t window[MF_PAIRS];
  logic [MF_PAIRS-1:0] window_err;
  sum_t sum_nxt[RAILS][MF_COEFS];
  logic valid_3_r;
  logic [CH_W-1:0] ch_3_r;
  logic err_3_r;
  sum_t sum_3_r[RAILS][MF_COEFS];
  coef_t coef_3_r[MF_COEFS];
  logic valid_4_r;
  logic [CH_W-1:0] ch_4_r;
  logic err_4_r;
  prod_t prod_4_r[RAILS][HALF];
  logic valid_5_r;
  logic [CH_W-1:0] ch_5_r;
  logic err_5_r;
  acc_t partial_5_r[RAILS];
  logic valid_6_r;
  logic [CH_W-1:0] ch_6_r;
  logic err_6_r;
  acc_t acc_6_r[RAILS];
  logic valid_7_r;
  dmd_mf_smp_t out_r;

  function automatic logic [QUEUE_PW-1:0] bump(input logic [QUEUE_PW-1:0] pointer);
    return (32'(pointer) == MF_QUEUE_DEPTH - 1) ? '0 : pointer + QUEUE_PW'(1);
  endfunction

  function automatic iq_t round_out(input acc_t value);
    acc_t rounded;
    rounded = (value + acc_t'(2 ** (COEF_FRAC - 1))) >>> COEF_FRAC;
    if (rounded > acc_t'((2 ** (IQ_W - 1)) - 1)) begin
      return iq_t'((2 ** (IQ_W - 1)) - 1);
    end
    if (rounded < -acc_t'(2 ** (IQ_W - 1))) begin
      return iq_t'(-(2 ** (IQ_W - 1)));
    end
    return iq_t'(rounded);
  endfunction

  assign restart = i_ch_enable & ~enable_r;
  assign take    = i_ddc_valid && i_ch_enable[i_ddc_smp.ch];
  assign push    = take && half_r[i_ddc_smp.ch];

  // staging of the first sample of a pair
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r <= '0;
      half_r   <= '0;
    end else begin
      enable_r <= i_ch_enable;
      half_r   <= half_r & ~restart;
      if (take) begin
        half_r[i_ddc_smp.ch] <= !half_r[i_ddc_smp.ch];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (take && !half_r[i_ddc_smp.ch]) begin
      stage_r[i_ddc_smp.ch] <= '{i: i_ddc_smp.i, q: i_ddc_smp.q};
    end
  end

  // pair queue, entries of a disabled channel die in place
  assign head_ch = queue_ch_r[rd_ptr_r];
  assign pop     = (count_r != '0) && !gap_r;
  assign start   = pop && live_r[rd_ptr_r] && i_ch_enable[head_ch];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r   <= '0;
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
      gap_r    <= 1'b0;
    end else begin
      for (int e = 0; e < MF_QUEUE_DEPTH; e++) begin
        live_r[e] <= live_r[e] && i_ch_enable[queue_ch_r[e]];
      end
      if (push) begin
        live_r[wr_ptr_r] <= 1'b1;
        wr_ptr_r <= bump(wr_ptr_r);
      end
      if (pop) begin
        rd_ptr_r <= bump(rd_ptr_r);
      end
      if (push && !pop) begin
        count_r <= count_r + QUEUE_CW'(1);
      end else if (!push && pop) begin
        count_r <= count_r - QUEUE_CW'(1);
      end
      gap_r <= pop;
    end
  end

  always_ff @(posedge i_clk) begin
    if (push) begin
      queue_ch_r[wr_ptr_r] <= i_ddc_smp.ch;
      queue_pair_r[wr_ptr_r] <= '{
          newer: '{i: i_ddc_smp.i, q: i_ddc_smp.q},
          older: stage_r[i_ddc_smp.ch]
      };
    end
  end

  // write position and fill per channel
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      position_r <= '0;
      fill_r     <= '0;
    end else begin
      for (int c = 0; c < CHANNELS; c++) begin
        if (restart[c]) begin
          position_r[c] <= '0;
          fill_r[c]     <= '0;
        end
      end
      if (start) begin
        position_r[head_ch] <= position_r[head_ch] + MF_PAIR_AW'(1);
        if (fill_r[head_ch] != '1) begin
          fill_r[head_ch] <= fill_r[head_ch] + MF_PAIR_AW'(1);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_1_r <= 1'b0;
      valid_2_r <= 1'b0;
    end else begin
      valid_1_r <= start;
      valid_2_r <= valid_1_r && i_ch_enable[ch_1_r];
    end
  end

  always_ff @(posedge i_clk) begin
    ch_1_r       <= head_ch;
    pair_1_r     <= queue_pair_r[rd_ptr_r];
    position_1_r <= position_r[head_ch];
    fill_1_r     <= fill_r[head_ch];
    ch_2_r       <= ch_1_r;
    pair_2_r     <= pair_1_r;
    position_2_r <= position_1_r;
    fill_2_r     <= fill_1_r;
  end

  // delay lines: the read at the start, the write of the new pair one cycle later
  assign inject = valid_1_r && i_inject_arm;

  for (genvar b = 0; b < MF_PAIRS; b++) begin : g_bank
    assign bank_we[b] = valid_1_r && (position_1_r == MF_PAIR_AW'(b));

    wfec_ram_2p #(
        .DEPTH      (CHANNELS),
        .UNITS      (1),
        .UNIT_W     (PAIR_W),
        .WRITE_WHOLE(1'b1)
    ) u_bank (
        .i_clk   (i_clk),
        .i_rst_n (i_rst_n),
        .i_we    (bank_we[b]),
        .i_waddr (ch_1_r),
        .i_wmask (1'b1),
        .i_wdata (pair_1_r),
        .i_inject(inject),
        .i_re    (start),
        .i_raddr (head_ch),
        .o_rdata (bank_data[b]),
        .o_rerr  (bank_err[b])
    );
  end

  assign o_inject_taken = inject;

  // window of pairs, newest first; pair j sits in bank position - j
  always_comb begin
    pair_t rotated[MF_PAIRS];
    pair_t shifted[MF_PAIRS];
    logic [MF_PAIRS-1:0] rotated_err;
    logic [MF_PAIRS-1:0] shifted_err;
    logic [MF_PAIR_AW-1:0] amount;

    // reverse, then rotate by 15 - position
    for (int b = 0; b < MF_PAIRS; b++) begin
      rotated[b]     = pair_t'(bank_data[MF_PAIRS-1-b]);
      rotated_err[b] = bank_err[MF_PAIRS-1-b];
    end
    amount = ~position_2_r;
    for (int level = 0; level < MF_PAIR_AW; level++) begin
      for (int j = 0; j < MF_PAIRS; j++) begin
        shifted[j]     = amount[level] ? rotated[(j+(1<<level))%MF_PAIRS] : rotated[j];
        shifted_err[j] = amount[level] ? rotated_err[(j+(1<<level))%MF_PAIRS] : rotated_err[j];
      end
      rotated     = shifted;
      rotated_err = shifted_err;
    end

    // pairs from before the enable read as zero
    window[0]     = pair_2_r;
    window_err[0] = 1'b0;
    for (int j = 1; j < MF_PAIRS; j++) begin
      if (MF_PAIR_AW'(j) <= fill_2_r) begin
        window[j]     = rotated[j];
        window_err[j] = rotated_err[j];
      end else begin
        window[j]     = '0;
        window_err[j] = 1'b0;
      end
    end
  end

  // symmetric pre-add, x[k] + x[31 - k]
  always_comb begin
    for (int j = 0; j < MF_PAIRS / 2; j++) begin
      sum_nxt[0][2*j]   = sum_t'(window[j].newer.i) + sum_t'(window[MF_PAIRS-1-j].older.i);
      sum_nxt[1][2*j]   = sum_t'(window[j].newer.q) + sum_t'(window[MF_PAIRS-1-j].older.q);
      sum_nxt[0][2*j+1] = sum_t'(window[j].older.i) + sum_t'(window[MF_PAIRS-1-j].newer.i);
      sum_nxt[1][2*j+1] = sum_t'(window[j].older.q) + sum_t'(window[MF_PAIRS-1-j].newer.q);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_3_r <= 1'b0;
      valid_4_r <= 1'b0;
      valid_5_r <= 1'b0;
      valid_6_r <= 1'b0;
      valid_7_r <= 1'b0;
    end else begin
      valid_3_r <= valid_2_r && i_ch_enable[ch_2_r];
      valid_4_r <= valid_3_r && i_ch_enable[ch_3_r];
      valid_5_r <= valid_4_r && i_ch_enable[ch_4_r];
      valid_6_r <= valid_5_r && i_ch_enable[ch_5_r];
      valid_7_r <= valid_6_r && i_ch_enable[ch_6_r];
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid_2_r) begin
      ch_3_r  <= ch_2_r;
      err_3_r <= |window_err;
      sum_3_r <= sum_nxt;
      for (int k = 0; k < MF_COEFS; k++) begin
        coef_3_r[k] <= coef_t'(i_coef[i_ch_cset[ch_2_r]][k]);
      end
    end
  end

  // one set of multipliers over two cycles, the outer half first; outputs come at most every
  // second cycle, so the sums stay in place for both halves
  always_ff @(posedge i_clk) begin
    ch_4_r  <= ch_3_r;
    err_4_r <= err_3_r;
    ch_5_r  <= ch_4_r;
    err_5_r <= err_4_r;
    for (int rail = 0; rail < RAILS; rail++) begin
      for (int k = 0; k < HALF; k++) begin
        if (valid_4_r) begin
          prod_4_r[rail][k] <= sum_3_r[rail][HALF+k] * coef_3_r[HALF+k];
        end else begin
          prod_4_r[rail][k] <= sum_3_r[rail][k] * coef_3_r[k];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int rail = 0; rail < RAILS; rail++) begin
      acc_t total;
      total = '0;
      for (int k = 0; k < HALF; k++) begin
        total = total + acc_t'(prod_4_r[rail][k]);
      end
      partial_5_r[rail] <= total;
    end
  end

  always_ff @(posedge i_clk) begin
    ch_6_r  <= ch_5_r;
    err_6_r <= err_5_r;
    for (int rail = 0; rail < RAILS; rail++) begin
      acc_t total;
      total = partial_5_r[rail];
      for (int k = 0; k < HALF; k++) begin
        total = total + acc_t'(prod_4_r[rail][k]);
      end
      acc_6_r[rail] <= total;
    end
  end

  always_ff @(posedge i_clk) begin
    out_r.ch  <= ch_6_r;
    out_r.i   <= round_out(acc_6_r[0]);
    out_r.q   <= round_out(acc_6_r[1]);
    out_r.err <= err_6_r;
  end

  assign o_mf_valid = valid_7_r;
  assign o_mf_smp   = out_r;

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> (32'(count_r) < MF_QUEUE_DEPTH || pop));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop |=> !pop);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_mf_valid |=> !o_mf_valid);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count_r) <= MF_QUEUE_DEPTH);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(bank_we));
  // the two halves of one output never overlap the next
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(valid_3_r && valid_4_r));
`endif

endmodule

module wfec_siso_extr
  import wfec_pkg::*;
#(
    parameter int unsigned LSA_W = EXT_W + 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    input logic                               i_valid,
    input logic                               i_last,
    input tc_metrics_t [LANES-1:0]            i_alpha,
    input tc_metrics_t [LANES-1:0]            i_beta,
    input logic        [LANES-1:0][LSA_W-1:0] i_lsa,
    input logic        [LANES-1:0][LLR_W-1:0] i_lp,
    input step_tag_t                          i_tag,

    output logic      o_valid,
    output logic      o_last,
    output siso_out_t o_out,
    output step_tag_t o_tag
);

  localparam int unsigned STAGES = 3;
  localparam int unsigned SCALE_W = EXT_W + 2;

  // floor(3 * Le / 4) leaves [-63, 63] exactly when Le is outside [-84, 85], so the
  // saturation compares run on Le beside a narrow multiply
  localparam logic signed [APP_W-1:0] LE_HI = APP_W'(85);
  localparam logic signed [APP_W-1:0] LE_LO = -APP_W'(84);

  typedef logic signed [APP_W-1:0] app_t;

  logic [STAGES-1:0] valid_r;
  logic [STAGES-1:0] last_r;
  step_tag_t [STAGES-1:0] tag_r;

  app_t [LANES-1:0][1:0][TC_STATES-1:0] branch_nxt;
  app_t [LANES-1:0][1:0][TC_STATES-1:0] branch_r;
  logic [LANES-1:0][LSA_W-1:0] lsa1_r;
  app_t [LANES-1:0][1:0] best_nxt;
  app_t [LANES-1:0][1:0] best_r;
  logic [LANES-1:0][LSA_W-1:0] lsa2_r;
  siso_out_t out_nxt;
  siso_out_t out_r;

  // control pipeline
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      valid_r <= '0;
      last_r  <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-2:0], i_valid};
      last_r  <= {last_r[STAGES-2:0], i_valid && i_last};
    end
  end

  always_ff @(posedge i_clk) begin
    tag_r <= {tag_r[STAGES-2:0], i_tag};
  end

  // branch sums A'(S) + B'(S') + parity term
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int state = 0; state < TC_STATES; state++) begin
        for (int bit_u = 0; bit_u < 2; bit_u++) begin
          logic [2:0] code;
          logic bit_a;
          logic bit_p;
          logic [2:0] next;
          logic signed [SM_W-1:0] alpha_rel;
          logic signed [SM_W-1:0] beta_rel;
          code = 3'(state);
          bit_a = bit_u[0] ^ code[1] ^ code[0];
          bit_p = bit_a ^ code[2] ^ code[0];
          next = {bit_a, code[2], code[1]};
          alpha_rel = i_alpha[lane][state] - i_alpha[lane][0];
          beta_rel = i_beta[lane][next] - i_beta[lane][0];
          branch_nxt[lane][bit_u][state] = APP_W'(alpha_rel) + APP_W'(beta_rel) +
              (bit_p ? '0 : APP_W'($signed(i_lp[lane])));
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    branch_r <= branch_nxt;
    lsa1_r   <= i_lsa;
  end

  // max over the eight branches of each input bit
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int bit_u = 0; bit_u < 2; bit_u++) begin
        app_t [3:0] level1;
        app_t [1:0] level2;
        for (int i = 0; i < 4; i++) begin
          level1[i] = max2(branch_r[lane][bit_u][2*i], branch_r[lane][bit_u][2*i+1]);
        end
        for (int i = 0; i < 2; i++) begin
          level2[i] = max2(level1[2*i], level1[2*i+1]);
        end
        best_nxt[lane][bit_u] = max2(level2[0], level2[1]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    best_r <= best_nxt;
    lsa2_r <= lsa1_r;
  end

  // Le, hard decision and scaled extrinsic
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      app_t le;
      app_t lapp;
      logic [SCALE_W-1:0] le3;
      logic [EXT_W-1:0] scaled;
      le = best_r[lane][0] - best_r[lane][1];
      lapp = APP_W'($signed(lsa2_r[lane])) + le;
      le3 = SCALE_W'(le) + (SCALE_W'(le) << 1);
      scaled = EXT_W'(le3 >> 2);
      out_nxt.hard[lane] = lapp[APP_W-1];
      if (le > LE_HI) begin
        out_nxt.extr[lane] = EXT_MAX;
      end else if (le < LE_LO) begin
        out_nxt.extr[lane] = -EXT_MAX;
      end else begin
        out_nxt.extr[lane] = scaled;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    out_r <= out_nxt;
  end

  assign o_valid = valid_r[STAGES-1];
  assign o_last  = last_r[STAGES-1];
  assign o_out   = valid_r[STAGES-1] ? out_r : '0;
  assign o_tag   = valid_r[STAGES-1] ? tag_r[STAGES-1] : '0;

  function automatic app_t max2(input app_t x, input app_t y);
    return (x >= y) ? x : y;
  endfunction

`ifndef SYNTHESIS
  wfec_siso_extr_flush :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flush |=> !o_valid);
  wfec_siso_extr_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_last |-> o_valid);
`endif

endmodule

module wfec_dmd_acq_cordic
  import wfec_dmd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                       i_start,
    input logic                       i_rotate,
    input logic signed [CORDIC_W-1:0] i_x,
    input logic signed [CORDIC_W-1:0] i_y,
    input logic signed [ ANGLE_W-1:0] i_z,

    output logic                       o_busy,
    output logic                       o_done,
    output logic signed [CORDIC_W-1:0] o_x,
    output logic signed [CORDIC_W-1:0] o_y,
    output logic signed [ ANGLE_W-1:0] o_z
);

  localparam logic signed [ANGLE_W-1:0] HALF_TURN = ANGLE_W'(1 << (ANGLE_W - 1));
  localparam logic signed [ANGLE_W-1:0] QUARTER_TURN = ANGLE_W'(1 << (ANGLE_W - 2));

  // round(atan(2^-i) * 2^20 / (2 pi))
  localparam logic [CORDIC_STEPS-1:0][ANGLE_W-1:0] ATAN = {
    20'd5,
    20'd10,
    20'd20,
    20'd41,
    20'd81,
    20'd163,
    20'd326,
    20'd652,
    20'd1304,
    20'd2607,
    20'd5213,
    20'd10417,
    20'd20753,
    20'd40884,
    20'd77376,
    20'd131072
  };

  logic busy_r, busy_nxt;
  logic done_r, done_nxt;
  logic rotate_r, rotate_nxt;
  logic [CORDIC_STEP_W-1:0] step_r, step_nxt;
  logic signed [CORDIC_W-1:0] x_r, x_nxt;
  logic signed [CORDIC_W-1:0] y_r, y_nxt;
  logic signed [ANGLE_W-1:0] z_r, z_nxt;

  logic signed [CORDIC_W-1:0] dx;
  logic signed [CORDIC_W-1:0] dy;
  logic signed [ ANGLE_W-1:0] angle;
  logic                       forward;
  logic                       flip;

  assign dx = y_r >>> step_r;
  assign dy = x_r >>> step_r;
  assign angle = ATAN[step_r];
  assign forward = rotate_r ? (z_r >= 0) : (y_r < 0);
  assign flip = i_rotate ? (i_z >= QUARTER_TURN || i_z < -QUARTER_TURN) : (i_x < 0);

  always_comb begin
    busy_nxt = busy_r;
    done_nxt = 1'b0;
    rotate_nxt = rotate_r;
    step_nxt = step_r;
    x_nxt = x_r;
    y_nxt = y_r;
    z_nxt = z_r;

    // start with the half-turn pre-rotation
    if (i_start) begin
      busy_nxt = 1'b1;
      rotate_nxt = i_rotate;
      step_nxt = '0;
      x_nxt = flip ? -i_x : i_x;
      y_nxt = flip ? -i_y : i_y;
      if (i_rotate) z_nxt = flip ? i_z - HALF_TURN : i_z;
      else z_nxt = flip ? HALF_TURN : '0;
    end else if (busy_r) begin
      // micro-rotation
      if (forward) begin
        x_nxt = x_r - dx;
        y_nxt = y_r + dy;
        z_nxt = z_r - angle;
      end else begin
        x_nxt = x_r + dx;
        y_nxt = y_r - dy;
        z_nxt = z_r + angle;
      end
      step_nxt = step_r + CORDIC_STEP_W'(1);
      if (32'(step_r) == CORDIC_STEPS - 1) begin
        busy_nxt = 1'b0;
        done_nxt = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r   <= 1'b0;
      done_r   <= 1'b0;
      rotate_r <= 1'b0;
      step_r   <= '0;
    end else begin
      busy_r   <= busy_nxt;
      done_r   <= done_nxt;
      rotate_r <= rotate_nxt;
      step_r   <= step_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    x_r <= x_nxt;
    y_r <= y_nxt;
    z_r <= z_nxt;
  end

  assign o_busy = busy_r;
  assign o_done = done_r;
  assign o_x = x_r;
  assign o_y = y_r;
  assign o_z = z_r;

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !busy_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) done_r |-> !busy_r);
`endif

endmodule

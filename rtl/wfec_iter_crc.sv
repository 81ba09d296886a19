module wfec_iter_crc
  import wfec_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic i_clear,

    // job constants
    input logic                   i_job_start,
    input crc_len_e               i_crc_len,
    input logic     [CRC_MAX-1:0] i_poly,
    input logic     [    M_W-1:0] i_m,
    input logic     [    K_W-1:0] i_k,

    // one pass over a hard-decision buffer
    input  logic                               i_pass_start,
    output logic                               o_busy,
    output logic                               o_rd_en,
    output logic [     WADDR_W-1:0]            o_rd_addr,
    input  logic [WORD_ENTRIES-1:0][LANES-1:0] i_rd_data,
    input  logic [WORD_ENTRIES-1:0]            i_rd_err,
    output logic                               o_pass_done,
    output logic                               o_pass_ok,
    output logic                               o_parity_err
);

  localparam int unsigned COUNT_W = 4;
  localparam int unsigned BYTE_W = 8;

  // up to eight register steps, first bit in data[0]
  function automatic logic [CRC_MAX-1:0] crc_feed(
      input logic [CRC_MAX-1:0] state, input logic [BYTE_W-1:0] data,
      input logic [COUNT_W-1:0] count, input logic [CRC_MAX-1:0] poly);
    logic [CRC_MAX-1:0] next;
    logic feedback;
    next = state;
    for (int i = 0; i < BYTE_W; i++) begin
      if (COUNT_W'(i) < count) begin
        feedback = next[CRC_MAX-1] ^ data[i];
        next = {next[CRC_MAX-2:0], 1'b0} ^ (feedback ? poly : '0);
      end
    end
    return next;
  endfunction

  // eight Horner steps of a product, coefficient MSB first
  function automatic logic [CRC_MAX-1:0] crc_mul(
      input logic [CRC_MAX-1:0] partial, input logic [CRC_MAX-1:0] multiplicand,
      input logic [BYTE_W-1:0] digits, input logic [CRC_MAX-1:0] poly);
    logic [CRC_MAX-1:0] next;
    next = partial;
    for (int i = BYTE_W - 1; i >= 0; i--) begin
      next = {next[CRC_MAX-2:0], 1'b0} ^ (next[CRC_MAX-1] ? poly : '0);
      if (digits[i]) next = next ^ multiplicand;
    end
    return next;
  endfunction

  function automatic logic [COUNT_W-1:0] chunk(input logic [K_W-1:0] left);
    return (left >= K_W'(BYTE_W)) ? COUNT_W'(BYTE_W) : COUNT_W'(left);
  endfunction

  // a 16-bit crc is kept in the top bits of the 24-bit registers with the polynomial
  // shifted to match, so one datapath serves both lengths and the low byte stays zero
  logic               len24_r;
  logic [CRC_MAX-1:0] poly_r;
  logic [CRC_MAX-1:0] xm_r;
  logic [CRC_MAX-1:0] ones_r;
  logic [    M_W-1:0] xm_left_r;
  logic [    K_W-1:0] ones_left_r;
  logic [    M_W-1:0] m_r;
  logic               const_ready;

  // job constants, x^M and ones * x^K mod g
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      xm_left_r   <= '0;
      ones_left_r <= '0;
    end else if (i_job_start) begin
      xm_left_r   <= i_m;
      ones_left_r <= i_k;
    end else begin
      xm_left_r   <= xm_left_r - M_W'(chunk(K_W'(xm_left_r)));
      ones_left_r <= ones_left_r - K_W'(chunk(ones_left_r));
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_job_start) begin
      len24_r <= (i_crc_len == CRC_24);
      poly_r  <= (i_crc_len == CRC_24) ? i_poly : {i_poly[15:0], 8'h00};
      xm_r    <= (i_crc_len == CRC_24) ? CRC_MAX'(1) : CRC_MAX'(24'h00_0100);
      ones_r  <= (i_crc_len == CRC_24) ? '1 : CRC_MAX'(24'hFF_FF00);
      m_r     <= i_m;
    end else begin
      xm_r   <= crc_feed(xm_r, '0, chunk(K_W'(xm_left_r)), poly_r);
      ones_r <= crc_feed(ones_r, '0, chunk(ones_left_r), poly_r);
    end
  end

  assign const_ready = (xm_left_r == '0) && (ones_left_r == '0);

  crc_pass_state_e state_r, state_nxt;
  logic [WADDR_W-1:0] word_r, word_nxt;
  logic [WADDR_W-1:0] word_last;
  logic [COUNT_W-1:0] last_count;
  logic [1:0] lane_sel_r, lane_sel_nxt;
  logic [1:0] byte_sel_r, byte_sel_nxt;
  logic [1:0] byte_last;
  logic [CRC_MAX-1:0] acc_r, acc_nxt;
  logic [CRC_MAX-1:0] product_r, product_nxt;
  logic [CRC_MAX-1:0] product;
  logic [BYTE_W-1:0] coeff;

  // read pipeline, RAM latency then one register
  logic [RAM_RD_LAT-1:0] pipe_valid_r;
  logic [RAM_RD_LAT-1:0][COUNT_W-1:0] pipe_count_r;
  logic data_valid_r;
  logic [COUNT_W-1:0] data_count_r;
  logic [WORD_ENTRIES-1:0][LANES-1:0] data_r;
  logic [WORD_ENTRIES-1:0] data_err_r;
  logic [LANES-1:0][BYTE_W-1:0] lane_bits;
  logic [LANES-1:0][CRC_MAX-1:0] lane_r;
  logic pipe_busy;

  assign word_last = WADDR_W'((m_r + M_W'(WORD_ENTRIES - 1)) >> 3) - WADDR_W'(1);
  assign last_count = (m_r[2:0] == 3'd0) ? COUNT_W'(WORD_ENTRIES) : COUNT_W'(m_r[2:0]);
  assign byte_last = len24_r ? 2'd2 : 2'd1;
  assign pipe_busy = (|pipe_valid_r) || data_valid_r;
  assign coeff = xm_r[CRC_MAX-1-BYTE_W*byte_sel_r-:BYTE_W];
  assign product = crc_mul((byte_sel_r == 2'd0) ? '0 : product_r, acc_r, coeff, poly_r);

  always_comb begin
    state_nxt    = state_r;
    word_nxt     = word_r;
    lane_sel_nxt = lane_sel_r;
    byte_sel_nxt = byte_sel_r;
    acc_nxt      = acc_r;
    product_nxt  = product_r;
    o_rd_en      = 1'b0;
    o_pass_done  = 1'b0;

    case (state_r)
      PASS_IDLE: begin
        if (i_pass_start) state_nxt = PASS_WAIT;
      end

      PASS_WAIT: begin
        word_nxt = '0;
        if (const_ready) state_nxt = PASS_READ;
      end

      PASS_READ: begin
        o_rd_en  = 1'b1;
        word_nxt = word_r + WADDR_W'(1);
        if (word_r == word_last) state_nxt = PASS_DRAIN;
      end

      PASS_DRAIN: begin
        lane_sel_nxt = 2'd1;
        byte_sel_nxt = 2'd0;
        acc_nxt      = lane_r[0];
        if (!pipe_busy) state_nxt = PASS_MUL;
      end

      // acc = acc * x^M + r(lane), by Horner over the lanes
      PASS_MUL: begin
        product_nxt  = product;
        byte_sel_nxt = byte_sel_r + 2'd1;
        if (byte_sel_r == byte_last) begin
          byte_sel_nxt = 2'd0;
          acc_nxt      = product ^ lane_r[lane_sel_r];
          lane_sel_nxt = lane_sel_r + 2'd1;
          if (lane_sel_r == 2'(LANES - 1)) state_nxt = PASS_CHECK;
        end
      end

      PASS_CHECK: begin
        o_pass_done = 1'b1;
        state_nxt   = PASS_IDLE;
      end

      default: state_nxt = PASS_IDLE;
    endcase

    if (i_clear) state_nxt = PASS_IDLE;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= PASS_IDLE;
      pipe_valid_r <= '0;
      data_valid_r <= 1'b0;
    end else begin
      state_r      <= state_nxt;
      pipe_valid_r <= {pipe_valid_r[RAM_RD_LAT-2:0], o_rd_en};
      data_valid_r <= pipe_valid_r[RAM_RD_LAT-1] && !i_clear;
      if (i_clear) pipe_valid_r <= '0;
    end
  end

  always_ff @(posedge i_clk) begin
    word_r <= word_nxt;
    lane_sel_r <= lane_sel_nxt;
    byte_sel_r <= byte_sel_nxt;
    acc_r <= acc_nxt;
    product_r <= product_nxt;
    pipe_count_r <= {
      pipe_count_r[RAM_RD_LAT-2:0], (word_r == word_last) ? last_count : COUNT_W'(WORD_ENTRIES)
    };
    data_r <= i_rd_data;
    data_err_r <= i_rd_err;
    data_count_r <= pipe_count_r[RAM_RD_LAT-1];
  end

  // lane remainders from zero, eight bits a cycle
  always_comb begin
    for (int s = 0; s < LANES; s++) begin
      for (int u = 0; u < WORD_ENTRIES; u++) lane_bits[s][u] = data_r[u][s];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < LANES; s++) begin
      if (state_r == PASS_WAIT) begin
        lane_r[s] <= '0;
      end else if (data_valid_r) begin
        lane_r[s] <= crc_feed(lane_r[s], lane_bits[s], data_count_r, poly_r);
      end
    end
  end

  // entries past M in the last word are not consumed
  always_comb begin
    o_parity_err = 1'b0;
    for (int u = 0; u < WORD_ENTRIES; u++) begin
      if (data_valid_r && COUNT_W'(u) < data_count_r && data_err_r[u]) o_parity_err = 1'b1;
    end
  end

  assign o_busy    = (state_r != PASS_IDLE);
  assign o_rd_addr = word_r;
  assign o_pass_ok = ((acc_r ^ ones_r) == '0);

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pass_start |-> state_r == PASS_IDLE);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_job_start |-> state_r == PASS_IDLE);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   state_r == PASS_MUL |-> !pipe_busy && const_ready);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_en |-> 32'(o_rd_addr) < LLR_WORDS);
`endif

endmodule

module wfec_iter_pack
  import wfec_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // write-back step
    input  logic                i_start,
    input  job_t                i_job,
    input  logic                i_flush,
    output logic                o_done,
    output stage_result_t       o_result,
    output logic                o_busy,
    output logic          [3:0] o_parity_group,

    // held hard-decision buffer
    output logic                               o_rd_en,
    output logic [     WADDR_W-1:0]            o_rd_addr,
    input  logic [WORD_ENTRIES-1:0][LANES-1:0] i_rd_data,
    input  logic [WORD_ENTRIES-1:0]            i_rd_err,

    // output write stream
    output logic                  o_out_req_valid,
    output dma_req_t              o_out_req,
    input  logic                  i_out_req_ready,
    output logic                  o_out_beat_valid,
    output logic     [AXI_DW-1:0] o_out_beat,
    input  logic                  i_out_beat_ready,
    input  logic                  i_out_done,
    input  logic                  i_out_err,
    input  logic     [       1:0] i_out_resp,
    input  logic                  i_out_parity,
    output logic                  o_out_flush
);

  localparam int unsigned COUNT_W = 4;
  localparam int unsigned BYTE_W = 8;
  localparam int unsigned FILL_W = $clog2(AXI_DW);
  localparam int unsigned QUEUE_DEPTH = 8;
  localparam int unsigned QUEUE_CW = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned QUEUE_W = BYTE_W + COUNT_W;
  localparam int unsigned BEATS_W = K_W - 6 + 1;

  wb_state_e state_r;
  logic launch;
  logic stream_end;

  logic [K_W-1:0] k_r;
  logic [4:0] filler_r;
  logic [M_W-1:0] m_r;

  // read order: lane 0 from the word holding F, then lanes 1 to 3 whole
  logic [1:0] lane_r;
  logic [WADDR_W-1:0] word_r;
  logic reads_done_r;
  logic [WADDR_W-1:0] word_first;
  logic [WADDR_W-1:0] word_last;
  logic read_fire;
  logic [COUNT_W-1:0] read_offset;
  logic [COUNT_W-1:0] read_end;

  // RAM latency, then one register before the lane select
  logic [RAM_RD_LAT-1:0] pipe_valid_r;
  logic [RAM_RD_LAT-1:0][1:0] pipe_lane_r;
  logic [RAM_RD_LAT-1:0][COUNT_W-1:0] pipe_offset_r;
  logic [RAM_RD_LAT-1:0][COUNT_W-1:0] pipe_end_r;
  logic data_valid_r;
  logic [1:0] data_lane_r;
  logic [COUNT_W-1:0] data_offset_r;
  logic [COUNT_W-1:0] data_end_r;
  logic [WORD_ENTRIES-1:0][LANES-1:0] data_r;
  logic [WORD_ENTRIES-1:0] data_err_r;
  logic data_parity_err;

  logic [BYTE_W-1:0] lane_bits;
  logic [BYTE_W-1:0] push_bits;
  logic [COUNT_W-1:0] push_count;
  logic queue_push;
  logic queue_pop;
  logic queue_empty;
  logic queue_full;
  logic [QUEUE_CW-1:0] queue_count;
  logic [QUEUE_W-1:0] queue_rdata;
  logic [BYTE_W-1:0] pop_bits;
  logic [COUNT_W-1:0] pop_count;

  // beat assembly
  logic [AXI_DW-1:0] acc_r;
  logic [FILL_W-1:0] fill_r;
  logic [AXI_DW-1:0] beat_r;
  logic beat_valid_r;
  logic [BEATS_W-1:0] beats_left_r;
  logic [AXI_DW+BYTE_W-1:0] merged;
  logic [FILL_W:0] fill_sum;
  logic slot_free;
  logic tail_fire;
  logic stream_active;
  logic [2:0] in_flight;

  assign word_first = WADDR_W'(filler_r >> 3);
  assign word_last = WADDR_W'((m_r + M_W'(WORD_ENTRIES - 1)) >> 3) - WADDR_W'(1);
  assign stream_active = (state_r == WB_STREAM);
  assign in_flight = 3'(pipe_valid_r[0]) + 3'(pipe_valid_r[1]) + 3'(data_valid_r);
  assign read_fire = stream_active && !reads_done_r &&
      (32'(queue_count) + 32'(in_flight) < QUEUE_DEPTH);
  assign read_offset = (lane_r == 2'd0 && word_r == word_first) ?
      COUNT_W'(filler_r[2:0]) : COUNT_W'(0);
  assign read_end = (word_r == word_last && m_r[2:0] != 3'd0) ?
      COUNT_W'(m_r[2:0]) : COUNT_W'(WORD_ENTRIES);

  always_ff @(posedge i_clk) begin
    if (i_start && state_r == WB_IDLE) begin
      filler_r <= i_job.filler;
      m_r      <= i_job.m;
    end
  end

  // read sequencer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reads_done_r <= 1'b1;
    end else if (state_r == WB_REQ) begin
      reads_done_r <= 1'b0;
    end else if (!stream_active) begin
      reads_done_r <= 1'b1;
    end else if (read_fire && lane_r == 2'(LANES - 1) && word_r == word_last) begin
      reads_done_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == WB_REQ) begin
      lane_r <= '0;
      word_r <= word_first;
    end else if (read_fire) begin
      if (word_r == word_last) begin
        lane_r <= lane_r + 2'd1;
        word_r <= '0;
      end else begin
        word_r <= word_r + WADDR_W'(1);
      end
    end
  end

  assign o_rd_en   = read_fire;
  assign o_rd_addr = word_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pipe_valid_r <= '0;
      data_valid_r <= 1'b0;
    end else begin
      pipe_valid_r <= {pipe_valid_r[RAM_RD_LAT-2:0], read_fire};
      data_valid_r <= pipe_valid_r[RAM_RD_LAT-1] && stream_active;
    end
  end

  always_ff @(posedge i_clk) begin
    pipe_lane_r   <= {pipe_lane_r[RAM_RD_LAT-2:0], lane_r};
    pipe_offset_r <= {pipe_offset_r[RAM_RD_LAT-2:0], read_offset};
    pipe_end_r    <= {pipe_end_r[RAM_RD_LAT-2:0], read_end};
    data_lane_r   <= pipe_lane_r[RAM_RD_LAT-1];
    data_offset_r <= pipe_offset_r[RAM_RD_LAT-1];
    data_end_r    <= pipe_end_r[RAM_RD_LAT-1];
    data_r        <= i_rd_data;
    data_err_r    <= i_rd_err;
  end

  // lane bits below F and past M dropped
  always_comb begin
    data_parity_err = 1'b0;
    for (int u = 0; u < WORD_ENTRIES; u++) begin
      lane_bits[u] = data_r[u][data_lane_r] && (COUNT_W'(u) < data_end_r);
      if (data_valid_r && COUNT_W'(u) < data_end_r && data_err_r[u]) data_parity_err = 1'b1;
    end
  end

  assign push_bits  = lane_bits >> data_offset_r;
  assign push_count = data_end_r - data_offset_r;
  assign queue_push = data_valid_r && stream_active && !data_parity_err;

  wfec_fifo #(
      .WIDTH(QUEUE_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(state_r == WB_IDLE),
      .i_push (queue_push),
      .i_wdata({push_count, push_bits}),
      .i_pop  (queue_pop),
      .o_rdata(queue_rdata),
      .o_empty(queue_empty),
      .o_full (queue_full),
      .o_count(queue_count)
  );

  assign {pop_count, pop_bits} = queue_rdata;
  assign slot_free = !beat_valid_r || i_out_beat_ready;
  assign fill_sum = (FILL_W + 1)'(fill_r) + (FILL_W + 1)'(pop_count);
  assign queue_pop = stream_active && !queue_empty && (slot_free || !fill_sum[FILL_W]);
  assign merged = {{BYTE_W{1'b0}}, acc_r} | ((AXI_DW + BYTE_W)'(pop_bits) << fill_r);

  // the last beat goes out part filled, with zeros above the last bit
  assign tail_fire = stream_active && reads_done_r && in_flight == 3'd0 && queue_empty &&
      fill_r != '0 && slot_free;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_valid_r <= 1'b0;
      fill_r       <= '0;
      acc_r        <= '0;
    end else if (!stream_active) begin
      beat_valid_r <= 1'b0;
      fill_r       <= '0;
      acc_r        <= '0;
    end else begin
      if (beat_valid_r && i_out_beat_ready) beat_valid_r <= 1'b0;
      if (queue_pop) begin
        if (fill_sum[FILL_W]) begin
          beat_r       <= merged[AXI_DW-1:0];
          beat_valid_r <= 1'b1;
          acc_r        <= AXI_DW'(merged[AXI_DW+:BYTE_W]);
        end else begin
          acc_r <= merged[AXI_DW-1:0];
        end
        fill_r <= fill_sum[FILL_W-1:0];
      end else if (tail_fire) begin
        beat_r       <= acc_r;
        beat_valid_r <= 1'b1;
        acc_r        <= '0;
        fill_r       <= '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beats_left_r <= '0;
    end else if (state_r == WB_REQ) begin
      beats_left_r <= BEATS_W'((k_r + K_W'(AXI_DW - 1)) >> 6);
    end else if (o_out_beat_valid && i_out_beat_ready) begin
      beats_left_r <= beats_left_r - BEATS_W'(1);
    end
  end

  assign stream_end = (beats_left_r == '0);

  wfec_out_client #(
      .PARITY_GROUP(GRP_HARD)
  ) u_client (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_start         (i_start),
      .i_job           (i_job),
      .i_flush         (i_flush),
      .o_done          (o_done),
      .o_result        (o_result),
      .o_busy          (o_busy),
      .o_parity_group  (o_parity_group),
      .o_state         (state_r),
      .o_launch        (launch),
      .o_k             (k_r),
      .i_beat_valid    (beat_valid_r),
      .i_beat          (beat_r),
      .i_end           (stream_end),
      .i_parity_err    (data_parity_err),
      .o_out_req_valid (o_out_req_valid),
      .o_out_req       (o_out_req),
      .i_out_req_ready (i_out_req_ready),
      .o_out_beat_valid(o_out_beat_valid),
      .o_out_beat      (o_out_beat),
      .i_out_beat_ready(i_out_beat_ready),
      .i_out_done      (i_out_done),
      .i_out_err       (i_out_err),
      .i_out_resp      (i_out_resp),
      .i_out_parity    (i_out_parity),
      .o_out_flush     (o_out_flush)
  );

  logic unused_inputs;
  assign unused_inputs = ^{queue_full, launch, i_job};

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queue_push |-> !queue_full);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   queue_pop && fill_sum[FILL_W] |-> slot_free);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_en |-> 32'(o_rd_addr) < LLR_WORDS);
`endif

endmodule

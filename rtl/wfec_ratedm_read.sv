module wfec_ratedm_read
  import wfec_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // job and steps
    input logic i_start,
    input job_t i_job,
    input logic i_split,
    input logic i_place,
    input logic i_run,
    input logic i_stop,

    // chunks of at most eight values, in output order
    output logic [      WORD_ENTRIES-1:0][LLR_W-1:0] o_head_value,
    output logic [$clog2(WORD_ENTRIES):0]            o_head_count,
    output logic                                     o_empty,
    input  logic                                     i_pop,
    output logic                                     o_done,
    output logic                                     o_parity_hit,
    output logic [                   1:0]            o_parity_ram,

    // llr buffer, load side on the write-back half
    output llr_load_req_t o_buf_req,
    input  llr_port_rsp_t i_buf_rsp
);

  localparam int unsigned LO_W = $clog2(WORD_ENTRIES);
  localparam int unsigned CNT_W = LO_W + 1;
  localparam int unsigned VALUES = 3 * WORD_ENTRIES;
  localparam int unsigned VAL_W = $clog2(VALUES);
  localparam int unsigned LEFT_W = E_W + 1;
  // the queue covers the reads in flight and two chunks
  localparam int unsigned QDEPTH = LLR_PORT_RD_LAT + 2;
  localparam int unsigned QCNT_W = $clog2(QDEPTH + 1);
  localparam logic [10:0] THIRD_SCALE = 11'd683;

  // a read in flight
  typedef struct packed {
    logic valid;
    logic [1:0] lane;
    logic [1:0] rate;
    logic [VAL_W-1:0] first;
    logic [CNT_W-1:0] count;
  } flight_t;

  typedef struct packed {
    logic [WORD_ENTRIES-1:0][LLR_W-1:0] value;
    logic [CNT_W-1:0] count;
  } chunk_t;

  // job constants
  logic turbo_r;
  logic rate3_r;
  logic [M_W-1:0] m_r;
  logic [K_W-1:0] m2_r;
  logic [K_W-1:0] m3_r;
  logic [K_W-1:0] k_r;
  logic [4:0] filler_r;
  logic [NCB_W-1:0] sys_len_r;
  logic [NCB_W-1:0] first_pos_r;

  // start position
  logic par_r;
  logic [K_W-1:0] bit_r;
  logic [1:0] phase_r;
  logic [NCB_W:0] par_offset;
  logic [21:0] third;

  // walk over the circular buffer
  logic walk_active_r, walk_active_nxt;
  logic walk_par_r, walk_par_nxt;
  logic [1:0] walk_lane_r, walk_lane_nxt;
  logic [ADDR_W-1:0] walk_addr_r, walk_addr_nxt;
  logic [1:0] walk_phase_r, walk_phase_nxt;
  logic [LEFT_W-1:0] left_r, left_nxt;
  logic [1:0] rate;
  logic [K_W-1:0] lane_end;
  logic [K_W-1:0] entries_left;
  logic [CNT_W-1:0] entries;
  logic [VAL_W:0] word_values;
  logic [CNT_W-1:0] count;
  logic [VAL_W:0] advance_total;
  logic [CNT_W-1:0] advance_bits;
  logic [1:0] advance_phase;
  logic [K_W-1:0] addr_after;
  logic ask;
  logic issue;

  // read pipeline and chunk queue
  flight_t issue_info;
  flight_t [LLR_PORT_RD_LAT-1:0] flight_r;
  logic [VALUES-1:0][LLR_W-1:0] word_value;
  logic [VALUES-1:0] word_err;
  logic [VALUES-1:0][1:0] word_ram;
  chunk_t chunk;
  logic chunk_err;
  logic [1:0] chunk_ram;
  logic q_push;
  logic q_empty;
  logic q_full;
  chunk_t q_head;
  logic [QCNT_W-1:0] q_count;
  logic [QCNT_W-1:0] in_flight;

  // harq write-back covers the whole buffer from position 0
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      turbo_r     <= 1'b0;
      rate3_r     <= 1'b0;
      m_r         <= '0;
      m2_r        <= '0;
      m3_r        <= '0;
      k_r         <= '0;
      filler_r    <= '0;
      sys_len_r   <= '0;
      first_pos_r <= '0;
    end else if (i_start) begin
      turbo_r     <= (i_job.opcode == OP_TC_DEC) || (i_job.opcode == OP_TC_ENC);
      rate3_r     <= i_job.cc_rate;
      m_r         <= i_job.m;
      m2_r        <= K_W'(i_job.m) << 1;
      m3_r        <= K_W'(i_job.m) + (K_W'(i_job.m) << 1);
      k_r         <= i_job.k;
      filler_r    <= i_job.filler;
      sys_len_r   <= NCB_W'(i_job.kn) - NCB_W'(i_job.filler);
      first_pos_r <= (i_job.opcode == OP_TC_DEC) ? '0 : i_job.rv_start;
    end
  end

  // start position to region, bit and phase
  assign par_offset = {1'b0, first_pos_r} - {1'b0, sys_len_r};
  assign third = 22'(first_pos_r[10:0]) * 22'(THIRD_SCALE);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      par_r   <= 1'b0;
      bit_r   <= '0;
      phase_r <= '0;
    end else if (i_split) begin
      par_r   <= 1'b0;
      phase_r <= '0;
      if (turbo_r && par_offset[NCB_W]) begin
        bit_r <= K_W'(first_pos_r) + K_W'(filler_r);
      end else if (turbo_r) begin
        par_r   <= 1'b1;
        bit_r   <= K_W'(par_offset >> 1);
        phase_r <= {1'b0, par_offset[0]};
      end else if (rate3_r) begin
        bit_r   <= K_W'(third[21:11]);
        phase_r <= 2'(first_pos_r - NCB_W'(third[21:11]) - (NCB_W'(third[21:11]) << 1));
      end else begin
        bit_r   <= K_W'(first_pos_r >> 1);
        phase_r <= {1'b0, first_pos_r[0]};
      end
    end
  end

  // chunk of at most eight values from one word of one lane
  always_comb begin
    if (!turbo_r) rate = rate3_r ? 2'd3 : 2'd2;
    else rate = walk_par_r ? 2'd2 : 2'd1;
    lane_end     = turbo_r ? K_W'(m_r) : k_r;
    entries_left = lane_end - K_W'(walk_addr_r);
    entries      = CNT_W'(WORD_ENTRIES) - CNT_W'(walk_addr_r[LO_W-1:0]);
    if (entries_left < K_W'(entries)) entries = CNT_W'(entries_left);
    word_values = (VAL_W + 1)'(entries) * (VAL_W + 1)'(rate) - (VAL_W + 1)'(walk_phase_r);
    count = CNT_W'(WORD_ENTRIES);
    if (word_values < (VAL_W + 1)'(count)) count = CNT_W'(word_values);
    if (left_r < LEFT_W'(count)) count = CNT_W'(left_r);

    advance_total = (VAL_W + 1)'(walk_phase_r) + (VAL_W + 1)'(count);
    unique case (rate)
      2'd1: begin
        advance_bits  = CNT_W'(advance_total);
        advance_phase = '0;
      end
      2'd2: begin
        advance_bits  = CNT_W'(advance_total >> 1);
        advance_phase = {1'b0, advance_total[0]};
      end
      default: begin
        advance_bits  = (advance_total >= (VAL_W + 1)'(9)) ? CNT_W'(3) :
                        (advance_total >= (VAL_W + 1)'(6)) ? CNT_W'(2) :
                        (advance_total >= (VAL_W + 1)'(3)) ? CNT_W'(1) : '0;
        advance_phase = 2'(advance_total - (VAL_W + 1)'(advance_bits) * (VAL_W + 1)'(3));
      end
    endcase
    addr_after = K_W'(walk_addr_r) + K_W'(advance_bits);
  end

  always_comb begin
    in_flight = '0;
    for (int i = 0; i < LLR_PORT_RD_LAT; i++) in_flight += QCNT_W'(flight_r[i].valid);
  end
  // A read is asked for without the stop, which comes from the parity check of a response; a
  // read of the stop's cycle changes nothing, because the stop empties the reads in flight.
  assign ask = i_run && walk_active_r && (32'(q_count) + 32'(in_flight) < QDEPTH);
  assign issue = ask && !i_stop;

  always_comb begin
    walk_active_nxt = walk_active_r;
    walk_par_nxt    = walk_par_r;
    walk_lane_nxt   = walk_lane_r;
    walk_addr_nxt   = walk_addr_r;
    walk_phase_nxt  = walk_phase_r;
    left_nxt        = left_r;
    if (issue) begin
      left_nxt       = left_r - LEFT_W'(count);
      walk_phase_nxt = advance_phase;
      walk_addr_nxt  = ADDR_W'(addr_after);
      if (left_r == LEFT_W'(count)) walk_active_nxt = 1'b0;

      // past the lane end: next lane, or the other region
      if (addr_after == lane_end) begin
        walk_addr_nxt = '0;
        walk_lane_nxt = walk_lane_r + 2'd1;
        if (!turbo_r) begin
          walk_lane_nxt = '0;
        end else if (walk_lane_r == 2'(LANES - 1)) begin
          walk_lane_nxt = '0;
          walk_par_nxt  = !walk_par_r;
          if (walk_par_r) walk_addr_nxt = ADDR_W'(filler_r);
        end
      end
    end

    // lane and address of the start bit
    if (i_place) begin
      walk_active_nxt = 1'b1;
      walk_par_nxt    = par_r;
      walk_phase_nxt  = phase_r;
      walk_lane_nxt   = '0;
      walk_addr_nxt   = ADDR_W'(bit_r);
      if (turbo_r && bit_r >= m3_r) begin
        walk_lane_nxt = 2'd3;
        walk_addr_nxt = ADDR_W'(bit_r - m3_r);
      end else if (turbo_r && bit_r >= m2_r) begin
        walk_lane_nxt = 2'd2;
        walk_addr_nxt = ADDR_W'(bit_r - m2_r);
      end else if (turbo_r && bit_r >= K_W'(m_r)) begin
        walk_lane_nxt = 2'd1;
        walk_addr_nxt = ADDR_W'(bit_r - K_W'(m_r));
      end
    end
    if (i_start) begin
      walk_active_nxt = 1'b0;
      left_nxt = (i_job.opcode == OP_TC_DEC) ? LEFT_W'(i_job.ncb) : LEFT_W'(i_job.e);
    end
    if (i_stop) walk_active_nxt = 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_active_r <= 1'b0;
      walk_par_r    <= 1'b0;
      walk_lane_r   <= '0;
      walk_addr_r   <= '0;
      walk_phase_r  <= '0;
      left_r        <= '0;
    end else begin
      walk_active_r <= walk_active_nxt;
      walk_par_r    <= walk_par_nxt;
      walk_lane_r   <= walk_lane_nxt;
      walk_addr_r   <= walk_addr_nxt;
      walk_phase_r  <= walk_phase_nxt;
      left_r        <= left_nxt;
    end
  end

  // reads: systematic word, both parity words, or the r outputs of a convolutional bit
  always_comb begin
    issue_info = '0;
    o_buf_req  = '0;
    if (issue) begin
      issue_info.valid = 1'b1;
      issue_info.lane  = walk_lane_r;
      issue_info.rate  = rate;
      issue_info.first = VAL_W'(32'(walk_addr_r[LO_W-1:0]) * 32'(rate) + 32'(walk_phase_r));
      issue_info.count = count;
    end
    if (ask) begin
      for (int r = 0; r < LLR_RAMS; r++) begin
        if (turbo_r) o_buf_req[r].en = walk_par_r ? (r != RAM_SYS) : (r == RAM_SYS);
        else o_buf_req[r].en = (r != RAM_P2) || rate3_r;
        o_buf_req[r].addr = o_buf_req[r].en ? WADDR_W'(walk_addr_r >> LO_W) : '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) flight_r <= '0;
    else if (i_stop) flight_r <= '0;
    else flight_r <= {flight_r[LLR_PORT_RD_LAT-2:0], issue_info};
  end

  // value v of the word is output v mod rate of entry v div rate
  always_comb begin
    flight_t f;
    int unsigned ram;
    int unsigned entry;
    f = flight_r[LLR_PORT_RD_LAT-1];
    for (int v = 0; v < VALUES; v++) begin
      unique case (f.rate)
        2'd1: begin
          ram   = RAM_SYS;
          entry = v % WORD_ENTRIES;
        end
        2'd2: begin
          ram   = (turbo_r ? RAM_P1 : RAM_SYS) + v % 2;
          entry = (v / 2) % WORD_ENTRIES;
        end
        default: begin
          ram   = v % 3;
          entry = v / 3;
        end
      endcase
      word_value[v] = i_buf_rsp[ram].rdata[32'(f.lane)*WORD_ENTRIES+entry];
      word_err[v]   = i_buf_rsp[ram].rerr[32'(f.lane)*WORD_ENTRIES+entry];
      word_ram[v]   = 2'(ram);
    end

    chunk = '0;
    chunk.count = f.count;
    chunk_err = 1'b0;
    chunk_ram = '0;
    for (int i = WORD_ENTRIES - 1; i >= 0; i--) begin
      if (f.valid && CNT_W'(i) < f.count) begin
        chunk.value[i] = word_value[32'(f.first)+i];
        if (word_err[32'(f.first)+i]) begin
          chunk_err = 1'b1;
          chunk_ram = word_ram[32'(f.first)+i];
        end
      end
    end
  end

  assign o_parity_hit = flight_r[LLR_PORT_RD_LAT-1].valid && chunk_err;
  assign o_parity_ram = chunk_ram;
  assign q_push = flight_r[LLR_PORT_RD_LAT-1].valid && !i_stop;

  wfec_fifo #(
      .WIDTH($bits(chunk_t)),
      .DEPTH(QDEPTH)
  ) u_chunks (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_start || i_stop),
      .i_push (q_push),
      .i_wdata(chunk),
      .i_pop  (i_pop),
      .o_rdata(q_head),
      .o_empty(q_empty),
      .o_full (q_full),
      .o_count(q_count)
  );

  assign o_head_value = q_head.value;
  assign o_head_count = q_head.count;
  assign o_empty      = q_empty;
  assign o_done       = !walk_active_r && in_flight == '0 && q_empty;

  logic unused_bits;
  assign unused_bits = ^{i_job, third[10:0]};

`ifndef SYNTHESIS
  wfec_ratedm_read_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) q_push |-> !q_full || i_pop);

  wfec_ratedm_read_chunk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue |-> count != '0 && 32'(issue_info.first) + 32'(count) <= 32'(rate) * WORD_ENTRIES);
`endif

endmodule

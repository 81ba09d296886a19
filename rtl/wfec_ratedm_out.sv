module wfec_ratedm_out
  import wfec_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // write-back step
    input  logic          i_start,
    input  job_t          i_job,
    input  logic          i_flush,
    output logic          o_done,
    output stage_result_t o_result,

    // output write stream, encoder jobs
    output logic                  o_out_req_valid,
    output dma_req_t              o_out_req,
    input  logic                  i_out_req_ready,
    output logic                  o_out_beat_valid,
    output logic     [AXI_DW-1:0] o_out_beat,
    input  logic                  i_out_beat_ready,
    input  logic                  i_out_done,
    input  logic                  i_out_err,
    input  logic     [       1:0] i_out_resp,
    output logic                  o_out_flush,

    // harq write stream, turbo decoding jobs
    output logic                  o_hwr_req_valid,
    output dma_req_t              o_hwr_req,
    input  logic                  i_hwr_req_ready,
    output logic                  o_hwr_beat_valid,
    output logic     [AXI_DW-1:0] o_hwr_beat,
    input  logic                  i_hwr_beat_ready,
    input  logic                  i_hwr_done,
    input  logic                  i_hwr_err,
    input  logic     [       1:0] i_hwr_resp,
    output logic                  o_hwr_flush,

    // llr buffer, load side on the write-back half
    output llr_port_req_t o_buf_req,
    input  llr_port_rsp_t i_buf_rsp
);

  localparam int unsigned LO_W = $clog2(WORD_ENTRIES);
  localparam int unsigned CNT_W = LO_W + 1;
  localparam int unsigned VALUES = 3 * WORD_ENTRIES;
  localparam int unsigned VAL_W = $clog2(VALUES);
  localparam int unsigned ACC = 2 * WORD_ENTRIES;
  localparam int unsigned ACC_W = $clog2(ACC + 1);
  localparam int unsigned LEFT_W = E_W + 1;
  localparam int unsigned QDEPTH = 4;
  localparam int unsigned QCNT_W = $clog2(QDEPTH + 1);
  localparam int unsigned BYTE_W = $clog2(AXI_SW + 1);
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

  rdm_out_state_e state_r, state_nxt;

  // job constants
  logic harq_r;
  logic turbo_r;
  logic rate3_r;
  logic [M_W-1:0] m_r;
  logic [K_W-1:0] m2_r;
  logic [K_W-1:0] m3_r;
  logic [K_W-1:0] k_r;
  logic [4:0] filler_r;
  logic [NCB_W-1:0] sys_len_r;
  logic [NCB_W-1:0] first_pos_r;
  logic [AXI_AW-1:0] addr_r;
  logic [BYTES_W-1:0] bytes_r;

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
  logic issue;

  // read pipeline and chunk queue
  flight_t issue_info;
  flight_t [RAM_RD_LAT-1:0] flight_r;
  logic [VALUES-1:0][LLR_W-1:0] word_value;
  logic [VALUES-1:0] word_err;
  logic [VALUES-1:0][1:0] word_ram;
  chunk_t chunk;
  logic chunk_err;
  logic [1:0] chunk_ram;
  logic q_push;
  logic q_pop;
  logic q_empty;
  logic q_full;
  chunk_t q_head;
  logic [QCNT_W-1:0] q_count;
  logic [QCNT_W-1:0] in_flight;

  // packer
  logic [ACC-1:0][LLR_W-1:0] acc_r, acc_nxt;
  logic [ACC_W-1:0] acc_count_r, acc_count_nxt;
  logic [ACC_W-1:0] acc_kept;
  logic reader_done;
  logic emit;
  logic emit_ready;
  logic [BYTE_W-1:0] emit_bytes;
  logic [AXI_SW-1:0][7:0] asm_r, asm_nxt;
  logic [BYTE_W-1:0] asm_count_r, asm_count_nxt;
  logic move;
  logic [AXI_DW-1:0] beat_r;
  logic beat_valid_r;
  logic beat_take;

  // client
  logic req_pending_r;
  logic client_busy_r, client_busy_nxt;
  logic issued_r;
  logic client_req_valid;
  dma_req_t client_req;
  logic client_req_ready;
  logic client_beat_ready;
  logic client_done;
  logic client_err;
  logic [1:0] client_resp;
  logic client_flush;
  dma_client_e client_id;

  // errors and result
  logic stop_now;
  logic parity_hit;
  err_code_e err_r, err_nxt;
  logic [7:0] err_detail_r, err_detail_nxt;
  harq_wr_e harq_wr_r, harq_wr_nxt;
  logic done_r, done_nxt;

  // job start, harq write-back covers the whole buffer from position 0
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      harq_r      <= 1'b0;
      turbo_r     <= 1'b0;
      rate3_r     <= 1'b0;
      m_r         <= '0;
      m2_r        <= '0;
      m3_r        <= '0;
      k_r         <= '0;
      filler_r    <= '0;
      sys_len_r   <= '0;
      first_pos_r <= '0;
      addr_r      <= '0;
      bytes_r     <= '0;
    end else if (i_start) begin
      harq_r    <= (i_job.opcode == OP_TC_DEC);
      turbo_r   <= (i_job.opcode == OP_TC_DEC) || (i_job.opcode == OP_TC_ENC);
      rate3_r   <= i_job.cc_rate;
      m_r       <= i_job.m;
      m2_r      <= K_W'(i_job.m) << 1;
      m3_r      <= K_W'(i_job.m) + (K_W'(i_job.m) << 1);
      k_r       <= i_job.k;
      filler_r  <= i_job.filler;
      sys_len_r <= NCB_W'(i_job.kn) - NCB_W'(i_job.filler);
      if (i_job.opcode == OP_TC_DEC) begin
        first_pos_r <= '0;
        addr_r      <= i_job.harq_addr;
        bytes_r     <= BYTES_W'(i_job.ncb);
      end else begin
        first_pos_r <= i_job.rv_start;
        addr_r      <= i_job.out_addr;
        bytes_r     <= BYTES_W'((32'(i_job.e) + 7) >> 3);
      end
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
    end else if (state_r == OUT_SPLIT) begin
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

  assign in_flight = QCNT_W'(flight_r[0].valid) + QCNT_W'(flight_r[1].valid);
  assign issue = (state_r == OUT_RUN) && walk_active_r && !stop_now &&
      (32'(q_count) + 32'(in_flight) < QDEPTH);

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
    if (state_r == OUT_PLACE) begin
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
    if (stop_now) walk_active_nxt = 1'b0;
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
      for (int r = 0; r < LLR_RAMS; r++) begin
        if (turbo_r) o_buf_req[r].en = walk_par_r ? (r != RAM_SYS) : (r == RAM_SYS);
        else o_buf_req[r].en = (r != RAM_P2) || rate3_r;
        o_buf_req[r].addr = o_buf_req[r].en ? WADDR_W'(walk_addr_r >> LO_W) : '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) flight_r <= '0;
    else if (stop_now) flight_r <= '0;
    else flight_r <= {flight_r[RAM_RD_LAT-2:0], issue_info};
  end

  // value v of the word is output v mod rate of entry v div rate
  always_comb begin
    flight_t f;
    int unsigned ram;
    int unsigned entry;
    f = flight_r[RAM_RD_LAT-1];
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

  assign parity_hit = flight_r[RAM_RD_LAT-1].valid && chunk_err;
  assign q_push = flight_r[RAM_RD_LAT-1].valid && !stop_now;

  wfec_fifo #(
      .WIDTH($bits(chunk_t)),
      .DEPTH(QDEPTH)
  ) u_chunks (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_start || stop_now),
      .i_push (q_push),
      .i_wdata(chunk),
      .i_pop  (q_pop),
      .o_rdata(q_head),
      .o_empty(q_empty),
      .o_full (q_full),
      .o_count(q_count)
  );

  // values above the count stay zero, so a chunk is ored in at the count
  assign reader_done = !walk_active_r && in_flight == '0 && q_empty;
  assign emit_bytes = harq_r ? BYTE_W'(AXI_SW) : BYTE_W'(1);
  assign move = (asm_count_r != '0) && (!beat_valid_r || beat_take) &&
      (asm_count_r == BYTE_W'(AXI_SW) || (reader_done && acc_count_r == '0));
  assign emit_ready = move ? 1'b1 : (32'(asm_count_r) + 32'(emit_bytes) <= AXI_SW);
  assign emit = (state_r == OUT_RUN) && emit_ready &&
      (acc_count_r >= ACC_W'(WORD_ENTRIES) || (reader_done && acc_count_r != '0));
  assign acc_kept = !emit ? acc_count_r :
      (acc_count_r >= ACC_W'(WORD_ENTRIES)) ? acc_count_r - ACC_W'(WORD_ENTRIES) : '0;
  assign q_pop = (state_r == OUT_RUN) && !q_empty && !stop_now && (acc_kept <= ACC_W'(WORD_ENTRIES));

  always_comb begin
    logic [ACC-1:0][LLR_W-1:0] shifted;
    logic [ACC-1:0][LLR_W-1:0] incoming;
    shifted = emit ? (acc_r >> (WORD_ENTRIES * LLR_W)) : acc_r;
    incoming = '0;
    incoming[WORD_ENTRIES-1:0] = q_head.value;
    acc_nxt = shifted;
    acc_count_nxt = acc_kept;
    if (q_pop) begin
      acc_nxt = shifted | (incoming << (32'(acc_kept) * LLR_W));
      acc_count_nxt = acc_kept + ACC_W'(q_head.count);
    end
    if (i_start || stop_now) begin
      acc_nxt = '0;
      acc_count_nxt = '0;
    end
  end

  // octets become bytes: sign-extended llrs for harq, bit 0 of each entry otherwise
  always_comb begin
    logic [7:0] packed_bits;
    logic [BYTE_W-1:0] base;
    asm_nxt = asm_r;
    asm_count_nxt = asm_count_r;
    packed_bits = '0;
    if (move) begin
      asm_nxt = '0;
      asm_count_nxt = '0;
    end
    base = move ? '0 : asm_count_r;
    if (emit) begin
      if (harq_r) begin
        for (int i = 0; i < WORD_ENTRIES; i++) begin
          asm_nxt[i] = {{(8 - LLR_W) {acc_r[i][LLR_W-1]}}, acc_r[i]};
        end
      end else begin
        for (int i = 0; i < WORD_ENTRIES; i++) packed_bits[i] = acc_r[i][0];
        asm_nxt[base[BYTE_W-2:0]] = packed_bits;
      end
      asm_count_nxt = base + emit_bytes;
    end
    if (i_start || stop_now) begin
      asm_nxt = '0;
      asm_count_nxt = '0;
    end
  end

  assign beat_take = beat_valid_r && client_beat_ready && client_busy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_r        <= '0;
      acc_count_r  <= '0;
      asm_r        <= '0;
      asm_count_r  <= '0;
      beat_r       <= '0;
      beat_valid_r <= 1'b0;
    end else begin
      acc_r       <= acc_nxt;
      acc_count_r <= acc_count_nxt;
      asm_r       <= asm_nxt;
      asm_count_r <= asm_count_nxt;
      if (move) begin
        beat_r       <= asm_r;
        beat_valid_r <= 1'b1;
      end else if (beat_take) begin
        beat_valid_r <= 1'b0;
      end
      if (i_start || stop_now) beat_valid_r <= 1'b0;
    end
  end

  // one dma client per job kind
  assign client_req_ready = harq_r ? i_hwr_req_ready : i_out_req_ready;
  assign client_beat_ready = harq_r ? i_hwr_beat_ready : i_out_beat_ready;
  // the output client is shared with the turbo write-back, so its done counts only while ours is out
  assign client_done = client_busy_r && (harq_r ? i_hwr_done : i_out_done);
  assign client_err = harq_r ? i_hwr_err : i_out_err;
  assign client_resp = harq_r ? i_hwr_resp : i_out_resp;
  assign client_id = harq_r ? CLI_HARQ_WR : CLI_OUT;

  wfec_ratedm_client u_client (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_start    (i_start && state_r == OUT_IDLE),
      .i_request  (i_start && state_r == OUT_IDLE),
      .i_stop     (stop_now),
      .i_halt     (state_r == OUT_STOP),
      .o_pending  (req_pending_r),
      .o_busy     (client_busy_r),
      .o_busy_next(client_busy_nxt),
      .o_issued   (issued_r),
      .i_enable   (1'b1),
      .i_addr     (addr_r),
      .i_bytes    (bytes_r),
      .o_req_valid(client_req_valid),
      .o_req      (client_req),
      .i_req_ready(client_req_ready),
      .i_done     (client_done),
      .o_flush    (client_flush)
  );

  always_comb begin
    o_out_req_valid  = 1'b0;
    o_out_req        = '0;
    o_out_beat_valid = 1'b0;
    o_out_beat       = '0;
    o_out_flush      = 1'b0;
    o_hwr_req_valid  = 1'b0;
    o_hwr_req        = '0;
    o_hwr_beat_valid = 1'b0;
    o_hwr_beat       = '0;
    o_hwr_flush      = 1'b0;
    if (harq_r) begin
      o_hwr_req_valid  = client_req_valid;
      o_hwr_req        = client_req;
      o_hwr_beat_valid = beat_valid_r && client_busy_r;
      o_hwr_beat       = o_hwr_beat_valid ? beat_r : '0;
      o_hwr_flush      = client_flush;
    end else begin
      o_out_req_valid  = client_req_valid;
      o_out_req        = client_req;
      o_out_beat_valid = beat_valid_r && client_busy_r;
      o_out_beat       = o_out_beat_valid ? beat_r : '0;
      o_out_flush      = client_flush;
    end
  end

  assign stop_now = (state_r != OUT_IDLE) && (state_r != OUT_STOP) &&
      (i_flush || parity_hit || (client_done && client_err));

  // step sequence
  always_comb begin
    state_nxt      = state_r;
    err_nxt        = err_r;
    err_detail_nxt = err_detail_r;
    harq_wr_nxt    = harq_wr_r;
    done_nxt       = 1'b0;

    if (client_done) begin
      if (client_err && (err_r == ERR_NONE || err_r == ERR_BUS)) begin
        err_nxt        = ERR_BUS;
        err_detail_nxt = {2'b00, client_resp, client_id};
      end
    end

    unique case (state_r)
      OUT_IDLE: begin
        if (i_start) begin
          state_nxt      = OUT_SPLIT;
          err_nxt        = ERR_NONE;
          err_detail_nxt = '0;
          harq_wr_nxt    = HARQ_NONE;
        end
      end
      OUT_SPLIT: state_nxt = OUT_PLACE;
      OUT_PLACE: state_nxt = OUT_RUN;
      OUT_RUN: begin
        if (reader_done && acc_count_r == '0 && asm_count_r == '0 && !beat_valid_r &&
            !req_pending_r) begin
          state_nxt = OUT_WAIT;
        end
      end
      OUT_WAIT: begin
        if (!client_busy_nxt) begin
          state_nxt = OUT_IDLE;
          done_nxt  = 1'b1;
          if (harq_r) harq_wr_nxt = HARQ_FULL;
        end
      end
      OUT_STOP: begin
        if (!client_busy_nxt) begin
          state_nxt = OUT_IDLE;
          done_nxt  = 1'b1;
          if (harq_r && issued_r) harq_wr_nxt = HARQ_PARTIAL;
        end
      end
      default:   state_nxt = OUT_IDLE;
    endcase

    if (stop_now) begin
      state_nxt = OUT_STOP;
      done_nxt  = 1'b0;
      if (err_r == ERR_NONE && !i_flush && parity_hit) begin
        err_nxt        = ERR_PARITY;
        err_detail_nxt = 8'(GRP_LLR_SYS) + 8'(chunk_ram);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= OUT_IDLE;
      err_r        <= ERR_NONE;
      err_detail_r <= '0;
      harq_wr_r    <= HARQ_NONE;
      done_r       <= 1'b0;
    end else begin
      state_r      <= state_nxt;
      err_r        <= err_nxt;
      err_detail_r <= err_detail_nxt;
      harq_wr_r    <= harq_wr_nxt;
      done_r       <= done_nxt;
    end
  end

  assign o_done = done_r;
  always_comb begin
    o_result = '0;
    o_result.err = err_r;
    o_result.err_detail = err_detail_r;
    o_result.harq_wr = harq_wr_r;
  end

  logic unused_bits;
  assign unused_bits = ^{i_job, third[10:0], q_full};

`ifndef SYNTHESIS
  logic [BYTES_W:0] beats_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) beats_r <= '0;
    else if (beat_take) beats_r <= beats_r + (BYTES_W + 1)'(1);
  end

  wfec_ratedm_out_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == OUT_IDLE);

  wfec_ratedm_out_acc_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(acc_count_r) <= ACC);

  wfec_ratedm_out_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) q_push |-> !q_full || q_pop);

  wfec_ratedm_out_chunk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue |-> count != '0 && 32'(issue_info.first) + 32'(count) <= 32'(rate) * WORD_ENTRIES);

  // every beat of the request is sent before the job ends
  wfec_ratedm_out_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == OUT_RUN && state_nxt == OUT_WAIT) |->
      32'(beats_r) == (32'(bytes_r) + AXI_SW - 1) / AXI_SW);
`endif

endmodule

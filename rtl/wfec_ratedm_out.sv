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
    input  logic                  i_out_parity,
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
    input  logic                  i_hwr_parity,
    input  logic                  i_hwr_burst,
    output logic                  o_hwr_flush,

    // llr buffer, load side on the write-back half
    output llr_load_req_t o_buf_req,
    input  llr_port_rsp_t i_buf_rsp
);

  localparam int unsigned LO_W = $clog2(WORD_ENTRIES);
  localparam int unsigned CNT_W = LO_W + 1;
  localparam int unsigned ACC = 2 * WORD_ENTRIES;
  localparam int unsigned ACC_W = $clog2(ACC + 1);
  localparam int unsigned BYTE_W = $clog2(AXI_SW + 1);

  rdm_out_state_e state_r, state_nxt;

  // job constants
  logic harq_r;
  logic [AXI_AW-1:0] addr_r;
  logic [BYTES_W-1:0] bytes_r;

  // reader
  logic [WORD_ENTRIES-1:0][LLR_W-1:0] head_value;
  logic [CNT_W-1:0] head_count;
  logic q_empty;
  logic q_pop;
  logic [1:0] chunk_ram;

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
  logic client_parity;
  logic [1:0] client_resp;
  logic client_flush;
  dma_client_e client_id;

  // errors and result
  logic stop_now;
  logic parity_hit;
  err_code_e err_r, err_nxt;
  logic [7:0] err_detail_r, err_detail_nxt;
  harq_wr_e harq_wr_r, harq_wr_nxt;
  logic harq_burst_r, harq_burst_nxt;
  logic done_r, done_nxt;

  // job start, harq write-back covers the whole buffer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      harq_r  <= 1'b0;
      addr_r  <= '0;
      bytes_r <= '0;
    end else if (i_start) begin
      harq_r <= (i_job.opcode == OP_TC_DEC);
      if (i_job.opcode == OP_TC_DEC) begin
        addr_r  <= i_job.harq_addr;
        bytes_r <= BYTES_W'(i_job.ncb);
      end else begin
        addr_r  <= i_job.out_addr;
        bytes_r <= BYTES_W'((32'(i_job.e) + 7) >> 3);
      end
    end
  end

  wfec_ratedm_read u_read (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (i_start),
      .i_job       (i_job),
      .i_split     (state_r == OUT_SPLIT),
      .i_place     (state_r == OUT_PLACE),
      .i_run       (state_r == OUT_RUN),
      .i_stop      (stop_now),
      .o_head_value(head_value),
      .o_head_count(head_count),
      .o_empty     (q_empty),
      .i_pop       (q_pop),
      .o_done      (reader_done),
      .o_parity_hit(parity_hit),
      .o_parity_ram(chunk_ram),
      .o_buf_req   (o_buf_req),
      .i_buf_rsp   (i_buf_rsp)
  );

  // values above the count stay zero, so a chunk is ored in at the count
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
    incoming[WORD_ENTRIES-1:0] = head_value;
    acc_nxt = shifted;
    acc_count_nxt = acc_kept;
    if (q_pop) begin
      acc_nxt = shifted | (incoming << (32'(acc_kept) * LLR_W));
      acc_count_nxt = acc_kept + ACC_W'(head_count);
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
  assign client_parity = harq_r ? i_hwr_parity : i_out_parity;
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
      (i_flush || parity_hit || (client_done && (client_err || client_parity)));

  // step sequence
  always_comb begin
    state_nxt      = state_r;
    err_nxt        = err_r;
    err_detail_nxt = err_detail_r;
    harq_wr_nxt    = harq_wr_r;
    done_nxt       = 1'b0;

    if (client_done) begin
      if (client_parity && (err_r == ERR_NONE || err_r == ERR_BUS)) begin
        err_nxt        = ERR_PARITY;
        err_detail_nxt = 8'(GRP_DMA_WR);
      end else if (client_err && (err_r == ERR_NONE || err_r == ERR_BUS)) begin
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
          if (harq_r && harq_burst_r) harq_wr_nxt = HARQ_PARTIAL;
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
      harq_burst_r <= 1'b0;
      done_r       <= 1'b0;
    end else begin
      state_r      <= state_nxt;
      err_r        <= err_nxt;
      err_detail_r <= err_detail_nxt;
      harq_wr_r    <= harq_wr_nxt;
      harq_burst_r <= harq_burst_nxt;
      done_r       <= done_nxt;
    end
  end

  // a burst taken by the address channel reaches AW even if the job stops, so the harq buffer
  // counts as written from the first one on
  assign harq_burst_nxt = !i_start && (harq_burst_r || (harq_r && client_busy_r && i_hwr_burst));

  assign o_done = done_r;
  always_comb begin
    o_result = '0;
    o_result.err = err_r;
    o_result.err_detail = err_detail_r;
    o_result.harq_wr = harq_wr_r;
  end

  logic unused_bits;
  assign unused_bits = ^{i_job, issued_r};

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

  // every beat of the request is sent before the job ends
  wfec_ratedm_out_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == OUT_RUN && state_nxt == OUT_WAIT) |->
      32'(beats_r) == (32'(bytes_r) + AXI_SW - 1) / AXI_SW);

  // a harq write-back stopped before its first burst leaves the buffer untouched
  wfec_ratedm_out_cov_harq_none :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == OUT_STOP && state_nxt == OUT_IDLE && harq_r && !harq_burst_r);

  // a harq burst comes only while the harq request is out
  wfec_ratedm_out_harq_burst_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_hwr_burst |-> harq_r && client_busy_r);
`endif

endmodule

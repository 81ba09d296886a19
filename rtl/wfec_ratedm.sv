module wfec_ratedm
  import wfec_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // load step
    input  logic          i_start,
    input  job_t          i_job,
    input  logic          i_flush,
    output logic          o_done,
    output stage_result_t o_result,

    // write-back step: harq write-back and encoder output
    input  logic          i_wb_start,
    input  job_t          i_wb_job,
    input  logic          i_wb_flush,
    output logic          o_wb_done,
    output stage_result_t o_wb_result,

    // load stream
    output logic               o_load_req_valid,
    output dma_req_t           o_load_req,
    output logic               o_load_raw,
    input  logic               i_load_req_ready,
    input  logic               i_load_beat_valid,
    input  dma_rd_beat_t       i_load_beat,
    output logic               o_load_beat_ready,
    input  logic               i_load_done,
    input  logic               i_load_err,
    input  logic         [1:0] i_load_resp,
    output logic               o_load_flush,

    // harq read stream
    output logic               o_hrd_req_valid,
    output dma_req_t           o_hrd_req,
    input  logic               i_hrd_req_ready,
    input  logic               i_hrd_beat_valid,
    input  dma_rd_beat_t       i_hrd_beat,
    output logic               o_hrd_beat_ready,
    input  logic               i_hrd_done,
    input  logic               i_hrd_err,
    input  logic         [1:0] i_hrd_resp,
    output logic               o_hrd_flush,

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
    output logic                  o_out_flush,

    // harq write stream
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

    // llr buffer, load side
    output llr_load_req_t o_buf_req,
    output logic          o_buf_cancel,
    input  llr_port_rsp_t i_buf_rsp
);

  localparam int unsigned SLOTS = AXI_DW / 8;
  localparam int unsigned REM_W = E_W + 1;
  localparam int unsigned FILL_WORDS = 4;

  rdm_state_e state_r, state_nxt;

  // job constants
  logic [NCB_W-1:0] ncb_r;
  logic [4:0] filler_r;
  logic [AXI_AW-1:0] src_addr_r;
  logic [E_W-1:0] e_r;
  logic [AXI_AW-1:0] harq_addr_r;
  logic [BYTES_W-1:0] load_bytes_r;
  logic raw_r;

  // beat skid buffers
  logic load_beat_valid;
  logic load_beat_valid_nxt;
  dma_rd_beat_t load_beat;
  logic load_beat_ready;
  logic hrd_beat_valid;
  logic hrd_beat_valid_nxt;
  dma_rd_beat_t hrd_beat;
  logic hrd_beat_ready;

  // client dones held behind their beats
  logic load_held_r, load_held_nxt;
  logic load_held_err_r;
  logic [1:0] load_held_resp_r;
  logic load_done;
  logic load_done_err;
  logic [1:0] load_done_resp;
  logic hrd_held_r, hrd_held_nxt;
  logic hrd_held_err_r;
  logic [1:0] hrd_held_resp_r;
  logic hrd_done;
  logic hrd_done_err;
  logic [1:0] hrd_done_resp;

  // harq combining runs a first pass over the stored values from position 0
  logic harq_pass_r, harq_pass_nxt;
  logic pass_end;
  logic hrd_pending_r;
  logic hrd_busy_r, hrd_busy_nxt;
  logic src_valid;
  logic [AXI_DW-1:0] src_data;
  logic src_err;
  logic src_parity;
  logic [SLOTS-1:0][LLR_W-1:0] src_value;

  // encoder bits
  logic raw_done;
  logic raw_ready;
  logic raw_beat_err;
  llr_lane_req_t raw_req;
  llr_load_req_t wb_buf_req;

  function automatic logic raw_job(input opcode_e opcode);
    return (opcode == OP_TC_ENC) || (opcode == OP_CC_ENC);
  endfunction

  function automatic logic harq_load(input opcode_e opcode, input logic harq_en,
                                     input logic harq_first);
    return (opcode == OP_TC_DEC) && harq_en && !harq_first;
  endfunction

  // dma request and error state
  logic req_pending_r;
  logic load_busy_r, load_busy_nxt;
  logic job_start;
  logic harq_start;
  logic load_issued;
  logic hrd_issued;
  logic load_request;
  logic hrd_request;
  logic load_enable;
  logic hrd_enable;
  err_code_e err_r, err_nxt;
  logic [7:0] err_detail_r, err_detail_nxt;
  logic done_r, done_nxt;
  logic parity_hit;
  logic [1:0] parity_ram;
  logic stop_now;

  logic [NCB_W-1:0] first_pos;
  logic trk_ready;
  logic [SLOTS-1:0][1:0] trk_ram;
  logic [SLOTS-1:0][1:0] trk_lane;
  logic [SLOTS-1:0][ADDR_W-1:0] trk_addr;
  logic [1:0] fill_word_r;
  logic fill_active_r;
  logic fill_cycle;

  // stream counters
  logic signed [REM_W-1:0] rem_e_r, rem_e_nxt;
  logic signed [REM_W-1:0] rem_n_r, rem_n_nxt;
  logic gen_more;
  logic gen_beat;
  logic gen_valid;
  logic take;
  logic beat_err;
  logic [SLOTS-1:0] slot_beat;
  logic [SLOTS-1:0] slot_first;

  // group register and combining buffers
  logic grp_valid_nxt;
  logic grp_can_load;
  logic [LLR_RAMS-1:0] wcb_buf_valid;
  logic [LLR_RAMS-1:0] wcb_idle;
  llr_load_req_t wcb_req;

  // job start
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ncb_r        <= '0;
      filler_r     <= '0;
      src_addr_r   <= '0;
      e_r          <= '0;
      harq_addr_r  <= '0;
      load_bytes_r <= '0;
      raw_r        <= 1'b0;
    end else if (i_start) begin
      ncb_r       <= i_job.ncb;
      filler_r    <= i_job.filler;
      src_addr_r  <= i_job.src_addr;
      e_r         <= i_job.e;
      harq_addr_r <= i_job.harq_addr;
      raw_r       <= raw_job(i_job.opcode);
      if (raw_job(i_job.opcode)) begin
        load_bytes_r <= BYTES_W'((32'(i_job.k) + 7) >> 3);
      end else begin
        load_bytes_r <= BYTES_W'(i_job.e);
      end
    end
  end

  // position trackers, slot i holds llr 8n + i
  assign first_pos = harq_load(i_job.opcode, i_job.harq_en, i_job.harq_first) ? '0 : i_job.rv_start;

  wfec_ratedm_trk #(
      .SLOTS(SLOTS)
  ) u_trk (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_start    (i_start),
      .i_job      (i_job),
      .i_first_pos(first_pos),
      .i_ncb      (ncb_r),
      .i_filler   (filler_r),
      .i_init     (state_r == RDM_INIT),
      .i_pass_end (pass_end),
      .i_take     (take),
      .o_ready    (trk_ready),
      .o_ram      (trk_ram),
      .o_lane     (trk_lane),
      .o_addr     (trk_addr)
  );

  // The beat readies leave from the skid buffers' flops. A beat taken by a skid buffer belongs to
  // the job in progress, so RDM_STOP drains both and ends only once they are empty.
  wfec_skid #(
      .WIDTH($bits(dma_rd_beat_t))
  ) u_load_skid (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (i_load_beat_valid),
      .i_data      (i_load_beat),
      .o_ready     (o_load_beat_ready),
      .o_valid     (load_beat_valid),
      .o_data      (load_beat),
      .i_ready     (load_beat_ready),
      .o_valid_next(load_beat_valid_nxt)
  );

  wfec_skid #(
      .WIDTH($bits(dma_rd_beat_t))
  ) u_hrd_skid (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (i_hrd_beat_valid),
      .i_data      (i_hrd_beat),
      .o_ready     (o_hrd_beat_ready),
      .o_valid     (hrd_beat_valid),
      .o_data      (hrd_beat),
      .i_ready     (hrd_beat_ready),
      .o_valid_next(hrd_beat_valid_nxt)
  );

  // A done can arrive while beats of its request still wait in the skid buffer. It is held with
  // its response until the skid buffer is empty, so an error on an earlier beat is seen first.
  assign load_held_nxt = (load_held_r || i_load_done) && load_beat_valid;
  assign hrd_held_nxt  = (hrd_held_r || i_hrd_done) && hrd_beat_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_held_r <= 1'b0;
      hrd_held_r  <= 1'b0;
    end else begin
      load_held_r <= load_held_nxt;
      hrd_held_r  <= hrd_held_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_load_done) begin
      load_held_err_r  <= i_load_err;
      load_held_resp_r <= i_load_resp;
    end
    if (i_hrd_done) begin
      hrd_held_err_r  <= i_hrd_err;
      hrd_held_resp_r <= i_hrd_resp;
    end
  end

  assign load_done = (load_held_r || i_load_done) && !load_beat_valid;
  assign load_done_err = load_held_r ? load_held_err_r : i_load_err;
  assign load_done_resp = load_held_r ? load_held_resp_r : i_load_resp;
  assign hrd_done = (hrd_held_r || i_hrd_done) && !hrd_beat_valid;
  assign hrd_done_err = hrd_held_r ? hrd_held_err_r : i_hrd_err;
  assign hrd_done_resp = hrd_held_r ? hrd_held_resp_r : i_hrd_resp;

  // beats come from the harq buffer in the first pass, then from the source
  assign src_valid = harq_pass_r ? hrd_beat_valid : load_beat_valid;
  always_comb begin
    if (harq_pass_r) begin
      src_data   = hrd_beat.data;
      src_err    = hrd_beat.err;
      src_parity = hrd_beat.parity;
    end else begin
      src_data   = load_beat.data;
      src_err    = load_beat.err;
      src_parity = load_beat.parity;
    end
  end

  // a stored -32 is read as -31, as for a received llr
  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      src_value[i] = src_data[8*i+:LLR_W];
      if (harq_pass_r && src_value[i] == {1'b1, {(LLR_W - 1) {1'b0}}}) begin
        src_value[i] = -LLR_MAX;
      end
    end
  end

  // groups of eight llrs, past e the group pads with zeros up to ncb
  assign gen_more = (rem_e_r > 0) || (rem_n_r > 0);
  assign gen_beat = slot_beat[0];
  assign gen_valid = (state_r == RDM_STREAM) && gen_more && (!gen_beat || src_valid);
  assign beat_err = gen_beat && src_err;
  // a group taken in the cycle of a stop is dropped by the group register, and the trackers and
  // counters start again with the next job, so the stop stays off this wide enable
  assign take = gen_valid && grp_can_load && !beat_err;

  always_comb begin
    rem_e_nxt = rem_e_r;
    rem_n_nxt = rem_n_r;
    if (take) begin
      rem_e_nxt = rem_e_r - REM_W'(SLOTS);
      rem_n_nxt = rem_n_r - REM_W'(SLOTS);
    end
    // every position already holds its stored value, so the second pass only adds
    if (pass_end) begin
      rem_e_nxt = REM_W'(e_r);
      rem_n_nxt = '0;
    end
    if (i_start) begin
      rem_e_nxt = harq_load(i_job.opcode, i_job.harq_en, i_job.harq_first) ? REM_W'(i_job.ncb) :
          REM_W'(i_job.e);
      rem_n_nxt = REM_W'(i_job.ncb);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rem_e_r <= '0;
      rem_n_r <= '0;
    end else begin
      rem_e_r <= rem_e_nxt;
      rem_n_r <= rem_n_nxt;
    end
  end

  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      slot_beat[i]  = rem_e_r > $signed(REM_W'(i));
      slot_first[i] = rem_n_r > $signed(REM_W'(i));
    end
  end

  wfec_ratedm_grp #(
      .SLOTS(SLOTS)
  ) u_grp (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_clear     (i_start),
      .i_stop      (stop_now || state_r == RDM_STOP),
      .i_port_stop (state_r == RDM_STOP),
      .i_flush_buf (state_r == RDM_FLUSH),
      .i_take      (take),
      .i_slot_beat (slot_beat),
      .i_slot_first(slot_first),
      .i_ram       (trk_ram),
      .i_lane      (trk_lane),
      .i_addr      (trk_addr),
      .i_value     (src_value),
      .o_valid_next(grp_valid_nxt),
      .o_can_load  (grp_can_load),
      .o_buf_valid (wcb_buf_valid),
      .o_idle      (wcb_idle),
      .o_req       (wcb_req),
      .i_rsp       (i_buf_rsp),
      .o_parity_hit(parity_hit),
      .o_parity_ram(parity_ram)
  );

  // filler bits of lane 0 get +31 while the trackers start
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_word_r   <= '0;
      fill_active_r <= 1'b0;
    end else if (i_start) begin
      fill_word_r   <= '0;
      fill_active_r <= (i_job.opcode != OP_CC_DEC) && (i_job.filler != '0);
    end else if (fill_active_r) begin
      fill_word_r <= fill_word_r + 2'd1;
      if (fill_word_r == 2'(FILL_WORDS - 1) ||
          {fill_word_r + 2'd1, 3'd0} >= filler_r || state_r != RDM_INIT) begin
        fill_active_r <= 1'b0;
      end
    end
  end

  always_comb begin
    o_buf_req = wcb_req | wb_buf_req;
    if (state_r == RDM_RAW) o_buf_req[RAM_SYS] = raw_req;
    if (fill_cycle) begin
      o_buf_req[RAM_SYS].en   = 1'b1;
      o_buf_req[RAM_SYS].we   = 1'b1;
      o_buf_req[RAM_SYS].addr = WADDR_W'(fill_word_r);
      o_buf_req[RAM_SYS].lane = 2'd0;
      for (int x = 0; x < WORD_ENTRIES; x++) begin
        o_buf_req[RAM_SYS].wmask[x] = ({fill_word_r, 3'(x)} < filler_r);
        o_buf_req[RAM_SYS].wdata[x] = LLR_MAX;
      end
    end
  end

  // The combining buffers and the raw bits make their requests without the stop of the same
  // cycle, which comes from the parity checks of the responses; the buffer withdraws those
  // requests instead. The filler writes run only while both are idle and are not withdrawn.
  assign fill_cycle = fill_active_r && state_r == RDM_INIT;
  assign o_buf_cancel = stop_now && !fill_cycle;

  assign raw_beat_err = (state_r == RDM_RAW) && raw_ready && load_beat_valid && load_beat.err;
  assign stop_now = (state_r != RDM_IDLE && state_r != RDM_STOP) &&
      (i_flush || parity_hit || beat_err && gen_valid || raw_beat_err ||
       (load_done && load_done_err) || (hrd_done && hrd_done_err));
  // The end of the harq pass is formed without the stop: a stop in the same cycle decides the
  // state, drops the load request of the second pass and leaves nothing else that is read.
  assign pass_end = (state_r == RDM_STREAM) && harq_pass_r && !gen_more && !grp_valid_nxt;

  // step sequence
  always_comb begin
    state_nxt      = state_r;
    harq_pass_nxt  = harq_pass_r;
    err_nxt        = err_r;
    err_detail_nxt = err_detail_r;
    done_nxt       = 1'b0;

    if (load_done && load_done_err &&
        (err_r == ERR_NONE || err_r == ERR_BUS && err_detail_r[3:0] == CLI_LOAD)) begin
      err_nxt        = ERR_BUS;
      err_detail_nxt = {2'b00, load_done_resp, CLI_LOAD};
    end
    if (hrd_done && hrd_done_err &&
        (err_r == ERR_NONE || err_r == ERR_BUS && err_detail_r[3:0] == CLI_HARQ_RD)) begin
      err_nxt        = ERR_BUS;
      err_detail_nxt = {2'b00, hrd_done_resp, CLI_HARQ_RD};
    end

    case (state_r)
      RDM_IDLE: begin
        if (i_start) begin
          state_nxt      = raw_job(i_job.opcode) ? RDM_RAW : RDM_INIT;
          harq_pass_nxt  = harq_load(i_job.opcode, i_job.harq_en, i_job.harq_first);
          err_nxt        = ERR_NONE;
          err_detail_nxt = '0;
        end
      end
      RDM_INIT: begin
        if (trk_ready && !fill_active_r) begin
          state_nxt = RDM_STREAM;
        end
      end
      RDM_STREAM: begin
        if (pass_end) begin
          state_nxt     = RDM_INIT;
          harq_pass_nxt = 1'b0;
        end else if (!gen_more && !grp_valid_nxt) begin
          state_nxt = RDM_FLUSH;
        end
      end
      RDM_RAW: begin
        if (raw_done) state_nxt = RDM_DRAIN;
      end
      RDM_FLUSH: begin
        if (wcb_buf_valid == '0) state_nxt = RDM_DRAIN;
      end
      RDM_DRAIN: begin
        if (&wcb_idle && !load_busy_r && !req_pending_r && !hrd_busy_r && !hrd_pending_r) begin
          state_nxt = RDM_IDLE;
          done_nxt  = 1'b1;
        end
      end
      RDM_STOP: begin
        if (!load_busy_nxt && !hrd_busy_nxt && !load_beat_valid_nxt && !hrd_beat_valid_nxt) begin
          state_nxt = RDM_IDLE;
          done_nxt  = 1'b1;
        end
      end
      default: state_nxt = RDM_IDLE;
    endcase

    // a stop in the last cycle of the drain drops its done, and RDM_STOP gives the one done
    if (stop_now) begin
      state_nxt = RDM_STOP;
      done_nxt  = 1'b0;
      if (err_r == ERR_NONE && !i_flush) begin
        if (parity_hit) begin
          err_nxt        = ERR_PARITY;
          err_detail_nxt = 8'(GRP_LLR_SYS) + 8'(parity_ram);
        end else if ((beat_err && gen_valid || raw_beat_err) && !(load_done && load_done_err) &&
                     !(hrd_done && hrd_done_err)) begin
          if (src_parity) begin
            err_nxt        = ERR_PARITY;
            err_detail_nxt = 8'(GRP_DMA);
          end else begin
            err_nxt        = ERR_BUS;
            err_detail_nxt = {4'd0, harq_pass_r ? CLI_HARQ_RD : CLI_LOAD};
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= RDM_IDLE;
      harq_pass_r  <= 1'b0;
      err_r        <= ERR_NONE;
      err_detail_r <= '0;
      done_r       <= 1'b0;
    end else begin
      state_r      <= state_nxt;
      harq_pass_r  <= harq_pass_nxt;
      err_r        <= err_nxt;
      err_detail_r <= err_detail_nxt;
      done_r       <= done_nxt;
    end
  end

  // dma clients, the load again for the second harq pass
  assign job_start = i_start && state_r == RDM_IDLE;
  assign harq_start = harq_load(i_job.opcode, i_job.harq_en, i_job.harq_first);
  assign load_request = job_start && !harq_start || pass_end;
  assign hrd_request = job_start && harq_start;
  assign load_enable = (state_r == RDM_INIT || state_r == RDM_STREAM || state_r == RDM_RAW);
  assign hrd_enable = (state_r == RDM_INIT || state_r == RDM_STREAM);

  // A held done keeps the stop from flushing its client. The DMA has already ended that request
  // and would answer a flush with a second done.

  wfec_ratedm_client u_load (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_start    (job_start),
      .i_request  (load_request),
      .i_stop     (stop_now),
      .i_halt     (state_r == RDM_STOP && !load_held_r),
      .o_pending  (req_pending_r),
      .o_busy     (load_busy_r),
      .o_busy_next(load_busy_nxt),
      .o_issued   (load_issued),
      .i_enable   (load_enable),
      .i_addr     (src_addr_r),
      .i_bytes    (load_bytes_r),
      .o_req_valid(o_load_req_valid),
      .o_req      (o_load_req),
      .i_req_ready(i_load_req_ready),
      .i_done     (load_done),
      .o_flush    (o_load_flush)
  );

  wfec_ratedm_client u_hrd (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_start    (job_start),
      .i_request  (hrd_request),
      .i_stop     (stop_now),
      .i_halt     (state_r == RDM_STOP && !hrd_held_r),
      .o_pending  (hrd_pending_r),
      .o_busy     (hrd_busy_r),
      .o_busy_next(hrd_busy_nxt),
      .o_issued   (hrd_issued),
      .i_enable   (hrd_enable),
      .i_addr     (harq_addr_r),
      .i_bytes    (BYTES_W'(ncb_r)),
      .o_req_valid(o_hrd_req_valid),
      .o_req      (o_hrd_req),
      .i_req_ready(i_hrd_req_ready),
      .i_done     (hrd_done),
      .o_flush    (o_hrd_flush)
  );

  assign o_load_raw = o_load_req_valid && raw_r;
  // a stop empties both skid buffers, also one still holding a beat after its client's done
  assign load_beat_ready = (state_r == RDM_STOP) || ((state_r == RDM_RAW) && raw_ready) ||
      ((state_r == RDM_STREAM) && !harq_pass_r && gen_beat && grp_can_load);
  assign hrd_beat_ready = (state_r == RDM_STOP) ||
      ((state_r == RDM_STREAM) && harq_pass_r && gen_beat && grp_can_load);

  // information bits for the encoders
  wfec_ratedm_raw u_raw (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (i_start && raw_job(i_job.opcode)),
      .i_turbo     (i_job.opcode == OP_TC_ENC),
      .i_filler    (i_job.filler),
      .i_m         (i_job.m),
      .i_k         (i_job.k),
      .i_stop      (stop_now || state_r != RDM_RAW),
      .o_done      (raw_done),
      .i_beat_valid(load_beat_valid),
      .i_beat      (load_beat.data),
      .o_beat_ready(raw_ready),
      .o_req       (raw_req)
  );

  assign o_done = done_r;
  always_comb begin
    o_result = '0;
    o_result.err = err_r;
    o_result.err_detail = err_detail_r;
    o_result.harq_wr = HARQ_NONE;
  end

  // coded bits and harq values leave through the write-back engine
  wfec_ratedm_out u_out (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_start         (i_wb_start),
      .i_job           (i_wb_job),
      .i_flush         (i_wb_flush),
      .o_done          (o_wb_done),
      .o_result        (o_wb_result),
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
      .o_out_flush     (o_out_flush),
      .o_hwr_req_valid (o_hwr_req_valid),
      .o_hwr_req       (o_hwr_req),
      .i_hwr_req_ready (i_hwr_req_ready),
      .o_hwr_beat_valid(o_hwr_beat_valid),
      .o_hwr_beat      (o_hwr_beat),
      .i_hwr_beat_ready(i_hwr_beat_ready),
      .i_hwr_done      (i_hwr_done),
      .i_hwr_err       (i_hwr_err),
      .i_hwr_resp      (i_hwr_resp),
      .i_hwr_parity    (i_hwr_parity),
      .i_hwr_burst     (i_hwr_burst),
      .o_hwr_flush     (o_hwr_flush),
      .o_buf_req       (wb_buf_req),
      .i_buf_rsp       (i_buf_rsp)
  );

  logic unused_inputs;
  assign unused_inputs = ^{i_job, load_beat, hrd_beat, load_issued, hrd_issued};

`ifndef SYNTHESIS
  wfec_ratedm_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == RDM_IDLE);

  wfec_ratedm_flush_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flush |-> state_r != RDM_IDLE || done_r);

  // load and write-back never share the buffer port
  wfec_ratedm_port_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (wb_buf_req[RAM_SYS].en || wb_buf_req[RAM_P1].en || wb_buf_req[RAM_P2].en) |->
      (state_r == RDM_IDLE));

  // nothing is left queued for the load port once the step is done
  wfec_ratedm_done_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |-> &wcb_idle);

  // the filler writes are never withdrawn, so nothing else may write in their cycles
  wfec_ratedm_fill_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fill_cycle |-> (wcb_req == '0) && !raw_req.en);

  // a parity error of a combining buffer's read withdraws its write-back
  wfec_ratedm_parity_cancel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      parity_hit |-> o_buf_cancel || state_r == RDM_STOP);

  // the raw bits write only in their state, where the stop withdraws them
  wfec_ratedm_raw_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) raw_req.en |-> state_r == RDM_RAW);

  // nothing of an earlier job is held between jobs
  wfec_ratedm_idle_no_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == RDM_IDLE) |-> !load_beat_valid && !hrd_beat_valid);

  // beats are taken only while their client has a request out
  wfec_ratedm_load_beat_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_load_beat_valid && o_load_beat_ready |-> load_busy_r);
  wfec_ratedm_hrd_beat_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_hrd_beat_valid && o_hrd_beat_ready |-> hrd_busy_r);

  // a done is held only behind a beat of its own request, and never past the job
  wfec_ratedm_load_held_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load_held_r |-> $past(load_beat_valid));
  wfec_ratedm_hrd_held_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hrd_held_r |-> $past(hrd_beat_valid));
  wfec_ratedm_load_held_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      load_held_r |-> load_busy_r && !i_load_done);
  wfec_ratedm_hrd_held_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      hrd_held_r |-> hrd_busy_r && !i_hrd_done);
  wfec_ratedm_idle_no_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == RDM_IDLE) |-> !load_held_r && !hrd_held_r);

  // rmw passes need a circular buffer longer than the ram pipelines
  wfec_ratedm_ncb_floor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == RDM_STREAM) |-> (ncb_r >= NCB_W'(64)));

  // harq attempts, and a harq job whose load ends in an error, so its write-back never starts
  logic cov_harq_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) cov_harq_r <= 1'b0;
    else if (i_start) cov_harq_r <= i_job.opcode == OP_TC_DEC && i_job.harq_en;
  end

  wfec_ratedm_cov_harq_first :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start && i_job.opcode == OP_TC_DEC && i_job.harq_en && i_job.harq_first);
  wfec_ratedm_cov_harq_combine :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_start && harq_start);
  wfec_ratedm_cov_harq_err :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      done_r && err_r != ERR_NONE && cov_harq_r);

  // e against ncb, decoding jobs
  logic cov_decode;
  assign cov_decode = i_start && !raw_job(i_job.opcode);

  wfec_ratedm_cov_e_below_ncb :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cov_decode && i_job.e < E_W'(i_job.ncb));
  wfec_ratedm_cov_e_at_ncb :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cov_decode && i_job.e == E_W'(i_job.ncb));
  wfec_ratedm_cov_e_above_ncb :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cov_decode && i_job.e > E_W'(i_job.ncb));

  // filler positions written with +31
  wfec_ratedm_cov_filler :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) fill_active_r && state_r == RDM_INIT);
`endif

endmodule

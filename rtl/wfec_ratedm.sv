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
    output logic                  o_hwr_flush,

    // llr buffer, load side
    output llr_port_req_t o_buf_req,
    input  llr_port_rsp_t i_buf_rsp
);

  localparam int unsigned SLOTS = AXI_DW / 8;
  localparam int unsigned KEY_W = 1 + 2 + WADDR_W;
  localparam int unsigned REM_W = E_W + 1;
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned FILL_WORDS = 4;
  localparam logic [1:0] SEL_SYS = 2'(RAM_SYS);
  localparam logic [1:0] SEL_P1 = 2'(RAM_P1);
  localparam logic [1:0] SEL_P2 = 2'(RAM_P2);
  localparam logic [10:0] THIRD_SCALE = 11'd683;

  rdm_state_e state_r, state_nxt;

  // job constants
  logic conv_r;
  logic rate3_r;
  logic [NCB_W-1:0] ncb_r;
  logic [NCB_W-1:0] sys_len_r;
  logic [4:0] filler_r;
  logic [ADDR_W-1:0] m_r;
  logic [AXI_AW-1:0] src_addr_r;
  logic [E_W-1:0] e_r;
  logic [K_W-1:0] m2_r;
  logic [K_W-1:0] m3_r;
  logic [NCB_W-1:0] rv_start_r;
  logic [AXI_AW-1:0] harq_addr_r;
  logic [BYTES_W-1:0] load_bytes_r;
  logic raw_r;

  // harq combining runs a first pass over the stored values from position 0
  logic harq_pass_r, harq_pass_nxt;
  logic pass_end;
  logic hrd_pending_r, hrd_pending_nxt;
  logic hrd_busy_r, hrd_busy_nxt;
  logic hrd_flush_sent_r, hrd_flush_sent_nxt;
  logic src_valid;
  logic [AXI_DW-1:0] src_data;
  logic src_err;
  logic [SLOTS-1:0][LLR_W-1:0] src_value;

  // encoder bits
  logic raw_done;
  logic raw_ready;
  logic raw_beat_err;
  llr_req_t raw_req;
  llr_port_req_t wb_buf_req;

  function automatic logic raw_job(input opcode_e opcode);
    return (opcode == OP_TC_ENC) || (opcode == OP_CC_ENC);
  endfunction

  function automatic logic harq_load(input opcode_e opcode, input logic harq_en,
                                     input logic harq_first);
    return (opcode == OP_TC_DEC) && harq_en && !harq_first;
  endfunction

  // dma request and error state
  logic req_pending_r, req_pending_nxt;
  logic load_busy_r, load_busy_nxt;
  logic flush_sent_r, flush_sent_nxt;
  err_code_e err_r, err_nxt;
  logic [7:0] err_detail_r, err_detail_nxt;
  logic done_r, done_nxt;
  logic parity_hit;
  logic [1:0] parity_ram;
  logic stop_now;

  // position trackers, slot i holds llr 8n + i
  logic [SLOTS-1:0][NCB_W-1:0] trk_pos_r, trk_pos_nxt;
  logic [SLOTS-1:0][1:0] trk_ram_r, trk_ram_nxt;
  logic [SLOTS-1:0][1:0] trk_lane_r, trk_lane_nxt;
  logic [SLOTS-1:0][ADDR_W-1:0] trk_addr_r, trk_addr_nxt;

  // tracker initialization
  logic [SLOT_W:0] init_count_r, init_count_nxt;
  logic [NCB_W-1:0] init_pos_r, init_pos_nxt;
  logic init_a_valid_r;
  logic [SLOT_W-1:0] init_a_slot_r;
  logic [NCB_W-1:0] init_a_pos_r;
  logic [K_W-1:0] init_a_bit_r;
  logic [1:0] init_a_ram_r;
  logic init_b_valid_r;
  logic [SLOT_W-1:0] init_b_slot_r;
  logic [NCB_W-1:0] init_b_pos_r;
  logic [1:0] init_b_ram_r;
  logic [1:0] init_b_lane_r;
  logic [ADDR_W-1:0] init_b_addr_r;
  logic [K_W-1:0] init_a_bit;
  logic [1:0] init_a_ram;
  logic [NCB_W:0] init_pos_inc;
  logic [NCB_W:0] init_pos_wrap;
  logic [NCB_W:0] init_par;
  logic [21:0] init_third;
  logic [1:0] init_b_lane;
  logic [ADDR_W-1:0] init_b_addr;
  logic [1:0] init_b_ram;
  logic [1:0] init_rest;
  logic [1:0] fill_word_r;
  logic fill_active_r;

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

  // group register
  logic grp_valid_r, grp_valid_nxt;
  logic grp_fresh_r;
  logic [SLOTS-1:0] grp_en_r;
  logic [SLOTS-1:0][1:0] grp_ram_r;
  logic [SLOTS-1:0][KEY_W-1:0] grp_key_r;
  logic [SLOTS-1:0][2:0] grp_entry_r;
  logic [SLOTS-1:0][LLR_W-1:0] grp_value_r;
  logic [LLR_RAMS-1:0] wcb_done;
  logic [LLR_RAMS-1:0] wcb_buf_valid;
  logic [LLR_RAMS-1:0] wcb_idle;
  logic [LLR_RAMS-1:0] wcb_parity;
  llr_port_req_t wcb_req;
  logic [LLR_RAMS-1:0][SLOTS-1:0] wcb_sel;
  logic grp_consumed;
  logic grp_can_load;
  logic clear;

  // job start
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      conv_r       <= 1'b0;
      rate3_r      <= 1'b0;
      ncb_r        <= '0;
      sys_len_r    <= '0;
      filler_r     <= '0;
      m_r          <= '0;
      m2_r         <= '0;
      m3_r         <= '0;
      src_addr_r   <= '0;
      e_r          <= '0;
      rv_start_r   <= '0;
      harq_addr_r  <= '0;
      load_bytes_r <= '0;
      raw_r        <= 1'b0;
    end else if (i_start) begin
      conv_r      <= (i_job.opcode == OP_CC_DEC);
      rate3_r     <= i_job.cc_rate;
      ncb_r       <= i_job.ncb;
      sys_len_r   <= NCB_W'(i_job.kn) - NCB_W'(i_job.filler);
      filler_r    <= i_job.filler;
      m_r         <= ADDR_W'(i_job.m);
      m2_r        <= K_W'(i_job.m) << 1;
      m3_r        <= K_W'(i_job.m) + (K_W'(i_job.m) << 1);
      src_addr_r  <= i_job.src_addr;
      e_r         <= i_job.e;
      rv_start_r  <= i_job.rv_start;
      harq_addr_r <= i_job.harq_addr;
      raw_r       <= raw_job(i_job.opcode);
      if (raw_job(i_job.opcode)) begin
        load_bytes_r <= BYTES_W'((32'(i_job.k) + 7) >> 3);
      end else begin
        load_bytes_r <= BYTES_W'(i_job.e);
      end
    end
  end

  // tracker init stage a, position to bit and ram
  always_comb begin
    init_par   = {1'b0, init_pos_r} - {1'b0, sys_len_r};
    init_third = 22'(init_pos_r[10:0]) * 22'(THIRD_SCALE);
    if (conv_r && rate3_r) begin
      init_a_bit = K_W'(init_third[21:11]);
      init_a_ram = 2'd0;
    end else if (conv_r) begin
      init_a_bit = K_W'(init_pos_r >> 1);
      init_a_ram = {1'b0, init_pos_r[0]};
    end else if (init_par[NCB_W]) begin
      init_a_bit = K_W'(init_pos_r) + K_W'(filler_r);
      init_a_ram = SEL_SYS;
    end else begin
      init_a_bit = K_W'(init_par >> 1);
      init_a_ram = init_par[0] ? SEL_P2 : SEL_P1;
    end
    init_pos_inc  = {1'b0, init_pos_r} + (NCB_W + 1)'(1);
    init_pos_wrap = init_pos_inc - {1'b0, ncb_r};
  end

  // tracker init stage b, bit to lane and address
  always_comb begin
    init_rest   = 2'(init_a_pos_r - NCB_W'(init_a_bit_r) - (NCB_W'(init_a_bit_r) << 1));
    init_b_ram  = init_a_ram_r;
    init_b_lane = 2'd0;
    init_b_addr = ADDR_W'(init_a_bit_r);
    if (conv_r) begin
      if (rate3_r) init_b_ram = init_rest;
    end else if (init_a_bit_r >= m3_r) begin
      init_b_lane = 2'd3;
      init_b_addr = ADDR_W'(init_a_bit_r - m3_r);
    end else if (init_a_bit_r >= m2_r) begin
      init_b_lane = 2'd2;
      init_b_addr = ADDR_W'(init_a_bit_r - m2_r);
    end else if (init_a_bit_r >= K_W'(m_r)) begin
      init_b_lane = 2'd1;
      init_b_addr = ADDR_W'(init_a_bit_r - K_W'(m_r));
    end
  end

  always_comb begin
    init_count_nxt = init_count_r;
    init_pos_nxt   = init_pos_r;
    if (state_r == RDM_INIT && init_count_r < (SLOT_W + 1)'(SLOTS)) begin
      init_count_nxt = init_count_r + (SLOT_W + 1)'(1);
      init_pos_nxt   = init_pos_wrap[NCB_W] ? init_pos_inc[NCB_W-1:0] : init_pos_wrap[NCB_W-1:0];
    end
    if (pass_end) begin
      init_count_nxt = '0;
      init_pos_nxt   = rv_start_r;
    end
    if (i_start) begin
      init_count_nxt = '0;
      init_pos_nxt = harq_load(i_job.opcode, i_job.harq_en, i_job.harq_first) ? '0 : i_job.rv_start;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_count_r   <= '0;
      init_pos_r     <= '0;
      init_a_valid_r <= 1'b0;
      init_a_slot_r  <= '0;
      init_a_pos_r   <= '0;
      init_a_bit_r   <= '0;
      init_a_ram_r   <= '0;
      init_b_valid_r <= 1'b0;
      init_b_slot_r  <= '0;
      init_b_pos_r   <= '0;
      init_b_ram_r   <= '0;
      init_b_lane_r  <= '0;
      init_b_addr_r  <= '0;
    end else begin
      init_count_r   <= init_count_nxt;
      init_pos_r     <= init_pos_nxt;
      init_a_valid_r <= (state_r == RDM_INIT) && (init_count_r < (SLOT_W + 1)'(SLOTS));
      init_a_slot_r  <= SLOT_W'(init_count_r);
      init_a_pos_r   <= init_pos_r;
      init_a_bit_r   <= init_a_bit;
      init_a_ram_r   <= init_a_ram;
      init_b_valid_r <= init_a_valid_r;
      init_b_slot_r  <= init_a_slot_r;
      init_b_pos_r   <= init_a_pos_r;
      init_b_ram_r   <= init_b_ram;
      init_b_lane_r  <= init_b_lane;
      init_b_addr_r  <= init_b_addr;
    end
  end

  // tracker step by one group
  always_comb begin
    logic [NCB_W:0] pos_inc;
    logic [NCB_W:0] pos_wrap;
    logic [NCB_W:0] pos_par;
    logic wrap;
    logic to_par;
    logic [ADDR_W:0] addr_inc;
    logic [ADDR_W:0] addr_carry;
    logic [ADDR_W:0] fill_pos;
    logic [ADDR_W:0] fill_carry;
    logic [2:0] head;
    logic [2:0] phase;

    trk_pos_nxt  = trk_pos_r;
    trk_ram_nxt  = trk_ram_r;
    trk_lane_nxt = trk_lane_r;
    trk_addr_nxt = trk_addr_r;
    for (int i = 0; i < SLOTS; i++) begin
      pos_inc = {1'b0, trk_pos_r[i]} + (NCB_W + 1)'(SLOTS);
      pos_wrap = pos_inc - {1'b0, ncb_r};
      pos_par = pos_inc - {1'b0, sys_len_r};
      wrap = !pos_wrap[NCB_W];
      to_par = !wrap && trk_ram_r[i] == SEL_SYS && !pos_par[NCB_W];
      head = pos_wrap[2:0];
      addr_inc = {1'b0, trk_addr_r[i]} + ((trk_ram_r[i] == SEL_SYS) ? (ADDR_W + 1)'(8) :
                                                                       (ADDR_W + 1)'(4));
      addr_carry = addr_inc - {1'b0, m_r};
      fill_pos = (ADDR_W + 1)'(filler_r) + (ADDR_W + 1)'(head);
      fill_carry = fill_pos - {1'b0, m_r};
      phase = {1'b0, trk_ram_r[i]} + 3'd2;

      if (take) begin
        trk_pos_nxt[i] = wrap ? pos_wrap[NCB_W-1:0] : pos_inc[NCB_W-1:0];
        if (conv_r) begin
          trk_lane_nxt[i] = 2'd0;
          if (wrap && rate3_r) begin
            trk_ram_nxt[i]  = (head >= 3'd6) ? 2'(head - 3'd6) :
                              (head >= 3'd3) ? 2'(head - 3'd3) : 2'(head);
            trk_addr_nxt[i] = (head >= 3'd6) ? ADDR_W'(2) : (head >= 3'd3) ? ADDR_W'(1) : '0;
          end else if (wrap) begin
            trk_ram_nxt[i]  = {1'b0, head[0]};
            trk_addr_nxt[i] = ADDR_W'(head[2:1]);
          end else if (rate3_r) begin
            trk_ram_nxt[i]  = (phase >= 3'd3) ? 2'(phase - 3'd3) : 2'(phase);
            trk_addr_nxt[i] = trk_addr_r[i] + ((phase >= 3'd3) ? ADDR_W'(3) : ADDR_W'(2));
          end else begin
            trk_addr_nxt[i] = trk_addr_r[i] + ADDR_W'(4);
          end
        end else if (wrap) begin
          trk_ram_nxt[i] = SEL_SYS;
          if (fill_carry[ADDR_W]) begin
            trk_lane_nxt[i] = 2'd0;
            trk_addr_nxt[i] = fill_pos[ADDR_W-1:0];
          end else begin
            trk_lane_nxt[i] = 2'd1;
            trk_addr_nxt[i] = fill_carry[ADDR_W-1:0];
          end
        end else if (to_par) begin
          trk_ram_nxt[i]  = pos_par[0] ? SEL_P2 : SEL_P1;
          trk_lane_nxt[i] = 2'd0;
          trk_addr_nxt[i] = ADDR_W'(pos_par[2:1]);
        end else if (!addr_carry[ADDR_W]) begin
          trk_lane_nxt[i] = trk_lane_r[i] + 2'd1;
          trk_addr_nxt[i] = addr_carry[ADDR_W-1:0];
        end else begin
          trk_addr_nxt[i] = addr_inc[ADDR_W-1:0];
        end
      end
    end

    if (init_b_valid_r) begin
      trk_pos_nxt[init_b_slot_r]  = init_b_pos_r;
      trk_ram_nxt[init_b_slot_r]  = init_b_ram_r;
      trk_lane_nxt[init_b_slot_r] = init_b_lane_r;
      trk_addr_nxt[init_b_slot_r] = init_b_addr_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trk_pos_r  <= '0;
      trk_ram_r  <= '0;
      trk_lane_r <= '0;
      trk_addr_r <= '0;
    end else begin
      trk_pos_r  <= trk_pos_nxt;
      trk_ram_r  <= trk_ram_nxt;
      trk_lane_r <= trk_lane_nxt;
      trk_addr_r <= trk_addr_nxt;
    end
  end

  // beats come from the harq buffer in the first pass, then from the source
  assign src_valid = harq_pass_r ? i_hrd_beat_valid : i_load_beat_valid;
  always_comb begin
    if (harq_pass_r) begin
      src_data = i_hrd_beat.data;
      src_err  = i_hrd_beat.err;
    end else begin
      src_data = i_load_beat.data;
      src_err  = i_load_beat.err;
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
  assign grp_consumed = grp_valid_r && (&wcb_done);
  assign grp_can_load = !grp_valid_r || grp_consumed;
  assign beat_err = gen_beat && src_err;
  assign take = gen_valid && grp_can_load && !stop_now && !beat_err;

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

  always_comb begin
    grp_valid_nxt = grp_valid_r;
    if (grp_consumed) grp_valid_nxt = 1'b0;
    if (take) grp_valid_nxt = 1'b1;
    if (stop_now || state_r == RDM_STOP) grp_valid_nxt = 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rem_e_r     <= '0;
      rem_n_r     <= '0;
      grp_valid_r <= 1'b0;
      grp_fresh_r <= 1'b0;
    end else begin
      rem_e_r     <= rem_e_nxt;
      rem_n_r     <= rem_n_nxt;
      grp_valid_r <= grp_valid_nxt;
      grp_fresh_r <= take;
    end
  end

  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      slot_beat[i]  = rem_e_r > $signed(REM_W'(i));
      slot_first[i] = rem_n_r > $signed(REM_W'(i));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      grp_en_r    <= '0;
      grp_ram_r   <= '0;
      grp_key_r   <= '0;
      grp_entry_r <= '0;
      grp_value_r <= '0;
    end else if (take) begin
      for (int i = 0; i < SLOTS; i++) begin
        grp_en_r[i]    <= slot_beat[i] || slot_first[i];
        grp_ram_r[i]   <= trk_ram_r[i];
        grp_key_r[i]   <= {!slot_first[i], trk_lane_r[i], WADDR_W'(trk_addr_r[i] >> 3)};
        grp_entry_r[i] <= trk_addr_r[i][2:0];
        grp_value_r[i] <= slot_beat[i] ? src_value[i] : '0;
      end
    end
  end

  // one combining buffer per ram
  always_comb begin
    for (int r = 0; r < LLR_RAMS; r++) begin
      for (int i = 0; i < SLOTS; i++) begin
        wcb_sel[r][i] = grp_en_r[i] && (grp_ram_r[i] == 2'(r));
      end
    end
  end

  assign clear = i_start;

  for (genvar r = 0; r < LLR_RAMS; r++) begin : g_wcb
    wfec_ratedm_wcb #(
        .SLOTS(SLOTS),
        .KEY_W(KEY_W)
    ) u_wcb (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_clear     (clear),
        .i_stop      (stop_now || state_r == RDM_STOP),
        .i_grp_valid (grp_valid_r),
        .i_grp_fresh (grp_fresh_r),
        .i_sel       (wcb_sel[r]),
        .i_key       (grp_key_r),
        .i_entry     (grp_entry_r),
        .i_value     (grp_value_r),
        .o_done      (wcb_done[r]),
        .i_flush_buf (state_r == RDM_FLUSH),
        .o_buf_valid (wcb_buf_valid[r]),
        .o_idle      (wcb_idle[r]),
        .o_req       (wcb_req[r]),
        .i_rsp       (i_buf_rsp[r]),
        .o_parity_err(wcb_parity[r])
    );
  end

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
    if (fill_active_r && state_r == RDM_INIT) begin
      o_buf_req[RAM_SYS].en   = 1'b1;
      o_buf_req[RAM_SYS].we   = 1'b1;
      o_buf_req[RAM_SYS].addr = WADDR_W'(fill_word_r);
      for (int x = 0; x < WORD_ENTRIES; x++) begin
        o_buf_req[RAM_SYS].wmask[x] = ({fill_word_r, 3'(x)} < filler_r);
        o_buf_req[RAM_SYS].wdata[x] = LLR_MAX;
      end
    end
  end

  // first parity error decides the group
  always_comb begin
    parity_hit = |wcb_parity;
    parity_ram = '0;
    for (int r = LLR_RAMS - 1; r >= 0; r--) begin
      if (wcb_parity[r]) parity_ram = 2'(r);
    end
  end

  assign raw_beat_err = (state_r == RDM_RAW) && raw_ready && i_load_beat_valid && i_load_beat.err;
  assign stop_now = (state_r != RDM_IDLE && state_r != RDM_STOP) &&
      (i_flush || parity_hit || beat_err && gen_valid || raw_beat_err ||
       (i_load_done && i_load_err) || (i_hrd_done && i_hrd_err));
  assign pass_end = (state_r == RDM_STREAM) && harq_pass_r && !gen_more && !grp_valid_nxt &&
      !stop_now;

  // step sequence
  always_comb begin
    state_nxt          = state_r;
    req_pending_nxt    = req_pending_r;
    load_busy_nxt      = load_busy_r;
    flush_sent_nxt     = flush_sent_r;
    hrd_pending_nxt    = hrd_pending_r;
    hrd_busy_nxt       = hrd_busy_r;
    hrd_flush_sent_nxt = hrd_flush_sent_r;
    harq_pass_nxt      = harq_pass_r;
    err_nxt            = err_r;
    err_detail_nxt     = err_detail_r;
    done_nxt           = 1'b0;

    if (req_pending_r && i_load_req_ready) begin
      req_pending_nxt = 1'b0;
      load_busy_nxt   = 1'b1;
    end
    if (i_load_done) begin
      load_busy_nxt = 1'b0;
      if (i_load_err && (err_r == ERR_NONE || err_r == ERR_BUS && err_detail_r[3:0] == CLI_LOAD))
      begin
        err_nxt        = ERR_BUS;
        err_detail_nxt = {2'b00, i_load_resp, CLI_LOAD};
      end
    end
    if (hrd_pending_r && i_hrd_req_ready) begin
      hrd_pending_nxt = 1'b0;
      hrd_busy_nxt    = 1'b1;
    end
    if (i_hrd_done) begin
      hrd_busy_nxt = 1'b0;
      if (i_hrd_err &&
          (err_r == ERR_NONE || err_r == ERR_BUS && err_detail_r[3:0] == CLI_HARQ_RD)) begin
        err_nxt        = ERR_BUS;
        err_detail_nxt = {2'b00, i_hrd_resp, CLI_HARQ_RD};
      end
    end

    case (state_r)
      RDM_IDLE: begin
        if (i_start) begin
          state_nxt          = raw_job(i_job.opcode) ? RDM_RAW : RDM_INIT;
          req_pending_nxt    = !harq_load(i_job.opcode, i_job.harq_en, i_job.harq_first);
          load_busy_nxt      = 1'b0;
          flush_sent_nxt     = 1'b0;
          hrd_pending_nxt    = harq_load(i_job.opcode, i_job.harq_en, i_job.harq_first);
          hrd_busy_nxt       = 1'b0;
          hrd_flush_sent_nxt = 1'b0;
          harq_pass_nxt      = harq_load(i_job.opcode, i_job.harq_en, i_job.harq_first);
          err_nxt            = ERR_NONE;
          err_detail_nxt     = '0;
        end
      end
      RDM_INIT: begin
        if (init_count_r == (SLOT_W + 1)'(SLOTS) && !init_a_valid_r && !init_b_valid_r &&
            !fill_active_r) begin
          state_nxt = RDM_STREAM;
        end
      end
      RDM_STREAM: begin
        if (pass_end) begin
          state_nxt       = RDM_INIT;
          harq_pass_nxt   = 1'b0;
          req_pending_nxt = 1'b1;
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
        if (!load_busy_nxt && !hrd_busy_nxt) begin
          state_nxt = RDM_IDLE;
          done_nxt  = 1'b1;
        end
      end
      default: state_nxt = RDM_IDLE;
    endcase

    if (stop_now) begin
      state_nxt       = RDM_STOP;
      req_pending_nxt = 1'b0;
      hrd_pending_nxt = 1'b0;
      if (err_r == ERR_NONE && !i_flush) begin
        if (parity_hit) begin
          err_nxt        = ERR_PARITY;
          err_detail_nxt = 8'(GRP_LLR_SYS) + 8'(parity_ram);
        end else if ((beat_err && gen_valid || raw_beat_err) && !(i_load_done && i_load_err) &&
                     !(i_hrd_done && i_hrd_err)) begin
          err_nxt        = ERR_BUS;
          err_detail_nxt = {4'd0, harq_pass_r ? CLI_HARQ_RD : CLI_LOAD};
        end
      end
    end
    if (state_r == RDM_STOP && load_busy_r && !flush_sent_r) flush_sent_nxt = 1'b1;
    if (state_r == RDM_STOP && hrd_busy_r && !hrd_flush_sent_r) hrd_flush_sent_nxt = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r          <= RDM_IDLE;
      req_pending_r    <= 1'b0;
      load_busy_r      <= 1'b0;
      flush_sent_r     <= 1'b0;
      hrd_pending_r    <= 1'b0;
      hrd_busy_r       <= 1'b0;
      hrd_flush_sent_r <= 1'b0;
      harq_pass_r      <= 1'b0;
      err_r            <= ERR_NONE;
      err_detail_r     <= '0;
      done_r           <= 1'b0;
    end else begin
      state_r          <= state_nxt;
      req_pending_r    <= req_pending_nxt;
      load_busy_r      <= load_busy_nxt;
      flush_sent_r     <= flush_sent_nxt;
      hrd_pending_r    <= hrd_pending_nxt;
      hrd_busy_r       <= hrd_busy_nxt;
      hrd_flush_sent_r <= hrd_flush_sent_nxt;
      harq_pass_r      <= harq_pass_nxt;
      err_r            <= err_nxt;
      err_detail_r     <= err_detail_nxt;
      done_r           <= done_nxt;
    end
  end

  // load client
  assign o_load_req_valid = req_pending_r &&
      (state_r == RDM_INIT || state_r == RDM_STREAM || state_r == RDM_RAW);
  assign o_load_req.addr = o_load_req_valid ? src_addr_r : '0;
  assign o_load_req.bytes = o_load_req_valid ? load_bytes_r : '0;
  assign o_load_raw = o_load_req_valid && raw_r;
  assign o_load_beat_ready = (state_r == RDM_STOP) || ((state_r == RDM_RAW) && raw_ready) ||
      ((state_r == RDM_STREAM) && !harq_pass_r && gen_beat && (grp_can_load || i_load_beat.err));
  assign o_load_flush = (state_r == RDM_STOP) && load_busy_r && !flush_sent_r;

  // harq read client
  assign o_hrd_req_valid = hrd_pending_r && (state_r == RDM_INIT || state_r == RDM_STREAM);
  assign o_hrd_req.addr = o_hrd_req_valid ? harq_addr_r : '0;
  assign o_hrd_req.bytes = o_hrd_req_valid ? BYTES_W'(ncb_r) : '0;
  assign o_hrd_beat_ready = (state_r == RDM_STOP) && hrd_busy_r ||
      ((state_r == RDM_STREAM) && harq_pass_r && gen_beat && (grp_can_load || i_hrd_beat.err));
  assign o_hrd_flush = (state_r == RDM_STOP) && hrd_busy_r && !hrd_flush_sent_r;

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
      .i_beat_valid(i_load_beat_valid),
      .i_beat      (i_load_beat.data),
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
      .o_hwr_flush     (o_hwr_flush),
      .o_buf_req       (wb_buf_req),
      .i_buf_rsp       (i_buf_rsp)
  );

  logic unused_inputs;
  assign unused_inputs = ^{i_job, init_third[10:0], i_load_beat, i_hrd_beat};

`ifndef SYNTHESIS
  wfec_ratedm_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == RDM_IDLE);

  wfec_ratedm_flush_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flush |-> state_r != RDM_IDLE);

  wfec_ratedm_req_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_load_req_valid && !i_load_req_ready && !stop_now) |=> o_load_req_valid);

  wfec_ratedm_done_after_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load_done |-> load_busy_r);

  wfec_ratedm_hrd_done_after_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_hrd_done |-> hrd_busy_r);

  wfec_ratedm_hrd_req_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_hrd_req_valid && !i_hrd_req_ready && !stop_now) |=> o_hrd_req_valid);

  // load and write-back never share the buffer port
  wfec_ratedm_port_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (wb_buf_req[RAM_SYS].en || wb_buf_req[RAM_P1].en || wb_buf_req[RAM_P2].en) |->
      (state_r == RDM_IDLE));

  // rmw passes need a circular buffer longer than the ram pipelines
  wfec_ratedm_ncb_floor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == RDM_STREAM) |-> (ncb_r >= NCB_W'(64)));
`endif

endmodule

module wfec_enc_fv
  import wfec_pkg::*;
(
    input logic                     i_clk,
    input logic                     turbo,
    input logic      [K_W-1:0]      k,
    input logic      [K_W-1:0]      kn,
    input logic                     rate3,
    input logic      [    2:0][8:0] g,
    input logic                     gen_valid,
    input step_tag_t                gen_tag,
    input logic [LLR_RAMS-1:0][LLR_ENTRIES-1:0][LLR_W-2:0] rsp_high
);

  localparam int unsigned LO_W = $clog2(WORD_ENTRIES);
  localparam int unsigned CNT_W = LO_W + 1;

  logic rst_n = 1'b0;
  logic started = 1'b0;
  logic held = 1'b0;
  logic turbo_held;
  logic [K_W-1:0] k_held;
  logic [K_W-1:0] kn_held;
  logic rate3_held;
  logic [2:0][8:0] g_held;
  logic start;
  job_t job;
  logic done;
  stage_result_t result;
  llr_port_req_t exec_req;
  llr_port_rsp_t exec_rsp;
  logic gen_start;
  logic gen_interleaved;
  logic [M_W-1:0] gen_m;
  logic [K_W-1:0] gen_kn;
  logic [K_W-1:0] gen_p0;
  logic [3:0][K_W-1:0] gen_q;
  logic gen_ready;
  logic gen_active = 1'b0;
  logic [ADDR_W-1:0] gen_step = '0;

  // job parameters are free but constant
  always_ff @(posedge i_clk) begin
    held       <= 1'b1;
    turbo_held <= turbo;
    k_held     <= k;
    kn_held    <= kn;
    rate3_held <= rate3;
    g_held     <= g;
  end

  always_comb begin
    if (held) begin
      assume (turbo == turbo_held);
      assume (k == k_held);
      assume (kn == kn_held);
      assume (rate3 == rate3_held);
      assume (g == g_held);
    end
  end

  // the two smallest native turbo sizes, or a convolutional block of 40 bits
  always_comb begin
`ifdef WFEC_FV_TURBO
    assume (turbo);
`elsif WFEC_FV_ANY
`else
    assume (!turbo);
`endif
    assume (kn == K_W'(16) || kn == K_W'(32));
    assume (k == K_W'(40));
  end

  always_comb begin
    job = '0;
    job.opcode = turbo ? OP_TC_ENC : OP_CC_ENC;
    job.k = k;
    job.kn = kn;
    job.m = M_W'(kn >> 2);
    job.cc_rate = rate3;
    job.g0 = g[0];
    job.g1 = g[1];
    job.g2 = g[2];
  end

  assign start = rst_n && !started;

  always_ff @(posedge i_clk) begin
    rst_n <= 1'b1;
    if (start) started <= 1'b1;
  end

  // any interleaver stream with stalls: free valid and tag, last at step m - 1
  always_ff @(posedge i_clk) begin
    if (gen_start) begin
      gen_active <= 1'b1;
      gen_step   <= '0;
    end else if (gen_active && gen_valid && gen_ready) begin
      gen_step <= gen_step + ADDR_W'(1);
      if (32'(gen_step) == 32'(kn >> 2) - 1) gen_active <= 1'b0;
    end
  end

  always_comb begin
    assume (32'(gen_tag.addr) < 32'(kn >> 2));
  end

  wfec_enc u_enc (
      .i_clk            (i_clk),
      .i_rst_n          (rst_n),
      .i_start          (start),
      .i_job            (job),
      .i_flush          (1'b0),
      .o_done           (done),
      .o_result         (result),
      .o_parity_group   (),
      .o_buf_req        (exec_req),
      .i_buf_rsp        (exec_rsp),
      .o_gen_start      (gen_start),
      .o_gen_interleaved(gen_interleaved),
      .o_gen_m          (gen_m),
      .o_gen_kn         (gen_kn),
      .o_gen_p0         (gen_p0),
      .o_gen_q          (gen_q),
      .i_gen_valid      (gen_active && gen_valid),
      .i_gen_tag        (gen_tag),
      .i_gen_last       (gen_active && 32'(gen_step) == 32'(kn >> 2) - 1),
      .o_gen_ready      (gen_ready)
  );

  // The buffer is cut down to bit 0 of every entry, the only bit the encoders read, with the
  // read latency of the RAMs. The other bits are free and the parity is clean, so a run never
  // stops on a parity error here.
  logic [LLR_RAMS-1:0][LLR_WORDS-1:0][LLR_ENTRIES-1:0] mem_r;
  logic [LLR_RAMS-1:0][LLR_ENTRIES-1:0] array_r;
  logic [LLR_RAMS-1:0][LLR_ENTRIES-1:0] out_r;

  always_ff @(posedge i_clk) begin
    for (int r = 0; r < LLR_RAMS; r++) begin
      if (exec_req[r].en && 32'(exec_req[r].addr) < LLR_WORDS) begin
        if (exec_req[r].we) begin
          for (int e = 0; e < LLR_ENTRIES; e++) begin
            if (exec_req[r].wmask[e]) mem_r[r][exec_req[r].addr][e] <= exec_req[r].wdata[e][0];
          end
        end else begin
          array_r[r] <= mem_r[r][exec_req[r].addr];
        end
      end
    end
    out_r <= array_r;
  end

  always_comb begin
    exec_rsp = '0;
    for (int r = 0; r < LLR_RAMS; r++) begin
      for (int e = 0; e < LLR_ENTRIES; e++) begin
        exec_rsp[r].rdata[e] = {rsp_high[r][e], out_r[r][e]};
      end
    end
  end

  // Invariants that make the end-state check inductive. Every one holds from reset, and together
  // they pin the job constants, so a run can only start from the idle state with zero encoders.
  enc_state_e state;
  logic [M_W-1:0] m_job;
  logic [WADDR_W-1:0] last_word;
  logic [CNT_W-1:0] tail;
  logic [2:0] kn_mod7;

  assign state     = u_enc.state_r;
  assign m_job     = M_W'(kn >> 2);
  assign last_word = turbo ? WADDR_W'((m_job - M_W'(1)) >> LO_W) : WADDR_W'((k - K_W'(1)) >> LO_W);
  assign tail      = (turbo ? m_job[LO_W-1:0] : k[LO_W-1:0]) == '0 ? CNT_W'(WORD_ENTRIES) :
      CNT_W'(turbo ? m_job[LO_W-1:0] : k[LO_W-1:0]);
  assign kn_mod7   = 3'(kn % K_W'(7));

  always_comb begin
    if (rst_n && held) begin
      assert (!start || state == ENC_IDLE);
      if (!started) assert (state == ENC_IDLE);
      if (state != ENC_IDLE) begin
        assert (u_enc.turbo_r == turbo);
        assert (u_enc.kn_r == kn);
        assert (u_enc.m_r == m_job);
        assert (u_enc.last_word_r == last_word);
        assert (u_enc.last_lane_r == (turbo ? 2'(LANES - 1) : 2'd0));
        assert (u_enc.tail_r == tail);
        assert (u_enc.fold_r == 6'(kn[2:0]) + 6'(kn[5:3]) + 6'(kn[8:6]) + 6'(kn[11:9]) +
                6'(kn[12]));
      end
      if (state inside {ENC_MOD7, ENC_COPY, ENC_RUN1, ENC_CIRC, ENC_RUN2}) assert (turbo);
      if (state inside {ENC_SEED, ENC_CC_RUN}) assert (!turbo);
      if (turbo && state inside {ENC_COPY, ENC_RUN1, ENC_CIRC, ENC_RUN2, ENC_FINISH}) begin
        assert (u_enc.kn_mod7_r == kn_mod7);
      end
      if (state inside {ENC_MOD7, ENC_COPY}) begin
        assert (u_enc.u_trellis.state1_r == '0);
        assert (u_enc.u_trellis.state2_r == '0);
      end
      if (state inside {ENC_RUN1, ENC_RUN2, ENC_CC_RUN}) begin
        assert (u_enc.walk_word_r <= last_word);
        assert (u_enc.walk_lane_r <= u_enc.last_lane_r);
      end
      if (state == ENC_SEED) begin
        assert (u_enc.walk_word_r + WADDR_W'(1) >= last_word);
        assert (u_enc.walk_word_r <= last_word + WADDR_W'(1));
      end
    end
  end

`ifdef WFEC_FV_TURBO
  // Trellis states follow from the lanes the trellis has consumed, each lane being one word at
  // these sizes. The first run holds the code of those lanes from zero. The code is linear, so
  // the second run holds the same value plus its start state moved on over as many zero bits,
  // and the end-state check becomes a fact about the eight values of the first run's end state.
  // The second run overwrites P2 lane by lane, so its P2 bits are taken at the circulation step.
  function automatic logic [2:0] encode(input logic [2:0] state, input logic [WORD_ENTRIES-1:0] bits,
                                        input logic [CNT_W-1:0] count);
    logic [2:0] s;
    logic a;
    s = state;
    for (int i = 0; i < WORD_ENTRIES; i++) begin
      if (CNT_W'(i) < count) begin
        a = bits[i] ^ s[1] ^ s[0];
        s = {a, s[2], s[1]};
      end
    end
    return s;
  endfunction

  logic [LLR_ENTRIES-1:0] p2_taken_r;
  logic [LLR_ENTRIES-1:0] p2_first;
  logic [2:0] consumed;
  logic [LANES:0][2:0] first1;
  logic [LANES:0][2:0] first2;
  logic [LANES:0][2:0] zero1;
  logic [LANES:0][2:0] zero2;
  logic [2:0] circ1;
  logic [2:0] circ2;

  always_ff @(posedge i_clk) begin
    if (state == ENC_CIRC) p2_taken_r <= mem_r[RAM_P2][0];
  end

  assign p2_first = (state inside {ENC_RUN2, ENC_FINISH}) ? p2_taken_r : mem_r[RAM_P2][0];

  always_comb begin
    if (u_enc.stage_r.valid) consumed = 3'(u_enc.stage_r.lane);
    else if (u_enc.flight_r[RAM_RD_LAT-1].valid) consumed = 3'(u_enc.flight_r[RAM_RD_LAT-1].lane);
    else if (u_enc.flight_r[0].valid) consumed = 3'(u_enc.flight_r[0].lane);
    else if (u_enc.walk_end_r) consumed = 3'(LANES);
    else consumed = 3'(u_enc.walk_lane_r);

    first1[0] = '0;
    first2[0] = '0;
    zero1[0]  = u_enc.u_trellis.start1_r;
    zero2[0]  = u_enc.u_trellis.start2_r;
    for (int l = 0; l < LANES; l++) begin
      first1[l+1] = encode(first1[l], mem_r[RAM_SYS][0][l*WORD_ENTRIES+:WORD_ENTRIES], tail);
      first2[l+1] = encode(first2[l], p2_first[l*WORD_ENTRIES+:WORD_ENTRIES], tail);
      zero1[l+1]  = encode(zero1[l], '0, tail);
      zero2[l+1]  = encode(zero2[l], '0, tail);
    end
  end

  wfec_enc_circ u_circ1 (
      .i_kn_mod7(kn_mod7),
      .i_state  (first1[LANES]),
      .o_state  (circ1)
  );

  wfec_enc_circ u_circ2 (
      .i_kn_mod7(kn_mod7),
      .i_state  (first2[LANES]),
      .o_state  (circ2)
  );

  always_comb begin
    if (rst_n && held) begin
      if (state == ENC_RUN1) begin
        assert (u_enc.u_trellis.state1_r == first1[consumed]);
        assert (u_enc.u_trellis.state2_r == first2[consumed]);
      end
      if (state == ENC_CIRC) begin
        assert (u_enc.u_trellis.state1_r == first1[LANES]);
        assert (u_enc.u_trellis.state2_r == first2[LANES]);
      end
      if (state inside {ENC_RUN2, ENC_FINISH}) begin
        assert (u_enc.u_trellis.start1_r == circ1);
        assert (u_enc.u_trellis.start2_r == circ2);
      end
      if (state == ENC_RUN2) begin
        assert (u_enc.u_trellis.state1_r == (zero1[consumed] ^ first1[consumed]));
        assert (u_enc.u_trellis.state2_r == (zero2[consumed] ^ first2[consumed]));
        for (int l = 0; l < LANES; l++) begin
          if (3'(l) >= consumed) begin
            assert (mem_r[RAM_P2][0][l*WORD_ENTRIES+:WORD_ENTRIES] ==
                    p2_taken_r[l*WORD_ENTRIES+:WORD_ENTRIES]);
          end
        end
      end
      if (state == ENC_FINISH) begin
        assert (u_enc.u_trellis.state1_r == (zero1[LANES] ^ first1[LANES]));
        assert (u_enc.u_trellis.state2_r == (zero2[LANES] ^ first2[LANES]));
      end
      if (state inside {ENC_RUN1, ENC_RUN2}) begin
        assert (u_enc.stage_r.count == tail || !u_enc.stage_r.valid);
        assert (u_enc.walk_word_r == '0);
      end
    end
  end
`endif

  // a clean run of either encoder must be reachable
  always_ff @(posedge i_clk) begin
    if (rst_n) begin
      cover (done && result.err == ERR_NONE && turbo && kn == K_W'(32));
      cover (done && result.err == ERR_NONE && !turbo && rate3);
    end
  end

  logic unused;
  assign unused = ^{gen_interleaved, gen_m, gen_kn, gen_p0, gen_q};

endmodule

module wfec_dmd_ctrl_fetch
  import wfec_dmd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // ring state
    input  logic              i_enable,
    input  logic              i_halted,
    input  logic              i_flush,
    input  logic              i_ring_restart,
    input  logic [AXI_AW-1:0] i_desc_base,
    input  logic [       3:0] i_ring_log2,
    input  logic [ PTR_W-1:0] i_desc_tail,
    input  logic [ PTR_W-1:0] i_rpt_tail,
    input  logic              i_rpt_done,
    input  logic              i_rpt_done_half,
    output logic [ PTR_W-1:0] o_desc_head,
    output logic [ PTR_W-1:0] o_desc_read,
    output logic              o_busy,

    // descriptor reads
    output logic              o_rd_valid,
    output logic [AXI_AW-1:0] o_rd_addr,
    input  logic              i_rd_ready,
    input  logic              i_beat_valid,
    input  logic [AXI_DW-1:0] i_beat_data,
    input  logic              i_beat_err,
    input  logic              i_beat_parity,
    input  logic [       1:0] i_beat_resp,
    input  logic              i_beat_last,

    // what the checks and the conversion read
    input logic [CHANNELS-1:0]           i_ch_enable,
    input logic [CHANNELS-1:0][ R_W-1:0] i_ch_r,
    input logic [CHANNELS-1:0][TB_W-1:0] i_ch_start,
    input logic [UW_SLOTS-1:0]           i_uw_written,
    input logic [    TB_W-1:0]           i_time,

    // dispatch
    output logic       [CHANNELS-1:0] o_dispatch,
    output dmd_burst_t                o_burst,
    input  logic       [CHANNELS-1:0] i_slot_free,

    // abort
    input  logic             i_abort_valid,
    input  logic [TAG_W-1:0] i_abort_tag,
    output logic             o_abort_hit,

    // reports of bursts that never reach a channel
    output logic     o_rpt_valid,
    output dmd_rpt_t o_rpt,
    input  logic     i_rpt_ready
);

  localparam int unsigned QW = $clog2(PREFETCH);
  localparam int unsigned QCW = $clog2(PREFETCH + 1);
  localparam int unsigned BEAT_W = $clog2(DESC_BYTES / AXI_SW);
  localparam int unsigned DESC_LSB = $clog2(DESC_BYTES);

  typedef enum logic [2:0] {
    HEAD_IDLE,
    HEAD_CONVERT,
    HEAD_WAIT,
    HEAD_REPORT
  } head_state_e;

  typedef struct packed {
    logic ready;
    logic aborted;
    logic err;
    logic parity;
    logic [1:0] resp;
    logic reported;
    logic [CHECK_W-1:0] check;
    logic [TAG_W-1:0] tag;
  } entry_t;

  entry_t [PREFETCH-1:0] entry_r, entry_nxt;
  desc_t [PREFETCH-1:0] desc_r;
  logic [QW-1:0] head_ptr_r, head_ptr_nxt;
  logic [QW-1:0] tail_ptr_r, tail_ptr_nxt;
  logic [QW-1:0] fill_ptr_r, fill_ptr_nxt;
  logic [QCW-1:0] count_r, count_nxt;
  logic [BEAT_W-1:0] beat_r, beat_nxt;
  logic [QCW-1:0] discard_r, discard_nxt;
  logic [QCW-1:0] reads_r, reads_nxt;
  logic [PTR_W-1:0] desc_head_r, desc_head_nxt;
  logic [TAG_W-1:0] read_seq_r, read_seq_nxt;
  logic [TAG_W-1:0] rd_tag_r, rd_tag_nxt;
  logic [1:0][PTR_W-1:0] half_flight_r, half_flight_nxt;
  logic rd_valid_r, rd_valid_nxt;
  logic [AXI_AW-1:0] rd_addr_r, rd_addr_nxt;
  head_state_e head_state_r, head_state_nxt;
  dmd_rpt_t head_rpt_r, head_rpt_nxt;
  logic rpt_valid_r, rpt_valid_nxt;
  dmd_rpt_t rpt_r, rpt_nxt;
  logic [QW-1:0] rpt_slot_r, rpt_slot_nxt;

  logic [PTR_W-1:0] ptr_mask;
  logic [PTR_W-1:0] index_mask;
  logic [PTR_W-1:0] in_flight;
  logic [PTR_W:0] ring_entries;
  logic [PTR_W-1:0] read_ptr;
  logic [PTR_W-1:0] read_index;
  logic half_start;
  logic half_busy;
  logic fetch_go;
  logic rd_take;
  logic beat_keep;
  logic head_pop;
  logic head_abort;
  logic head_held;

  logic [3:0][31:0] head_desc;
  logic [CH_W-1:0] head_ch;
  logic [CHECK_W-1:0] arrive_check;
  logic [UW_LEN_W-1:0] head_uw_len;
  logic conv_start;
  logic conv_busy;
  logic conv_done;
  logic conv_late;
  logic [SIDX_W-1:0] conv_nominal;
  logic [SIDX_W-1:0] conv_span_start;
  logic [SIDX_W-1:0] conv_span_end;
  logic [TIME_W-1:0] conv_deadline;

  logic [PREFETCH-1:0] early;
  logic [QW-1:0] early_pick;
  logic [QW-1:0] early_slot;
  logic [QW-1:0] abort_slot;
  logic early_any;

  function automatic logic [QW-1:0] bump(input logic [QW-1:0] p);
    return p + QW'(1);
  endfunction

  function automatic dmd_rpt_t short_report(input logic [TAG_W-1:0] tag, input logic [CH_W-1:0] ch,
                                            input dmd_status_e status, input logic [7:0] detail);
    short_report = '0;
    short_report.tag = tag;
    short_report.ch = ch;
    short_report.status = status;
    short_report.detail = detail;
  endfunction

  // fetch
  assign ptr_mask = PTR_W'((1 << (32'(i_ring_log2) + 1)) - 1);
  assign index_mask = ptr_mask >> 1;
  assign ring_entries = (PTR_W + 1)'(1) << i_ring_log2;
  assign read_ptr = PTR_W'(read_seq_r) & ptr_mask;
  assign in_flight = (read_ptr - i_rpt_tail) & ptr_mask;
  assign read_index = read_ptr & index_mask;

  // Descriptor numbers stay unique among the bursts in flight: the first number of each half of
  // the number space waits until no burst of that half from the previous lap is in flight.
  assign half_start = read_seq_r[TAG_W-2:0] == '0;
  assign half_busy = half_flight_r[read_seq_r[TAG_W-1]] != '0;
  assign fetch_go = i_enable && !i_halted && !i_flush && !rd_valid_r &&
                    read_ptr != i_desc_tail && 32'(count_r) < PREFETCH &&
                    (PTR_W + 1)'(in_flight) < ring_entries && !(half_start && half_busy);
  assign rd_take = rd_valid_r && i_rd_ready;
  assign beat_keep = i_beat_valid && discard_r == '0;

  // head descriptor
  assign head_desc = desc_r[head_ptr_r][3:0];
  assign head_ch = head_desc[0][D0_CH_LSB+:CH_W];
  assign head_abort = entry_r[head_ptr_r].aborted ||
                      (i_abort_valid && i_abort_tag == entry_r[head_ptr_r].tag && !entry_r[head_ptr_r].reported);

  // a report still in the register has not reached the report queue, so its entry stays
  assign head_held = rpt_valid_r && rpt_slot_r == head_ptr_r;

  always_comb begin
    unique case (uw_len_e'(head_desc[0][D0_UW_LEN_LSB+:2]))
      UW_32:   head_uw_len = UW_LEN_W'(32);
      UW_48:   head_uw_len = UW_LEN_W'(48);
      default: head_uw_len = UW_LEN_W'(64);
    endcase
  end

  // descriptor checks, the lowest failing number wins
  function automatic logic [CHECK_W-1:0] check_of(
      input logic [31:0] word0, input logic [31:0] word2, input logic [2:0] address_low,
      input logic reserved_words, input logic [CHANNELS-1:0] ch_enable,
      input logic [UW_SLOTS-1:0] uw_written);
    logic [W_W-1:0] w;
    logic [PL_W-1:0] pl;
    logic [PP_W-1:0] pp;
    logic [NDATA_W-1:0] ndata;
    w = word0[D0_W_LSB+:W_W];
    pl = word0[D0_PL_LSB+:PL_W];
    pp = word0[D0_PP_LSB+:PP_W];
    ndata = word2[D2_NDATA_LSB+:NDATA_W];
    check_of = '0;
    if (address_low != '0) check_of = CHECK_W'(8);
    if (pl > PL_W'(PL_MAX) || (pl != '0 && (pp < PP_W'(PP_MIN) || pp > PP_W'(PP_MAX)))) begin
      check_of = CHECK_W'(7);
    end
    if (ndata < NDATA_W'(NDATA_MIN) || ndata > NDATA_W'(NDATA_MAX)) check_of = CHECK_W'(6);
    if (!uw_written[word0[D0_UW_IDX_LSB+:UW_IDX_W]]) check_of = CHECK_W'(5);
    if (word0[D0_UW_LEN_LSB+:2] == 2'd3) check_of = CHECK_W'(4);
    if (w > W_W'(W_MAX)) check_of = CHECK_W'(3);
    if (!ch_enable[word0[D0_CH_LSB+:CH_W]]) check_of = CHECK_W'(2);
    if (word0[3] || word0[31:29] != '0 || word2[15:14] != '0 || reserved_words ||
        (pl == '0 && pp != '0) || (!word0[D0_GAIN_FIXED] && word2[D2_GAIN_LSB+:GAIN_W] != '0)) begin
      check_of = CHECK_W'(1);
    end
  endfunction

  // a descriptor is checked in the cycle of its last beat, which carries words 6 and 7
  assign arrive_check = check_of(
      desc_r[fill_ptr_r][0],
      desc_r[fill_ptr_r][2],
      desc_r[fill_ptr_r][3][2:0],
      desc_r[fill_ptr_r][5:4] != '0 || i_beat_data != '0,
      i_ch_enable,
      i_uw_written
  );

  wfec_dmd_ctrl_conv u_conv (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (conv_start),
      .i_begin     (head_desc[1][D1_START_LSB+:TIME_W]),
      .i_now       (i_time),
      .i_t0        (i_ch_start[head_ch] - sample0_lead(i_ch_r[head_ch])),
      .i_r         (i_ch_r[head_ch]),
      .i_w         (head_desc[0][D0_W_LSB+:W_W]),
      .i_uw_len    (head_uw_len),
      .o_busy      (conv_busy),
      .o_done      (conv_done),
      .o_late      (conv_late),
      .o_nominal   (conv_nominal),
      .o_span_start(conv_span_start),
      .o_span_end  (conv_span_end),
      .o_deadline  (conv_deadline)
  );

  always_comb begin
    o_burst = '0;
    o_burst.tag = entry_r[head_ptr_r].tag;
    o_burst.ch = head_ch;
    o_burst.w = head_desc[0][D0_W_LSB+:W_W];
    o_burst.uw_idx = head_desc[0][D0_UW_IDX_LSB+:UW_IDX_W];
    o_burst.uw_len = head_uw_len;
    o_burst.pl = head_desc[0][D0_PL_LSB+:PL_W];
    o_burst.pp = head_desc[0][D0_PP_LSB+:PP_W];
    o_burst.ndata = head_desc[2][D2_NDATA_LSB+:NDATA_W];
    o_burst.gain_fixed = head_desc[0][D0_GAIN_FIXED];
    o_burst.gain = head_desc[2][D2_GAIN_LSB+:GAIN_W];
    o_burst.out_addr = head_desc[3][D3_ADDR_LSB+:AXI_AW];
    o_burst.nominal = conv_nominal;
    o_burst.span_start = conv_span_start;
    o_burst.span_end = conv_span_end;
    o_burst.deadline = conv_deadline;
  end

  // entries that report without reaching the head: failed reads, failed checks, aborts
  always_comb begin
    early = '0;
    for (int k = 0; k < PREFETCH; k++) begin
      logic [QW-1:0] slot;
      slot = head_ptr_r + QW'(k);
      early[k] = 32'(k) < 32'(count_r) && entry_r[slot].ready && !entry_r[slot].reported &&
                 (entry_r[slot].aborted || entry_r[slot].err || entry_r[slot].parity ||
                  entry_r[slot].check != '0 || !i_ch_enable[desc_r[slot][0][D0_CH_LSB+:CH_W]]) &&
                 !(k == 0 && head_state_r != HEAD_IDLE);
    end
    early_any  = early != '0;
    early_pick = '0;
    for (int k = PREFETCH - 1; k >= 0; k--) begin
      if (early[k]) early_pick = QW'(k);
    end
    early_slot = head_ptr_r + early_pick;
  end

  always_comb begin
    entry_nxt = entry_r;
    head_ptr_nxt = head_ptr_r;
    tail_ptr_nxt = tail_ptr_r;
    fill_ptr_nxt = fill_ptr_r;
    count_nxt = count_r;
    beat_nxt = beat_r;
    discard_nxt = discard_r;
    reads_nxt = reads_r;
    desc_head_nxt = desc_head_r;
    read_seq_nxt = read_seq_r;
    rd_tag_nxt = rd_tag_r;
    half_flight_nxt = half_flight_r;
    rd_valid_nxt = rd_valid_r;
    rd_addr_nxt = rd_addr_r;
    head_state_nxt = head_state_r;
    head_rpt_nxt = head_rpt_r;
    rpt_valid_nxt = rpt_valid_r;
    rpt_nxt = rpt_r;
    rpt_slot_nxt = rpt_slot_r;
    o_dispatch = '0;
    o_abort_hit = 1'b0;
    conv_start = 1'b0;
    head_pop = 1'b0;
    abort_slot = '0;

    // bursts in flight in each half of the number space
    if (fetch_go) begin
      half_flight_nxt[read_seq_r[TAG_W-1]] = half_flight_nxt[read_seq_r[TAG_W-1]] + PTR_W'(1);
    end
    if (i_rpt_done) begin
      half_flight_nxt[i_rpt_done_half] = half_flight_nxt[i_rpt_done_half] - PTR_W'(1);
    end

    // read request, the entry is reserved when the DMA takes it
    if (fetch_go) begin
      rd_valid_nxt = 1'b1;
      rd_addr_nxt  = i_desc_base + (AXI_AW'(read_index) << DESC_LSB);
      rd_tag_nxt   = read_seq_r;
      read_seq_nxt = read_seq_r + TAG_W'(1);
    end
    if (rd_take) begin
      rd_valid_nxt = 1'b0;
      reads_nxt = reads_nxt + QCW'(1);
      if (i_halted) begin
        discard_nxt = discard_nxt + QCW'(1);
      end else begin
        entry_nxt[tail_ptr_r] = '0;
        entry_nxt[tail_ptr_r].tag = rd_tag_r;
        tail_ptr_nxt = bump(tail_ptr_r);
        count_nxt = count_nxt + QCW'(1);
      end
    end

    // beats, in issue order. DESC_HEAD passes a slot only once its last beat is in, so
    // firmware never rewrites a slot that is still to be read.
    if (i_beat_valid && i_beat_last) begin
      reads_nxt = reads_nxt - QCW'(1);
      desc_head_nxt = (desc_head_r + PTR_W'(1)) & ptr_mask;
    end
    if (i_beat_valid && i_beat_last && discard_r != '0) discard_nxt = discard_nxt - QCW'(1);
    if (beat_keep) begin
      beat_nxt = beat_r + BEAT_W'(1);
      if (!entry_r[fill_ptr_r].aborted) begin
        if (i_beat_err && !entry_nxt[fill_ptr_r].err && !entry_nxt[fill_ptr_r].parity) begin
          entry_nxt[fill_ptr_r].err  = 1'b1;
          entry_nxt[fill_ptr_r].resp = i_beat_resp;
        end
        if (i_beat_parity && !i_beat_err && !entry_nxt[fill_ptr_r].err) begin
          entry_nxt[fill_ptr_r].parity = 1'b1;
        end
      end
      if (i_beat_last) begin
        if (!entry_r[fill_ptr_r].aborted && !entry_nxt[fill_ptr_r].err &&
            !entry_nxt[fill_ptr_r].parity) begin
          entry_nxt[fill_ptr_r].check = arrive_check;
        end
        entry_nxt[fill_ptr_r].ready = 1'b1;
        fill_ptr_nxt = bump(fill_ptr_r);
        beat_nxt = '0;
      end
    end

    // abort of a burst that has not reached a channel
    if (i_abort_valid) begin
      for (int k = 0; k < PREFETCH; k++) begin
        if (32'(k) < 32'(count_r)) begin
          abort_slot = head_ptr_r + QW'(k);
          if (entry_r[abort_slot].tag == i_abort_tag && !entry_r[abort_slot].reported &&
              !entry_r[abort_slot].aborted && !entry_r[abort_slot].err &&
              !entry_r[abort_slot].parity && entry_r[abort_slot].check == '0 &&
              !(k == 0 && head_state_r == HEAD_REPORT)) begin
            o_abort_hit = 1'b1;
            entry_nxt[abort_slot].aborted = 1'b1;
          end
        end
      end
    end

    // head: check, convert, wait for a channel slot
    unique case (head_state_r)
      HEAD_IDLE: begin
        if (count_r != '0 && entry_r[head_ptr_r].ready) begin
          if (entry_r[head_ptr_r].reported) begin
            head_pop = !head_held;
          end else if (!early[0] && !conv_busy) begin
            conv_start = 1'b1;
            head_state_nxt = HEAD_CONVERT;
          end
        end
      end

      HEAD_CONVERT: begin
        if (conv_done) begin
          if (conv_late) begin
            head_rpt_nxt   = short_report(entry_r[head_ptr_r].tag, head_ch, ST_LATE, 8'd0);
            head_state_nxt = HEAD_REPORT;
          end else begin
            head_state_nxt = HEAD_WAIT;
          end
        end
      end

      HEAD_WAIT: begin
        if (head_abort || !i_ch_enable[head_ch]) begin
          head_rpt_nxt   = short_report(entry_r[head_ptr_r].tag, head_ch, ST_ABORT, 8'd0);
          head_state_nxt = HEAD_REPORT;
        end else if (i_slot_free[head_ch]) begin
          o_dispatch[head_ch] = 1'b1;
          head_pop = 1'b1;
          head_state_nxt = HEAD_IDLE;
        end
      end

      HEAD_REPORT: ;

      default: head_state_nxt = HEAD_IDLE;
    endcase

    // a converting head that meets an abort or a disabled channel
    if (head_state_r == HEAD_CONVERT && (head_abort || !i_ch_enable[head_ch])) begin
      head_rpt_nxt   = short_report(entry_r[head_ptr_r].tag, head_ch, ST_ABORT, 8'd0);
      head_state_nxt = HEAD_REPORT;
    end

    // one report register for the head and the early entries
    if (rpt_valid_r && i_rpt_ready) rpt_valid_nxt = 1'b0;
    if (!rpt_valid_r || i_rpt_ready) begin
      if (head_state_r == HEAD_REPORT) begin
        rpt_valid_nxt = 1'b1;
        rpt_nxt = head_rpt_r;
        rpt_slot_nxt = head_ptr_r;
        entry_nxt[head_ptr_r].reported = 1'b1;
        head_state_nxt = HEAD_IDLE;
      end else if (early_any) begin
        rpt_valid_nxt = 1'b1;
        rpt_slot_nxt = early_slot;
        entry_nxt[early_slot].reported = 1'b1;
        if (entry_r[early_slot].err) begin
          rpt_nxt = short_report(
            entry_r[early_slot].tag,
            desc_r[early_slot][0][D0_CH_LSB+:CH_W],
            ST_BUS,
            {
              2'd0, entry_r[early_slot].resp, 4'd0
            }
          );
        end else if (entry_r[early_slot].parity) begin
          rpt_nxt = short_report(entry_r[early_slot].tag, desc_r[early_slot][0][D0_CH_LSB+:CH_W],
                                 ST_PARITY, 8'd3);
        end else if (entry_r[early_slot].check != '0) begin
          rpt_nxt = short_report(
            entry_r[early_slot].tag,
            desc_r[early_slot][0][D0_CH_LSB+:CH_W],
            ST_ILLEGAL,
            8'(entry_r[early_slot].check)
          );
        end else begin
          rpt_nxt = short_report(entry_r[early_slot].tag, desc_r[early_slot][0][D0_CH_LSB+:CH_W],
                                 ST_ABORT, 8'd0);
        end
      end
    end

    if (head_pop) begin
      head_ptr_nxt = bump(head_ptr_r);
      count_nxt = count_nxt - QCW'(1);
    end

    // halt drops every entry, reads in flight are absorbed
    if (i_flush) begin
      head_ptr_nxt = '0;
      tail_ptr_nxt = '0;
      fill_ptr_nxt = '0;
      count_nxt = '0;
      beat_nxt = '0;
      entry_nxt = '0;
      discard_nxt = reads_nxt;
      head_state_nxt = HEAD_IDLE;
      rpt_valid_nxt = 1'b0;
    end
    if (i_ring_restart) begin
      desc_head_nxt = '0;
      read_seq_nxt = '0;
      half_flight_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      entry_r <= '0;
      head_ptr_r <= '0;
      tail_ptr_r <= '0;
      fill_ptr_r <= '0;
      count_r <= '0;
      beat_r <= '0;
      discard_r <= '0;
      reads_r <= '0;
      desc_head_r <= '0;
      read_seq_r <= '0;
      rd_tag_r <= '0;
      half_flight_r <= '0;
      rd_valid_r <= 1'b0;
      rd_addr_r <= '0;
      head_state_r <= HEAD_IDLE;
      head_rpt_r <= '0;
      rpt_valid_r <= 1'b0;
      rpt_r <= '0;
      rpt_slot_r <= '0;
    end else begin
      entry_r <= entry_nxt;
      head_ptr_r <= head_ptr_nxt;
      tail_ptr_r <= tail_ptr_nxt;
      fill_ptr_r <= fill_ptr_nxt;
      count_r <= count_nxt;
      beat_r <= beat_nxt;
      discard_r <= discard_nxt;
      reads_r <= reads_nxt;
      desc_head_r <= desc_head_nxt;
      read_seq_r <= read_seq_nxt;
      rd_tag_r <= rd_tag_nxt;
      half_flight_r <= half_flight_nxt;
      rd_valid_r <= rd_valid_nxt;
      rd_addr_r <= rd_addr_nxt;
      head_state_r <= head_state_nxt;
      head_rpt_r <= head_rpt_nxt;
      rpt_valid_r <= rpt_valid_nxt;
      rpt_r <= rpt_nxt;
      rpt_slot_r <= rpt_slot_nxt;
    end
  end

  // descriptor words, little endian within a beat
  always_ff @(posedge i_clk) begin
    if (beat_keep) begin
      desc_r[fill_ptr_r][2*beat_r]   <= i_beat_data[31:0];
      desc_r[fill_ptr_r][2*beat_r+1] <= i_beat_data[63:32];
    end
  end

  // the reads decided, including one decided in this cycle, which a DESC_TAIL write must keep
  assign o_desc_head = desc_head_r;
  assign o_desc_read = (read_ptr + PTR_W'(fetch_go)) & ptr_mask;
  assign o_busy = rd_valid_r || reads_r != '0 || count_r != '0 || rpt_valid_r || conv_busy;
  assign o_rd_valid = rd_valid_r;
  assign o_rd_addr = rd_addr_r;
  assign o_rpt_valid = rpt_valid_r;
  assign o_rpt = rpt_r;

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count_r) <= PREFETCH);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(reads_r) <= PREFETCH);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_rd_valid && !i_rd_ready |=> o_rd_valid && $stable(
      o_rd_addr
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_rpt_valid && !i_rpt_ready && !i_flush |=> o_rpt_valid && $stable(
      o_rpt
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_dispatch));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_beat_valid |-> reads_r != '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_rpt_done && !i_ring_restart |-> half_flight_r[i_rpt_done_half] != '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   ((read_ptr - desc_head_r) & ptr_mask) ==
                   PTR_W'(reads_r) + PTR_W'(rd_valid_r));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_dispatch != '0 |-> (o_dispatch & i_slot_free) == o_dispatch);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   beat_keep && i_beat_last |-> 32'(beat_r) == DESC_BYTES / AXI_SW - 1);

  // a failed entry is never converted or dispatched
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   conv_start |-> entry_r[head_ptr_r].check == '0 && i_ch_enable[head_ch]);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_dispatch != '0 |-> entry_r[head_ptr_r].check == '0);

  // a failed entry loads the report register within PREFETCH chances, one for each older entry
  // and its own, whatever the head waits for
  logic [PREFETCH-1:0][QCW-1:0] passed_r;
  logic load_chance;
  assign load_chance = !rpt_valid_r || i_rpt_ready;

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < PREFETCH; s++) begin
      if (!i_rst_n || i_flush || !entry_r[s].ready || entry_r[s].reported) begin
        passed_r[s] <= '0;
      end else if (entry_r[s].check != '0 && load_chance && !entry_nxt[s].reported) begin
        passed_r[s] <= passed_r[s] + QCW'(1);
      end
    end
  end

  for (genvar s = 0; s < PREFETCH; s++) begin : g_bound
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(passed_r[s]) < PREFETCH);
  end
`endif

endmodule

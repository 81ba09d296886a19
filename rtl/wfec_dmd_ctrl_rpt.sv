module wfec_dmd_ctrl_rpt
  import wfec_dmd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // finished bursts: the dispatch queue first, then the channels
    input  logic     [CHANNELS:0] i_valid,
    input  dmd_rpt_t [CHANNELS:0] i_rpt,
    output logic     [CHANNELS:0] o_ready,

    // ring
    input  logic              i_halted,
    input  logic              i_flush,
    input  logic              i_ring_restart,
    input  logic [AXI_AW-1:0] i_rpt_base,
    input  logic [       3:0] i_ring_log2,
    input  logic [ PTR_W-1:0] i_rpt_head,
    output logic [ PTR_W-1:0] o_rpt_tail,
    input  logic              i_inject_arm,
    output logic              o_inject_taken,

    // report writes
    output logic                                    o_wr_valid,
    output logic [          AXI_AW-1:0]             o_wr_addr,
    output logic [RPT_BYTES/AXI_SW-1:0][AXI_DW-1:0] o_wr_data,
    input  logic                                    i_wr_ready,
    input  logic                                    i_wr_resp_valid,
    input  logic                                    i_wr_resp_err,

    output logic              o_count_late,
    output logic              o_count_missed,
    output logic              o_count_overrun,
    output logic              o_fatal,
    output logic [AXI_AW-1:0] o_fatal_addr,
    output logic              o_busy
);

  localparam int unsigned SOURCES = CHANNELS + 1;
  localparam int unsigned SRC_W = $clog2(SOURCES);
  localparam int unsigned RPT_W = $bits(dmd_rpt_t);
  localparam int unsigned RPT_LSB = $clog2(RPT_BYTES);
  localparam int unsigned QUEUE_AW = $clog2(RPT_QUEUE);
  localparam int unsigned QUEUE_CW = $clog2(RPT_QUEUE + 1);
  localparam int unsigned LATENCY = 2;

  logic [SRC_W-1:0] last_r, last_nxt;
  logic [PTR_W-1:0] tail_r, tail_nxt;
  logic wr_valid_r, wr_valid_nxt;
  logic wr_wait_r, wr_wait_nxt;
  logic [AXI_AW-1:0] wr_addr_r, wr_addr_nxt;
  logic [RPT_BYTES/AXI_SW-1:0][AXI_DW-1:0] wr_data_r, wr_data_nxt;
  logic [QUEUE_AW-1:0] wr_ptr_r, wr_ptr_nxt;
  logic [QUEUE_AW-1:0] rd_ptr_r, rd_ptr_nxt;
  logic [QUEUE_CW-1:0] count_r, count_nxt;
  logic [QUEUE_CW-1:0] stored_r, stored_nxt;
  logic [LATENCY-1:0] read_r, read_nxt;
  logic head_r, head_nxt;

  logic [PTR_W-1:0] ptr_mask;
  logic [PTR_W-1:0] index_mask;
  logic [PTR_W:0] ring_entries;
  logic [PTR_W-1:0] used;
  logic space;
  logic [SRC_W-1:0] pick;
  logic push;
  dmd_rpt_t push_rpt;
  logic pop;
  logic ram_re;
  logic arrive;
  logic [RPT_W-1:0] queue_rdata;
  dmd_rpt_t head_rpt;
  logic queue_rerr;
  logic queue_empty;
  logic queue_full;
  logic [AXI_AW-1:0] slot_addr;
  logic [7:0][31:0] words;

  // round robin over the sources, the one after the last winner first
  always_comb begin
    pick = last_r;
    for (int step = SOURCES; step >= 1; step--) begin
      logic [SRC_W:0] slot;
      slot = (SRC_W + 1)'(last_r) + (SRC_W + 1)'(step);
      if (slot >= (SRC_W + 1)'(SOURCES)) slot = slot - (SRC_W + 1)'(SOURCES);
      if (i_valid[slot[SRC_W-1:0]]) pick = slot[SRC_W-1:0];
    end
  end

  assign push = i_valid != '0 && !queue_full && !i_halted && !i_flush;
  assign push_rpt = i_rpt[pick];
  assign last_nxt = push ? pick : last_r;

  always_comb begin
    o_ready = '0;
    o_ready[pick] = push;
  end

  assign o_count_late = push && push_rpt.status == ST_LATE;
  assign o_count_missed = push && push_rpt.status == ST_NO_UW;
  assign o_count_overrun = push && push_rpt.status == ST_OVERRUN;

  // report queue, every report is written to the RAM and read back one at a time
  assign queue_full = 32'(count_r) == RPT_QUEUE;
  assign ram_re = stored_r != '0 && !head_r && read_r == '0;
  assign arrive = read_r[LATENCY-1];

  wfec_ram_2p #(
      .DEPTH      (RPT_QUEUE),
      .UNITS      (1),
      .UNIT_W     (RPT_W),
      .WRITE_WHOLE(1'b1)
  ) u_queue (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_we    (push),
      .i_waddr (wr_ptr_r),
      .i_wmask (1'b1),
      .i_wdata (push_rpt),
      .i_inject(o_inject_taken),
      .i_re    (ram_re),
      .i_raddr (rd_ptr_r),
      .o_rdata (queue_rdata),
      .o_rerr  (queue_rerr)
  );

  // the RAM output holds the head until the next read, which waits for the pop
  assign queue_empty = !head_r && !arrive;

  function automatic logic [QUEUE_AW-1:0] bump(input logic [QUEUE_AW-1:0] p);
    return (32'(p) == RPT_QUEUE - 1) ? '0 : p + QUEUE_AW'(1);
  endfunction

  always_comb begin
    wr_ptr_nxt = wr_ptr_r;
    rd_ptr_nxt = rd_ptr_r;
    count_nxt  = count_r;
    stored_nxt = stored_r;
    read_nxt   = {read_r[LATENCY-2:0], ram_re};
    head_nxt   = head_r || arrive;

    if (push) begin
      wr_ptr_nxt = bump(wr_ptr_r);
      stored_nxt = stored_nxt + QUEUE_CW'(1);
      count_nxt  = count_nxt + QUEUE_CW'(1);
    end
    if (ram_re) begin
      rd_ptr_nxt = bump(rd_ptr_r);
      stored_nxt = stored_nxt - QUEUE_CW'(1);
    end
    if (pop) begin
      count_nxt = count_nxt - QUEUE_CW'(1);
      head_nxt  = 1'b0;
    end

    if (i_flush) begin
      wr_ptr_nxt = '0;
      rd_ptr_nxt = '0;
      count_nxt  = '0;
      stored_nxt = '0;
      read_nxt   = '0;
      head_nxt   = 1'b0;
    end
  end

  assign o_inject_taken = push && i_inject_arm;
  assign head_rpt = dmd_rpt_t'(queue_rdata);

  // ring space and slot
  assign ptr_mask = PTR_W'((1 << (32'(i_ring_log2) + 1)) - 1);
  assign index_mask = ptr_mask >> 1;
  assign ring_entries = (PTR_W + 1)'(1) << i_ring_log2;
  assign used = (tail_r - i_rpt_head) & ptr_mask;
  assign space = (PTR_W + 1)'(used) < ring_entries;
  assign slot_addr = i_rpt_base + (AXI_AW'(tail_r & index_mask) << RPT_LSB);

  always_comb begin
    words = '0;
    words[0][7:0] = 8'(PTR_W'(head_rpt.tag) & index_mask);
    words[0][10:8] = head_rpt.ch;
    words[0][15:12] = head_rpt.status;
    words[0][23:16] = head_rpt.detail;
    words[0][31] = !tail_r[i_ring_log2];
    words[1] = head_rpt.metric;
    words[2] = head_rpt.thr_prod;
    words[3] = {head_rpt.freq, head_rpt.offset};
    words[4] = {head_rpt.amp, head_rpt.phase};
    words[5] = {head_rpt.rate, head_rpt.esn0};
    words[6][LLR_BYTES_W-1:0] = head_rpt.llr_bytes;
    words[6][16+:TAG_W] = head_rpt.tag;
    words[7][GAIN_W-1:0] = head_rpt.gain;
  end

  // one report write at a time
  assign pop = !queue_empty && !wr_valid_r && !wr_wait_r && space && !i_halted;

  always_comb begin
    tail_nxt = tail_r;
    wr_valid_nxt = wr_valid_r;
    wr_wait_nxt = wr_wait_r;
    wr_addr_nxt = wr_addr_r;
    wr_data_nxt = wr_data_r;
    o_fatal = 1'b0;
    o_fatal_addr = slot_addr;

    if (pop) begin
      if (queue_rerr) begin
        o_fatal = 1'b1;
      end else begin
        wr_valid_nxt = 1'b1;
        wr_addr_nxt  = slot_addr;
        for (int b = 0; b < RPT_BYTES / AXI_SW; b++) wr_data_nxt[b] = {words[2*b+1], words[2*b]};
      end
    end
    if (wr_valid_r && i_wr_ready) begin
      wr_valid_nxt = 1'b0;
      wr_wait_nxt  = 1'b1;
    end
    if (i_wr_resp_valid) begin
      wr_wait_nxt = 1'b0;
      if (i_wr_resp_err) begin
        o_fatal = 1'b1;
        o_fatal_addr = wr_addr_r;
      end else begin
        tail_nxt = (tail_r + PTR_W'(1)) & ptr_mask;
      end
    end
    if (i_ring_restart) tail_nxt = '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_r <= '0;
      tail_r <= '0;
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r <= '0;
      stored_r <= '0;
      read_r <= '0;
      head_r <= 1'b0;
      wr_valid_r <= 1'b0;
      wr_wait_r <= 1'b0;
      wr_addr_r <= '0;
      wr_data_r <= '0;
    end else begin
      last_r <= last_nxt;
      tail_r <= tail_nxt;
      wr_ptr_r <= wr_ptr_nxt;
      rd_ptr_r <= rd_ptr_nxt;
      count_r <= count_nxt;
      stored_r <= stored_nxt;
      read_r <= read_nxt;
      head_r <= head_nxt;
      wr_valid_r <= wr_valid_nxt;
      wr_wait_r <= wr_wait_nxt;
      wr_addr_r <= wr_addr_nxt;
      wr_data_r <= wr_data_nxt;
    end
  end

  assign o_rpt_tail = tail_r;
  assign o_wr_valid = wr_valid_r;
  assign o_wr_addr = wr_addr_r;
  assign o_wr_data = wr_data_r;
  assign o_busy = count_r != '0 || wr_valid_r || wr_wait_r;

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_ready));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_resp_valid |-> wr_wait_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_wr_valid && !i_wr_ready |=> o_wr_valid && $stable(
      o_wr_addr
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop |-> !queue_empty);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_valid_r |-> !wr_wait_r);

  // every queued report is stored, being read or at the head
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   32'(count_r) == 32'(stored_r) + 32'(read_r[0]) + 32'(read_r[1]) + 32'(head_r));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count_r) <= RPT_QUEUE);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> !queue_full);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) arrive |-> !head_r);

  // a waiting source is taken before any other source is taken twice
  logic [SOURCES-1:0][SRC_W:0] skipped_r;

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < SOURCES; s++) begin
      if (!i_rst_n || !i_valid[s] || o_ready[s]) skipped_r[s] <= '0;
      else if (push) skipped_r[s] <= skipped_r[s] + (SRC_W + 1)'(1);
    end
  end

  for (genvar s = 0; s < SOURCES; s++) begin : g_fair
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(skipped_r[s]) < SOURCES);
  end
`endif

endmodule

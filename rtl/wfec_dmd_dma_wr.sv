module wfec_dmd_dma_wr
  import wfec_dmd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // report writes
    input  logic                                    i_rpt_valid,
    input  logic [          AXI_AW-1:0]             i_rpt_addr,
    input  logic [RPT_BYTES/AXI_SW-1:0][AXI_DW-1:0] i_rpt_data,
    output logic                                    o_rpt_ready,
    output logic                                    o_rpt_resp_valid,
    output logic                                    o_rpt_resp_err,

    // llr writes
    input  logic                    i_llr_valid,
    input  dmd_wr_req_t             i_llr_req,
    output logic                    o_llr_ready,
    input  logic                    i_beat_valid,
    input  dmd_wr_beat_t            i_beat,
    output logic                    o_beat_ready,
    output logic                    o_llr_take,
    output logic         [CH_W-1:0] o_llr_take_ch,
    output logic                    o_llr_take_last,
    output logic                    o_resp_valid,
    output dmd_wr_resp_t            o_resp,
    output logic                    o_resp_parity,

    // axi write channels
    output logic [AXI_IDW-1:0] o_awid,
    output logic [ AXI_AW-1:0] o_awaddr,
    output logic [        7:0] o_awlen,
    output logic [        2:0] o_awsize,
    output logic [        1:0] o_awburst,
    output logic               o_awlock,
    output logic [        3:0] o_awcache,
    output logic [        2:0] o_awprot,
    output logic               o_awvalid,
    input  logic               i_awready,
    output logic [ AXI_DW-1:0] o_wdata,
    output logic [ AXI_SW-1:0] o_wstrb,
    output logic               o_wlast,
    output logic               o_wvalid,
    input  logic               i_wready,
    input  logic [AXI_IDW-1:0] i_bid,
    input  logic [        1:0] i_bresp,
    input  logic               i_bvalid,
    output logic               o_bready,

    output logic o_idle
);

  localparam int unsigned BEATS_W = 5;
  localparam int unsigned LEN_W = $clog2(AXI_MAX_BEATS);
  localparam int unsigned BEAT_LSB = $clog2(AXI_SW);
  localparam int unsigned OUT_W = $clog2(AXI_MAX_WR + 1);
  localparam int unsigned RPT_BEATS = RPT_BYTES / AXI_SW;
  localparam int unsigned RPT_BEAT_W = $clog2(RPT_BEATS);
  localparam logic [AXI_IDW-1:0] WRITE_ID = AXI_IDW'(1);

  // one axi burst of a request, in issue order
  typedef struct packed {
    logic report;
    logic final_burst;
    logic [BEATS_W-1:0] beats;
    logic [BEATS_W-1:0] req_beats;
    logic [CH_W-1:0] ch;
    logic [3:0] pad_bytes;
  } burst_t;

  logic ready_r;
  logic cur_report_r, cur_report_nxt;
  logic [BEATS_W-1:0] cur_beats_r, cur_beats_nxt;
  logic [CH_W-1:0] cur_ch_r, cur_ch_nxt;
  logic [3:0] cur_pad_r, cur_pad_nxt;
  logic [OUT_W-1:0] out_r, out_nxt;
  logic [BEATS_W-1:0] wbeat_r, wbeat_nxt;
  logic bad_r, bad_nxt;
  logic resp_err_r, resp_err_nxt;
  logic [RPT_BEATS-1:0][AXI_DW-1:0] rpt_data_r;

  logic take_rpt;
  logic take_llr;
  wfec_pkg::dma_req_t load_req;
  logic cur_valid;
  logic [AXI_AW-1:0] burst_addr;
  logic [LEN_W-1:0] burst_len;
  logic burst_final;
  logic hold;
  logic issue;
  logic aw_valid;
  logic addr_take;
  logic addr_grant;
  logic [AXI_IDW-1:0] addr_id;
  burst_t issue_burst;
  burst_t w_head;
  burst_t b_head;
  logic w_empty;
  logic w_full;
  logic b_empty;
  logic b_full;
  logic w_fire;
  logic w_done;
  logic beat_bad;
  logic b_fire;
  logic b_err;
  logic parity_push;
  logic parity_in;
  logic parity_head;
  logic parity_empty;
  logic parity_full;
  logic [$clog2(AXI_MAX_WR+1)-1:0] w_count;
  logic [$clog2(AXI_MAX_WR+1)-1:0] b_count;
  logic [$clog2(AXI_MAX_WR+2)-1:0] parity_count;

  // requests, reports first
  assign take_rpt = ready_r && !cur_valid && i_rpt_valid;
  assign take_llr = ready_r && !cur_valid && !i_rpt_valid && i_llr_valid;
  assign o_rpt_ready = take_rpt;
  assign o_llr_ready = take_llr;
  assign o_llr_take = take_llr;
  assign o_llr_take_ch = i_llr_req.ch;
  assign o_llr_take_last = i_llr_req.last;

  always_comb begin
    load_req = '0;
    if (take_rpt) begin
      load_req.addr  = i_rpt_addr;
      load_req.bytes = wfec_pkg::BYTES_W'(RPT_BYTES);
    end else begin
      load_req.addr  = i_llr_req.addr;
      load_req.bytes = wfec_pkg::BYTES_W'(i_llr_req.beats) << BEAT_LSB;
    end
  end

  // split at 128-byte boundaries
  wfec_dma_split #(
      .LEN_W(LEN_W)
  ) u_split (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_load (take_rpt || take_llr),
      .i_req  (load_req),
      .i_take (issue),
      .i_stop (1'b0),
      .o_busy (cur_valid),
      .o_addr (burst_addr),
      .o_len  (burst_len),
      .o_final(burst_final)
  );

  // bursts to the address channel while both order fifos have room
  assign hold = 32'(out_r) >= AXI_MAX_WR || w_full || b_full;

  wfec_dma_addr #(
      .CLIENTS(1),
      .LEN_W  (LEN_W)
  ) u_addr (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(cur_valid),
      .i_addr (burst_addr),
      .i_len  (burst_len),
      .i_hold (hold),
      .o_take (addr_take),
      .o_issue(issue),
      .o_grant(addr_grant),
      .o_id   (addr_id),
      .o_addr (o_awaddr),
      .o_len  (o_awlen),
      .o_size (o_awsize),
      .o_burst(o_awburst),
      .o_lock (o_awlock),
      .o_cache(o_awcache),
      .o_prot (o_awprot),
      .o_valid(aw_valid),
      .i_ready(i_awready)
  );

  always_comb begin
    issue_burst = '0;
    issue_burst.report = cur_report_r;
    issue_burst.final_burst = burst_final;
    issue_burst.beats = BEATS_W'(burst_len) + BEATS_W'(1);
    issue_burst.req_beats = cur_beats_r;
    issue_burst.ch = cur_ch_r;
    issue_burst.pad_bytes = cur_pad_r;
  end

  always_comb begin
    cur_report_nxt = cur_report_r;
    cur_beats_nxt = cur_beats_r;
    cur_ch_nxt = cur_ch_r;
    cur_pad_nxt = cur_pad_r;
    out_nxt = out_r;

    if (take_rpt) begin
      cur_report_nxt = 1'b1;
      cur_beats_nxt = BEATS_W'(RPT_BEATS);
      cur_ch_nxt = '0;
      cur_pad_nxt = '0;
    end
    if (take_llr) begin
      cur_report_nxt = 1'b0;
      cur_beats_nxt = i_llr_req.beats;
      cur_ch_nxt = i_llr_req.ch;
      cur_pad_nxt = i_llr_req.pad_bytes;
    end

    if (issue) out_nxt = out_nxt + OUT_W'(1);
    if (b_fire) out_nxt = out_nxt - OUT_W'(1);
  end

  wfec_fifo #(
      .WIDTH($bits(burst_t)),
      .DEPTH(AXI_MAX_WR)
  ) u_w_order (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(1'b0),
      .i_push (issue),
      .i_wdata(issue_burst),
      .i_pop  (w_done),
      .o_rdata(w_head),
      .o_empty(w_empty),
      .o_full (w_full),
      .o_count(w_count)
  );

  wfec_fifo #(
      .WIDTH($bits(burst_t)),
      .DEPTH(AXI_MAX_WR)
  ) u_b_order (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(1'b0),
      .i_push (issue),
      .i_wdata(issue_burst),
      .i_pop  (b_fire),
      .o_rdata(b_head),
      .o_empty(b_empty),
      .o_full (b_full),
      .o_count(b_count)
  );

  // write data; a bad beat and every later beat of its request carry no strobes
  assign beat_bad = !w_head.report && i_beat.err;
  assign o_wvalid = !w_empty && (w_head.report || i_beat_valid) && i_rst_n;
  assign o_wlast = wbeat_r == w_head.beats - BEATS_W'(1);
  assign o_wdata = w_head.report ? rpt_data_r[RPT_BEAT_W'(wbeat_r)] : i_beat.data;
  assign w_fire = o_wvalid && i_wready;
  assign w_done = w_fire && o_wlast;
  assign o_beat_ready = !w_empty && !w_head.report && i_wready;

  always_comb begin
    if (bad_r || beat_bad) o_wstrb = '0;
    else if (w_head.final_burst && o_wlast) o_wstrb = AXI_SW'({AXI_SW{1'b1}} >> w_head.pad_bytes);
    else o_wstrb = '1;
  end

  always_comb begin
    wbeat_nxt = wbeat_r;
    bad_nxt   = bad_r;
    if (w_fire) begin
      wbeat_nxt = o_wlast ? '0 : wbeat_r + BEATS_W'(1);
      if (beat_bad) bad_nxt = 1'b1;
      if (w_done && w_head.final_burst) bad_nxt = 1'b0;
    end
  end

  // the parity outcome of each request waits for its last response
  assign parity_push = w_done && w_head.final_burst;
  assign parity_in   = bad_r || (w_fire && beat_bad);

  wfec_fifo #(
      .WIDTH(1),
      .DEPTH(AXI_MAX_WR + 1)
  ) u_parity (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(1'b0),
      .i_push (parity_push),
      .i_wdata(parity_in),
      .i_pop  (b_fire && b_head.final_burst),
      .o_rdata(parity_head),
      .o_empty(parity_empty),
      .o_full (parity_full),
      .o_count(parity_count)
  );

  // responses, in order
  assign b_fire = i_bvalid && o_bready;
  assign b_err  = i_bresp[1];

  always_comb begin
    resp_err_nxt = resp_err_r;
    if (b_fire) begin
      resp_err_nxt = b_head.final_burst ? 1'b0 : (resp_err_r || b_err);
    end
  end

  always_comb begin
    o_resp = '0;
    o_resp.ch = b_head.ch;
    o_resp.beats = b_head.req_beats;
    o_resp.pad_bytes = b_head.pad_bytes;
    o_resp.err = resp_err_r || b_err;
    o_resp.final_burst = b_head.final_burst;
  end

  // every llr burst answers at once, so an error is seen before the request's last response
  assign o_resp_valid = b_fire && !b_head.report;
  assign o_resp_parity = parity_head;
  assign o_rpt_resp_valid = b_fire && b_head.final_burst && b_head.report;
  assign o_rpt_resp_err = resp_err_r || b_err;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= 1'b0;
      cur_report_r <= 1'b0;
      cur_beats_r <= '0;
      cur_ch_r <= '0;
      cur_pad_r <= '0;
      out_r <= '0;
      wbeat_r <= '0;
      bad_r <= 1'b0;
      resp_err_r <= 1'b0;
    end else begin
      ready_r <= 1'b1;
      cur_report_r <= cur_report_nxt;
      cur_beats_r <= cur_beats_nxt;
      cur_ch_r <= cur_ch_nxt;
      cur_pad_r <= cur_pad_nxt;
      out_r <= out_nxt;
      wbeat_r <= wbeat_nxt;
      bad_r <= bad_nxt;
      resp_err_r <= resp_err_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take_rpt) rpt_data_r <= i_rpt_data;
  end

  // writes carry their own ID in place of the address channel's ID 0
  assign o_awid = WRITE_ID;
  assign o_awvalid = aw_valid && i_rst_n;
  assign o_bready = ready_r && i_rst_n;
  assign o_idle = !cur_valid && !aw_valid && out_r == '0 && w_empty;

  // okay and exokay differ in bit 0 only, the other fields ride along for the write side
  logic unused;
  assign unused = ^{
    i_bid,
    addr_take,
    addr_grant,
    addr_id,
    i_bresp[0],
    w_head.req_beats,
    w_head.ch,
    b_head.beats,
    w_count,
    b_count,
    parity_count
  };

`ifndef SYNTHESIS
  localparam int unsigned PAGE_BYTES = 4096;
  localparam int unsigned PAGE_W = $clog2(PAGE_BYTES);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(out_r) <= AXI_MAX_WR);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bvalid |-> !b_empty);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   b_fire && b_head.final_burst |-> !parity_empty);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) parity_push |-> !parity_full);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_awvalid && !i_awready |=> o_awvalid && $stable(
      {o_awaddr, o_awlen}
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_wvalid && !i_wready |=> o_wvalid && $stable(
      o_wdata
  ) || !w_head.report);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_awvalid |-> 32'(o_awaddr[BEAT_LSB+:LEN_W]) + 32'(o_awlen) < AXI_MAX_BEATS);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_awvalid |-> 32'(o_awaddr[PAGE_W-1:0]) + AXI_SW * (32'(o_awlen) + 1) <= PAGE_BYTES);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_llr_valid && o_llr_ready |-> i_llr_req.beats != '0 &&
                   32'(i_llr_req.beats) <= AXI_MAX_BEATS && i_llr_req.addr[BEAT_LSB-1:0] == '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_beat_ready && i_beat_valid |-> w_fire);
  assert property (@(posedge i_clk) !i_rst_n |-> !o_awvalid && !o_wvalid && !o_bready);
`endif

endmodule

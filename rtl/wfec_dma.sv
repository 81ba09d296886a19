module wfec_dma
  import wfec_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // axi read
    output logic [AXI_IDW-1:0] o_arid,
    output logic [ AXI_AW-1:0] o_araddr,
    output logic [        7:0] o_arlen,
    output logic [        2:0] o_arsize,
    output logic [        1:0] o_arburst,
    output logic               o_arlock,
    output logic [        3:0] o_arcache,
    output logic [        2:0] o_arprot,
    output logic               o_arvalid,
    input  logic               i_arready,
    input  logic [AXI_IDW-1:0] i_rid,
    input  logic [ AXI_DW-1:0] i_rdata,
    input  logic [        1:0] i_rresp,
    input  logic               i_rlast,
    input  logic               i_rvalid,
    output logic               o_rready,

    // axi write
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

    // descriptor read, no backpressure
    input  logic         i_desc_req_valid,
    input  dma_req_t     i_desc_req,
    output logic         o_desc_req_ready,
    output logic         o_desc_beat_valid,
    output dma_rd_beat_t o_desc_beat,

    // load stream
    input  logic               i_load_req_valid,
    input  dma_req_t           i_load_req,
    input  logic               i_load_raw,
    output logic               o_load_req_ready,
    output logic               o_load_beat_valid,
    output dma_rd_beat_t       o_load_beat,
    input  logic               i_load_beat_ready,
    output logic               o_load_done,
    output logic               o_load_err,
    output logic         [1:0] o_load_resp,
    input  logic               i_load_flush,

    // harq read stream
    input  logic               i_hrd_req_valid,
    input  dma_req_t           i_hrd_req,
    output logic               o_hrd_req_ready,
    output logic               o_hrd_beat_valid,
    output dma_rd_beat_t       o_hrd_beat,
    input  logic               i_hrd_beat_ready,
    output logic               o_hrd_done,
    output logic               o_hrd_err,
    output logic         [1:0] o_hrd_resp,
    input  logic               i_hrd_flush,

    // completion write
    input  logic                  i_cpl_req_valid,
    input  dma_req_t              i_cpl_req,
    output logic                  o_cpl_req_ready,
    input  logic                  i_cpl_beat_valid,
    input  logic     [AXI_DW-1:0] i_cpl_beat,
    output logic                  o_cpl_beat_ready,
    output logic                  o_cpl_done,
    output logic                  o_cpl_err,
    output logic     [       1:0] o_cpl_resp,
    input  logic                  i_cpl_flush,

    // output write stream
    input  logic                  i_out_req_valid,
    input  dma_req_t              i_out_req,
    output logic                  o_out_req_ready,
    input  logic                  i_out_beat_valid,
    input  logic     [AXI_DW-1:0] i_out_beat,
    output logic                  o_out_beat_ready,
    output logic                  o_out_done,
    output logic                  o_out_err,
    output logic     [       1:0] o_out_resp,
    input  logic                  i_out_flush,

    // harq write stream
    input  logic                  i_hwr_req_valid,
    input  dma_req_t              i_hwr_req,
    output logic                  o_hwr_req_ready,
    input  logic                  i_hwr_beat_valid,
    input  logic     [AXI_DW-1:0] i_hwr_beat,
    output logic                  o_hwr_beat_ready,
    output logic                  o_hwr_done,
    output logic                  o_hwr_err,
    output logic     [       1:0] o_hwr_resp,
    input  logic                  i_hwr_flush
);

  localparam int unsigned LEN_W = $clog2(AXI_MAX_BEATS);
  localparam int unsigned BEAT_LSB = $clog2(AXI_SW);
  localparam int unsigned PAGE_BYTES = 4096;
  localparam int unsigned PAGE_W = $clog2(PAGE_BYTES);
  localparam int unsigned CLIENTS = 3;
  localparam int unsigned RD_CLIENTS = CLIENTS;
  localparam int unsigned WR_CLIENTS = CLIENTS;
  localparam int unsigned CLI_W = $clog2(CLIENTS);
  localparam int unsigned RD_DESC = 0;
  localparam int unsigned RD_LOAD = 1;
  localparam int unsigned RD_HRD = 2;
  localparam int unsigned WR_CPL = 0;
  localparam int unsigned WR_OUT = 1;
  localparam int unsigned WR_HWR = 2;

  // four 16-beat bursts cover the 20-cycle read latency at one beat a cycle
  localparam int unsigned LOAD_DEPTH = 64;
  localparam int unsigned HRD_DEPTH = 32;

  // one burst of buffering, about 86 percent of the W rate on long streams
  localparam int unsigned CPL_DEPTH = 2;
  localparam int unsigned OUT_DEPTH = 16;
  localparam int unsigned HWR_DEPTH = 16;

  localparam logic [2:0] SIZE_8 = 3'd3;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [3:0] CACHE_MOD = 4'b0010;
  localparam logic [2:0] PROT_NS = 3'b010;

  typedef struct packed {
    logic [CLI_W-1:0] client;
    logic [LEN_W-1:0] len;
    logic             last_burst;
  } rd_route_t;

  typedef struct packed {
    logic [CLI_W-1:0]  client;
    logic [LEN_W-1:0]  len;
    logic [AXI_SW-1:0] strb;
  } wr_route_t;

  // round robin, the client after the last winner goes first
  function automatic logic [CLI_W-1:0] rr_pick(input logic [CLIENTS-1:0] req,
                                               input logic [CLI_W-1:0] last);
    logic [CLI_W:0] slot;
    rr_pick = last;
    for (int step = CLIENTS; step >= 1; step--) begin
      slot = {1'b0, last} + (CLI_W + 1)'(step);
      if (slot >= (CLI_W + 1)'(CLIENTS)) slot = slot - (CLI_W + 1)'(CLIENTS);
      if (req[slot[CLI_W-1:0]]) rr_pick = slot[CLI_W-1:0];
    end
  endfunction

  logic ready_r;

  logic [RD_CLIENTS-1:0] rd_burst_valid;
  logic [RD_CLIENTS-1:0] rd_burst_final;
  logic [RD_CLIENTS-1:0] rd_take;
  logic [AXI_AW-1:0] rd_burst_addr[RD_CLIENTS];
  logic [LEN_W-1:0] rd_burst_len[RD_CLIENTS];
  logic [CLI_W-1:0] rd_grant;
  logic [CLI_W-1:0] rd_last_r;
  logic ar_free;
  logic ar_take;
  logic ar_valid_r;
  logic [AXI_AW-1:0] ar_addr_r;
  logic [LEN_W-1:0] ar_len_r;

  logic r_valid_r;
  logic [AXI_DW-1:0] r_data_r;
  logic [1:0] r_resp_r;
  logic r_last_r;
  logic [LEN_W-1:0] r_count_r;
  rd_route_t rq_head;
  logic rq_empty;
  logic rq_full;
  logic [$clog2(AXI_MAX_RD+1)-1:0] rq_count;
  logic rx_end;
  logic rx_last;
  logic [RD_CLIENTS-1:0] rx_valid;
  logic desc_busy;

  logic [WR_CLIENTS-1:0] wr_burst_valid;
  logic [WR_CLIENTS-1:0] wr_take;
  logic [WR_CLIENTS-1:0] wr_pop;
  logic [WR_CLIENTS-1:0] wr_resp_valid;
  logic [AXI_AW-1:0] wr_burst_addr[WR_CLIENTS];
  logic [LEN_W-1:0] wr_burst_len[WR_CLIENTS];
  logic [AXI_SW-1:0] wr_burst_strb[WR_CLIENTS];
  logic [AXI_DW-1:0] wr_data[WR_CLIENTS];
  logic [CLI_W-1:0] wr_grant;
  logic [CLI_W-1:0] wr_last_r;
  logic aw_free;
  logic aw_take;
  logic aw_valid_r;
  logic [AXI_AW-1:0] aw_addr_r;
  logic [LEN_W-1:0] aw_len_r;

  wr_route_t wq_head;
  logic wq_empty;
  logic wq_full;
  logic [$clog2(AXI_MAX_WR+1)-1:0] wq_count;
  logic [CLI_W-1:0] bq_head;
  logic bq_empty;
  logic bq_full;
  logic [$clog2(AXI_MAX_WR+1)-1:0] bq_count;
  logic b_take;
  logic w_free;
  logic w_load;
  logic w_end;
  logic [LEN_W-1:0] w_count_r;
  logic w_valid_r;
  logic [AXI_DW-1:0] w_data_r;
  logic [AXI_SW-1:0] w_strb_r;
  logic w_last_r;

  // ready after reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) ready_r <= 1'b0;
    else ready_r <= 1'b1;
  end

  assign o_rready = ready_r;
  assign o_bready = ready_r;

  // read clients
  wfec_dma_split #(
      .LEN_W(LEN_W)
  ) u_desc (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_load (i_desc_req_valid && o_desc_req_ready),
      .i_req  (i_desc_req),
      .i_take (rd_take[RD_DESC]),
      .i_stop (1'b0),
      .o_busy (desc_busy),
      .o_addr (rd_burst_addr[RD_DESC]),
      .o_len  (rd_burst_len[RD_DESC]),
      .o_final(rd_burst_final[RD_DESC])
  );

  assign o_desc_req_ready = !desc_busy;
  assign rd_burst_valid[RD_DESC] = desc_busy;

  wfec_dma_rdc #(
      .DEPTH(LOAD_DEPTH),
      .LEN_W(LEN_W)
  ) u_load (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req_valid  (i_load_req_valid),
      .i_req        (i_load_req),
      .i_raw        (i_load_raw),
      .o_req_ready  (o_load_req_ready),
      .o_beat_valid (o_load_beat_valid),
      .o_beat       (o_load_beat),
      .i_beat_ready (i_load_beat_ready),
      .o_done       (o_load_done),
      .o_err        (o_load_err),
      .o_resp       (o_load_resp),
      .i_flush      (i_load_flush),
      .o_burst_valid(rd_burst_valid[RD_LOAD]),
      .o_burst_addr (rd_burst_addr[RD_LOAD]),
      .o_burst_len  (rd_burst_len[RD_LOAD]),
      .o_burst_final(rd_burst_final[RD_LOAD]),
      .i_burst_take (rd_take[RD_LOAD]),
      .i_rx_valid   (rx_valid[RD_LOAD]),
      .i_rx_data    (r_data_r),
      .i_rx_resp    (r_resp_r),
      .i_rx_last    (rx_last),
      .i_rx_end     (rx_end && rx_valid[RD_LOAD])
  );

  // harq bytes are stored sign-extended and pass unchanged
  wfec_dma_rdc #(
      .DEPTH(HRD_DEPTH),
      .LEN_W(LEN_W)
  ) u_hrd (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req_valid  (i_hrd_req_valid),
      .i_req        (i_hrd_req),
      .i_raw        (1'b1),
      .o_req_ready  (o_hrd_req_ready),
      .o_beat_valid (o_hrd_beat_valid),
      .o_beat       (o_hrd_beat),
      .i_beat_ready (i_hrd_beat_ready),
      .o_done       (o_hrd_done),
      .o_err        (o_hrd_err),
      .o_resp       (o_hrd_resp),
      .i_flush      (i_hrd_flush),
      .o_burst_valid(rd_burst_valid[RD_HRD]),
      .o_burst_addr (rd_burst_addr[RD_HRD]),
      .o_burst_len  (rd_burst_len[RD_HRD]),
      .o_burst_final(rd_burst_final[RD_HRD]),
      .i_burst_take (rd_take[RD_HRD]),
      .i_rx_valid   (rx_valid[RD_HRD]),
      .i_rx_data    (r_data_r),
      .i_rx_resp    (r_resp_r),
      .i_rx_last    (rx_last),
      .i_rx_end     (rx_end && rx_valid[RD_HRD])
  );

  // read arbiter, round robin over descriptor, load and harq read
  assign ar_free  = !ar_valid_r || i_arready;
  assign ar_take  = (rd_burst_valid != '0) && ar_free && !rq_full;
  assign rd_grant = rr_pick(rd_burst_valid, rd_last_r);

  always_comb begin
    rd_take = '0;
    rd_take[rd_grant] = ar_take;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_valid_r <= 1'b0;
      rd_last_r  <= '0;
    end else begin
      if (ar_take) begin
        ar_valid_r <= 1'b1;
        rd_last_r  <= rd_grant;
      end else if (i_arready) begin
        ar_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (ar_take) begin
      ar_addr_r <= rd_burst_addr[rd_grant];
      ar_len_r  <= rd_burst_len[rd_grant];
    end
  end

  assign o_arid = '0;
  assign o_araddr = ar_addr_r;
  assign o_arlen = 8'(ar_len_r);
  assign o_arsize = SIZE_8;
  assign o_arburst = BURST_INCR;
  assign o_arlock = 1'b0;
  assign o_arcache = CACHE_MOD;
  assign o_arprot = PROT_NS;
  assign o_arvalid = ar_valid_r;

  // issued reads in order, one entry per outstanding burst
  wfec_fifo #(
      .WIDTH($bits(rd_route_t)),
      .DEPTH(AXI_MAX_RD)
  ) u_rd_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(1'b0),
      .i_push (ar_take),
      .i_wdata({rd_grant, rd_burst_len[rd_grant], rd_burst_final[rd_grant]}),
      .i_pop  (rx_end),
      .o_rdata(rq_head),
      .o_empty(rq_empty),
      .o_full (rq_full),
      .o_count(rq_count)
  );

  // read data stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_valid_r <= 1'b0;
      r_count_r <= '0;
    end else begin
      r_valid_r <= i_rvalid && ready_r;
      if (rx_end) r_count_r <= '0;
      else if (r_valid_r) r_count_r <= r_count_r + LEN_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rvalid) begin
      r_data_r <= i_rdata;
      r_resp_r <= i_rresp;
      r_last_r <= i_rlast;
    end
  end

  assign rx_end  = r_valid_r && r_count_r == rq_head.len;
  assign rx_last = rx_end && rq_head.last_burst;

  always_comb begin
    rx_valid = '0;
    rx_valid[rq_head.client] = r_valid_r;
  end

  // descriptor beats go straight out, the fetch only asks when it has room
  assign o_desc_beat_valid = rx_valid[RD_DESC];
  assign o_desc_beat.data  = r_data_r;
  assign o_desc_beat.last  = rx_last;
  assign o_desc_beat.err   = r_resp_r[1];
  assign o_desc_beat.resp  = r_resp_r;

  // write clients
  wfec_dma_wrc #(
      .DEPTH(CPL_DEPTH),
      .LEN_W(LEN_W)
  ) u_cpl (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req_valid  (i_cpl_req_valid),
      .i_req        (i_cpl_req),
      .o_req_ready  (o_cpl_req_ready),
      .i_beat_valid (i_cpl_beat_valid),
      .i_beat       (i_cpl_beat),
      .o_beat_ready (o_cpl_beat_ready),
      .o_done       (o_cpl_done),
      .o_err        (o_cpl_err),
      .o_resp       (o_cpl_resp),
      .i_flush      (i_cpl_flush),
      .o_burst_valid(wr_burst_valid[WR_CPL]),
      .o_burst_addr (wr_burst_addr[WR_CPL]),
      .o_burst_len  (wr_burst_len[WR_CPL]),
      .o_burst_strb (wr_burst_strb[WR_CPL]),
      .i_burst_take (wr_take[WR_CPL]),
      .i_data_pop   (wr_pop[WR_CPL]),
      .o_data       (wr_data[WR_CPL]),
      .i_resp_valid (wr_resp_valid[WR_CPL]),
      .i_resp       (i_bresp)
  );

  wfec_dma_wrc #(
      .DEPTH(OUT_DEPTH),
      .LEN_W(LEN_W)
  ) u_out (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req_valid  (i_out_req_valid),
      .i_req        (i_out_req),
      .o_req_ready  (o_out_req_ready),
      .i_beat_valid (i_out_beat_valid),
      .i_beat       (i_out_beat),
      .o_beat_ready (o_out_beat_ready),
      .o_done       (o_out_done),
      .o_err        (o_out_err),
      .o_resp       (o_out_resp),
      .i_flush      (i_out_flush),
      .o_burst_valid(wr_burst_valid[WR_OUT]),
      .o_burst_addr (wr_burst_addr[WR_OUT]),
      .o_burst_len  (wr_burst_len[WR_OUT]),
      .o_burst_strb (wr_burst_strb[WR_OUT]),
      .i_burst_take (wr_take[WR_OUT]),
      .i_data_pop   (wr_pop[WR_OUT]),
      .o_data       (wr_data[WR_OUT]),
      .i_resp_valid (wr_resp_valid[WR_OUT]),
      .i_resp       (i_bresp)
  );

  wfec_dma_wrc #(
      .DEPTH(HWR_DEPTH),
      .LEN_W(LEN_W)
  ) u_hwr (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req_valid  (i_hwr_req_valid),
      .i_req        (i_hwr_req),
      .o_req_ready  (o_hwr_req_ready),
      .i_beat_valid (i_hwr_beat_valid),
      .i_beat       (i_hwr_beat),
      .o_beat_ready (o_hwr_beat_ready),
      .o_done       (o_hwr_done),
      .o_err        (o_hwr_err),
      .o_resp       (o_hwr_resp),
      .i_flush      (i_hwr_flush),
      .o_burst_valid(wr_burst_valid[WR_HWR]),
      .o_burst_addr (wr_burst_addr[WR_HWR]),
      .o_burst_len  (wr_burst_len[WR_HWR]),
      .o_burst_strb (wr_burst_strb[WR_HWR]),
      .i_burst_take (wr_take[WR_HWR]),
      .i_data_pop   (wr_pop[WR_HWR]),
      .o_data       (wr_data[WR_HWR]),
      .i_resp_valid (wr_resp_valid[WR_HWR]),
      .i_resp       (i_bresp)
  );

  // write arbiter, round robin over completion, output and harq write
  assign aw_free  = !aw_valid_r || i_awready;
  assign aw_take  = (wr_burst_valid != '0) && aw_free && !bq_full;
  assign wr_grant = rr_pick(wr_burst_valid, wr_last_r);

  always_comb begin
    wr_take = '0;
    wr_take[wr_grant] = aw_take;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_valid_r <= 1'b0;
      wr_last_r  <= '0;
    end else begin
      if (aw_take) begin
        aw_valid_r <= 1'b1;
        wr_last_r  <= wr_grant;
      end else if (i_awready) begin
        aw_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_take) begin
      aw_addr_r <= wr_burst_addr[wr_grant];
      aw_len_r  <= wr_burst_len[wr_grant];
    end
  end

  assign o_awid = '0;
  assign o_awaddr = aw_addr_r;
  assign o_awlen = 8'(aw_len_r);
  assign o_awsize = SIZE_8;
  assign o_awburst = BURST_INCR;
  assign o_awlock = 1'b0;
  assign o_awcache = CACHE_MOD;
  assign o_awprot = PROT_NS;
  assign o_awvalid = aw_valid_r;

  // write data order, popped by the last beat of each burst
  wfec_fifo #(
      .WIDTH($bits(wr_route_t)),
      .DEPTH(AXI_MAX_WR)
  ) u_wr_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(1'b0),
      .i_push (aw_take),
      .i_wdata({wr_grant, wr_burst_len[wr_grant], wr_burst_strb[wr_grant]}),
      .i_pop  (w_load && w_end),
      .o_rdata(wq_head),
      .o_empty(wq_empty),
      .o_full (wq_full),
      .o_count(wq_count)
  );

  // write response order, popped by each response
  wfec_fifo #(
      .WIDTH(CLI_W),
      .DEPTH(AXI_MAX_WR)
  ) u_b_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(1'b0),
      .i_push (aw_take),
      .i_wdata(wr_grant),
      .i_pop  (b_take),
      .o_rdata(bq_head),
      .o_empty(bq_empty),
      .o_full (bq_full),
      .o_count(bq_count)
  );

  // write data stage
  assign w_free = !w_valid_r || i_wready;
  assign w_load = !wq_empty && w_free;
  assign w_end  = w_count_r == wq_head.len;

  always_comb begin
    wr_pop = '0;
    wr_pop[wq_head.client] = w_load;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_valid_r <= 1'b0;
      w_count_r <= '0;
    end else begin
      if (w_load) begin
        w_valid_r <= 1'b1;
        w_count_r <= w_end ? '0 : w_count_r + LEN_W'(1);
      end else if (i_wready) begin
        w_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (w_load) begin
      w_data_r <= wr_data[wq_head.client];
      w_strb_r <= w_end ? wq_head.strb : '1;
      w_last_r <= w_end;
    end
  end

  assign o_wdata  = w_data_r;
  assign o_wstrb  = w_strb_r;
  assign o_wlast  = w_last_r;
  assign o_wvalid = w_valid_r;

  // write responses
  assign b_take   = i_bvalid && ready_r;

  always_comb begin
    wr_resp_valid = '0;
    wr_resp_valid[bq_head] = b_take;
  end

`ifndef SYNTHESIS
  localparam int unsigned OPEN_W = 4;

  logic [OPEN_W-1:0] sva_rd_open;
  logic [OPEN_W-1:0] sva_wr_open;
  logic [AXI_AW+LEN_W-1:0] sva_ar_payload;
  logic [AXI_AW+LEN_W-1:0] sva_aw_payload;
  logic [AXI_DW+AXI_SW:0] sva_w_payload;

  assign sva_ar_payload = {o_araddr, ar_len_r};
  assign sva_aw_payload = {o_awaddr, aw_len_r};
  assign sva_w_payload  = {o_wdata, o_wstrb, o_wlast};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sva_rd_open <= '0;
      sva_wr_open <= '0;
    end else begin
      sva_rd_open <= sva_rd_open + OPEN_W'(o_arvalid && i_arready)
          - OPEN_W'(i_rvalid && o_rready && i_rlast);
      sva_wr_open <= sva_wr_open + OPEN_W'(o_awvalid && i_awready) - OPEN_W'(i_bvalid && o_bready);
    end
  end

  // handshake stability
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_arvalid && !i_arready |=> o_arvalid && $stable(
      sva_ar_payload
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_awvalid && !i_awready |=> o_awvalid && $stable(
      sva_aw_payload
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_wvalid && !i_wready |=> o_wvalid && $stable(
      sva_w_payload
  ));

  // outstanding limits
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(sva_rd_open) <= AXI_MAX_RD);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(sva_wr_open) <= AXI_MAX_WR);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(rq_count) >= 32'(sva_rd_open));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wq_count <= bq_count);

  // no burst crosses a 128-byte, and so no 4 KB, boundary
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_arvalid |-> 32'(o_araddr[BEAT_LSB+:LEN_W]) + 32'(o_arlen) < AXI_MAX_BEATS);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_awvalid |-> 32'(o_awaddr[BEAT_LSB+:LEN_W]) + 32'(o_awlen) < AXI_MAX_BEATS);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_arvalid |->
                   32'(o_araddr[PAGE_W-1:0]) + AXI_SW * (32'(o_arlen) + 1) <= PAGE_BYTES);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_awvalid |->
                   32'(o_awaddr[PAGE_W-1:0]) + AXI_SW * (32'(o_awlen) + 1) <= PAGE_BYTES);

  // responses match what was issued
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_valid_r |-> !rq_empty);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_valid_r |-> r_last_r == rx_end);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rvalid |-> i_rid == '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_take |-> !bq_empty);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bvalid |-> i_bid == '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) aw_take |-> !wq_full);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   rq_empty || 32'(rq_head.client) < RD_CLIENTS);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(bq_head) < WR_CLIENTS || bq_empty);

  // readies high whenever out of reset
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(i_rst_n) |-> o_rready && o_bready);
`endif

endmodule

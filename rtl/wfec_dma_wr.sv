module wfec_dma_wr
  import wfec_pkg::*;
#(
    parameter int unsigned CPL_DEPTH = 2,
    parameter int unsigned OUT_DEPTH = 16,
    parameter int unsigned HWR_DEPTH = 16
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_ready,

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
    output logic                  o_cpl_parity,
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
    output logic                  o_out_parity,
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
    output logic                  o_hwr_parity,
    output logic                  o_hwr_burst,
    input  logic                  i_hwr_flush,

    // parity injection into the output and harq write buffers, or the completion buffer
    input  logic i_inject,
    input  logic i_inject_cpl,
    output logic o_inject_taken
);

  localparam int unsigned LEN_W = $clog2(AXI_MAX_BEATS);
  localparam int unsigned CLIENTS = 3;
  localparam int unsigned CLI_W = $clog2(CLIENTS);
  localparam int unsigned WR_CPL = 0;
  localparam int unsigned WR_OUT = 1;
  localparam int unsigned WR_HWR = 2;

  typedef struct packed {
    logic [CLI_W-1:0]  client;
    logic [LEN_W-1:0]  len;
    logic [AXI_SW-1:0] strb;
  } wr_route_t;

  logic [CLIENTS-1:0] burst_valid;
  logic [CLIENTS-1:0] take;
  logic [CLIENTS-1:0] pop;
  logic [CLIENTS-1:0] resp_valid;
  logic [CLIENTS-1:0][AXI_AW-1:0] burst_addr;
  logic [CLIENTS-1:0][LEN_W-1:0] burst_len;
  logic [AXI_SW-1:0] burst_strb[CLIENTS];
  logic [AXI_DW-1:0] data[CLIENTS];
  logic [CLIENTS-1:0] drop;
  logic [CLIENTS-1:0] inject_taken;
  logic hwr_inject;
  logic [CLI_W-1:0] grant;
  logic aw_take;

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

  // clients
  wfec_dma_wrc #(
      .DEPTH(CPL_DEPTH),
      .LEN_W(LEN_W)
  ) u_cpl (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_req_valid   (i_cpl_req_valid),
      .i_req         (i_cpl_req),
      .o_req_ready   (o_cpl_req_ready),
      .i_beat_valid  (i_cpl_beat_valid),
      .i_beat        (i_cpl_beat),
      .o_beat_ready  (o_cpl_beat_ready),
      .o_done        (o_cpl_done),
      .o_err         (o_cpl_err),
      .o_resp        (o_cpl_resp),
      .o_parity      (o_cpl_parity),
      .i_flush       (i_cpl_flush),
      .i_inject      (i_inject_cpl),
      .o_inject_taken(inject_taken[WR_CPL]),
      .o_burst_valid (burst_valid[WR_CPL]),
      .o_burst_addr  (burst_addr[WR_CPL]),
      .o_burst_len   (burst_len[WR_CPL]),
      .o_burst_strb  (burst_strb[WR_CPL]),
      .i_burst_take  (take[WR_CPL]),
      .i_data_pop    (pop[WR_CPL]),
      .o_data        (data[WR_CPL]),
      .o_data_drop   (drop[WR_CPL]),
      .i_resp_valid  (resp_valid[WR_CPL]),
      .i_resp        (i_bresp)
  );

  wfec_dma_wrc #(
      .DEPTH(OUT_DEPTH),
      .LEN_W(LEN_W)
  ) u_out (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_req_valid   (i_out_req_valid),
      .i_req         (i_out_req),
      .o_req_ready   (o_out_req_ready),
      .i_beat_valid  (i_out_beat_valid),
      .i_beat        (i_out_beat),
      .o_beat_ready  (o_out_beat_ready),
      .o_done        (o_out_done),
      .o_err         (o_out_err),
      .o_resp        (o_out_resp),
      .o_parity      (o_out_parity),
      .i_flush       (i_out_flush),
      .i_inject      (i_inject),
      .o_inject_taken(inject_taken[WR_OUT]),
      .o_burst_valid (burst_valid[WR_OUT]),
      .o_burst_addr  (burst_addr[WR_OUT]),
      .o_burst_len   (burst_len[WR_OUT]),
      .o_burst_strb  (burst_strb[WR_OUT]),
      .i_burst_take  (take[WR_OUT]),
      .i_data_pop    (pop[WR_OUT]),
      .o_data        (data[WR_OUT]),
      .o_data_drop   (drop[WR_OUT]),
      .i_resp_valid  (resp_valid[WR_OUT]),
      .i_resp        (i_bresp)
  );

  wfec_dma_wrc #(
      .DEPTH(HWR_DEPTH),
      .LEN_W(LEN_W)
  ) u_hwr (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_req_valid   (i_hwr_req_valid),
      .i_req         (i_hwr_req),
      .o_req_ready   (o_hwr_req_ready),
      .i_beat_valid  (i_hwr_beat_valid),
      .i_beat        (i_hwr_beat),
      .o_beat_ready  (o_hwr_beat_ready),
      .o_done        (o_hwr_done),
      .o_err         (o_hwr_err),
      .o_resp        (o_hwr_resp),
      .o_parity      (o_hwr_parity),
      .i_flush       (i_hwr_flush),
      .i_inject      (hwr_inject),
      .o_inject_taken(inject_taken[WR_HWR]),
      .o_burst_valid (burst_valid[WR_HWR]),
      .o_burst_addr  (burst_addr[WR_HWR]),
      .o_burst_len   (burst_len[WR_HWR]),
      .o_burst_strb  (burst_strb[WR_HWR]),
      .i_burst_take  (take[WR_HWR]),
      .i_data_pop    (pop[WR_HWR]),
      .o_data        (data[WR_HWR]),
      .o_data_drop   (drop[WR_HWR]),
      .i_resp_valid  (resp_valid[WR_HWR]),
      .i_resp        (i_bresp)
  );

  // one injection is one word: the output buffer takes it when both buffers push together
  assign hwr_inject = i_inject && !inject_taken[WR_OUT];
  assign o_inject_taken = inject_taken != '0;
  assign o_hwr_burst = take[WR_HWR];

  // address channel, round robin over completion, output and harq write
  wfec_dma_addr #(
      .CLIENTS(CLIENTS),
      .LEN_W  (LEN_W)
  ) u_addr (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(burst_valid),
      .i_addr (burst_addr),
      .i_len  (burst_len),
      .i_hold (bq_full),
      .o_take (take),
      .o_issue(aw_take),
      .o_grant(grant),
      .o_id   (o_awid),
      .o_addr (o_awaddr),
      .o_len  (o_awlen),
      .o_size (o_awsize),
      .o_burst(o_awburst),
      .o_lock (o_awlock),
      .o_cache(o_awcache),
      .o_prot (o_awprot),
      .o_valid(o_awvalid),
      .i_ready(i_awready)
  );

  // write data order, popped by the last beat of each burst
  wfec_fifo #(
      .WIDTH($bits(wr_route_t)),
      .DEPTH(AXI_MAX_WR)
  ) u_wr_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(1'b0),
      .i_push (aw_take),
      .i_wdata({grant, burst_len[grant], burst_strb[grant]}),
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
      .i_wdata(grant),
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
    pop = '0;
    pop[wq_head.client] = w_load;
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
      w_data_r <= data[wq_head.client];
      w_strb_r <= drop[wq_head.client] ? '0 : w_end ? wq_head.strb : '1;
      w_last_r <= w_end;
    end
  end

  assign o_wdata  = w_data_r;
  assign o_wstrb  = w_strb_r;
  assign o_wlast  = w_last_r;
  assign o_wvalid = w_valid_r;

  // write responses
  assign b_take   = i_bvalid && i_ready;

  always_comb begin
    resp_valid = '0;
    resp_valid[bq_head] = b_take;
  end

`ifndef SYNTHESIS
  localparam int unsigned OPEN_W = 4;

  logic [OPEN_W-1:0] sva_open;
  logic [AXI_DW+AXI_SW:0] sva_w_payload;

  assign sva_w_payload = {o_wdata, o_wstrb, o_wlast};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sva_open <= '0;
    end else begin
      sva_open <= sva_open + OPEN_W'(o_awvalid && i_awready) - OPEN_W'(b_take);
    end
  end

  // handshake stability
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_wvalid && !i_wready |=> o_wvalid && $stable(
      sva_w_payload
  ));

  // outstanding limits
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(sva_open) <= AXI_MAX_WR);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wq_count <= bq_count);

  // a word with bad parity never reaches memory
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   w_load && drop[wq_head.client] |=> o_wvalid && o_wstrb == '0);

  // responses match what was issued
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_take |-> !bq_empty);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bvalid |-> i_bid == '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(inject_taken));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) aw_take |-> !wq_full);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(bq_head) < CLIENTS || bq_empty);
`endif

endmodule

module wfec_dma_rd
  import wfec_pkg::*;
#(
    parameter int unsigned LOAD_DEPTH = 64,
    parameter int unsigned HRD_DEPTH  = 32
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_ready,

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

    // stop of the job in Load, first error responses of its reads
    input  logic       i_stop,
    output logic       o_load_err_now,
    output logic       o_hrd_err_now,
    output logic [1:0] o_err_resp,

    // parity injection into both buffers
    input  logic i_inject,
    output logic o_inject_taken
);

  localparam int unsigned LEN_W = $clog2(AXI_MAX_BEATS);
  localparam int unsigned CLIENTS = 3;
  localparam int unsigned CLI_W = $clog2(CLIENTS);
  localparam int unsigned RD_DESC = 0;
  localparam int unsigned RD_LOAD = 1;
  localparam int unsigned RD_HRD = 2;

  typedef struct packed {
    logic [CLI_W-1:0] client;
    logic [LEN_W-1:0] len;
    logic             last_burst;
  } rd_route_t;

  logic [CLIENTS-1:0] burst_valid;
  logic [CLIENTS-1:0] burst_final;
  logic [CLIENTS-1:0] take;
  logic [CLIENTS-1:0][AXI_AW-1:0] burst_addr;
  logic [CLIENTS-1:0][LEN_W-1:0] burst_len;
  logic [CLI_W-1:0] grant;
  logic ar_take;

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
  logic [CLIENTS-1:0] rx_valid;
  logic desc_busy;
  logic load_inject_taken;
  logic hrd_inject_taken;
  logic job_stop;

  // clients
  wfec_dma_split #(
      .LEN_W(LEN_W)
  ) u_desc (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_load (i_desc_req_valid && o_desc_req_ready),
      .i_req  (i_desc_req),
      .i_take (take[RD_DESC]),
      .i_stop (1'b0),
      .o_busy (desc_busy),
      .o_addr (burst_addr[RD_DESC]),
      .o_len  (burst_len[RD_DESC]),
      .o_final(burst_final[RD_DESC])
  );

  assign o_desc_req_ready = !desc_busy;
  assign burst_valid[RD_DESC] = desc_busy;

  wfec_dma_rdc #(
      .DEPTH(LOAD_DEPTH),
      .LEN_W(LEN_W)
  ) u_load (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_req_valid   (i_load_req_valid),
      .i_req         (i_load_req),
      .i_raw         (i_load_raw),
      .o_req_ready   (o_load_req_ready),
      .o_beat_valid  (o_load_beat_valid),
      .o_beat        (o_load_beat),
      .i_beat_ready  (i_load_beat_ready),
      .o_done        (o_load_done),
      .o_err         (o_load_err),
      .o_resp        (o_load_resp),
      .i_flush       (i_load_flush),
      .i_inject      (i_inject),
      .o_inject_taken(load_inject_taken),
      .o_err_now     (o_load_err_now),
      .o_burst_valid (burst_valid[RD_LOAD]),
      .o_burst_addr  (burst_addr[RD_LOAD]),
      .o_burst_len   (burst_len[RD_LOAD]),
      .o_burst_final (burst_final[RD_LOAD]),
      .i_burst_stop  (job_stop),
      .i_burst_take  (take[RD_LOAD]),
      .i_rx_valid    (rx_valid[RD_LOAD]),
      .i_rx_data     (r_data_r),
      .i_rx_resp     (r_resp_r),
      .i_rx_last     (rx_last),
      .i_rx_end      (rx_end && rx_valid[RD_LOAD])
  );

  // harq bytes are stored sign-extended and pass unchanged
  wfec_dma_rdc #(
      .DEPTH(HRD_DEPTH),
      .LEN_W(LEN_W)
  ) u_hrd (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_req_valid   (i_hrd_req_valid),
      .i_req         (i_hrd_req),
      .i_raw         (1'b1),
      .o_req_ready   (o_hrd_req_ready),
      .o_beat_valid  (o_hrd_beat_valid),
      .o_beat        (o_hrd_beat),
      .i_beat_ready  (i_hrd_beat_ready),
      .o_done        (o_hrd_done),
      .o_err         (o_hrd_err),
      .o_resp        (o_hrd_resp),
      .i_flush       (i_hrd_flush),
      .i_inject      (i_inject),
      .o_inject_taken(hrd_inject_taken),
      .o_err_now     (o_hrd_err_now),
      .o_burst_valid (burst_valid[RD_HRD]),
      .o_burst_addr  (burst_addr[RD_HRD]),
      .o_burst_len   (burst_len[RD_HRD]),
      .o_burst_final (burst_final[RD_HRD]),
      .i_burst_stop  (job_stop),
      .i_burst_take  (take[RD_HRD]),
      .i_rx_valid    (rx_valid[RD_HRD]),
      .i_rx_data     (r_data_r),
      .i_rx_resp     (r_resp_r),
      .i_rx_last     (rx_last),
      .i_rx_end      (rx_end && rx_valid[RD_HRD])
  );

  assign o_inject_taken = load_inject_taken || hrd_inject_taken;

  // The load and HARQ reads belong to the job in Load. Its first error response holds both
  // clients in its own cycle, before the controller's stop is registered.
  assign job_stop = i_stop || o_load_err_now || o_hrd_err_now;
  assign o_err_resp = r_resp_r;

  // address channel, round robin over descriptor, load and harq read
  wfec_dma_addr #(
      .CLIENTS(CLIENTS),
      .LEN_W  (LEN_W)
  ) u_addr (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(burst_valid),
      .i_addr (burst_addr),
      .i_len  (burst_len),
      .i_hold (rq_full),
      .o_take (take),
      .o_issue(ar_take),
      .o_grant(grant),
      .o_id   (o_arid),
      .o_addr (o_araddr),
      .o_len  (o_arlen),
      .o_size (o_arsize),
      .o_burst(o_arburst),
      .o_lock (o_arlock),
      .o_cache(o_arcache),
      .o_prot (o_arprot),
      .o_valid(o_arvalid),
      .i_ready(i_arready)
  );

  // issued reads in order, one entry per outstanding burst
  wfec_fifo #(
      .WIDTH($bits(rd_route_t)),
      .DEPTH(AXI_MAX_RD)
  ) u_rd_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(1'b0),
      .i_push (ar_take),
      .i_wdata({grant, burst_len[grant], burst_final[grant]}),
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
      r_valid_r <= i_rvalid && i_ready;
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
  assign o_desc_beat.data = r_data_r;
  assign o_desc_beat.last = rx_last;
  assign o_desc_beat.err = r_resp_r[1];
  assign o_desc_beat.parity = 1'b0;
  assign o_desc_beat.resp = r_resp_r;

`ifndef SYNTHESIS
  localparam int unsigned OPEN_W = 4;

  logic [OPEN_W-1:0] sva_open;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sva_open <= '0;
    end else begin
      sva_open <= sva_open + OPEN_W'(o_arvalid && i_arready)
          - OPEN_W'(i_rvalid && i_ready && i_rlast);
    end
  end

  // outstanding limits
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(sva_open) <= AXI_MAX_RD);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(rq_count) >= 32'(sva_open));

  // a stopped job issues no further read
  assert property (@(posedge i_clk) disable iff (!i_rst_n) job_stop |-> !take[RD_LOAD] && !take[RD_HRD]);

  // responses match what was issued
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_valid_r |-> !rq_empty);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_valid_r |-> r_last_r == rx_end);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rvalid |-> i_rid == '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   rq_empty || 32'(rq_head.client) < CLIENTS);
`endif

endmodule

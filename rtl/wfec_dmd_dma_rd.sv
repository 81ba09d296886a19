module wfec_dmd_dma_rd
  import wfec_dmd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // descriptor reads
    input  logic              i_req_valid,
    input  logic [AXI_AW-1:0] i_req_addr,
    output logic              o_req_ready,
    output logic              o_beat_valid,
    output logic [AXI_DW-1:0] o_beat_data,
    output logic              o_beat_err,
    output logic              o_beat_parity,
    output logic [       1:0] o_beat_resp,
    output logic              o_beat_last,

    input  logic i_inject_arm,
    output logic o_inject_taken,

    // axi read channels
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

    output logic o_idle
);

  localparam int unsigned DESC_BEATS = DESC_BYTES / AXI_SW;
  localparam int unsigned BUF_DEPTH = AXI_MAX_RD * DESC_BEATS;
  localparam int unsigned BUF_CW = $clog2(BUF_DEPTH + 1);
  localparam int unsigned OUT_W = $clog2(AXI_MAX_RD + 1);
  localparam int unsigned ENTRY_W = AXI_DW + 3;
  localparam int unsigned LEN_W = $clog2(AXI_MAX_BEATS);

  logic ready_r;
  logic [OUT_W-1:0] out_r, out_nxt;

  logic accept;
  logic issue;
  logic addr_take;
  logic addr_grant;
  logic ar_valid;
  logic push;
  logic pop;
  logic [ENTRY_W-1:0] push_entry;
  logic [ENTRY_W-1:0] head_entry;
  logic head_rerr;
  logic empty;
  logic full;
  logic [BUF_CW-1:0] count;
  logic [BUF_CW+OUT_W:0] reserved;

  // a read is asked for only when its beats fit in the buffer, and one address waits at a time
  assign reserved = (BUF_CW + OUT_W + 1)'(count) +
                    (BUF_CW + OUT_W + 1)'(out_r) * (BUF_CW + OUT_W + 1)'(DESC_BEATS);
  assign accept = ready_r && !ar_valid && 32'(out_r) < AXI_MAX_RD &&
                  32'(reserved) + DESC_BEATS <= BUF_DEPTH;
  assign o_req_ready = accept;

  // a descriptor is one aligned burst, so the request goes to the address channel unsplit
  wfec_dma_addr #(
      .CLIENTS(1),
      .LEN_W  (LEN_W)
  ) u_addr (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_req_valid),
      .i_addr (i_req_addr),
      .i_len  (LEN_W'(DESC_BEATS - 1)),
      .i_hold (!accept),
      .o_take (addr_take),
      .o_issue(issue),
      .o_grant(addr_grant),
      .o_id   (o_arid),
      .o_addr (o_araddr),
      .o_len  (o_arlen),
      .o_size (o_arsize),
      .o_burst(o_arburst),
      .o_lock (o_arlock),
      .o_cache(o_arcache),
      .o_prot (o_arprot),
      .o_valid(ar_valid),
      .i_ready(i_arready)
  );

  always_comb begin
    out_nxt = out_r;
    if (issue) out_nxt = out_nxt + OUT_W'(1);
    if (i_rvalid && o_rready && i_rlast) out_nxt = out_nxt - OUT_W'(1);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= 1'b0;
      out_r   <= '0;
    end else begin
      ready_r <= 1'b1;
      out_r   <= out_nxt;
    end
  end

  // read buffer with parity
  assign push = i_rvalid && o_rready;
  assign push_entry = {i_rdata, i_rresp, i_rlast};
  assign pop = !empty;
  assign o_inject_taken = push && i_inject_arm;

  wfec_fifo_ram #(
      .WIDTH(ENTRY_W),
      .DEPTH(BUF_DEPTH)
  ) u_buffer (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_clear (1'b0),
      .i_push  (push),
      .i_wdata (push_entry),
      .i_inject(o_inject_taken),
      .i_pop   (pop),
      .o_rdata (head_entry),
      .o_rerr  (head_rerr),
      .o_empty (empty),
      .o_full  (full),
      .o_count (count)
  );

  assign o_beat_valid = pop;
  assign {o_beat_data, o_beat_resp, o_beat_last} = head_entry;
  assign o_beat_err = o_beat_resp[1];
  assign o_beat_parity = head_rerr;

  assign o_arvalid = ar_valid && i_rst_n;
  assign o_rready = ready_r && i_rst_n;
  assign o_idle = !ar_valid && out_r == '0 && empty && count == '0;

  // one client, so its take is the issue
  logic unused;
  assign unused = ^{i_rid, addr_take, addr_grant};

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> !full);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rvalid |-> out_r != '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_arvalid && !i_arready |=> o_arvalid && $stable(
      o_araddr
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_arvalid |-> o_araddr[4:0] == '0);
  assert property (@(posedge i_clk) !i_rst_n |-> !o_arvalid && !o_rready);
`endif

endmodule

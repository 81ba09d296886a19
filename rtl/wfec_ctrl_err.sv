module wfec_ctrl_err
  import wfec_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // error capture of the dma clients, held until the client's next request
    input logic       i_load_err,
    input logic [1:0] i_load_resp,
    input logic       i_hrd_err,
    input logic [1:0] i_hrd_resp,
    input logic       i_out_err,
    input logic [1:0] i_out_resp,
    input logic       i_out_parity,
    input logic       i_hwr_err,
    input logic [1:0] i_hwr_resp,
    input logic       i_hwr_parity,

    // load step: a read error response
    output logic       o_load_err,
    output logic [7:0] o_load_detail,

    // write-back step: a write error response or a failed write word
    output logic            o_wb_err,
    output err_code_e       o_wb_code,
    output logic      [7:0] o_wb_detail,
    output logic            o_wb_same,
    output logic      [3:0] o_wb_client
);

  localparam int unsigned SOURCES = 6;
  localparam int unsigned LOAD = 0;
  localparam int unsigned HRD = 1;
  localparam int unsigned OUT = 2;
  localparam int unsigned HWR = 3;
  localparam int unsigned OUT_PAR = 4;
  localparam int unsigned HWR_PAR = 5;

  // The captures come from another layout part, so they are registered before use
  logic [SOURCES-1:0] seen_r, seen_prev_r, rise;
  logic [3:0][1:0] resp_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seen_r      <= '0;
      seen_prev_r <= '0;
      resp_r      <= '0;
    end else begin
      seen_r      <= {i_hwr_parity, i_out_parity, i_hwr_err, i_out_err, i_hrd_err, i_load_err};
      seen_prev_r <= seen_r;
      resp_r      <= {i_hwr_resp, i_out_resp, i_hrd_resp, i_load_resp};
    end
  end

  // each capture rises once per request
  assign rise = seen_r & ~seen_prev_r;

  always_comb begin
    o_load_err = rise[LOAD] || rise[HRD];
    o_load_detail = rise[LOAD] ? {2'b00, resp_r[LOAD], CLI_LOAD} :
        {2'b00, resp_r[HRD], CLI_HARQ_RD};
  end

  // A failed word is reported over an error response of the same request, so it carries
  // whether its request already had one
  always_comb begin
    o_wb_err    = 1'b0;
    o_wb_code   = ERR_NONE;
    o_wb_detail = '0;
    o_wb_same   = 1'b0;
    o_wb_client = CLI_OUT;
    if (rise[OUT_PAR] || rise[HWR_PAR]) begin
      o_wb_err    = 1'b1;
      o_wb_code   = ERR_PARITY;
      o_wb_detail = 8'(GRP_DMA_WR);
      o_wb_client = rise[OUT_PAR] ? CLI_OUT : CLI_HARQ_WR;
      o_wb_same   = rise[OUT_PAR] ? seen_r[OUT] : seen_r[HWR];
    end else if (rise[OUT] || rise[HWR]) begin
      o_wb_err    = 1'b1;
      o_wb_code   = ERR_BUS;
      o_wb_client = rise[OUT] ? CLI_OUT : CLI_HARQ_WR;
      o_wb_detail = rise[OUT] ? {2'b00, resp_r[OUT], CLI_OUT} : {2'b00, resp_r[HWR], CLI_HARQ_WR};
    end
  end

`ifndef SYNTHESIS
  // an error capture holds an error response
  assert property (@(posedge i_clk) disable iff (!i_rst_n) seen_r[LOAD] |-> resp_r[LOAD][1]);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) seen_r[OUT] |-> resp_r[OUT][1]);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) seen_r[HRD] |-> resp_r[HRD][1]);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) seen_r[HWR] |-> resp_r[HWR][1]);
`endif

endmodule

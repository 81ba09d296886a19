module wfec_ctrl_err
  import wfec_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // first error responses of the dma's read clients, in the cycle after the handshake
    input logic       i_load_err_now,
    input logic       i_hrd_err_now,
    input logic [1:0] i_rd_err_resp,

    // error capture of the dma's write clients, held until the client's next request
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

  localparam int unsigned SOURCES = 4;
  localparam int unsigned OUT = 0;
  localparam int unsigned HWR = 1;
  localparam int unsigned OUT_PAR = 2;
  localparam int unsigned HWR_PAR = 3;

  // The dma sits in the controller's layout part, so its captures are used as they are set. An
  // error then counts in the same cycle as an abort or watchdog expiry at the edge after its
  // response, and wins over it.
  logic [SOURCES-1:0] seen, seen_prev_r, rise;

  assign seen = {i_hwr_parity, i_out_parity, i_hwr_err, i_out_err};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) seen_prev_r <= '0;
    else seen_prev_r <= seen;
  end

  // each capture rises once per request
  assign rise = seen & ~seen_prev_r;

  always_comb begin
    o_load_err = i_load_err_now || i_hrd_err_now;
    o_load_detail = i_load_err_now ? {2'b00, i_rd_err_resp, CLI_LOAD} :
        {2'b00, i_rd_err_resp, CLI_HARQ_RD};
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
      o_wb_same   = rise[OUT_PAR] ? seen[OUT] : seen[HWR];
    end else if (rise[OUT] || rise[HWR]) begin
      o_wb_err    = 1'b1;
      o_wb_code   = ERR_BUS;
      o_wb_client = rise[OUT] ? CLI_OUT : CLI_HARQ_WR;
      o_wb_detail = rise[OUT] ? {2'b00, i_out_resp, CLI_OUT} : {2'b00, i_hwr_resp, CLI_HARQ_WR};
    end
  end

`ifndef SYNTHESIS
  // an error capture holds an error response, and the read clients never fail together
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_load_err |-> i_rd_err_resp[1]);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_load_err_now && i_hrd_err_now));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_out_err |-> i_out_resp[1]);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_hwr_err |-> i_hwr_resp[1]);
`endif

endmodule

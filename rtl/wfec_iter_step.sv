module wfec_iter_step
  import wfec_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // one step of the arp stream
    input  logic                       i_step_fire,
    input  logic                       i_decoder,
    input  logic                       i_first_pass,
    input  logic      [    ADDR_W-1:0] i_step,
    input  step_tag_t                  i_gen_tag,
    input  logic                       i_accept,
    input  logic      [           4:0] i_filler,
    output logic      [  RAM_RD_LAT:0] o_read_valid,
    output logic      [RAM_RD_LAT-1:0] o_pipe_valid,

    // llr buffer, execute side
    output llr_port_req_t o_buf_req,
    input  llr_port_rsp_t i_buf_rsp,

    // map processors
    output logic      o_step_valid,
    output siso_in_t  o_step,
    output step_tag_t o_step_tag,
    input  logic      i_out_valid,
    input  siso_out_t i_out,
    input  step_tag_t i_out_tag,

    // parity errors of the step reads
    output logic o_err_sys,
    output logic o_err_p1,
    output logic o_err_p2,
    output logic o_err_extr,

    // hard decisions of one step, by bank
    output logic              o_hard_we,
    output logic [ADDR_W-1:0] o_hard_addr,
    output logic [ LANES-1:0] o_hard_bank,
    output logic              o_inject_hard,

    input  ram_group_e i_inject_group,
    output logic       o_inject_taken
);

  localparam int unsigned LO_W = $clog2(WORD_ENTRIES);

  // step reads: sys and extrinsic at the tag address, parity at the step
  logic [ADDR_W-1:0] gen_addr;
  logic read_extr;

  assign gen_addr  = i_gen_tag.addr;
  assign read_extr = i_step_fire && !i_first_pass;

  always_comb begin
    o_buf_req = '0;
    o_buf_req[RAM_SYS].en = i_step_fire;
    o_buf_req[RAM_SYS].addr = (i_step_fire) ? WADDR_W'(gen_addr >> LO_W) : '0;
    o_buf_req[RAM_P1].en = i_step_fire && !i_decoder;
    o_buf_req[RAM_P1].addr = (i_step_fire && !i_decoder) ? WADDR_W'(i_step >> LO_W) : '0;
    o_buf_req[RAM_P2].en = i_step_fire && i_decoder;
    o_buf_req[RAM_P2].addr = (i_step_fire && i_decoder) ? WADDR_W'(i_step >> LO_W) : '0;
  end

  logic [RAM_RD_LAT-1:0] pipe_valid_r;
  logic [RAM_RD_LAT-1:0] pipe_extr_r;
  step_tag_t [RAM_RD_LAT-1:0] pipe_tag_r;
  logic [RAM_RD_LAT-1:0][LO_W-1:0] pipe_step_lo_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pipe_valid_r <= '0;
    end else begin
      pipe_valid_r <= {pipe_valid_r[RAM_RD_LAT-2:0], i_step_fire};
    end
  end

  always_ff @(posedge i_clk) begin
    pipe_extr_r    <= {pipe_extr_r[RAM_RD_LAT-2:0], read_extr};
    pipe_tag_r     <= {pipe_tag_r[RAM_RD_LAT-2:0], i_gen_tag};
    pipe_step_lo_r <= {pipe_step_lo_r[RAM_RD_LAT-2:0], i_step[LO_W-1:0]};
  end

  assign o_pipe_valid = pipe_valid_r;

  // extrinsic RAM, one unit per bank
  logic extr_we;
  logic [ADDR_W-1:0] extr_waddr;
  logic [LANES-1:0][EXT_W-1:0] extr_wdata;
  logic [LANES-1:0][EXT_W-1:0] extr_rdata;
  logic [LANES-1:0] extr_rerr;
  logic inject_extr;

  wfec_ram_2p #(
      .DEPTH (MMAX),
      .UNITS (LANES),
      .UNIT_W(EXT_W)
  ) u_extr_ram (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_we    (extr_we),
      .i_waddr (extr_waddr),
      .i_wmask ('1),
      .i_wdata (extr_wdata),
      .i_inject(inject_extr),
      .i_re    (read_extr),
      .i_raddr (gen_addr),
      .o_rdata (extr_rdata),
      .o_rerr  (extr_rerr)
  );

  // read crossbar, lane s takes bank[s] of the sys and extrinsic words
  llr_rsp_t par_rsp;
  step_tag_t data_tag;
  logic [LO_W-1:0] data_addr_lo;
  logic [LO_W-1:0] data_step_lo;
  logic data_valid;
  logic data_extr;
  siso_in_t step_nxt;
  logic sys_err;
  logic par_err;
  logic extr_err;

  assign data_valid   = pipe_valid_r[RAM_RD_LAT-1];
  assign data_extr    = pipe_extr_r[RAM_RD_LAT-1];
  assign data_tag     = pipe_tag_r[RAM_RD_LAT-1];
  assign data_addr_lo = data_tag.addr[LO_W-1:0];
  assign data_step_lo = pipe_step_lo_r[RAM_RD_LAT-1];
  assign par_rsp      = i_decoder ? i_buf_rsp[RAM_P2] : i_buf_rsp[RAM_P1];

  always_comb begin
    sys_err  = 1'b0;
    par_err  = 1'b0;
    extr_err = 1'b0;
    for (int s = 0; s < LANES; s++) begin
      step_nxt.sys[s] = i_buf_rsp[RAM_SYS].rdata[{data_tag.bank[s], data_addr_lo}];
      step_nxt.par[s] = par_rsp.rdata[{2'(s), data_step_lo}];
      step_nxt.apri[s] = data_extr ? extr_rdata[data_tag.bank[s]] : '0;
      sys_err = sys_err | i_buf_rsp[RAM_SYS].rerr[{data_tag.bank[s], data_addr_lo}];
      par_err = par_err | par_rsp.rerr[{2'(s), data_step_lo}];
      extr_err = extr_err | (data_extr && extr_rerr[s]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_step_valid <= 1'b0;
      o_read_valid <= '0;
      o_err_sys    <= 1'b0;
      o_err_p1     <= 1'b0;
      o_err_p2     <= 1'b0;
      o_err_extr   <= 1'b0;
    end else begin
      o_step_valid <= data_valid && i_accept;
      o_read_valid <= {pipe_valid_r, i_step_fire};
      o_err_sys    <= data_valid && sys_err;
      o_err_p1     <= data_valid && par_err && !i_decoder;
      o_err_p2     <= data_valid && par_err && i_decoder;
      o_err_extr   <= data_valid && extr_err;
    end
  end

  always_ff @(posedge i_clk) begin
    o_step     <= step_nxt;
    o_step_tag <= data_tag;
  end

  // siso results, registered before the inverse crossbar
  logic out_valid_r;
  siso_out_t out_r;
  step_tag_t out_tag_r;
  logic out_filler;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else begin
      out_valid_r <= i_out_valid && i_accept;
    end
  end

  always_ff @(posedge i_clk) begin
    out_r     <= i_out;
    out_tag_r <= i_out_tag;
  end

  // filler, bank 0 below F
  assign out_filler = (out_tag_r.addr < ADDR_W'(i_filler));

  always_comb begin
    extr_wdata  = '0;
    o_hard_bank = '0;
    for (int b = 0; b < LANES; b++) begin
      for (int s = 0; s < LANES; s++) begin
        if (out_tag_r.bank[s] == 2'(b)) begin
          extr_wdata[b]  = extr_wdata[b] | out_r.extr[s];
          o_hard_bank[b] = o_hard_bank[b] | out_r.hard[s];
        end
      end
    end
    if (out_filler) begin
      extr_wdata[0]  = EXT_MAX;
      o_hard_bank[0] = 1'b0;
    end
  end

  assign extr_we     = out_valid_r;
  assign extr_waddr  = out_tag_r.addr;
  assign o_hard_we   = out_valid_r;
  assign o_hard_addr = out_tag_r.addr;

  // parity injection, one write access only
  // The taken flag is registered so that no path runs from the group input to the port. The
  // controller clears the group a cycle after the flag, so the cycle after a take is skipped.
  logic inject_armed_r;
  logic inject_taken_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inject_armed_r <= 1'b1;
      inject_taken_r <= 1'b0;
    end else begin
      inject_armed_r <= !(inject_extr || o_inject_hard);
      inject_taken_r <= inject_extr || o_inject_hard;
    end
  end

  assign inject_extr    = extr_we && inject_armed_r && i_inject_group == GRP_EXTR;
  assign o_inject_hard  = o_hard_we && inject_armed_r && i_inject_group == GRP_HARD;
  assign o_inject_taken = inject_taken_r;

`ifndef SYNTHESIS
  function automatic logic banks_distinct(input logic [LANES-1:0][1:0] bank);
    logic distinct;
    distinct = 1'b1;
    for (int s = 0; s < LANES; s++) begin
      for (int t = s + 1; t < LANES; t++) distinct &= (bank[s] != bank[t]);
    end
    return distinct;
  endfunction

  // the crossbars assume one lane per bank
  wfec_iter_step_read_banks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) data_valid |-> banks_distinct(
      data_tag.bank
  ));

  wfec_iter_step_write_banks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_valid_r |-> banks_distinct(
      out_tag_r.bank
  ));
`endif

endmodule

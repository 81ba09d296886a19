module wfec_ctrl_cpl
  import wfec_pkg::*;
#(
    parameter int unsigned ROB_DEPTH = 4,
    parameter int unsigned ROB_W = $clog2(ROB_DEPTH),
    parameter int unsigned HALVES = 2,
    parameter int unsigned L_W = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // ring state
    input logic [   L_W-1:0] i_ring_log2,
    input logic [ PTR_W-1:0] i_cpl_tail,
    input logic [ TAG_W-1:0] i_index_mask,
    input logic [AXI_AW-1:0] i_tail_addr,
    input logic              i_cpl_space,

    // record buffer
    input  logic                         i_pop,
    output logic                         o_room,
    output logic [ ROB_W-1:0]            o_tail,
    output logic [   ROB_W:0]            o_count,
    input  logic                         i_adm_rec_valid,
    input  logic [ ROB_W-1:0]            i_adm_rec_index,
    input  cpl_t                         i_adm_rec,
    input  logic [HALVES-1:0]            i_seq_rec_valid,
    input  logic [HALVES-1:0][ROB_W-1:0] i_seq_rec_index,
    input  cpl_t [HALVES-1:0]            i_seq_rec,

    // halt
    input  logic              i_halt_start,
    input  logic              i_halting,
    input  logic              i_halted,
    input  logic              i_halt_done,
    output logic              o_ok,
    output logic              o_fail,
    output logic              o_idle,
    output logic [AXI_AW-1:0] o_addr,

    // completion client
    output logic                  o_cpl_req_valid,
    output dma_req_t              o_cpl_req,
    input  logic                  i_cpl_req_ready,
    output logic                  o_cpl_beat_valid,
    output logic     [AXI_DW-1:0] o_cpl_beat,
    input  logic                  i_cpl_beat_ready,
    input  logic                  i_cpl_done,
    input  logic                  i_cpl_err,
    output logic                  o_cpl_flush
);

  // record buffer
  logic [ROB_DEPTH-1:0] rob_valid_r, rob_valid_nxt;
  logic [ROB_DEPTH-1:0] rob_formed_r, rob_formed_nxt;
  cpl_t rob_rec_r[ROB_DEPTH], rob_rec_nxt[ROB_DEPTH];
  logic [ROB_W:0] rob_head_r, rob_head_nxt;
  logic [ROB_W:0] rob_tail_r, rob_tail_nxt;
  logic rob_room, rob_ready;
  cpl_t rec_out;

  // completion writer
  cpl_state_e cw_state_r, cw_state_nxt;
  logic [AXI_AW-1:0] cw_addr_r, cw_addr_nxt;
  logic cpl_ok, cpl_fail;

  assign cpl_fail = cw_state_r == CW_RESP && i_cpl_done && i_cpl_err;
  assign rob_room = (rob_tail_r - rob_head_r) != (ROB_W + 1)'(ROB_DEPTH);
  assign rob_ready = rob_valid_r[rob_head_r[ROB_W-1:0]] && rob_formed_r[rob_head_r[ROB_W-1:0]];
  assign cpl_ok = cw_state_r == CW_RESP && i_cpl_done && !i_cpl_err;

  always_comb begin
    rec_out = rob_rec_r[rob_head_r[ROB_W-1:0]];
    rec_out.phase = !i_cpl_tail[i_ring_log2];
  end

  always_comb begin
    cw_state_nxt = cw_state_r;
    cw_addr_nxt  = cw_addr_r;
    unique case (cw_state_r)
      CW_IDLE: begin
        if (rob_ready && i_cpl_space && !i_halting && !i_halted && !i_halt_start) begin
          cw_state_nxt = CW_REQ;
          cw_addr_nxt  = i_tail_addr;
        end
      end
      CW_REQ:  if (i_cpl_req_ready) cw_state_nxt = CW_LOW;
      CW_LOW:  if (i_cpl_beat_ready) cw_state_nxt = CW_HIGH;
      CW_HIGH: if (i_cpl_beat_ready) cw_state_nxt = CW_RESP;
      CW_RESP: if (i_cpl_done) cw_state_nxt = CW_IDLE;
      default: cw_state_nxt = CW_IDLE;
    endcase
  end

  assign o_cpl_req_valid = cw_state_r == CW_REQ;
  assign o_cpl_req.addr = cw_addr_r;
  assign o_cpl_req.bytes = BYTES_W'(CPL_BYTES);
  assign o_cpl_beat_valid = cw_state_r == CW_LOW || cw_state_r == CW_HIGH;
  assign o_cpl_beat = cw_state_r == CW_HIGH ? rec_out[2*AXI_DW-1:AXI_DW] : rec_out[AXI_DW-1:0];

  // a completion write is never abandoned, a halt waits for its response
  assign o_cpl_flush = 1'b0;

  always_comb begin
    rob_valid_nxt = rob_valid_r;
    rob_formed_nxt = rob_formed_r;
    rob_rec_nxt = rob_rec_r;
    rob_head_nxt = rob_head_r;
    rob_tail_nxt = rob_tail_r;

    if (i_pop) begin
      rob_valid_nxt[rob_tail_r[ROB_W-1:0]] = 1'b1;
      rob_formed_nxt[rob_tail_r[ROB_W-1:0]] = 1'b0;
      rob_tail_nxt = rob_tail_r + (ROB_W + 1)'(1);
    end
    if (i_adm_rec_valid) begin
      rob_formed_nxt[i_adm_rec_index] = 1'b1;
      rob_rec_nxt[i_adm_rec_index] = i_adm_rec;
    end
    for (int h = 0; h < HALVES; h++) begin
      if (i_seq_rec_valid[h]) begin
        rob_formed_nxt[i_seq_rec_index[h]] = 1'b1;
        rob_rec_nxt[i_seq_rec_index[h]] = i_seq_rec[h];
      end
    end
    if (cpl_ok) begin
      rob_valid_nxt[rob_head_r[ROB_W-1:0]] = 1'b0;
      rob_formed_nxt[rob_head_r[ROB_W-1:0]] = 1'b0;
      rob_head_nxt = rob_head_r + (ROB_W + 1)'(1);
    end

    if (i_halt_done) begin
      rob_valid_nxt  = '0;
      rob_formed_nxt = '0;
      rob_head_nxt   = '0;
      rob_tail_nxt   = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cw_state_r <= CW_IDLE;
      cw_addr_r <= '0;
      rob_valid_r <= '0;
      rob_formed_r <= '0;
      rob_head_r <= '0;
      rob_tail_r <= '0;
      for (int i = 0; i < ROB_DEPTH; i++) rob_rec_r[i] <= '0;
    end else begin
      cw_state_r <= cw_state_nxt;
      cw_addr_r <= cw_addr_nxt;
      rob_valid_r <= rob_valid_nxt;
      rob_formed_r <= rob_formed_nxt;
      rob_head_r <= rob_head_nxt;
      rob_tail_r <= rob_tail_nxt;
      rob_rec_r <= rob_rec_nxt;
    end
  end

  assign o_room = rob_room;
  assign o_tail = rob_tail_r[ROB_W-1:0];
  assign o_count = rob_tail_r - rob_head_r;
  assign o_ok = cpl_ok;
  assign o_fail = cpl_fail;
  assign o_idle = cw_state_r == CW_IDLE;
  assign o_addr = cw_addr_r;

`ifndef SYNTHESIS
  // records in ring order
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_cpl_req_valid |-> rec_out.tag == (i_cpl_tail[TAG_W-1:0] & i_index_mask));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(o_count) <= ROB_DEPTH);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_adm_rec_valid |-> !rob_formed_r[i_adm_rec_index] &&
                   (rob_valid_r[i_adm_rec_index] || i_pop));
  for (genvar h = 0; h < HALVES; h++) begin : g_rec_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     i_seq_rec_valid[h] |-> rob_valid_r[i_seq_rec_index[h]] &&
                     !rob_formed_r[i_seq_rec_index[h]]);
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     i_seq_rec_valid[h] && i_adm_rec_valid |->
                     i_seq_rec_index[h] != i_adm_rec_index);
  end
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   &i_seq_rec_valid |-> i_seq_rec_index[0] != i_seq_rec_index[1]);

  // completion client
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cpl_done |-> cw_state_r == CW_RESP);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_cpl_req_valid && !i_cpl_req_ready |=> o_cpl_req_valid && $stable(
      o_cpl_req
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_cpl_beat_valid && !i_cpl_beat_ready |=>
                   o_cpl_beat_valid && $stable(
      o_cpl_beat
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_halted |-> cw_state_r == CW_IDLE);

  // a record waits for ring space, and the ring wraps
  logic last_slot;
  assign last_slot = (i_cpl_tail[TAG_W-1:0] & i_index_mask) == i_index_mask;

  c_ring_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
                  rob_ready && !i_cpl_space && cw_state_r == CW_IDLE && !i_halting && !i_halted);
  c_ring_wrap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
                  cpl_ok && last_slot && rec_out.phase ##1 !rec_out.phase);
  c_ring_wrap_back :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
                  cpl_ok && last_slot && !rec_out.phase ##1 rec_out.phase);
`endif

endmodule

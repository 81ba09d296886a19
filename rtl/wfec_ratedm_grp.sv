module wfec_ratedm_grp
  import wfec_pkg::*;
#(
    parameter int unsigned SLOTS = AXI_DW / 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // step control
    input logic i_clear,
    input logic i_stop,
    input logic i_port_stop,
    input logic i_flush_buf,

    // next group from the trackers and the source
    input  logic                         i_take,
    input  logic [SLOTS-1:0]             i_slot_beat,
    input  logic [SLOTS-1:0]             i_slot_first,
    input  logic [SLOTS-1:0][       1:0] i_ram,
    input  logic [SLOTS-1:0][       1:0] i_lane,
    input  logic [SLOTS-1:0][ADDR_W-1:0] i_addr,
    input  logic [SLOTS-1:0][ LLR_W-1:0] i_value,
    output logic                         o_valid_next,
    output logic                         o_can_load,

    // combining buffers
    output logic          [LLR_RAMS-1:0] o_buf_valid,
    output logic          [LLR_RAMS-1:0] o_idle,
    output llr_load_req_t                o_req,
    input  llr_port_rsp_t                i_rsp,
    output logic                         o_parity_hit,
    output logic          [         1:0] o_parity_ram
);

  localparam int unsigned KEY_W = 1 + 2 + WADDR_W;

  logic grp_valid_r, grp_valid_nxt;
  logic grp_valid_kept;
  logic grp_fresh_r;
  logic [SLOTS-1:0] grp_en_r;
  logic [SLOTS-1:0][1:0] grp_ram_r;
  logic [SLOTS-1:0][KEY_W-1:0] grp_key_r;
  logic [SLOTS-1:0][2:0] grp_entry_r;
  logic [SLOTS-1:0][LLR_W-1:0] grp_value_r;
  logic [LLR_RAMS-1:0] wcb_done;
  logic [LLR_RAMS-1:0] wcb_parity;
  logic [LLR_RAMS-1:0][SLOTS-1:0] wcb_sel;
  logic grp_consumed;

  // a group is held until every buffer has taken its slots
  assign grp_consumed = grp_valid_r && (&wcb_done);
  assign o_can_load   = !grp_valid_r || grp_consumed;

  // the next group state without the stop of this cycle, which decides over it anyway
  assign grp_valid_kept = (grp_valid_r && !grp_consumed) || i_take;
  assign grp_valid_nxt  = grp_valid_kept && !i_stop;
  assign o_valid_next   = grp_valid_kept;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      grp_valid_r <= 1'b0;
      grp_fresh_r <= 1'b0;
    end else begin
      grp_valid_r <= grp_valid_nxt;
      grp_fresh_r <= i_take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      grp_en_r    <= '0;
      grp_ram_r   <= '0;
      grp_key_r   <= '0;
      grp_entry_r <= '0;
      grp_value_r <= '0;
    end else if (i_take) begin
      for (int i = 0; i < SLOTS; i++) begin
        grp_en_r[i]    <= i_slot_beat[i] || i_slot_first[i];
        grp_ram_r[i]   <= i_ram[i];
        grp_key_r[i]   <= {!i_slot_first[i], i_lane[i], WADDR_W'(i_addr[i] >> 3)};
        grp_entry_r[i] <= i_addr[i][2:0];
        grp_value_r[i] <= i_slot_beat[i] ? i_value[i] : '0;
      end
    end
  end

  // one combining buffer per ram
  always_comb begin
    for (int r = 0; r < LLR_RAMS; r++) begin
      for (int i = 0; i < SLOTS; i++) begin
        wcb_sel[r][i] = grp_en_r[i] && (grp_ram_r[i] == 2'(r));
      end
    end
  end

  for (genvar r = 0; r < LLR_RAMS; r++) begin : g_wcb
    wfec_ratedm_wcb #(
        .SLOTS(SLOTS),
        .KEY_W(KEY_W)
    ) u_wcb (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_clear     (i_clear),
        .i_stop      (i_port_stop),
        .i_grp_valid (grp_valid_r),
        .i_grp_fresh (grp_fresh_r),
        .i_sel       (wcb_sel[r]),
        .i_key       (grp_key_r),
        .i_entry     (grp_entry_r),
        .i_value     (grp_value_r),
        .o_done      (wcb_done[r]),
        .i_flush_buf (i_flush_buf),
        .o_buf_valid (o_buf_valid[r]),
        .o_idle      (o_idle[r]),
        .o_req       (o_req[r]),
        .i_rsp       (i_rsp[r]),
        .o_parity_err(wcb_parity[r])
    );
  end

  // first parity error decides the group
  always_comb begin
    o_parity_hit = |wcb_parity;
    o_parity_ram = '0;
    for (int r = LLR_RAMS - 1; r >= 0; r--) begin
      if (wcb_parity[r]) o_parity_ram = 2'(r);
    end
  end

`ifndef SYNTHESIS
  wfec_ratedm_grp_take_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_take && !i_stop |=> grp_valid_r && grp_fresh_r);
`endif

endmodule

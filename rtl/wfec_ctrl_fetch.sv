module wfec_ctrl_fetch
  import wfec_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // ring state
    input  logic              i_fetch_ok,
    input  logic [ PTR_W-1:0] i_head,
    input  logic [AXI_AW-1:0] i_head_addr,
    input  logic [ TAG_W-1:0] i_index_mask,
    output logic              o_issue,
    output logic              o_req_pending,
    output logic              o_busy,

    // descriptor client
    output logic         o_desc_req_valid,
    output dma_req_t     o_desc_req,
    input  logic         i_desc_req_ready,
    input  logic         i_desc_beat_valid,
    input  dma_rd_beat_t i_desc_beat,

    // oldest fetched descriptor
    output logic                  o_head_valid,
    output desc_t                 o_head_desc,
    output logic      [PTR_W-1:0] o_head_slot,
    output logic                  o_head_formed,
    output err_code_e             o_head_err,
    output logic      [      7:0] o_head_detail,
    input  logic                  i_pop,

    // abort, drain limit and halt
    input  logic        i_abort,
    input  logic [ 7:0] i_abort_index,
    output logic        o_abort_hit,
    input  logic [31:0] i_wdog_limit,
    output logic        o_hang,
    input  logic        i_halt,
    input  logic        i_clear
);

  localparam int unsigned SLOTS = PREFETCH;
  localparam int unsigned SLOT_W = $clog2(PREFETCH);
  localparam int unsigned DESC_BEATS = DESC_BYTES / AXI_SW;
  localparam int unsigned BEAT_W = $clog2(DESC_BEATS);
  localparam logic [31:0] COUNT_MAX = '1;

  logic req_valid_r, req_valid_nxt;
  logic [SLOT_W-1:0] alloc_ptr_r, alloc_ptr_nxt;
  logic [SLOT_W-1:0] fill_ptr_r, fill_ptr_nxt;
  logic [SLOT_W-1:0] pop_ptr_r, pop_ptr_nxt;
  logic [BEAT_W-1:0] beat_r, beat_nxt;
  logic [SLOT_W:0] count_r, count_nxt;
  logic [SLOT_W:0] unfilled_r, unfilled_nxt;

  logic [SLOTS-1:0] valid_r, valid_nxt;
  logic [SLOTS-1:0][1:0] resp_r, resp_nxt;
  logic [SLOTS-1:0] full_r, full_nxt;
  logic [SLOTS-1:0] err_r, err_nxt;
  logic [SLOTS-1:0] stop_r, stop_nxt;
  logic [PTR_W-1:0] slot_r[SLOTS], slot_nxt[SLOTS];
  logic [31:0] drain_r[SLOTS], drain_nxt[SLOTS];
  desc_t desc_r[SLOTS];

  logic decide;
  logic last_beat;
  logic [SLOTS-1:0] formed;
  logic [SLOTS-1:0] forming;
  logic [SLOTS-1:0] abort_match;
  logic [SLOTS-1:0] hang;

  assign o_issue = req_valid_r && i_desc_req_ready;
  assign last_beat = i_desc_beat_valid && beat_r == BEAT_W'(DESC_BEATS - 1);

  // request
  assign o_desc_req_valid = req_valid_r;
  assign o_desc_req.addr = i_head_addr;
  assign o_desc_req.bytes = BYTES_W'(DESC_BYTES);
  // the decision's own cycle counts, because a DESC_TAIL write accepted in it lands after it
  assign decide = !req_valid_r && i_fetch_ok && !i_halt && 32'(count_r) < SLOTS;
  assign o_req_pending = req_valid_r || decide;
  assign o_busy = req_valid_r || unfilled_r != '0;

  always_comb begin
    req_valid_nxt = req_valid_r;
    if (req_valid_r) begin
      req_valid_nxt = !i_desc_req_ready;
    end else if (decide) begin
      req_valid_nxt = 1'b1;
    end
  end

  // entry state
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      formed[s] = valid_r[s] && full_r[s] && (err_r[s] || stop_r[s]);
      forming[s] = last_beat && fill_ptr_r == SLOT_W'(s) &&
          (err_r[s] || stop_r[s] || i_desc_beat.err);
      abort_match[s] = i_abort && !i_halt && valid_r[s] && !formed[s] && !forming[s] &&
          !(i_pop && pop_ptr_r == SLOT_W'(s)) &&
          8'(slot_r[s][TAG_W-1:0] & i_index_mask) == i_abort_index;
      hang[s] = valid_r[s] && (err_r[s] || stop_r[s]) && !full_r[s] && !forming[s] &&
          i_wdog_limit != '0 && 33'(drain_r[s]) + 33'd1 >= 33'(i_wdog_limit);
    end
  end

  assign o_abort_hit = |abort_match;
  assign o_hang = |hang && !i_halt;

  always_comb begin
    alloc_ptr_nxt = alloc_ptr_r;
    fill_ptr_nxt = fill_ptr_r;
    pop_ptr_nxt = pop_ptr_r;
    beat_nxt = beat_r;
    count_nxt = count_r;
    unfilled_nxt = unfilled_r;
    valid_nxt = valid_r;
    full_nxt = full_r;
    err_nxt = err_r;
    stop_nxt = stop_r;
    slot_nxt = slot_r;
    drain_nxt = drain_r;
    resp_nxt = resp_r;

    // drain timers of stopped entries
    for (int s = 0; s < SLOTS; s++) begin
      if (valid_r[s] && (err_r[s] || stop_r[s]) && !full_r[s] && drain_r[s] != COUNT_MAX) begin
        drain_nxt[s] = drain_r[s] + 32'd1;
      end
      if (abort_match[s] && !err_r[s]) stop_nxt[s] = 1'b1;
    end

    // beats fill the entries in issue order
    if (i_desc_beat_valid) begin
      beat_nxt = beat_r + BEAT_W'(1);
      if (i_desc_beat.err && !stop_r[fill_ptr_r] && !err_r[fill_ptr_r]) begin
        err_nxt[fill_ptr_r]  = 1'b1;
        resp_nxt[fill_ptr_r] = i_desc_beat.resp;
      end
      if (last_beat) begin
        full_nxt[fill_ptr_r] = 1'b1;
        fill_ptr_nxt = fill_ptr_r + SLOT_W'(1);
        unfilled_nxt = unfilled_nxt - (SLOT_W + 1)'(1);
      end
    end

    if (o_issue) begin
      valid_nxt[alloc_ptr_r] = 1'b1;
      full_nxt[alloc_ptr_r] = 1'b0;
      err_nxt[alloc_ptr_r] = 1'b0;
      stop_nxt[alloc_ptr_r] = 1'b0;
      slot_nxt[alloc_ptr_r] = i_head;
      drain_nxt[alloc_ptr_r] = '0;
      alloc_ptr_nxt = alloc_ptr_r + SLOT_W'(1);
      count_nxt = count_nxt + (SLOT_W + 1)'(1);
      unfilled_nxt = unfilled_nxt + (SLOT_W + 1)'(1);
    end

    if (i_pop) begin
      valid_nxt[pop_ptr_r] = 1'b0;
      pop_ptr_nxt = pop_ptr_r + SLOT_W'(1);
      count_nxt = count_nxt - (SLOT_W + 1)'(1);
    end

    if (i_clear) begin
      alloc_ptr_nxt = '0;
      fill_ptr_nxt = '0;
      pop_ptr_nxt = '0;
      beat_nxt = '0;
      count_nxt = '0;
      unfilled_nxt = '0;
      valid_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r <= 1'b0;
      alloc_ptr_r <= '0;
      fill_ptr_r <= '0;
      pop_ptr_r <= '0;
      beat_r <= '0;
      count_r <= '0;
      unfilled_r <= '0;
      valid_r <= '0;
      full_r <= '0;
      err_r <= '0;
      stop_r <= '0;
      for (int s = 0; s < SLOTS; s++) begin
        slot_r[s]  <= '0;
        drain_r[s] <= '0;
      end
    end else begin
      req_valid_r <= req_valid_nxt;
      alloc_ptr_r <= alloc_ptr_nxt;
      fill_ptr_r <= fill_ptr_nxt;
      pop_ptr_r <= pop_ptr_nxt;
      beat_r <= beat_nxt;
      count_r <= count_nxt;
      unfilled_r <= unfilled_nxt;
      valid_r <= valid_nxt;
      full_r <= full_nxt;
      err_r <= err_nxt;
      stop_r <= stop_nxt;
      slot_r <= slot_nxt;
      drain_r <= drain_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    resp_r <= resp_nxt;
  end

  // descriptor words, little endian, two per beat
  always_ff @(posedge i_clk) begin
    if (i_desc_beat_valid) begin
      desc_r[fill_ptr_r][2*beat_r]   <= i_desc_beat.data[31:0];
      desc_r[fill_ptr_r][2*beat_r+1] <= i_desc_beat.data[63:32];
    end
  end

  // oldest entry
  assign o_head_valid = valid_r[pop_ptr_r] && full_r[pop_ptr_r];
  assign o_head_desc = desc_r[pop_ptr_r];
  assign o_head_slot = slot_r[pop_ptr_r];
  assign o_head_formed = err_r[pop_ptr_r] || stop_r[pop_ptr_r];
  assign o_head_err = err_r[pop_ptr_r] ? ERR_BUS : ERR_ABORT;
  assign o_head_detail = err_r[pop_ptr_r] ? {2'b00, resp_r[pop_ptr_r], CLI_DESC} : 8'h00;

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   req_valid_r && !i_desc_req_ready |=> req_valid_r && $stable(
      o_desc_req
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_desc_beat_valid |-> unfilled_r != '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_desc_beat_valid |-> i_desc_beat.last == last_beat);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_desc_beat_valid |-> !i_desc_beat.parity);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count_r) <= SLOTS);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) unfilled_r <= count_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_issue |-> 32'(count_r) < SLOTS);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_head_valid);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clear |-> !o_busy);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(abort_match));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(valid_r) == 32'(count_r));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   valid_r[pop_ptr_r] && valid_r[(pop_ptr_r+SLOT_W'(1))] |->
                   slot_r[(pop_ptr_r+SLOT_W'(1))] ==
                   ((slot_r[pop_ptr_r] + PTR_W'(1)) & {i_index_mask, 1'b1}));

  c_bus_fetch :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
                  i_desc_beat_valid && i_desc_beat.err && !stop_r[fill_ptr_r] && !err_r[fill_ptr_r]);
  c_abort_fetch :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_abort_hit);
  c_drain_hang_fetch :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_hang);
`endif

endmodule

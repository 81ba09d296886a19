module wfec_skid #(
    parameter int unsigned WIDTH = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // upstream
    input  logic             i_valid,
    input  logic [WIDTH-1:0] i_data,
    output logic             o_ready,

    // downstream
    output logic             o_valid,
    output logic [WIDTH-1:0] o_data,
    input  logic             i_ready,
    output logic             o_valid_next
);

  logic ready_r, ready_nxt;
  logic valid_r, valid_nxt;
  logic spare_r, spare_nxt;
  logic [WIDTH-1:0] data_r;
  logic [WIDTH-1:0] spare_data_r;

  logic push;
  logic pop;
  logic load_data;
  logic load_spare;
  logic from_spare;

  assign push = i_valid && ready_r;
  assign pop  = i_ready && valid_r;

  // the spare register catches the word offered while the head is held
  always_comb begin
    valid_nxt  = valid_r;
    spare_nxt  = spare_r;
    load_data  = 1'b0;
    load_spare = 1'b0;
    from_spare = 1'b0;

    if (pop || !valid_r) begin
      if (spare_r) begin
        valid_nxt  = 1'b1;
        spare_nxt  = 1'b0;
        load_data  = 1'b1;
        from_spare = 1'b1;
      end else begin
        valid_nxt = push;
        load_data = push;
      end
    end else if (push) begin
      spare_nxt  = 1'b1;
      load_spare = 1'b1;
    end
  end

  // ready is kept in its own flop, so the upstream port sees no gate after it
  assign ready_nxt = !spare_nxt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= 1'b1;
      valid_r <= 1'b0;
      spare_r <= 1'b0;
    end else begin
      ready_r <= ready_nxt;
      valid_r <= valid_nxt;
      spare_r <= spare_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load_data) data_r <= from_spare ? spare_data_r : i_data;
    if (load_spare) spare_data_r <= i_data;
  end

  assign o_ready      = ready_r;
  assign o_valid      = valid_r;
  assign o_data       = data_r;
  assign o_valid_next = valid_nxt;

`ifndef SYNTHESIS
  // never more than two words
  wfec_skid_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load_spare |-> !spare_r);

  wfec_skid_ready_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ready_r == !spare_r);

  wfec_skid_spare_behind_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) spare_r |-> valid_r);

  // a held head word stays put until it is taken
  wfec_skid_head_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r && !i_ready |=> valid_r && $stable(
      data_r
  ));

  wfec_skid_cov_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) spare_r && pop);
`endif

endmodule

module wfec_llr_buf
  import wfec_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic i_port_half,
    input logic i_exec_half,

    input  llr_load_req_t i_port_req,
    input  logic          i_port_cancel,
    output llr_port_rsp_t o_port_rsp,
    input  llr_port_req_t i_exec_req,
    output llr_port_rsp_t o_exec_rsp,

    input  ram_group_e i_inject_group,
    output logic       o_inject_taken
);

  localparam int unsigned HALVES = 2;

  llr_req_t ram_req[HALVES][LLR_RAMS];
  llr_rsp_t ram_rsp[HALVES][LLR_RAMS];
  logic [LLR_RAMS-1:0] inject_ram;
  logic [LLR_RAMS-1:0] ram_written;
  logic inject_taken_r;
  llr_load_req_t port_req_r;
  llr_port_req_t port_req_word;
  logic [LLR_RAMS-1:0] port_en_r;
  logic port_req_half_r;
  logic [RAM_RD_LAT-1:0] port_half_r;
  logic [RAM_RD_LAT-1:0] exec_half_r;
  logic port_active;
  logic exec_active;
  logic exec_read;

  // The load port's request and half are registered ahead of the half multiplexers, so that no
  // logic of its users (the read-modify-write of the rate de-matcher) reaches a macro input in
  // the cycle of a response. The port keeps the order of its requests, so a read sees every
  // write issued before it. Only the enables are reset; the rest is qualified by them. A cancel
  // withdraws the requests of its cycle; it may come late, because it only reaches the enables.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      port_en_r       <= '0;
      port_req_half_r <= 1'b0;
    end else begin
      for (int r = 0; r < LLR_RAMS; r++) port_en_r[r] <= i_port_req[r].en && !i_port_cancel;
      port_req_half_r <= i_port_half;
    end
  end

  always_ff @(posedge i_clk) begin
    port_req_r <= i_port_req;
  end

  // the enables come from their own reset flops
  logic [LLR_RAMS-1:0] unused_port_en;
  always_comb begin
    for (int r = 0; r < LLR_RAMS; r++) unused_port_en[r] = port_req_r[r].en;
  end

  // the lane's entries of the word; the data goes to every lane and the mask picks one
  always_comb begin
    for (int r = 0; r < LLR_RAMS; r++) begin
      port_req_word[r].en   = port_en_r[r];
      port_req_word[r].we   = port_req_r[r].we;
      port_req_word[r].addr = port_req_r[r].addr;
      for (int l = 0; l < LANES; l++) begin
        for (int x = 0; x < WORD_ENTRIES; x++) begin
          port_req_word[r].wmask[l*WORD_ENTRIES+x] =
              port_req_r[r].wmask[x] && (port_req_r[r].lane == 2'(l));
          port_req_word[r].wdata[l*WORD_ENTRIES+x] = port_req_r[r].wdata[x];
        end
      end
    end
  end

  // port multiplexers
  always_comb begin
    for (int h = 0; h < HALVES; h++) begin
      for (int r = 0; r < LLR_RAMS; r++) begin
        // both ports may name one half while one of them is idle
        if (port_req_half_r == 1'(h) && port_en_r[r]) begin
          ram_req[h][r] = port_req_word[r];
        end else if (i_exec_half == 1'(h)) begin
          ram_req[h][r] = i_exec_req[r];
        end else begin
          ram_req[h][r] = '0;
        end
      end
    end
  end

  // parity injection on the next write to the group
  // The taken flag is registered, because the write may come from the execute port in the same
  // cycle. The controller clears the group a cycle later, so the cycle after a take is skipped.
  always_comb begin
    for (int r = 0; r < LLR_RAMS; r++) begin
      ram_written[r] = (ram_req[0][r].en && ram_req[0][r].we) ||
          (ram_req[1][r].en && ram_req[1][r].we);
      inject_ram[r] = (i_inject_group == ram_group_e'(GRP_LLR_SYS + 4'(r))) && !inject_taken_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inject_taken_r <= 1'b0;
    end else begin
      inject_taken_r <= |(inject_ram & ram_written);
    end
  end

  assign o_inject_taken = inject_taken_r;

  // rams
  for (genvar h = 0; h < HALVES; h++) begin : g_half
    for (genvar r = 0; r < LLR_RAMS; r++) begin : g_ram
      wfec_ram_sp #(
          .DEPTH (LLR_WORDS),
          .UNITS (LLR_ENTRIES),
          .UNIT_W(LLR_W)
      ) u_ram (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_en   (ram_req[h][r].en),
          .i_we   (ram_req[h][r].we),
          .i_addr (ram_req[h][r].addr),
          .i_wmask(ram_req[h][r].wmask),
          .i_wdata(ram_req[h][r].wdata),
          .i_inject(inject_ram[r] && ram_req[h][r].we),
          .o_rdata(ram_rsp[h][r].rdata),
          .o_rerr (ram_rsp[h][r].rerr)
      );
    end
  end

  // response select follows the half of the request, LLR_PORT_RD_LAT cycles for the load port
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      port_half_r <= '0;
      exec_half_r <= '0;
    end else begin
      port_half_r <= {port_half_r[RAM_RD_LAT-2:0], port_req_half_r};
      exec_half_r <= {exec_half_r[RAM_RD_LAT-2:0], i_exec_half};
    end
  end

  always_comb begin
    for (int r = 0; r < LLR_RAMS; r++) begin
      o_port_rsp[r] = ram_rsp[port_half_r[RAM_RD_LAT-1]][r];
      o_exec_rsp[r] = ram_rsp[exec_half_r[RAM_RD_LAT-1]][r];
    end
  end

  always_comb begin
    port_active = 1'b0;
    exec_active = 1'b0;
    exec_read   = 1'b0;
    for (int r = 0; r < LLR_RAMS; r++) begin
      port_active |= port_en_r[r];
      exec_active |= i_exec_req[r].en;
      exec_read |= i_exec_req[r].en && !i_exec_req[r].we;
    end
  end

`ifndef SYNTHESIS
  // the registered load request and the execute request never meet in one half
  wfec_llr_buf_halves :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (port_active && exec_active) |-> (port_req_half_r != i_exec_half));

  // formal/llr_buf assumes this rule for the users of the buffer
  wfec_llr_buf_exec_half_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) exec_read |=> $stable(i_exec_half));
`endif

endmodule

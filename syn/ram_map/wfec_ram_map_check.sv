module wfec_ram_map_check #(
    parameter int unsigned DEPTH       = 256,
    parameter int unsigned UNITS       = 1,
    parameter int unsigned UNIT_W      = 8,
    parameter bit          WRITE_WHOLE = 1'b0,
    parameter int unsigned SEED        = 1,
    parameter int unsigned CYCLES      = 4000,
    // macro depth the dual-port selection must reach, 0 for any
    parameter int unsigned TP_WORDS    = 0
) (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_done,
    output int   o_checks,
    output int   o_errors
);

  localparam int unsigned AW = $clog2(DEPTH);
  localparam int unsigned DW = UNITS * UNIT_W;
  localparam int unsigned RECENT = 16;

  // single-port instance
  logic             sp_en;
  logic             sp_we;
  logic [   AW-1:0] sp_addr;
  logic [UNITS-1:0] sp_wmask;
  logic [   DW-1:0] sp_wdata;
  logic             sp_inject;
  logic [   DW-1:0] sp_rdata;
  logic [UNITS-1:0] sp_rerr;

  wfec_ram_sp #(
      .DEPTH (DEPTH),
      .UNITS (UNITS),
      .UNIT_W(UNIT_W)
  ) u_sp (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_en    (sp_en),
      .i_we    (sp_we),
      .i_addr  (sp_addr),
      .i_wmask (sp_wmask),
      .i_wdata (sp_wdata),
      .i_inject(sp_inject),
      .o_rdata (sp_rdata),
      .o_rerr  (sp_rerr)
  );

  // dual-port instance
  logic             tp_we;
  logic [   AW-1:0] tp_waddr;
  logic [UNITS-1:0] tp_wmask;
  logic [   DW-1:0] tp_wdata;
  logic             tp_inject;
  logic             tp_re;
  logic [   AW-1:0] tp_raddr;
  logic [   DW-1:0] tp_rdata;
  logic [UNITS-1:0] tp_rerr;

  wfec_ram_2p #(
      .DEPTH      (DEPTH),
      .UNITS      (UNITS),
      .UNIT_W     (UNIT_W),
      .WRITE_WHOLE(WRITE_WHOLE)
  ) u_2p (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_we    (tp_we),
      .i_waddr (tp_waddr),
      .i_wmask (tp_wmask),
      .i_wdata (tp_wdata),
      .i_inject(tp_inject),
      .i_re    (tp_re),
      .i_raddr (tp_raddr),
      .o_rdata (tp_rdata),
      .o_rerr  (tp_rerr)
  );

  // reference contents, per unit: data, error flag, written
  bit [UNIT_W-1:0] sp_model[DEPTH][UNITS];
  bit sp_flag[DEPTH][UNITS];
  bit sp_known[DEPTH][UNITS];
  bit [UNIT_W-1:0] tp_model[DEPTH][UNITS];
  bit tp_flag[DEPTH][UNITS];
  bit tp_known[DEPTH][UNITS];

  bit [AW-1:0] recent[RECENT];

  // expected read data, two stages deep, taken when the read is issued
  typedef struct {
    bit valid;
    bit [AW-1:0] addr;
    bit [UNIT_W-1:0] data[UNITS];
    bit flag[UNITS];
    bit known[UNITS];
  } expect_t;

  expect_t sp_pipe[2];
  expect_t tp_pipe[2];

  function automatic bit [DW-1:0] random_data();
    bit [DW-1:0] data;
    for (int i = 0; i < DW; i += 32) begin
      data = (data << 32) | DW'($urandom());
    end
    return data;
  endfunction

  function automatic bit [UNITS-1:0] random_mask();
    bit [UNITS-1:0] mask;
    for (int u = 0; u < UNITS; u++) begin
      mask[u] = ($urandom_range(3) != 0);
    end
    return mask;
  endfunction

  // half of the reads go back to a recent write, some addresses sit at tile edges
  function automatic bit [AW-1:0] random_addr();
    int unsigned pick = $urandom_range(9);
    if (pick < 5) return recent[$urandom_range(RECENT-1)];
    if (pick < 7) return AW'(DEPTH - 1 - $urandom_range(3));
    return AW'($urandom_range(DEPTH - 1));
  endfunction

  task automatic check_sp(input expect_t rd);
    if (!rd.valid) return;
    for (int u = 0; u < UNITS; u++) begin
      if (rd.known[u]) begin
        o_checks++;
        if (sp_rdata[u*UNIT_W+:UNIT_W] !== rd.data[u] || sp_rerr[u] !== rd.flag[u]) begin
          o_errors++;
          $display("wfec_ram_sp %0dx%0dx%0d: addr %0d unit %0d read %h/%b, expected %h/%b", DEPTH,
                   UNITS, UNIT_W, rd.addr, u, sp_rdata[u*UNIT_W+:UNIT_W], sp_rerr[u], rd.data[u],
                   rd.flag[u]);
        end
      end
    end
  endtask

  task automatic check_tp(input expect_t rd);
    if (!rd.valid) return;
    for (int u = 0; u < UNITS; u++) begin
      if (rd.known[u]) begin
        o_checks++;
        if (tp_rdata[u*UNIT_W+:UNIT_W] !== rd.data[u] || tp_rerr[u] !== rd.flag[u]) begin
          o_errors++;
          $display("wfec_ram_2p %0dx%0dx%0d: addr %0d unit %0d read %h/%b, expected %h/%b", DEPTH,
                   UNITS, UNIT_W, rd.addr, u, tp_rdata[u*UNIT_W+:UNIT_W], tp_rerr[u], rd.data[u],
                   rd.flag[u]);
        end
      end
    end
  endtask

  if (TP_WORDS != 0) begin : g_pick_check
`ifdef WFEC_SRAM_MACROS
    initial begin
      wait (i_rst_n);
      @(negedge i_clk);
      o_checks++;
      if (u_2p.u_tile.g_macro.MD != TP_WORDS) begin
        $display("wfec_ram_2p %0dx%0dx%0d: %0d-word macros, expected %0d", DEPTH, UNITS, UNIT_W,
                 u_2p.u_tile.g_macro.MD, TP_WORDS);
        o_errors++;
      end
    end
`endif
  end

  initial begin
    void'($urandom(SEED));
    o_done = 1'b0;
    o_checks = 0;
    o_errors = 0;
    {sp_en, sp_we, sp_addr, sp_wmask, sp_wdata, sp_inject} = '0;
    {tp_we, tp_waddr, tp_wmask, tp_wdata, tp_inject, tp_re, tp_raddr} = '0;
    for (int i = 0; i < RECENT; i++) recent[i] = random_addr();
    sp_pipe[0].valid = 1'b0;
    sp_pipe[1].valid = 1'b0;
    tp_pipe[0].valid = 1'b0;
    tp_pipe[1].valid = 1'b0;
    wait (i_rst_n);

    for (int n = 0; n < CYCLES + 2; n++) begin
      @(negedge i_clk);

      // data of the reads issued two cycles ago
      check_sp(sp_pipe[1]);
      check_tp(tp_pipe[1]);
      sp_pipe[1] = sp_pipe[0];
      tp_pipe[1] = tp_pipe[0];

      // single port: idle, read or write
      sp_en = (n < CYCLES) && ($urandom_range(4) != 0);
      sp_we = $urandom_range(1) == 1;
      sp_addr = (sp_we && $urandom_range(1) == 1) ? AW'($urandom_range(DEPTH - 1)) : random_addr();
      sp_wmask = random_mask();
      sp_wdata = random_data();
      sp_inject = $urandom_range(15) == 0;
      sp_pipe[0].valid = sp_en && !sp_we;
      sp_pipe[0].addr = sp_addr;
      for (int u = 0; u < UNITS; u++) begin
        sp_pipe[0].data[u]  = sp_model[sp_addr][u];
        sp_pipe[0].flag[u]  = sp_flag[sp_addr][u];
        sp_pipe[0].known[u] = sp_known[sp_addr][u];
      end
      if (sp_en && sp_we) begin
        recent[$urandom_range(RECENT-1)] = sp_addr;
        for (int u = 0; u < UNITS; u++) begin
          if (sp_wmask[u]) begin
            sp_model[sp_addr][u] = sp_wdata[u*UNIT_W+:UNIT_W];
            sp_flag[sp_addr][u]  = sp_inject;
            sp_known[sp_addr][u] = 1'b1;
          end
        end
      end

      // dual port: independent write and read, never to one address
      tp_we = (n < CYCLES) && ($urandom_range(2) != 0);
      tp_waddr = ($urandom_range(1) == 1) ? AW'($urandom_range(DEPTH - 1)) : random_addr();
      tp_wmask = WRITE_WHOLE ? '1 : random_mask();
      tp_wdata = random_data();
      tp_inject = $urandom_range(15) == 0;
      tp_re = (n < CYCLES) && ($urandom_range(2) != 0);
      tp_raddr = random_addr();
      if (tp_re && tp_we && tp_raddr == tp_waddr) tp_re = 1'b0;
      tp_pipe[0].valid = tp_re;
      tp_pipe[0].addr  = tp_raddr;
      for (int u = 0; u < UNITS; u++) begin
        tp_pipe[0].data[u]  = tp_model[tp_raddr][u];
        tp_pipe[0].flag[u]  = tp_flag[tp_raddr][u];
        tp_pipe[0].known[u] = tp_known[tp_raddr][u];
      end
      if (tp_we) begin
        recent[$urandom_range(RECENT-1)] = tp_waddr;
        for (int u = 0; u < UNITS; u++) begin
          if (tp_wmask[u]) begin
            tp_model[tp_waddr][u] = tp_wdata[u*UNIT_W+:UNIT_W];
            tp_flag[tp_waddr][u]  = tp_inject;
            tp_known[tp_waddr][u] = 1'b1;
          end
        end
      end
    end
    o_done = 1'b1;
  end

endmodule

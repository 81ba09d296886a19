module wfec_ram_tile #(
    parameter int unsigned DEPTH       = 256,
    parameter int unsigned UNITS       = 1,
    parameter int unsigned UNIT_W      = 8,
    parameter int unsigned PORTS       = 2,
    parameter bit          MACRO       = 1'b0,
    parameter bit          WRITE_WHOLE = 1'b0,
    parameter int unsigned AW          = $clog2(DEPTH),
    parameter int unsigned EW          = UNIT_W + 1
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                    i_we,
    input logic [          AW-1:0] i_waddr,
    input logic [       UNITS-1:0] i_wmask,
    input logic [UNITS*UNIT_W-1:0] i_wdata,
    input logic                    i_inject,

    input  logic                    i_re,
    input  logic [          AW-1:0] i_raddr,
    output logic [UNITS*UNIT_W-1:0] o_rdata,
    output logic [       UNITS-1:0] o_rerr,

    // the flop array stays in the wrapper, where testbenches reach it by path
    output logic [UNITS-1:0]         o_unit_we,
    output logic [UNITS-1:0][EW-1:0] o_word,
    input  logic [UNITS-1:0][EW-1:0] i_flop_q
);

  localparam int unsigned WW = UNITS * EW;

  // IHP SG13G2 macros, 1P and 2P with bit mask and BIST, 2P 64-word without either
  // verilog_format: off
  localparam int unsigned MACROS = 27;
  localparam int unsigned MACRO_PORTS[MACROS] = '{
           1,      1,      1,      1,      1,      1,      1,      1,      1,
           1,      1,      1,      1,      1,      1,      1,      1,      2,
           2,      2,      2,      2,      2,      2,      2,      2,      2
  };
  localparam int unsigned MACRO_WORDS[MACROS] = '{
          64,    256,    256,    256,    256,    256,    512,    512,    512,
         512,   1024,   1024,   1024,   1024,   2048,   4096,   4096,    256,
         256,    256,    512,    512,    512,   1024,   1024,     64,     64
  };
  localparam int unsigned MACRO_BITS[MACROS] = '{
          64,      8,     16,     32,     48,     64,      8,     16,     32,
          64,      8,     16,     32,     64,     64,      8,     16,      8,
          16,     32,      8,     16,     32,     16,     32,     32,     22
  };
  localparam bit MACRO_MASKED[MACROS] = '{
           1,      1,      1,      1,      1,      1,      1,      1,      1,
           1,      1,      1,      1,      1,      1,      1,      1,      1,
           1,      1,      1,      1,      1,      1,      1,      0,      0
  };
  // um2, from the datasheets and LEF sizes
  localparam int unsigned MACRO_AREA[MACROS] = '{
       50489,  17547,  28127,  49489,  70850,  93181,  26138,  45309,  79720,
      150102,  49419,  79674, 140183, 263946, 491634, 146413, 257609,  38148,
       57521,  96267,  57397,  88482, 150650, 155154, 264167,  52621,  39384
  };
  // verilog_format: on

  // smallest total macro area that holds DEPTH x WW, a macro without bit mask only for whole writes
  function automatic int unsigned pick_macro();
    int unsigned best = 0;
    longint unsigned best_area = '1;
    for (int i = 0; i < MACROS; i++) begin
      int unsigned rows = (DEPTH + MACRO_WORDS[i] - 1) / MACRO_WORDS[i];
      int unsigned cols = (WW + MACRO_BITS[i] - 1) / MACRO_BITS[i];
      longint unsigned area = 64'(rows) * 64'(cols) * 64'(MACRO_AREA[i]);
      if (MACRO_PORTS[i] == PORTS && (MACRO_MASKED[i] || WRITE_WHOLE) && area < best_area) begin
        best = i;
        best_area = area;
      end
    end
    return best;
  endfunction

  logic [UNITS-1:0][EW-1:0] array_q;
  logic [UNITS-1:0][EW-1:0] out_r;

  // one parity bit per write unit
  always_comb begin
    o_unit_we = i_we ? i_wmask : '0;
    for (int u = 0; u < UNITS; u++) begin
      o_word[u] = {(^i_wdata[u*UNIT_W+:UNIT_W]) ^ i_inject, i_wdata[u*UNIT_W+:UNIT_W]};
    end
  end

  if (MACRO) begin : g_macro
    localparam int unsigned PICK = pick_macro();
    localparam int unsigned MD = MACRO_WORDS[PICK];
    localparam int unsigned MW = MACRO_BITS[PICK];
    localparam int unsigned MAW = $clog2(MD);
    localparam int unsigned ROWS = (DEPTH + MD - 1) / MD;
    localparam int unsigned COLS = (WW + MW - 1) / MW;
    localparam int unsigned RW = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned XW = (ROWS > 1) ? MAW + RW : MAW;

    logic [     XW-1:0] waddr_wide;
    logic [     XW-1:0] raddr_wide;
    logic [    MAW-1:0] macro_waddr;
    logic [    MAW-1:0] macro_raddr;
    logic [     RW-1:0] wrow;
    logic [     RW-1:0] rrow;
    logic [     RW-1:0] rrow_r;
    logic [COLS*MW-1:0] din;
    logic [COLS*MW-1:0] bmask;
    logic [COLS*MW-1:0] dout        [ROWS];

    // tile addresses and rows, zero-extended below one macro depth
    assign waddr_wide  = XW'(i_waddr);
    assign raddr_wide  = XW'(i_raddr);
    assign macro_waddr = waddr_wide[MAW-1:0];
    assign macro_raddr = raddr_wide[MAW-1:0];
    if (ROWS > 1) begin : g_rows
      assign wrow = waddr_wide[MAW+:RW];
      assign rrow = raddr_wide[MAW+:RW];
    end else begin : g_one_row
      assign wrow = '0;
      assign rrow = '0;
    end

    // padded data and bit mask
    always_comb begin
      din   = '0;
      bmask = '0;
      for (int u = 0; u < UNITS; u++) begin
        din[u*EW+:EW]   = o_word[u];
        bmask[u*EW+:EW] = {EW{i_wmask[u]}};
      end
    end

    // the macro holds its output between reads, so the row of the last read is kept to match
    always_ff @(posedge i_clk) begin
      if (i_re) begin
        rrow_r <= rrow;
      end
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic wmen;
      logic rmen;
      assign wmen = i_we && (wrow == RW'(r));
      assign rmen = i_re && (rrow == RW'(r));

      for (genvar c = 0; c < COLS; c++) begin : g_col
        logic [MW-1:0] unused_dout;

        // one port, the wrapper gives the write and the read one address
        `define WFEC_SRAM_1P(NAME) \
        begin : g_sram \
          NAME u_sram ( \
              .A_CLK(i_clk), \
              .A_MEN(wmen || rmen), \
              .A_WEN(i_we), \
              .A_REN(i_re), \
              .A_ADDR(i_we ? macro_waddr : macro_raddr), \
              .A_DIN(din[c*MW+:MW]), \
              .A_BM(bmask[c*MW+:MW]), \
              .A_DLY(1'b1), \
              .A_DOUT(dout[r][c*MW+:MW]), \
              .A_BIST_CLK(1'b0), \
              .A_BIST_EN(1'b0), \
              .A_BIST_MEN(1'b0), \
              .A_BIST_WEN(1'b0), \
              .A_BIST_REN(1'b0), \
              .A_BIST_ADDR({MAW{1'b0}}), \
              .A_BIST_DIN({MW{1'b0}}), \
              .A_BIST_BM({MW{1'b0}}) \
          ); \
          assign unused_dout = '0; \
        end

        // port A writes, port B reads
        `define WFEC_SRAM_2P(NAME) \
        begin : g_sram \
          NAME u_sram ( \
              .A_CLK(i_clk), \
              .A_MEN(wmen), \
              .A_WEN(1'b1), \
              .A_REN(1'b0), \
              .A_ADDR(macro_waddr), \
              .A_DIN(din[c*MW+:MW]), \
              .A_BM(bmask[c*MW+:MW]), \
              .A_DLY(1'b1), \
              .A_DOUT(unused_dout), \
              .A_BIST_CLK(1'b0), \
              .A_BIST_EN(1'b0), \
              .A_BIST_MEN(1'b0), \
              .A_BIST_WEN(1'b0), \
              .A_BIST_REN(1'b0), \
              .A_BIST_ADDR({MAW{1'b0}}), \
              .A_BIST_DIN({MW{1'b0}}), \
              .A_BIST_BM({MW{1'b0}}), \
              .B_CLK(i_clk), \
              .B_MEN(rmen), \
              .B_WEN(1'b0), \
              .B_REN(1'b1), \
              .B_ADDR(macro_raddr), \
              .B_DIN({MW{1'b0}}), \
              .B_BM({MW{1'b0}}), \
              .B_DLY(1'b1), \
              .B_DOUT(dout[r][c*MW+:MW]), \
              .B_BIST_CLK(1'b0), \
              .B_BIST_EN(1'b0), \
              .B_BIST_MEN(1'b0), \
              .B_BIST_WEN(1'b0), \
              .B_BIST_REN(1'b0), \
              .B_BIST_ADDR({MAW{1'b0}}), \
              .B_BIST_DIN({MW{1'b0}}), \
              .B_BIST_BM({MW{1'b0}}) \
          ); \
        end

        // the mask bits are dropped, so these serve whole writes only
        `define WFEC_SRAM_2P_WHOLE(NAME) \
        begin : g_sram \
          NAME u_sram ( \
              .A_CLK(i_clk), \
              .A_MEN(wmen), \
              .A_WEN(1'b1), \
              .A_REN(1'b0), \
              .A_ADDR(macro_waddr), \
              .A_DIN(din[c*MW+:MW]), \
              .A_DLY(1'b1), \
              .A_DOUT(unused_dout), \
              .B_CLK(i_clk), \
              .B_MEN(rmen), \
              .B_WEN(1'b0), \
              .B_REN(1'b1), \
              .B_ADDR(macro_raddr), \
              .B_DIN({MW{1'b0}}), \
              .B_DLY(1'b1), \
              .B_DOUT(dout[r][c*MW+:MW]) \
          ); \
          logic unused_bmask; \
          assign unused_bmask = ^bmask[c*MW+:MW]; \
        end

        case (PICK)
          0:  `WFEC_SRAM_1P(RM_IHPSG13_1P_64x64_c2_bm_bist)
          1:  `WFEC_SRAM_1P(RM_IHPSG13_1P_256x8_c3_bm_bist)
          2:  `WFEC_SRAM_1P(RM_IHPSG13_1P_256x16_c2_bm_bist)
          3:  `WFEC_SRAM_1P(RM_IHPSG13_1P_256x32_c2_bm_bist)
          4:  `WFEC_SRAM_1P(RM_IHPSG13_1P_256x48_c2_bm_bist)
          5:  `WFEC_SRAM_1P(RM_IHPSG13_1P_256x64_c2_bm_bist)
          6:  `WFEC_SRAM_1P(RM_IHPSG13_1P_512x8_c3_bm_bist)
          7:  `WFEC_SRAM_1P(RM_IHPSG13_1P_512x16_c2_bm_bist)
          8:  `WFEC_SRAM_1P(RM_IHPSG13_1P_512x32_c2_bm_bist)
          9:  `WFEC_SRAM_1P(RM_IHPSG13_1P_512x64_c2_bm_bist)
          10: `WFEC_SRAM_1P(RM_IHPSG13_1P_1024x8_c2_bm_bist)
          11: `WFEC_SRAM_1P(RM_IHPSG13_1P_1024x16_c2_bm_bist)
          12: `WFEC_SRAM_1P(RM_IHPSG13_1P_1024x32_c2_bm_bist)
          13: `WFEC_SRAM_1P(RM_IHPSG13_1P_1024x64_c2_bm_bist)
          14: `WFEC_SRAM_1P(RM_IHPSG13_1P_2048x64_c2_bm_bist)
          15: `WFEC_SRAM_1P(RM_IHPSG13_1P_4096x8_c3_bm_bist)
          16: `WFEC_SRAM_1P(RM_IHPSG13_1P_4096x16_c3_bm_bist)
          17: `WFEC_SRAM_2P(RM_IHPSG13_2P_256x8_c2_bm_bist)
          18: `WFEC_SRAM_2P(RM_IHPSG13_2P_256x16_c2_bm_bist)
          19: `WFEC_SRAM_2P(RM_IHPSG13_2P_256x32_c2_bm_bist)
          20: `WFEC_SRAM_2P(RM_IHPSG13_2P_512x8_c2_bm_bist)
          21: `WFEC_SRAM_2P(RM_IHPSG13_2P_512x16_c2_bm_bist)
          22: `WFEC_SRAM_2P(RM_IHPSG13_2P_512x32_c2_bm_bist)
          23: `WFEC_SRAM_2P(RM_IHPSG13_2P_1024x16_c2_bm_bist)
          24: `WFEC_SRAM_2P(RM_IHPSG13_2P_1024x32_c2_bm_bist)
          25: `WFEC_SRAM_2P_WHOLE(RM_IHPSG13_2P_64x32_c2)
          default:
          `WFEC_SRAM_2P_WHOLE(RM_IHPSG13_2P_64x22_c2)
        endcase
        `undef WFEC_SRAM_1P
        `undef WFEC_SRAM_2P
        `undef WFEC_SRAM_2P_WHOLE
      end
    end

    assign array_q = dout[rrow_r][WW-1:0];

    logic unused_flop_q;
    assign unused_flop_q = ^i_flop_q;

  end else begin : g_flops
    assign array_q = i_flop_q;
  end

  // output register, as behind a macro
  always_ff @(posedge i_clk) begin
    out_r <= array_q;
  end

  always_comb begin
    for (int u = 0; u < UNITS; u++) begin
      o_rdata[u*UNIT_W+:UNIT_W] = out_r[u][UNIT_W-1:0];
      o_rerr[u] = ^out_r[u];
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_re |-> 32'(i_raddr) < DEPTH);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_we |-> 32'(i_waddr) < DEPTH);

  if (WRITE_WHOLE) begin : g_whole_check
    // a macro without bit mask writes every unit
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_we |-> &i_wmask);
  end

  if (PORTS == 1) begin : g_one_port_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     !(i_we && i_re) && (i_waddr == i_raddr));
  end else begin : g_two_port_check
    // the macro leaves a read of the address being written undefined
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_re && i_we && i_raddr == i_waddr));
  end
`endif

  if (PORTS != 1 && PORTS != 2) begin : g_ports_check
    $error("wfec_ram_tile PORTS must be 1 or 2");
  end

endmodule

module wfec_ram_map_tb #(
    // width of the window store, written whole every cycle
    parameter int unsigned STORE_W = 340
);

  localparam int unsigned CONFIGS = 6;
  localparam int unsigned DEPTHS[CONFIGS] = '{192, 1536, 96, 192, 600, 64};
  localparam int unsigned UNIT_COUNTS[CONFIGS] = '{32, 4, 4, 8, 3, 1};
  localparam int unsigned UNIT_WIDTHS[CONFIGS] = '{6, 7, 80, 4, 10, 54};

  logic clk;
  logic rst_n = 1'b0;
  // dma buffer geometry, 64 data bits and three tag bits
  localparam int unsigned FIFOS = 2;
  localparam int unsigned FIFO_DEPTHS[FIFOS] = '{64, 32};
  localparam int unsigned FIFO_W = 67;

  logic [CONFIGS-1:0] done;
  int checks[CONFIGS];
  int errors[CONFIGS];
  logic store_done;
  int store_checks;
  int store_errors;
  logic [FIFOS-1:0] fifo_done;
  int fifo_checks[FIFOS];
  int fifo_errors[FIFOS];

  initial clk = 1'b0;
  always #5 clk = ~clk;

  for (genvar i = 0; i < CONFIGS; i++) begin : g_config
    wfec_ram_map_check #(
        .DEPTH (DEPTHS[i]),
        .UNITS (UNIT_COUNTS[i]),
        .UNIT_W(UNIT_WIDTHS[i]),
        .SEED  (i + 1)
    ) u_check (
        .i_clk   (clk),
        .i_rst_n (rst_n),
        .o_done  (done[i]),
        .o_checks(checks[i]),
        .o_errors(errors[i])
    );
  end

  wfec_ram_map_check #(
      .DEPTH      (64),
      .UNITS      (1),
      .UNIT_W     (STORE_W),
      .WRITE_WHOLE(1'b1),
      .SEED       (CONFIGS + 1),
      .TP_WORDS   (64)
  ) u_store (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .o_done  (store_done),
      .o_checks(store_checks),
      .o_errors(store_errors)
  );

  for (genvar i = 0; i < FIFOS; i++) begin : g_fifo
    wfec_ram_map_fifo #(
        .WIDTH(FIFO_W),
        .DEPTH(FIFO_DEPTHS[i]),
        .SEED (CONFIGS + 2 + i)
    ) u_fifo (
        .i_clk   (clk),
        .i_rst_n (rst_n),
        .o_done  (fifo_done[i]),
        .o_checks(fifo_checks[i]),
        .o_errors(fifo_errors[i])
    );
  end

  initial begin
    automatic int total_checks = 0;
    automatic int total_errors = 0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    wait (&done && store_done && &fifo_done);
    for (int i = 0; i < CONFIGS; i++) begin
      $display("%0d x %0d x %0d: %0d checks, %0d errors", DEPTHS[i], UNIT_COUNTS[i],
               UNIT_WIDTHS[i], checks[i], errors[i]);
      total_checks += checks[i];
      total_errors += errors[i];
      // every configuration must have compared a fair share of reads
      if (checks[i] < 1000) total_errors++;
    end
    $display("64 x 1 x %0d written whole: %0d checks, %0d errors", STORE_W, store_checks,
             store_errors);
    total_checks += store_checks;
    total_errors += store_errors;
    if (store_checks < 1000) total_errors++;
    for (int i = 0; i < FIFOS; i++) begin
      $display("fifo %0d x %0d: %0d checks, %0d errors", FIFO_DEPTHS[i], FIFO_W, fifo_checks[i],
               fifo_errors[i]);
      total_checks += fifo_checks[i];
      total_errors += fifo_errors[i];
      if (fifo_checks[i] < 1000) total_errors++;
    end
`ifdef WFEC_SRAM_MACROS
    $display("ram map with SRAM macros: %0d checks, %0d errors", total_checks, total_errors);
`else
    $display("ram map with flop arrays: %0d checks, %0d errors", total_checks, total_errors);
`endif
    if (total_errors != 0) $fatal(1, "ram map failed");
    $finish;
  end

  initial begin
    #10ms;
    $fatal(1, "ram map timed out");
  end

endmodule

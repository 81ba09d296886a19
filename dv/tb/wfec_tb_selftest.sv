module wfec_tb_selftest;
  import wfec_pkg::*;
  import wfec_tb_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;
  always @(negedge clk) cycle = cycle + 1;

  // master side, driven by the tasks below
  logic [AXI_IDW-1:0] arid = '0;
  logic [ AXI_AW-1:0] araddr = '0;
  logic [        7:0] arlen = '0;
  logic [        2:0] arsize = 3'd3;
  logic [        1:0] arburst = 2'b01;
  logic               arlock = 1'b0;
  logic [        3:0] arcache = 4'b0010;
  logic [        2:0] arprot = 3'b010;
  logic               arvalid = 1'b0;
  logic               arready;
  logic [AXI_IDW-1:0] rid;
  logic [ AXI_DW-1:0] rdata;
  logic [        1:0] rresp;
  logic               rlast;
  logic               rvalid;
  logic               rready = 1'b0;
  logic [AXI_IDW-1:0] awid = '0;
  logic [ AXI_AW-1:0] awaddr = '0;
  logic [        7:0] awlen = '0;
  logic [        2:0] awsize = 3'd3;
  logic [        1:0] awburst = 2'b01;
  logic               awlock = 1'b0;
  logic [        3:0] awcache = 4'b0010;
  logic [        2:0] awprot = 3'b010;
  logic               awvalid = 1'b0;
  logic               awready;
  logic [ AXI_DW-1:0] wdata = '0;
  logic [ AXI_SW-1:0] wstrb = '0;
  logic               wlast = 1'b0;
  logic               wvalid = 1'b0;
  logic               wready;
  logic [AXI_IDW-1:0] bid;
  logic [        1:0] bresp;
  logic               bvalid;
  logic               bready = 1'b0;

  wfec_tb_axi_mem u_axi (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_arid   (arid),
      .i_araddr (araddr),
      .i_arlen  (arlen),
      .i_arsize (arsize),
      .i_arburst(arburst),
      .i_arlock (arlock),
      .i_arcache(arcache),
      .i_arprot (arprot),
      .i_arvalid(arvalid),
      .o_arready(arready),
      .o_rid    (rid),
      .o_rdata  (rdata),
      .o_rresp  (rresp),
      .o_rlast  (rlast),
      .o_rvalid (rvalid),
      .i_rready (rready),
      .i_awid   (awid),
      .i_awaddr (awaddr),
      .i_awlen  (awlen),
      .i_awsize (awsize),
      .i_awburst(awburst),
      .i_awlock (awlock),
      .i_awcache(awcache),
      .i_awprot (awprot),
      .i_awvalid(awvalid),
      .o_awready(awready),
      .i_wdata  (wdata),
      .i_wstrb  (wstrb),
      .i_wlast  (wlast),
      .i_wvalid (wvalid),
      .o_wready (wready),
      .o_bid    (bid),
      .o_bresp  (bresp),
      .o_bvalid (bvalid),
      .i_bready (bready)
  );

  // read side collects every beat in arrival order
  logic [AXI_DW-1:0] beats_seen[$];
  logic [1:0] resps_seen[$];
  int unsigned lasts_seen = 0;
  longint unsigned first_beat_cycle = 0;
  logic [1:0] last_bresp;
  int unsigned b_seen = 0;

  always @(posedge clk) begin
    if (rvalid && rready) begin
      if (beats_seen.size() == 0) first_beat_cycle = cycle;
      beats_seen.push_back(rdata);
      resps_seen.push_back(rresp);
      if (rlast) lasts_seen++;
    end
    if (bvalid && bready) begin
      last_bresp = bresp;
      b_seen++;
    end
  end

  task automatic send_ar(logic [31:0] addr, int unsigned beats);
    araddr  <= addr;
    arlen   <= 8'(beats - 1);
    arvalid <= 1'b1;
    do @(posedge clk); while (!arready);
  endtask

  task automatic send_aw(logic [31:0] addr, int unsigned beats);
    awaddr  <= addr;
    awlen   <= 8'(beats - 1);
    awvalid <= 1'b1;
    do @(posedge clk); while (!awready);
  endtask

  task automatic send_w(logic [63:0] data, logic [7:0] strb, bit last);
    wdata  <= data;
    wstrb  <= strb;
    wlast  <= last;
    wvalid <= 1'b1;
    do @(posedge clk); while (!wready);
  endtask

  // Valids are dropped here and not in the send tasks, because Verilator can lose the later of
  // two nonblocking writes to one signal in the same time step.
  task automatic idle_bus();
    arvalid <= 1'b0;
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
    wlast   <= 1'b0;
  endtask

  function automatic logic [63:0] pattern(logic [31:0] addr);
    return {addr ^ 32'hA5A5_0000, ~addr};
  endfunction

  task automatic write_burst(logic [31:0] addr, int unsigned beats, logic [7:0] last_strb);
    int unsigned responses;
    responses = b_seen;
    @(posedge clk);
    send_aw(addr, beats);
    awvalid <= 1'b0;
    for (int i = 0; i < beats; i++)
      send_w(pattern(addr + 8 * i), (i == beats - 1) ? last_strb : 8'hFF, i == beats - 1);
    idle_bus();
    while (b_seen == responses) @(posedge clk);
  endtask

  task automatic read_burst(logic [31:0] addr, int unsigned beats);
    int unsigned lasts;
    lasts = lasts_seen;
    beats_seen.delete();
    resps_seen.delete();
    @(posedge clk);
    send_ar(addr, beats);
    idle_bus();
    while (lasts_seen == lasts) @(posedge clk);
  endtask

  // a deliberate fault must raise exactly the expected number of errors, which are then taken back
  task automatic expect_errors(int unsigned count, string what, int unsigned start);
    check_eq(errors - start, count, $sformatf("errors raised by %s", what));
    if (errors - start == count) begin
      errors = start;
      note($sformatf("the %0d errors above were expected (%s)", count, what));
    end
  endtask

  task automatic test_data();
    longint unsigned issue_cycle;
    u_axi.configure(5, 3, 0, 0, 0, 0, 0, 1);

    // write then read back, last beat with partial strobes
    u_axi.fill(32'h2000_0000, 256, 8'hEE);
    write_burst(32'h2000_0000, 16, 8'hFF);
    write_burst(32'h2000_0080, 3, 8'h07);
    check_eq(last_bresp, 2'b00, "B response of a plain write");
    read_burst(32'h2000_0000, 16);
    check_eq(beats_seen.size(), 16, "beats of a 16-beat read");
    foreach (beats_seen[i]) check_eq(beats_seen[i], pattern(32'h2000_0000 + 8 * i), "read data");
    read_burst(32'h2000_0080, 4);
    check_eq(beats_seen[0], pattern(32'h2000_0080), "beat 0 of the short burst");
    check_eq(beats_seen[2], {40'hEE_EEEE_EEEE, 24'(pattern(32'h2000_0090))}, "partial-strobe beat");
    check_eq(beats_seen[3], 64'hEEEE_EEEE_EEEE_EEEE, "unwritten beat");
    check_eq(u_axi.read_byte(32'h2000_0093), 8'hEE, "byte behind the strobes");

    // first beat comes rd_latency cycles after the address handshake
    u_axi.configure(9, 3, 0, 0, 0, 0, 0, 1);
    beats_seen.delete();
    @(posedge clk);
    araddr  <= 32'h2000_0000;
    arlen   <= 8'd1;
    arvalid <= 1'b1;
    do @(posedge clk); while (!arready);
    issue_cycle = cycle;
    arvalid <= 1'b0;
    while (beats_seen.size() < 2) @(posedge clk);
    check_eq(first_beat_cycle - issue_cycle, 9, "read latency");
  endtask

  task automatic test_errors();
    u_axi.configure(2, 2, 0, 0, 0, 0, 0, 3);
    u_axi.add_error(1'b0, 32'h2100_0010, 32'h2100_0018, 2'd2);
    u_axi.add_error(1'b1, 32'h2200_0000, 32'h2200_0100, 2'd3);
    read_burst(32'h2100_0000, 4);
    check_eq(resps_seen[1], 2'd0, "response before the error range");
    check_eq(resps_seen[2], 2'd2, "response inside the error range");
    check_eq(resps_seen[3], 2'd0, "response after the error range");
    u_axi.write_byte(32'h2200_0008, 8'h5A);
    write_burst(32'h2200_0000, 2, 8'hFF);
    check_eq(last_bresp, 2'd3, "write response inside the error range");
    check_eq(u_axi.read_byte(32'h2200_0008), 8'h5A, "failed write leaves memory alone");
    u_axi.clear_errors();
    write_burst(32'h2200_0000, 2, 8'hFF);
    check_eq(last_bresp, 2'd0, "write response after clearing the ranges");
  endtask

  // four reads back to back under random stalls, data must return in order
  task automatic test_stalls();
    u_axi.configure(4, 6, 40, 40, 40, 40, 40, 5);
    for (int i = 0; i < 4; i++) write_burst(32'h2300_0000 + 128 * i, 16, 8'hFF);
    beats_seen.delete();
    @(posedge clk);
    for (int i = 0; i < 4; i++) send_ar(32'h2300_0000 + 128 * i, 16);
    idle_bus();
    while (beats_seen.size() < 64) @(posedge clk);
    foreach (beats_seen[i]) check_eq(beats_seen[i], pattern(32'h2300_0000 + 8 * i), "stalled read");
  endtask

  task automatic test_faults();
    int unsigned start;

    start = errors;
    read_burst(32'h2000_0078, 2);
    expect_errors(1, "a burst across 128 bytes", start);

    start = errors;
    read_burst(32'h2000_0F80, 17);
    expect_errors(3, "a 17-beat burst across 4 KB and 128 bytes", start);

    start = errors;
    arcache <= 4'b0011;
    arprot  <= 3'b000;
    read_burst(32'h2000_0004, 1);
    arcache <= 4'b0010;
    arprot  <= 3'b010;
    expect_errors(3, "wrong cache, prot and alignment", start);

    start = errors;
    @(posedge clk);
    send_aw(32'h2000_0000, 2);
    awvalid <= 1'b0;
    send_w(64'h0, 8'hFF, 1'b1);
    send_w(64'h0, 8'hFF, 1'b0);
    idle_bus();
    while (u_axi.responses_waiting() == 0 && b_seen == 0) @(posedge clk);
    repeat (10) @(posedge clk);
    expect_errors(2, "WLAST on the wrong beats", start);

    start = errors;
    u_axi.allow_writes(32'h2000_0000, 32'h2000_000C);
    write_burst(32'h2000_0000, 2, 8'h0F);
    write_burst(32'h2000_0000, 2, 8'h1F);
    u_axi.clear_allowed();
    expect_errors(1, "a write past the allowed range", start);

    start = errors;
    write_burst(32'h2000_0000, 2, 8'hF0);
    expect_errors(1, "strobes that are not the low bytes", start);

    start = errors;
    @(posedge clk);
    send_aw(32'h2000_0000, 2);
    awvalid <= 1'b0;
    send_w(64'h0, 8'hFF, 1'b0);
    idle_bus();
    repeat (3) @(posedge clk);
    send_w(64'h0, 8'hFF, 1'b1);
    idle_bus();
    repeat (10) @(posedge clk);
    expect_errors(3, "a W bubble inside a burst", start);

    // five reads outstanding with a long latency
    start = errors;
    u_axi.configure(40, 2, 0, 0, 0, 0, 0, 7);
    @(posedge clk);
    for (int i = 0; i < 5; i++) send_ar(32'h2000_0000, 1);
    idle_bus();
    repeat (60) @(posedge clk);
    expect_errors(1, "a fifth outstanding read", start);

    // payload change while stalled
    start = errors;
    u_axi.configure(1, 1, 100, 0, 0, 0, 0, 9);
    @(posedge clk);
    araddr  <= 32'h2000_0000;
    arlen   <= 8'd0;
    arvalid <= 1'b1;
    @(posedge clk);
    araddr <= 32'h2000_0008;
    u_axi.configure(1, 1, 0, 0, 0, 0, 0, 9);
    do @(posedge clk); while (!arready);
    arvalid <= 1'b0;
    repeat (4) @(posedge clk);
    expect_errors(1, "AR payload change while stalled", start);
  endtask

  task automatic test_support();
    wfec_tb_rng first = new(42);
    wfec_tb_rng second = new(42);
    wfec_tb_scenario scenario = new;
    wfec_tb_scoreboard board = new;
    byte unsigned expect_bytes[$];
    byte unsigned got_bytes[$];
    int fd;
    int unsigned hits;
    int unsigned start;

    // generator repeats under one seed and hits about the asked rate
    hits = 0;
    for (int i = 0; i < 10000; i++) begin
      check_eq(first.next64(), second.next64(), "same seed, same stream");
      if (first.chance(30)) hits++;
      void'(second.chance(30));
    end
    check(hits > 2700 && hits < 3300, $sformatf("chance(30) hit %0d of 10000", hits));

    // scenario syntax
    fd = $fopen("selftest.scn", "w");
    $fdisplay(fd, "# comment");
    $fdisplay(fd, "cfg 8 10000000 10100000 0 1");
    $fdisplay(fd, "axi 14 4 0 0 0 0 0 1");
    $fdisplay(fd, "err read 20000000 20000100 2");
    $fdisplay(fd, "mem 20000000 0011aaFF");
    $fdisplay(fd, "");
    $fdisplay(fd, "cpl 3 80003003 1 0");
    $fclose(fd);
    check(scenario.load("selftest.scn"), "scenario loads");
    check_eq(scenario.records.size(), 5, "record count");
    check_eq(scenario.records[0].num[1], 64'h1000_0000, "cfg DESC_BASE");
    check_eq(scenario.records[1].num[0], 20, "axi latency is hex");
    check(scenario.records[2].word == "read", "err direction");
    check_eq(scenario.records[3].bytes.size(), 4, "mem byte count");
    check_eq(scenario.records[3].bytes[3], 8'hFF, "mem last byte");
    check_eq(scenario.records[4].num[1], 64'h8000_3003, "cpl word 0");

    start = errors;
    fd = $fopen("selftest_bad.scn", "w");
    $fdisplay(fd, "mem 20000000 0011a");
    $fdisplay(fd, "post");
    $fdisplay(fd, "jump 4");
    $fclose(fd);
    check(!scenario.load("selftest_bad.scn"), "broken scenario is refused");
    expect_errors(3, "three broken records", start);

    // scoreboard catches a wrong word and a wrong byte
    board.add(1, 3, 32'h8000_3003, 32'h1, 32'h0);
    board.add(2, 4, 32'h8000_3004, 32'h1, 32'h0);
    start = errors;
    board.compare_cpl(3, 32'h8000_3003, 32'h1, 32'h1234, 32'h0);
    board.compare_cpl(4, 32'h8000_3004, 32'h2, 32'h1234, 32'h0);
    board.compare_cpl(5, 32'h8000_3005, 32'h1, 32'h1234, 32'h0);
    expect_errors(2, "one wrong and one extra completion", start);
    check_eq(board.matched, 1, "matched completions");
    expect_bytes = '{8'h01, 8'h02, 8'h03};
    got_bytes = '{8'h01, 8'h07, 8'h03};
    start = errors;
    board.compare_bytes(9, 64'h3000_0000, expect_bytes, got_bytes);
    expect_errors(1, "one wrong byte", start);
  endtask

  initial begin
    rready = 1'b0;
    bready = 1'b0;
    repeat (4) @(posedge clk);
    rst_n  <= 1'b1;
    rready <= 1'b1;
    bready <= 1'b1;
    repeat (2) @(posedge clk);

    test_support();
    test_data();
    test_errors();
    test_stalls();
    test_faults();
    $display("RESULT %s tb_selftest (%0d errors, %0d checks)", errors == 0 ? "PASS" : "FAIL",
             errors, checks);
    $finish;
  end

endmodule

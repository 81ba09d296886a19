module tb_wfec_dma_wr;
  import wfec_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  logic [AXI_IDW-1:0] awid, bid;
  logic [AXI_AW-1:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize, awprot;
  logic [1:0] awburst, bresp;
  logic awlock, awvalid, awready, wlast, wvalid, wready, bvalid;
  logic [3:0] awcache;
  logic [AXI_DW-1:0] wdata;
  logic [AXI_SW-1:0] wstrb;

  // clients: 0 completion, 1 output, 2 harq
  logic [2:0] req_valid, req_ready, beat_valid, beat_ready, done, err, parity, flush;
  dma_req_t req[3];
  logic [AXI_DW-1:0] beat[3];
  logic [1:0] resp[3];
  logic hwr_burst;
  logic inject, inject_cpl, inject_taken;

  wfec_dma_wr u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_ready         (1'b1),
      .o_awid          (awid),
      .o_awaddr        (awaddr),
      .o_awlen         (awlen),
      .o_awsize        (awsize),
      .o_awburst       (awburst),
      .o_awlock        (awlock),
      .o_awcache       (awcache),
      .o_awprot        (awprot),
      .o_awvalid       (awvalid),
      .i_awready       (awready),
      .o_wdata         (wdata),
      .o_wstrb         (wstrb),
      .o_wlast         (wlast),
      .o_wvalid        (wvalid),
      .i_wready        (wready),
      .i_bid           (bid),
      .i_bresp         (bresp),
      .i_bvalid        (bvalid),
      .i_cpl_req_valid (req_valid[0]),
      .i_cpl_req       (req[0]),
      .o_cpl_req_ready (req_ready[0]),
      .i_cpl_beat_valid(beat_valid[0]),
      .i_cpl_beat      (beat[0]),
      .o_cpl_beat_ready(beat_ready[0]),
      .o_cpl_done      (done[0]),
      .o_cpl_err       (err[0]),
      .o_cpl_resp      (resp[0]),
      .o_cpl_parity    (parity[0]),
      .i_cpl_flush     (flush[0]),
      .i_out_req_valid (req_valid[1]),
      .i_out_req       (req[1]),
      .o_out_req_ready (req_ready[1]),
      .i_out_beat_valid(beat_valid[1]),
      .i_out_beat      (beat[1]),
      .o_out_beat_ready(beat_ready[1]),
      .o_out_done      (done[1]),
      .o_out_err       (err[1]),
      .o_out_resp      (resp[1]),
      .o_out_parity    (parity[1]),
      .i_out_flush     (flush[1]),
      .i_hwr_req_valid (req_valid[2]),
      .i_hwr_req       (req[2]),
      .o_hwr_req_ready (req_ready[2]),
      .i_hwr_beat_valid(beat_valid[2]),
      .i_hwr_beat      (beat[2]),
      .o_hwr_beat_ready(beat_ready[2]),
      .o_hwr_done      (done[2]),
      .o_hwr_err       (err[2]),
      .o_hwr_resp      (resp[2]),
      .o_hwr_parity    (parity[2]),
      .o_hwr_burst     (hwr_burst),
      .i_hwr_flush     (flush[2]),
      .i_inject        (inject),
      .i_inject_cpl    (inject_cpl),
      .o_inject_taken  (inject_taken)
  );

  // slave: always ready, one response per burst a few cycles after its last beat, SLVERR for
  // a burst that starts at err_addr
  int errors = 0;
  int checks = 0;
  logic [AXI_AW-1:0] aw_queue[$];
  logic [AXI_AW-1:0] b_queue[$];
  logic [AXI_AW-1:0] aw_seen[$];
  logic [AXI_AW-1:0] err_addr = '1;
  logic [AXI_SW-1:0] strobes[logic [AXI_AW-1:0]];
  int unsigned pending_b = 0;
  int unsigned beat_index = 0;

  assign awready = 1'b1;
  assign wready = 1'b1;
  assign bid = '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bvalid <= 1'b0;
      bresp <= 2'b00;
      pending_b <= 0;
      beat_index <= 0;
    end else begin
      if (awvalid && awready) begin
        aw_queue.push_back(awaddr);
        aw_seen.push_back(awaddr);
      end
      if (wvalid && wready) begin
        strobes[aw_queue[0] + AXI_AW'(8 * beat_index)] = wstrb;
        beat_index <= wlast ? 0 : beat_index + 1;
        if (wlast) begin
          b_queue.push_back(aw_queue.pop_front());
          pending_b <= pending_b + 1;
        end
      end
      bvalid <= 1'b0;
      if (pending_b > 0 && !bvalid) begin
        bvalid <= 1'b1;
        bresp <= (b_queue.pop_front() == err_addr) ? 2'b10 : 2'b00;
        pending_b <= pending_b - (wvalid && wready && wlast ? 0 : 1);
      end else if (wvalid && wready && wlast) begin
        pending_b <= pending_b + 1;
      end
    end
  end

  function automatic void check(bit ok, string msg);
    checks++;
    if (!ok) begin
      errors++;
      $display("ERROR %s", msg);
    end
  endfunction

  // one request of one beat per client, the beats pushed in one cycle with the injection armed
  task automatic push_together(input bit [2:0] clients, input logic [AXI_AW-1:0] base,
                               input bit cpl_group, output int unsigned taken);
    for (int c = 0; c < 3; c++) begin
      req[c].addr  = base + AXI_AW'(c * 'h1000);
      req[c].bytes = BYTES_W'(8);
      beat[c] = {8{8'(c + 1)}};
    end
    req_valid <= clients;
    @(posedge clk);
    while ((req_ready & clients) != clients) @(posedge clk);
    req_valid <= '0;
    @(posedge clk);
    while ((beat_ready & clients) != clients) @(posedge clk);
    beat_valid <= clients;
    inject <= !cpl_group;
    inject_cpl <= cpl_group;
    #1;
    taken = int'(inject_taken);
    @(posedge clk);
    beat_valid <= '0;
    inject <= 1'b0;
    inject_cpl <= 1'b0;
  endtask

  // one output request of several bursts, its beats offered until the request ends
  task automatic output_request(input logic [AXI_AW-1:0] addr, input int unsigned bytes,
                                input bit inject_first, output bit bad_err, output bit bad_parity,
                                output int unsigned bursts);
    int unsigned pushed;
    bit ended;
    aw_seen.delete();
    req[1].addr  = addr;
    req[1].bytes = BYTES_W'(bytes);
    req_valid <= 3'b010;
    @(posedge clk);
    while (!req_ready[1]) @(posedge clk);
    req_valid <= '0;
    pushed = 0;
    ended  = 1'b0;
    for (int i = 0; i < 2000 && !ended; i++) begin
      beat[1] = {2{32'(addr) + 32'(8 * pushed)}};
      beat_valid <= (pushed < (bytes + 7) / 8) ? 3'b010 : 3'b000;
      inject <= inject_first && pushed == 0;
      #1;
      if (beat_valid[1] && beat_ready[1]) pushed++;
      @(posedge clk);
      if (done[1]) begin
        ended = 1'b1;
        bad_err = err[1];
        bad_parity = parity[1];
      end
    end
    beat_valid <= '0;
    inject <= 1'b0;
    check(ended, "multi-burst output request never ended");
    bursts = 0;
    foreach (aw_seen[i]) if (aw_seen[i] >= addr && aw_seen[i] < addr + AXI_AW'(bytes)) bursts++;
    repeat (4) @(posedge clk);
  endtask

  task automatic wait_done(input bit [2:0] clients, output bit [2:0] bad);
    bit [2:0] seen;
    seen = '0;
    bad = '0;
    for (int i = 0; i < 200 && seen != clients; i++) begin
      @(posedge clk);
      for (int c = 0; c < 3; c++)
      if (done[c]) begin
        seen[c] = 1'b1;
        bad[c]  = parity[c];
      end
    end
    check(seen == clients, $sformatf("requests done %b, expected %b", seen, clients));
  endtask

  initial begin
    bit [2:0] bad;
    int unsigned taken;
    req_valid = '0;
    beat_valid = '0;
    flush = '0;
    inject = 1'b0;
    inject_cpl = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // output and harq words in one cycle: only the output word takes the injection
    push_together(3'b110, 32'h4000_0000, 1'b0, taken);
    check(taken == 1, "group 9 injection not taken by the same-cycle pushes");
    wait_done(3'b110, bad);
    check(bad == 3'b010, $sformatf("parity errors %b, expected the output request alone", bad));
    check(strobes[32'h4000_1000] == 8'h00, "output word went out with strobes");
    check(strobes[32'h4000_2000] == 8'hFF, "harq word went out without strobes");

    // harq alone takes it
    push_together(3'b100, 32'h4100_0000, 1'b0, taken);
    check(taken == 1, "group 9 injection not taken by a harq push");
    wait_done(3'b100, bad);
    check(bad == 3'b100, $sformatf("parity errors %b, expected the harq request", bad));
    check(strobes[32'h4100_2000] == 8'h00, "injected harq word went out with strobes");

    // completion buffer, group 10
    push_together(3'b001, 32'h4200_0000, 1'b1, taken);
    check(taken == 1, "group 10 injection not taken by a completion push");
    wait_done(3'b001, bad);
    check(bad == 3'b001, $sformatf("parity errors %b, expected the completion request", bad));
    check(strobes[32'h4200_0000] == 8'h00, "injected completion word went out with strobes");

    // clean words afterwards
    push_together(3'b000, 32'h4300_0000, 1'b0, taken);
    check(taken == 0, "injection taken without a push");
    push_together(3'b111, 32'h4400_0000, 1'b1, taken);
    check(taken == 1, "group 10 injection not taken beside output and harq pushes");
    wait_done(3'b111, bad);
    check(bad == 3'b001, $sformatf("parity errors %b, expected the armed completion alone", bad));

    // an error response on the first of four bursts ends the request: at most the one
    // burst issued before the response follows it
    begin
      bit bad_err, bad_parity;
      int unsigned bursts;
      err_addr = 32'h4500_0000;
      output_request(32'h4500_0000, 512, 1'b0, bad_err, bad_parity, bursts);
      check(bad_err && !bad_parity, $sformatf(
            "error response: err %b parity %b", bad_err, bad_parity));
      check(bursts >= 1 && bursts <= 2, $sformatf(
            "error response on the first burst: %0d bursts issued", bursts));
      err_addr = '1;

      // a failed first word: no burst after the first two, their beats without strobes
      output_request(32'h4600_0000, 512, 1'b1, bad_err, bad_parity, bursts);
      check(!bad_err && bad_parity, $sformatf(
            "failed word: err %b parity %b", bad_err, bad_parity));
      check(bursts >= 1 && bursts <= 2, $sformatf("failed first word: %0d bursts issued", bursts));
      for (int b = 0; b < 16 * int'(bursts); b++)
      check(strobes[32'h4600_0000+AXI_AW'(8*b)] == 8'h00, $sformatf(
            "beat %0d after the failed word went out with strobes", b));

      // the next request is clean and whole
      output_request(32'h4700_0000, 300, 1'b0, bad_err, bad_parity, bursts);
      check(!bad_err && !bad_parity && bursts == 3, $sformatf(
            "request after the errors: err %b parity %b, %0d bursts", bad_err, bad_parity, bursts));
    end

    if (errors == 0) $display("dma_wr unit test PASSED (%0d checks)", checks);
    else $display("dma_wr unit test FAILED (%0d errors, %0d checks)", errors, checks);
    $finish;
  end

  initial begin
    #200000;
    $display("dma_wr unit test FAILED: cycle watchdog");
    $finish;
  end

endmodule

module wfec_dmd_tb_top;
  import wfec_tb_pkg::*;
  import wfec_tb_apb_pkg::*;

  localparam int unsigned SMP_W = wfec_dmd_pkg::SMP_W;
  localparam logic [11:0] REG_RPT_TAIL = 12'h02C;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;
  always @(negedge clk) cycle = cycle + 1;

  // axi
  logic [3:0] arid, rid, awid, bid;
  logic [31:0] araddr, awaddr;
  logic [7:0] arlen, awlen;
  logic [2:0] arsize, awsize, arprot, awprot;
  logic [1:0] arburst, awburst, rresp, bresp;
  logic arlock, awlock;
  logic [3:0] arcache, awcache;
  logic arvalid, arready, rlast, rvalid, rready;
  logic awvalid, awready, wlast, wvalid, wready, bvalid, bready;
  logic [63:0] rdata, wdata;
  logic [7:0] wstrb;
  logic irq;

  // samples
  logic smp_valid = 1'b0;
  logic [SMP_W-1:0] smp_i = '0;
  logic [SMP_W-1:0] smp_q = '0;

  wfec_tb_apb_if u_apb (
      .i_clk  (clk),
      .i_rst_n(rst_n)
  );

  wfec_dmd_top u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_psel     (u_apb.psel),
      .i_penable  (u_apb.penable),
      .i_pwrite   (u_apb.pwrite),
      .i_paddr    (u_apb.paddr),
      .i_pwdata   (u_apb.pwdata),
      .i_pstrb    (u_apb.pstrb),
      .i_pprot    (u_apb.pprot),
      .o_prdata   (u_apb.prdata),
      .o_pready   (u_apb.pready),
      .o_pslverr  (u_apb.pslverr),
      .o_arid     (arid),
      .o_araddr   (araddr),
      .o_arlen    (arlen),
      .o_arsize   (arsize),
      .o_arburst  (arburst),
      .o_arlock   (arlock),
      .o_arcache  (arcache),
      .o_arprot   (arprot),
      .o_arvalid  (arvalid),
      .i_arready  (arready),
      .i_rid      (rid),
      .i_rdata    (rdata),
      .i_rresp    (rresp),
      .i_rlast    (rlast),
      .i_rvalid   (rvalid),
      .o_rready   (rready),
      .o_awid     (awid),
      .o_awaddr   (awaddr),
      .o_awlen    (awlen),
      .o_awsize   (awsize),
      .o_awburst  (awburst),
      .o_awlock   (awlock),
      .o_awcache  (awcache),
      .o_awprot   (awprot),
      .o_awvalid  (awvalid),
      .i_awready  (awready),
      .o_wdata    (wdata),
      .o_wstrb    (wstrb),
      .o_wlast    (wlast),
      .o_wvalid   (wvalid),
      .i_wready   (wready),
      .i_bid      (bid),
      .i_bresp    (bresp),
      .i_bvalid   (bvalid),
      .o_bready   (bready),
      .i_smp_valid(smp_valid),
      .i_smp_i    (smp_i),
      .i_smp_q    (smp_q),
      .o_irq      (irq)
  );

  wfec_tb_axi_mem #(
      .MAX_RD  (wfec_dmd_pkg::AXI_MAX_RD),
      .MAX_WR  (wfec_dmd_pkg::AXI_MAX_WR),
      .BOUNDARY(128),
      .RD_ID   (4'd0),
      .WR_ID   (4'd1)
  ) u_mem (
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

  wfec_tb_apb apb = new(u_apb);

  // sample player: one line a cycle, "valid i q" in hex, from the cycle of its command on
  int player_file = 0;
  bit player_busy = 1'b0;
  longint unsigned player_start = 0;
  longint unsigned player_lines = 0;

  always @(posedge clk) begin
    if (player_busy) begin
      int unsigned valid;
      int unsigned i_value;
      int unsigned q_value;
      if ($fscanf(player_file, "%h %h %h\n", valid, i_value, q_value) == 3) begin
        smp_valid <= valid[0];
        smp_i <= SMP_W'(i_value);
        smp_q <= SMP_W'(q_value);
        player_lines++;
      end else begin
        smp_valid <= 1'b0;
        player_busy = 1'b0;
        $fclose(player_file);
        note($sformatf("samples: %0d lines played from cycle %0d", player_lines, player_start));
      end
    end else begin
      smp_valid <= 1'b0;
    end
  end

  // bus log: write responses, read bursts and script writes, each with its cycle
  int log_file = 0;
  logic [31:0] aw_queue[$];
  logic [31:0] ar_queue[$];
  logic [31:0] b_errors[$];
  logic [31:0] b_seen[$];
  logic [1:0] read_resp = 2'b00;

  // read bursts of an address whose last beat has arrived
  int unsigned reads_done[logic [31:0]];
  always @(posedge clk) begin
    if (rst_n && awvalid && awready) aw_queue.push_back(awaddr);
    if (rst_n && bvalid && bready) begin
      if (aw_queue.size() == 0) fail("write response without a write address");
      else begin
        logic [31:0] addr;
        addr = aw_queue.pop_front();
        b_seen.push_back(addr);
        if (bresp[1]) b_errors.push_back(addr);
        if (log_file != 0) $fdisplay(log_file, "b %0d %h %0d", cycle, addr, bresp);
      end
    end
    if (!rst_n) begin
      aw_queue.delete();
      b_errors.delete();
      b_seen.delete();
    end
  end

  // reads complete in order on one id, so the address queue gives each burst's address
  always @(posedge clk) begin
    if (rst_n && arvalid && arready) ar_queue.push_back(araddr);
    if (rst_n && rvalid && rready) begin
      if (!rlast) read_resp <= read_resp | rresp;
      else begin
        read_resp <= 2'b00;
        if (ar_queue.size() == 0) fail("read data without a read address");
        else begin
          logic [31:0] addr;
          addr = ar_queue.pop_front();
          if (log_file != 0) $fdisplay(log_file, "r %0d %h %0d", cycle, addr, read_resp | rresp);
          if (reads_done.exists(addr)) reads_done[addr]++;
          else reads_done[addr] = 1;
        end
      end
    end
    if (!rst_n) begin
      ar_queue.delete();
      reads_done.delete();
      read_resp <= 2'b00;
    end
  end

  // address handshakes, each with the first cycle of its valid
  longint unsigned ar_since = 0;
  longint unsigned aw_since = 0;
  bit ar_waiting = 1'b0;
  bit aw_waiting = 1'b0;
  always @(posedge clk) begin
    if (!rst_n) begin
      ar_waiting <= 1'b0;
      aw_waiting <= 1'b0;
    end else begin
      if (arvalid && arready) begin
        if (log_file != 0)
          $fdisplay(log_file, "ar %0d %0d %h", ar_waiting ? ar_since : cycle, cycle, araddr);
        ar_waiting <= 1'b0;
      end else if (arvalid && !ar_waiting) begin
        ar_waiting <= 1'b1;
        ar_since   <= cycle;
      end
      if (awvalid && awready) begin
        if (log_file != 0)
          $fdisplay(log_file, "aw %0d %0d %h", aw_waiting ? aw_since : cycle, cycle, awaddr);
        aw_waiting <= 1'b0;
      end else if (awvalid && !aw_waiting) begin
        aw_waiting <= 1'b1;
        aw_since   <= cycle;
      end
    end
  end

  // write addresses in issue order and the number of write bursts whose last beat has gone,
  // so a burst has sent all its data once the count passes its place in the order
  logic [31:0] aw_issued[$];
  longint unsigned wlast_count = 0;
  always @(posedge clk) begin
    if (!rst_n) begin
      aw_issued.delete();
      wlast_count = 0;
    end else begin
      if (awvalid && awready) aw_issued.push_back(awaddr);
      if (wvalid && wready && wlast) wlast_count++;
    end
  end

  task automatic stop_player();
    if (player_busy) begin
      player_busy = 1'b0;
      $fclose(player_file);
      note($sformatf("samples: stopped after %0d lines", player_lines));
    end
  endtask

  // The player stops two cycles before the release, so samples run into the reset and no
  // sample of the old file is counted after it.
  task automatic reset_block(int unsigned cycles);
    rst_n <= 1'b0;
    repeat (cycles > 2 ? cycles - 2 : 0) @(posedge clk);
    stop_player();
    repeat (cycles > 2 ? 2 : cycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  // reset ending in a read whose setup phase is the first cycle with i_rst_n high
  task automatic reset_read(int unsigned cycles, logic [11:0] addr, logic [31:0] expected,
                            logic [31:0] mask);
    logic [31:0] data;
    bit err;
    @(posedge clk);
    reset_block(cycles);
    apb.access(1'b0, addr, '0, 4'b0000, data, err, 1'b0);
    check(!u_apb.last_reset, "first access after reset was cut by a reset");
    check(!err, $sformatf("first access after reset, apb %h: unexpected o_pslverr", addr));
    check_eq(data & mask, expected & mask, $sformatf("apb %h read in the first cycle after reset",
                                                     addr));
    check_eq(u_apb.last_waits, 1, "wait states of the first access after reset");
  endtask

  task automatic wait_line(longint unsigned line);
    while (player_busy && player_lines < line) @(posedge clk);
    check(player_lines >= line, $sformatf("samples: line %0d never played (%0d lines)", line,
                                          player_lines));
  endtask

  task automatic wait_reg(logic [11:0] addr, logic [31:0] value, logic [31:0] mask,
                          longint unsigned limit, bit differ = 1'b0);
    logic [31:0] data;
    longint unsigned start;
    start = cycle;
    forever begin
      apb.read_ok(addr, data);
      if (((data & mask) == (value & mask)) != differ) break;
      if (cycle - start > limit) begin
        fail($sformatf("apb %h = %h after %0d cycles, expected %s%h under mask %h", addr, data,
                       limit, differ ? "other than " : "", value, mask));
        break;
      end
      repeat (16) @(posedge clk);
    end
  endtask

  // two registers read back to back must agree under the mask
  task automatic same_regs(logic [11:0] first, logic [11:0] second, logic [31:0] mask);
    logic [31:0] a;
    logic [31:0] b;
    apb.read_ok(first, a);
    apb.read_ok(second, b);
    check_eq(b & mask, a & mask, $sformatf("apb %h against apb %h", second, first));
  endtask

  task automatic wait_reports(int unsigned count, longint unsigned limit);
    logic [31:0] tail;
    longint unsigned start;
    start = cycle;
    forever begin
      apb.read_ok(REG_RPT_TAIL, tail);
      if (tail == count) break;
      if (cycle - start > limit) begin
        fail($sformatf("reports: RPT_TAIL %0d after %0d cycles, expected %0d", tail, limit,
                       count));
        break;
      end
      repeat (64) @(posedge clk);
    end
  endtask

  // a write response to a burst at an address, with logging on
  task automatic wait_b(logic [31:0] addr, longint unsigned limit);
    longint unsigned start;
    int found[$];
    start = cycle;
    forever begin
      found = b_seen.find_first_index(a) with (a == addr);
      if (found.size() != 0) break;
      if (cycle - start > limit) begin
        fail($sformatf("write response at %h: none after %0d cycles", addr, limit));
        break;
      end
      @(posedge clk);
    end
  endtask

  // a ring pointer register that has moved past a pointer, modulo 2**bits
  task automatic wait_passed(logic [11:0] addr, longint unsigned pointer, int unsigned bits,
                             longint unsigned limit);
    logic [31:0] data;
    longint unsigned start;
    longint unsigned distance;
    start = cycle;
    forever begin
      apb.read_ok(addr, data);
      distance = (longint'(data) - pointer) & ((64'd1 << bits) - 1);
      if (distance >= 1 && distance <= (64'd1 << (bits - 1))) break;
      if (cycle - start > limit) begin
        fail($sformatf("apb %h = %h after %0d cycles, not past %0d", addr, data, limit, pointer));
        break;
      end
      repeat (16) @(posedge clk);
    end
  endtask

  // A DESC_TAIL write that withdraws the next descriptor is accepted only if the fetch has
  // not decided on it, and refused if it has, so DESC_HEAD never passes DESC_TAIL.
  int unsigned withdraw_accepted = 0;
  int unsigned withdraw_refused = 0;
  task automatic withdraw(logic [31:0] value, logic [31:0] old_tail);
    logic [31:0] data;
    logic [31:0] head;
    logic [31:0] tail;
    bit err;
    apb.access(1'b1, 12'h020, value, 4'b1111, data, err);
    repeat (64) @(posedge clk);
    apb.read_ok(12'h024, head);
    apb.read_ok(12'h020, tail);
    if (err) begin
      withdraw_refused++;
      note($sformatf("withdraw: DESC_TAIL %0d refused, DESC_HEAD %0d", value, head));
      check_eq(tail, old_tail, "DESC_TAIL after a refused withdraw");
      check_eq(head, old_tail, "DESC_HEAD after a refused withdraw");
    end else begin
      withdraw_accepted++;
      note($sformatf("withdraw: DESC_TAIL %0d accepted, DESC_HEAD %0d", value, head));
      check_eq(tail, value, "DESC_TAIL after an accepted withdraw");
      check_eq(head, value, "DESC_HEAD after an accepted withdraw");
    end
  endtask

  // the first write burst to an address since reset
  task automatic wait_write_end(logic [31:0] addr, longint unsigned limit);
    longint unsigned start;
    int found[$];
    start = cycle;
    forever begin
      found = aw_issued.find_first_index(a) with (a == addr);
      if (found.size() != 0 && wlast_count > longint'(found[0])) break;
      if (cycle - start > limit) begin
        fail($sformatf("write burst at %h: last beat not sent after %0d cycles", addr, limit));
        break;
      end
      @(posedge clk);
    end
  endtask

  // the first error response to a write burst at an address since reset
  task automatic wait_b_error(logic [31:0] addr, longint unsigned limit);
    longint unsigned start;
    int found[$];
    start = cycle;
    forever begin
      found = b_errors.find_first_index(a) with (a == addr);
      if (found.size() != 0) break;
      if (cycle - start > limit) begin
        fail($sformatf("write burst at %h: no error response after %0d cycles", addr, limit));
        break;
      end
      @(posedge clk);
    end
  endtask

  task automatic dump(longint unsigned addr, int unsigned bytes, string file_name);
    int out;
    out = $fopen(file_name, "w");
    if (out == 0) begin
      fail($sformatf("cannot write %s", file_name));
      return;
    end
    for (int unsigned i = 0; i < bytes; i++) begin
      $fwrite(out, "%02h", u_mem.read_byte(addr + i));
      if (i % 32 == 31 || i + 1 == bytes) $fwrite(out, "\n");
    end
    $fclose(out);
  endtask

  // command script
  task automatic run_script(string file_name);
    int script;
    string line;
    string words[$];
    longint unsigned values[8];
    int line_number;
    script = $fopen(file_name, "r");
    if (script == 0) begin
      fail($sformatf("cannot open %s", file_name));
      return;
    end
    line_number = 0;
    while ($fgets(line, script) > 0) begin
      line_number++;
      split_words(line, words);
      if (words.size() == 0 || words[0].getc(0) == "#") continue;
      for (int i = 1; i < words.size() && i <= 8; i++) begin
        if (words[0] == "samples" || words[0] == "dump" || words[0] == "log") break;
        if (!parse_hex(words[i], values[i-1]))
          fail($sformatf("%s line %0d: bad number %s", file_name, line_number, words[i]));
      end
      case (words[0])
        "reset": reset_block(int'(values[0]));
        "write": begin
          // logged before the access, so a figure counted from it can only grow
          if (log_file != 0)
            $fdisplay(log_file, "w %0d %h %h", cycle, 12'(values[0]), 32'(values[1]));
          apb.write_ok(12'(values[0]), 32'(values[1]));
        end
        "write_refused": apb.write_refused(12'(values[0]), 32'(values[1]), "script");
        "write_any": begin
          logic [31:0] unused;
          bit err;
          if (log_file != 0)
            $fdisplay(log_file, "w %0d %h %h", cycle, 12'(values[0]), 32'(values[1]));
          apb.access(1'b1, 12'(values[0]), 32'(values[1]), 4'b1111, unused, err);
          if (log_file != 0)
            $fdisplay(log_file, "p %0d %h %h %0d", u_apb.last_cycle, 12'(values[0]),
                      32'(values[1]), err);
        end
        "peek": begin
          logic [31:0] data;
          bit err;
          apb.access(1'b0, 12'(values[0]), '0, 4'b0000, data, err);
          if (log_file != 0)
            $fdisplay(log_file, "q %0d %h %h %0d", u_apb.last_cycle, 12'(values[0]), data, err);
        end
        "at_cycle": while (cycle < values[0]) @(posedge clk);
        "wait_read": begin
          longint unsigned start;
          start = cycle;
          while (!(reads_done.exists(32'(values[0])) && reads_done[32'(values[0])] >= values[1]))
          begin
            if (cycle - start > values[2]) begin
              fail($sformatf("read burst %0d at %h: not done after %0d cycles", values[1],
                             32'(values[0]), values[2]));
              break;
            end
            @(posedge clk);
          end
        end
        "rewrite": begin
          if (log_file != 0) $fdisplay(log_file, "m %0d %h", cycle, 32'(values[0]));
          u_mem.write_word(values[0], 32'(values[1]));
        end
        "same_regs": same_regs(12'(values[0]), 12'(values[1]), 32'(values[2]));
        "read": apb.expect_reg(12'(values[0]), 32'(values[1]), "script read", 32'(values[2]));
        "word": u_mem.write_word(values[0], 32'(values[1]));
        "allow": u_mem.allow_writes(32'(values[0]), 32'(values[1]));
        "axi":
        u_mem.configure(int'(values[0]), int'(values[1]), int'(values[2]), int'(values[3]),
                        int'(values[4]), int'(values[5]), int'(values[6]), values[7]);
        "axi_error": u_mem.add_error(values[0][0], 32'(values[1]), 32'(values[2]), 2'b10);
        "axi_clear": u_mem.clear_errors();
        "wait": repeat (values[0]) @(posedge clk);
        "wait_reports": wait_reports(int'(values[0]), values[1]);
        "wait_write_end": wait_write_end(32'(values[0]), values[1]);
        "wait_samples": while (player_busy) @(posedge clk);
        "at_line": wait_line(values[0]);
        "wait_reg": wait_reg(12'(values[0]), 32'(values[1]), 32'(values[2]), values[3]);
        "wait_reg_not":
        wait_reg(12'(values[0]), 32'(values[1]), 32'(values[2]), values[3], 1'b1);
        "reset_read": reset_read(int'(values[0]), 12'(values[1]), 32'(values[2]), 32'(values[3]));
        "hold_b": begin
          if (log_file != 0) $fdisplay(log_file, "h %0d %0d", cycle, values[0][0]);
          u_mem.set_hold_b(values[0][0]);
        end
        "hold_ar": u_mem.set_hold_ar(int'(values[0]));
        "hold_b_at": u_mem.set_hold_b_at(32'(values[0]));
        "wait_b_error": wait_b_error(32'(values[0]), values[1]);
        "wait_b": wait_b(32'(values[0]), values[1]);
        "wait_passed": wait_passed(12'(values[0]), values[1], int'(values[2]), values[3]);
        "withdraw": withdraw(32'(values[0]), 32'(values[1]));
        "withdraw_both": begin
          check(withdraw_accepted != 0, "withdraw: no trial was accepted before the fetch");
          check(withdraw_refused != 0, "withdraw: no trial was refused after the fetch");
          note($sformatf("withdraw: %0d accepted, %0d refused", withdraw_accepted,
                         withdraw_refused));
        end
        "samples": begin
          stop_player();
          player_file = $fopen(words[1], "r");
          if (player_file == 0) fail($sformatf("cannot open %s", words[1]));
          else begin
            player_start = cycle;
            player_lines = 0;
            player_busy  = 1'b1;
            if (log_file != 0) $fdisplay(log_file, "s %0d", player_start);
          end
        end
        "log": begin
          log_file = $fopen(words[1], "w");
          if (log_file == 0) fail($sformatf("cannot write %s", words[1]));
        end
        "dump": begin
          longint unsigned addr;
          longint unsigned bytes;
          if (!parse_hex(words[1], addr) || !parse_hex(words[2], bytes))
            fail($sformatf("%s line %0d: bad dump", file_name, line_number));
          else dump(addr, int'(bytes), words[3]);
        end
        default: fail($sformatf("%s line %0d: unknown command %s", file_name, line_number,
                                words[0]));
      endcase
    end
    $fclose(script);
  endtask

  string test_name = "dmd";
  string script_name = "";
  longint unsigned max_cycles = 2_000_000;

  initial begin
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("script=%s", script_name));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    u_mem.configure(20, 4, 0, 0, 0, 0, 0, 1);
    reset_block(8);
    if (script_name == "") fail("no +script given");
    else run_script(script_name);
    if (log_file != 0) $fclose(log_file);
    $finish;
  end

  // cycle watchdog
  always @(posedge clk) begin
    if (cycle >= max_cycles) begin
      fail($sformatf("watchdog: test still running after %0d cycles", max_cycles));
      $finish;
    end
  end

  final begin
    if (errors == 0) $display("RESULT PASS %s (%0d checks, %0d cycles)", test_name, checks, cycle);
    else
      $display("RESULT FAIL %s (%0d errors, %0d checks, %0d cycles)", test_name, errors, checks,
               cycle);
  end

endmodule

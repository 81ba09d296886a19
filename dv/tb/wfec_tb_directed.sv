module wfec_tb_directed
  import wfec_pkg::*;
  import wfec_tb_pkg::*;
  import wfec_tb_apb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_irq,
    wfec_tb_apb_if apb
);

  localparam logic [31:0] DESC_BASE = 32'h1000_0000;
  localparam logic [31:0] CPL_BASE = 32'h1010_0000;
  localparam int unsigned POLL_LIMIT = 2000;

  // field positions of STATUS and FATAL_INFO
  localparam int unsigned ST_ENABLED = 0;
  localparam int unsigned ST_BUSY = 1;
  localparam int unsigned ST_HALTED = 2;

  wfec_tb_rng rng = new(7);
  int unsigned ring_log2 = RING_MAX_LOG2;
  logic [PTR_W-1:0] desc_tail = '0;
  logic [2:0] posted_opcode[int];

  class wfec_tb_directed_tests;
    wfec_tb_apb bus;

    function new();
      bus = new(apb);
    endfunction

    // ring helpers
    function logic [PTR_W-1:0] ptr_mask();
      return PTR_W'((1 << (ring_log2 + 1)) - 1);
    endfunction

    function int unsigned ring_size();
      return 1 << ring_log2;
    endfunction

    task setup_rings(int unsigned log2, logic [31:0] irq_enable);
      ring_log2 = log2;
      wfec_tb_top.u_axi.fill(CPL_BASE, CPL_BYTES * ring_size(), 8'h00);
      bus.write_ok(REG_CTRL, 32'h0);
      bus.write_ok(REG_DESC_BASE, DESC_BASE);
      bus.write_ok(REG_CPL_BASE, CPL_BASE);
      bus.write_ok(REG_RING_SIZE, log2);
      bus.write_ok(REG_IRQ_ENABLE, irq_enable);
      desc_tail = '0;
    endtask

    // Reserved opcodes fail admission check 1 whatever the other words hold, so these jobs need
    // no model and make no bus transfer besides the descriptor read and the completion write.
    task post_rejects(int unsigned count, bit doorbell = 1'b1);
      for (int unsigned n = 0; n < count; n++) begin
        int unsigned slot;
        logic [2:0] opcode;
        logic [31:0] base;
        slot   = int'(desc_tail) & (ring_size() - 1);
        base   = DESC_BASE + DESC_BYTES * slot;
        opcode = 3'd4 + 3'(rng.below(4));
        wfec_tb_top.u_axi.write_word(base, {28'(rng.next64()), 1'b0, opcode});
        for (int w = 1; w < 8; w++) wfec_tb_top.u_axi.write_word(base + 4 * w, 32'(rng.next64()));
        posted_opcode[int'(desc_tail)] = opcode;
        desc_tail = (desc_tail + 1) & ptr_mask();
      end
      if (doorbell) bus.write_ok(REG_DESC_TAIL, 32'(desc_tail));
    endtask

    task read_field(logic [APB_AW-1:0] addr, output logic [31:0] value);
      bus.read_ok(addr, value);
    endtask

    task wait_cpl_tail(logic [PTR_W-1:0] target, string what);
      logic [31:0] tail;
      for (int i = 0; i < POLL_LIMIT; i++) begin
        bus.read_ok(REG_CPL_TAIL, tail);
        if (tail == 32'(target)) begin
          checks++;
          return;
        end
        repeat (4) @(posedge i_clk);
      end
      fail($sformatf("%s: CPL_TAIL %h never reached %h", what, tail, target));
    endtask

    task check_reject(logic [PTR_W-1:0] ptr);
      int unsigned slot;
      logic [31:0] base;
      logic [31:0] w0;
      slot = int'(ptr) & (ring_size() - 1);
      base = CPL_BASE + CPL_BYTES * slot;
      w0 = 32'(slot);
      w0[10:8] = posted_opcode[int'(ptr)];
      w0[15:12] = ERR_ILLEGAL;
      w0[31] = !ptr[ring_log2];
      check_eq(wfec_tb_top.u_axi.read_word(base), w0, $sformatf("record %h word 0", ptr));
      check_eq(wfec_tb_top.u_axi.read_word(base + 4), 32'h1, $sformatf("record %h word 1", ptr));
      check_eq(wfec_tb_top.u_axi.read_word(base + 12), 32'h0, $sformatf("record %h word 3", ptr));
    endtask

    // posts count jobs, waits for their records and consumes them
    task run_rejects(int unsigned count);
      logic [PTR_W-1:0] first;
      first = desc_tail;
      post_rejects(count);
      wait_cpl_tail(desc_tail, "reject jobs");
      for (int unsigned n = 0; n < count; n++) check_reject((first + PTR_W'(n)) & ptr_mask());
      bus.write_ok(REG_CPL_HEAD, 32'(desc_tail));
    endtask

    // o_irq is registered: the first level is seen one edge after the write, the second one edge later
    task expect_irq_step(bit first_level, bit second_level, string what);
      @(posedge i_clk);
      check_eq(i_irq, first_level, $sformatf("o_irq one cycle after %s", what));
      @(posedge i_clk);
      check_eq(i_irq, second_level, $sformatf("o_irq two cycles after %s", what));
    endtask

    task poll_bits(logic [APB_AW-1:0] addr, logic [31:0] mask, logic [31:0] value, string what);
      logic [31:0] data;
      for (int i = 0; i < POLL_LIMIT; i++) begin
        bus.read_ok(addr, data);
        if ((data & mask) == value) begin
          checks++;
          return;
        end
      end
      fail($sformatf(
           "%s: register %h reads %h, waited for %h under mask %h", what, addr, data, value, mask));
    endtask

    task test_regs();
      logic [APB_AW-1:0] unmapped[8] = '{
          12'h00C,
          12'h01C,
          12'h04C,
          12'h050,
          12'h100,
          12'h800,
          12'hFFC,
          12'h002
      };
      logic [APB_AW-1:0] read_only[6] = '{
          REG_ID,
          REG_STATUS,
          REG_DESC_HEAD,
          REG_CPL_TAIL,
          REG_FATAL_INFO,
          REG_FATAL_ADDR
      };
      logic [3:0] bad_strobes[5] = '{4'b0000, 4'b0001, 4'b0111, 4'b1110, 4'b1011};
      logic [31:0] data;
      logic [31:0] original;
      bit err;

      wfec_tb_top.reset_engine(6, 1'b1);

      // reset values
      bus.expect_reg(REG_ID, ID_VALUE, "ID");
      bus.expect_reg(REG_STATUS, 32'h0, "STATUS");
      bus.expect_reg(REG_CTRL, 32'h0, "CTRL");
      bus.expect_reg(REG_DESC_BASE, 32'h0, "DESC_BASE");
      bus.expect_reg(REG_CPL_BASE, 32'h0, "CPL_BASE");
      bus.expect_reg(REG_RING_SIZE, 32'h8, "RING_SIZE");
      bus.expect_reg(REG_DESC_TAIL, 32'h0, "DESC_TAIL");
      bus.expect_reg(REG_DESC_HEAD, 32'h0, "DESC_HEAD");
      bus.expect_reg(REG_CPL_HEAD, 32'h0, "CPL_HEAD");
      bus.expect_reg(REG_CPL_TAIL, 32'h0, "CPL_TAIL");
      bus.expect_reg(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS");
      bus.expect_reg(REG_IRQ_ENABLE, 32'h0, "IRQ_ENABLE");
      bus.expect_reg(REG_WDOG_LIMIT, 32'h0, "WDOG_LIMIT");
      bus.expect_reg(REG_ABORT, 32'h0, "ABORT");
      bus.expect_reg(REG_ERR_INJECT, 32'h0, "ERR_INJECT");
      bus.expect_reg(REG_FATAL_INFO, 32'h0, "FATAL_INFO");
      bus.expect_reg(REG_FATAL_ADDR, 32'h0, "FATAL_ADDR");

      // read-write fields and bits that read as zero
      bus.write_ok(REG_DESC_BASE, 32'hFFFF_FFFF);
      bus.expect_reg(REG_DESC_BASE, 32'hFFFF_FFE0, "DESC_BASE all ones");
      bus.write_ok(REG_DESC_BASE, 32'h1234_567F);
      bus.expect_reg(REG_DESC_BASE, 32'h1234_5660, "DESC_BASE pattern");
      bus.write_ok(REG_CPL_BASE, 32'hFFFF_FFFF);
      bus.expect_reg(REG_CPL_BASE, 32'hFFFF_FFF0, "CPL_BASE all ones");
      bus.write_ok(REG_CPL_BASE, 32'hA5A5_5A5F);
      bus.expect_reg(REG_CPL_BASE, 32'hA5A5_5A50, "CPL_BASE pattern");
      bus.write_ok(REG_WDOG_LIMIT, 32'hFFFF_FFFF);
      bus.expect_reg(REG_WDOG_LIMIT, 32'hFFFF_FFFF, "WDOG_LIMIT all ones");
      bus.write_ok(REG_WDOG_LIMIT, 32'h5A5A_A5A5);
      bus.expect_reg(REG_WDOG_LIMIT, 32'h5A5A_A5A5, "WDOG_LIMIT pattern");
      bus.write_ok(REG_IRQ_ENABLE, 32'hFFFF_FFFF);
      bus.expect_reg(REG_IRQ_ENABLE, 32'h7, "IRQ_ENABLE all ones");
      check_eq(i_irq, 1'b0, "o_irq with every enable set and nothing pending");
      bus.write_ok(REG_IRQ_ENABLE, 32'h0);
      bus.write_ok(REG_ERR_INJECT, 32'hFFFF_FFF5);
      bus.expect_reg(REG_ERR_INJECT, 32'h5, "ERR_INJECT");
      bus.write_ok(REG_ERR_INJECT, 32'h0);
      bus.expect_reg(REG_ERR_INJECT, 32'h0, "ERR_INJECT disarmed");
      for (int value = 1; value <= 8; value++) begin
        bus.write_ok(REG_RING_SIZE, value);
        bus.expect_reg(REG_RING_SIZE, value, "RING_SIZE");
      end
      bus.write_refused(REG_RING_SIZE, 32'h0, "RING_SIZE 0");
      bus.write_refused(REG_RING_SIZE, 32'h9, "RING_SIZE 9");
      bus.write_refused(REG_RING_SIZE, 32'hF, "RING_SIZE 15");
      bus.expect_reg(REG_RING_SIZE, 32'h8, "RING_SIZE after refused writes");

      // enable, and the ring registers that it locks
      bus.write_ok(REG_CTRL, 32'hFFFF_FFFE);
      bus.expect_reg(REG_CTRL, 32'h0, "CTRL after writing 0xFFFFFFFE");
      bus.write_ok(REG_CTRL, 32'h1);
      bus.expect_reg(REG_CTRL, 32'h1, "CTRL enabled");
      bus.expect_reg(REG_STATUS, 32'h1, "STATUS enabled and idle");
      bus.write_refused(REG_DESC_BASE, 32'h2000_0000, "DESC_BASE while enabled");
      bus.write_refused(REG_CPL_BASE, 32'h2000_0000, "CPL_BASE while enabled");
      bus.write_refused(REG_RING_SIZE, 32'h3, "RING_SIZE while enabled");
      bus.expect_reg(REG_DESC_BASE, 32'h1234_5660, "DESC_BASE after refused write");
      bus.expect_reg(REG_CPL_BASE, 32'hA5A5_5A50, "CPL_BASE after refused write");
      bus.expect_reg(REG_RING_SIZE, 32'h8, "RING_SIZE after refused write");
      bus.write_ok(REG_CTRL, 32'h0);
      bus.expect_reg(REG_STATUS, 32'h0, "STATUS disabled");

      // producer and consumer pointers against a ring of 256
      bus.write_ok(REG_DESC_TAIL, 32'h100);
      bus.expect_reg(REG_DESC_TAIL, 32'h100, "DESC_TAIL at the ring size");
      bus.write_refused(REG_DESC_TAIL, 32'h101, "DESC_TAIL 257 ahead");
      bus.write_refused(REG_DESC_TAIL, 32'h1FF, "DESC_TAIL 511 ahead");
      bus.expect_reg(REG_DESC_TAIL, 32'h100, "DESC_TAIL after refused writes");
      bus.write_ok(REG_RING_SIZE, 32'h8);
      bus.expect_reg(REG_DESC_TAIL, 32'h0, "DESC_TAIL cleared by RING_SIZE");
      bus.write_ok(REG_CPL_HEAD, 32'h100);
      bus.expect_reg(REG_CPL_HEAD, 32'h100, "CPL_HEAD a ring behind");
      bus.expect_reg(REG_IRQ_STATUS, 32'h1, "IRQ_STATUS with CPL_HEAD != CPL_TAIL");
      bus.write_ok(REG_CPL_HEAD, 32'h1FF);
      bus.write_refused(REG_CPL_HEAD, 32'h1, "CPL_HEAD ahead of CPL_TAIL");
      bus.write_refused(REG_CPL_HEAD, 32'hFF, "CPL_HEAD 257 behind");
      bus.expect_reg(REG_CPL_HEAD, 32'h1FF, "CPL_HEAD after refused writes");
      bus.write_ok(REG_CPL_HEAD, 32'h0);
      bus.expect_reg(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS with CPL_HEAD = CPL_TAIL");

      // read-only registers refuse writes and keep their value
      foreach (read_only[i]) begin
        bus.read_ok(read_only[i], original);
        bus.write_refused(read_only[i], ~original, "read-only register");
        bus.expect_reg(read_only[i], original, "read-only register after write");
      end

      // IRQ_STATUS bit 0 is a level, writing 1 to it does nothing
      bus.write_ok(REG_IRQ_STATUS, 32'hFFFF_FFFF);
      bus.expect_reg(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS after writing ones");

      // addresses outside the map
      foreach (unmapped[i]) begin
        bus.read(unmapped[i], data, err);
        check(err, $sformatf("read of unmapped %h: o_pslverr expected", unmapped[i]));
        bus.write_refused(unmapped[i], 32'hFFFF_FFFF, "unmapped address");
      end
      bus.write_refused(REG_WDOG_LIMIT + 12'h2, 32'h0, "unaligned address");
      bus.expect_reg(REG_WDOG_LIMIT, 32'h5A5A_A5A5, "WDOG_LIMIT after unaligned write");

      // partial strobes
      foreach (bad_strobes[i]) begin
        bus.access(1'b1, REG_WDOG_LIMIT, 32'h0000_0000, bad_strobes[i], data, err);
        check(err, $sformatf("write with strobes %b: o_pslverr expected", bad_strobes[i]));
      end
      bus.expect_reg(REG_WDOG_LIMIT, 32'h5A5A_A5A5, "WDOG_LIMIT after partial strobes");

      // protection is ignored
      bus.access(1'b1, REG_WDOG_LIMIT, 32'h0000_1234, 4'b1111, data, err, 1'b1, 3'b111);
      check(!err, "write with pprot 111: unexpected o_pslverr");
      bus.expect_reg(REG_WDOG_LIMIT, 32'h0000_1234, "WDOG_LIMIT written with pprot 111");

      // ABORT is write-only, a name without a job is an abort miss
      bus.write_ok(REG_ABORT, 32'h5);
      bus.expect_reg(REG_ABORT, 32'h0, "ABORT read");
      poll_bits(REG_IRQ_STATUS, 32'h7, 32'h4, "abort miss");
      bus.write_ok(REG_IRQ_STATUS, 32'h4);
      bus.expect_reg(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS after clearing the abort miss");
      check_eq(i_irq, 1'b0, "o_irq with every enable clear");
    endtask

    task test_ring();
      logic [31:0] value;
      logic [PTR_W-1:0] head;
      logic [PTR_W-1:0] tail;

      setup_rings(2, 32'h0);
      bus.write_ok(REG_CTRL, 32'h1);

      // around a ring of four
      run_rejects(2);
      run_rejects(3);
      run_rejects(4);
      run_rejects(2);
      bus.expect_reg(REG_DESC_HEAD, 32'(desc_tail), "DESC_HEAD after ten jobs");
      bus.expect_reg(REG_STATUS, 32'h1, "STATUS idle after ten jobs");

      // producer pointer range, with fetching off
      bus.write_ok(REG_CTRL, 32'h0);
      head = desc_tail;
      bus.write_refused(REG_DESC_TAIL, 32'((head + 5) & ptr_mask()), "DESC_TAIL 5 ahead of 4");
      bus.write_refused(REG_DESC_TAIL, 32'((head + 7) & ptr_mask()), "DESC_TAIL 7 ahead of 4");
      bus.expect_reg(REG_DESC_TAIL, 32'(head), "DESC_TAIL after refused writes");
      post_rejects(4);
      bus.expect_reg(REG_DESC_TAIL, 32'((head + 4) & ptr_mask()), "DESC_TAIL a full ring ahead");
      bus.write_refused(REG_DESC_TAIL, 32'((head + 5) & ptr_mask()), "DESC_TAIL 5 ahead, 4 posted");
      bus.write_ok(REG_CTRL, 32'h1);
      wait_cpl_tail(desc_tail, "jobs posted while fetching was off");
      for (int n = 0; n < 4; n++) check_reject((head + PTR_W'(n)) & ptr_mask());
      bus.write_ok(REG_CPL_HEAD, 32'(desc_tail));

      // consumer pointer range
      tail = desc_tail;
      bus.write_refused(REG_CPL_HEAD, 32'((tail + 1) & ptr_mask()), "CPL_HEAD ahead of CPL_TAIL");
      bus.write_refused(REG_CPL_HEAD, 32'((tail - 5) & ptr_mask()), "CPL_HEAD 5 behind of 4");
      bus.expect_reg(REG_CPL_HEAD, 32'(tail), "CPL_HEAD after refused writes");
      bus.write_ok(REG_CPL_HEAD, 32'((tail - 4) & ptr_mask()));
      bus.expect_reg(REG_IRQ_STATUS, 32'h1, "IRQ_STATUS with a full ring unread");
      bus.write_ok(REG_CPL_HEAD, 32'(tail));
      bus.expect_reg(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS with the ring read");

      // a full completion ring holds the next record back
      bus.write_ok(REG_CTRL, 32'h1);
      post_rejects(4);
      wait_cpl_tail(desc_tail, "filling the ring");
      for (int n = 0; n < 4; n++) check_reject((tail + PTR_W'(n)) & ptr_mask());
      post_rejects(1);
      repeat (400) @(posedge i_clk);
      bus.expect_reg(REG_CPL_TAIL, 32'((tail + 4) & ptr_mask()), "CPL_TAIL with the ring full");
      bus.read_ok(REG_STATUS, value);
      check_eq(value[ST_BUSY], 1'b1, "STATUS.busy with a record waiting for space");
      check_eq(value[16:8], 9'd1, "jobs in flight with a record waiting for space");
      bus.write_ok(REG_CPL_HEAD, 32'((tail + 1) & ptr_mask()));
      wait_cpl_tail(desc_tail, "record after space was freed");
      check_reject((tail + 4) & ptr_mask());
      bus.write_ok(REG_CPL_HEAD, 32'(desc_tail));

      // ring registers are refused while a completion write is outstanding
      wfec_tb_top.u_axi.set_hold_b(1'b1);
      post_rejects(1);
      for (int i = 0; i < POLL_LIMIT && wfec_tb_top.u_axi.responses_waiting() == 0; i++)
        @(posedge i_clk);
      check(wfec_tb_top.u_axi.responses_waiting() > 0, "completion write never arrived");
      bus.write_ok(REG_CTRL, 32'h0);
      bus.read_ok(REG_STATUS, value);
      check_eq(value[ST_BUSY], 1'b1, "STATUS.busy with a completion write outstanding");
      bus.write_refused(REG_DESC_BASE, DESC_BASE + 32'h1000, "DESC_BASE while busy");
      bus.write_refused(REG_CPL_BASE, CPL_BASE + 32'h1000, "CPL_BASE while busy");
      bus.write_refused(REG_RING_SIZE, 32'h1, "RING_SIZE while busy");
      bus.expect_reg(REG_RING_SIZE, 32'h2, "RING_SIZE after a refused write");
      bus.expect_reg(REG_DESC_BASE, DESC_BASE, "DESC_BASE after a refused write");
      wfec_tb_top.u_axi.set_hold_b(1'b0);
      wait_cpl_tail(desc_tail, "held completion");
      check_reject((desc_tail - 1) & ptr_mask());
      bus.write_ok(REG_CPL_HEAD, 32'(desc_tail));
      poll_bits(REG_STATUS, 32'h2, 32'h0, "busy clears");

      // A doorbell taken back at once. Refused, the job runs. Accepted, nothing may be fetched.
      bus.write_ok(REG_CTRL, 32'h1);
      for (int delay = 0; delay < 6; delay++) begin
        logic [PTR_W-1:0] previous;
        logic [31:0] unused;
        bit err;
        previous = desc_tail;
        post_rejects(1);
        repeat (delay) @(posedge i_clk);
        bus.access(1'b1, REG_DESC_TAIL, 32'(previous), 4'b1111, unused, err, 1'b0);
        if (!err) begin
          repeat (300) @(posedge i_clk);
          bus.expect_reg(REG_DESC_HEAD, 32'(previous), "DESC_HEAD after a withdrawn doorbell");
          bus.expect_reg(REG_CPL_TAIL, 32'(previous), "CPL_TAIL after a withdrawn doorbell");
          bus.write_ok(REG_DESC_TAIL, 32'(desc_tail));
        end
        if (verbose > 0)
          note($sformatf(
               "doorbell withdrawn after %0d cycles: %s", delay, err ? "refused" : "accepted"));
        wait_cpl_tail(desc_tail, "job after a withdrawal attempt");
        check_reject(previous);
        bus.write_ok(REG_CPL_HEAD, 32'(desc_tail));
      end

      // RING_SIZE clears every pointer and restarts the phase
      bus.write_ok(REG_CTRL, 32'h0);
      check(desc_tail != '0, "pointers should be away from zero here");
      ring_log2 = 1;
      wfec_tb_top.u_axi.fill(CPL_BASE, CPL_BYTES * ring_size(), 8'h00);
      bus.write_ok(REG_RING_SIZE, 32'h1);
      desc_tail = '0;
      bus.expect_reg(REG_DESC_HEAD, 32'h0, "DESC_HEAD after RING_SIZE");
      bus.expect_reg(REG_DESC_TAIL, 32'h0, "DESC_TAIL after RING_SIZE");
      bus.expect_reg(REG_CPL_HEAD, 32'h0, "CPL_HEAD after RING_SIZE");
      bus.expect_reg(REG_CPL_TAIL, 32'h0, "CPL_TAIL after RING_SIZE");
      bus.write_ok(REG_CTRL, 32'h1);
      run_rejects(2);
      run_rejects(1);
      run_rejects(2);
      run_rejects(2);

      // a ring of 256 passes its end
      bus.write_ok(REG_CTRL, 32'h0);
      setup_rings(8, 32'h0);
      bus.write_ok(REG_CTRL, 32'h1);
      run_rejects(200);
      run_rejects(256);
      run_rejects(100);
      bus.expect_reg(REG_CPL_TAIL, 32'd556 & 32'h1FF, "CPL_TAIL after 556 jobs");
    endtask

    task test_irq();
      logic [PTR_W-1:0] tail;
      logic [6:0] met;
      int distance;
      longint unsigned write_cycle;

      setup_rings(3, 32'h0);
      bus.write_ok(REG_CTRL, 32'h1);

      // the level is there without the enable
      post_rejects(1);
      wait_cpl_tail(1, "first record");
      bus.expect_reg(REG_IRQ_STATUS, 32'h1, "IRQ_STATUS with one record unread");
      repeat (4) @(posedge i_clk);
      check_eq(i_irq, 1'b0, "o_irq with the enable clear");

      // o_irq follows IRQ_ENABLE and CPL_HEAD one cycle later
      bus.write_ok(REG_IRQ_ENABLE, 32'h1);
      expect_irq_step(1'b0, 1'b1, "IRQ_ENABLE set");
      bus.write_ok(REG_IRQ_STATUS, 32'h1);
      expect_irq_step(1'b1, 1'b1, "writing 1 to IRQ_STATUS bit 0");
      bus.expect_reg(REG_IRQ_STATUS, 32'h1, "IRQ_STATUS bit 0 after writing 1");
      bus.write_ok(REG_CPL_HEAD, 32'h1);
      expect_irq_step(1'b1, 1'b0, "CPL_HEAD caught up");
      bus.write_ok(REG_IRQ_ENABLE, 32'h0);
      post_rejects(1);
      wait_cpl_tail(2, "second record");
      bus.write_ok(REG_IRQ_ENABLE, 32'h1);
      expect_irq_step(1'b0, 1'b1, "IRQ_ENABLE set with a record unread");
      bus.write_ok(REG_IRQ_ENABLE, 32'h0);
      expect_irq_step(1'b1, 1'b0, "IRQ_ENABLE cleared");
      bus.write_ok(REG_IRQ_ENABLE, 32'h1);
      bus.write_ok(REG_CPL_HEAD, 32'h2);
      repeat (2) @(posedge i_clk);
      check_eq(i_irq, 1'b0, "o_irq with the ring read");

      // A record arrives while firmware moves CPL_HEAD up to the previous one. The B response
      // is held and the head write is swept across its release, so one step lands in the cycle
      // in which CPL_TAIL advances whatever the internal delay.
      tail = 2;
      met  = '0;
      for (int offset = -4; offset <= 6; offset++) begin
        post_rejects(1);
        wait_cpl_tail((tail + 1) & ptr_mask(), "record before the sweep step");
        repeat (2) @(posedge i_clk);
        check_eq(i_irq, 1'b1, "o_irq with one record unread");
        wfec_tb_top.u_axi.set_hold_b(1'b1);
        post_rejects(1);
        for (int i = 0; i < POLL_LIMIT && wfec_tb_top.u_axi.responses_waiting() == 0; i++)
        @(posedge i_clk);
        check(wfec_tb_top.u_axi.responses_waiting() > 0, "held completion write never arrived");
        repeat (4) @(posedge i_clk);
        fork
          begin
            repeat (8) @(posedge i_clk);
            @(negedge i_clk);
            wfec_tb_top.u_axi.set_hold_b(1'b0);
          end
          begin
            logic [31:0] unused;
            bit err;
            repeat (8 + offset) @(posedge i_clk);
            bus.access(1'b1, REG_CPL_HEAD, 32'((tail + 1) & ptr_mask()), 4'b1111, unused, err,
                       1'b0);
            check(!err, "CPL_HEAD write in the sweep: unexpected o_pslverr");
            write_cycle = apb.last_cycle;
          end
        join
        while (wfec_tb_top.u_axi.responses_waiting() > 0) @(posedge i_clk);
        distance = int'(write_cycle) - int'(wfec_tb_top.u_axi.last_b_cycle);
        if (distance >= -2 && distance <= 4) met[distance+2] = 1'b1;
        if (verbose > 0)
          note($sformatf("sweep offset %0d: head write %0d cycles after B", offset, distance));
        repeat (20) @(posedge i_clk);
        bus.expect_reg(REG_CPL_TAIL, 32'((tail + 2) & ptr_mask()), $sformatf(
                       "CPL_TAIL, sweep offset %0d", offset));
        bus.expect_reg(REG_CPL_HEAD, 32'((tail + 1) & ptr_mask()), $sformatf(
                       "CPL_HEAD, sweep offset %0d", offset));
        bus.expect_reg(REG_IRQ_STATUS, 32'h1, $sformatf("IRQ_STATUS, sweep offset %0d", offset));
        check_eq(i_irq, 1'b1, $sformatf("o_irq with one record unread, sweep offset %0d", offset));
        check_reject((tail + 1) & ptr_mask());
        tail = (tail + 2) & ptr_mask();
        bus.write_ok(REG_CPL_HEAD, 32'(tail));
        expect_irq_step(1'b1, 1'b0, "CPL_HEAD caught up after the sweep step");
      end
      check(&met, $sformatf("sweep missed some head write positions around B: %b", met));

      // abort miss is an event, cleared by writing 1
      bus.write_ok(REG_IRQ_ENABLE, 32'h4);
      bus.write_ok(REG_ABORT, 32'(desc_tail & PTR_W'(ring_size() - 1)));
      poll_bits(REG_IRQ_STATUS, 32'h7, 32'h4, "abort miss of an unused index");
      repeat (2) @(posedge i_clk);
      check_eq(i_irq, 1'b1, "o_irq on abort miss");
      bus.write_ok(REG_IRQ_STATUS, 32'h4);
      expect_irq_step(1'b1, 1'b0, "abort miss cleared");
      bus.write_ok(REG_ABORT, 32'((desc_tail - 1) & PTR_W'(ring_size() - 1)));
      poll_bits(REG_IRQ_STATUS, 32'h7, 32'h4, "abort miss of a finished job");
      bus.write_ok(REG_IRQ_STATUS, 32'h4);
      bus.expect_reg(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS after clearing");
    endtask

    task test_fatal();
      logic [31:0] value;

      for (int resp = 2; resp <= 3; resp++) begin
        setup_rings(2, 32'h2);
        bus.expect_reg(REG_STATUS, 32'h0, "STATUS before the failing record");
        wfec_tb_top.u_axi.add_error(1'b1, CPL_BASE, CPL_BASE + CPL_BYTES * ring_size(), 2'(resp));
        bus.write_ok(REG_CTRL, 32'h1);
        post_rejects(2);
        for (int i = 0; i < 20 * POLL_LIMIT && !i_irq; i++) @(posedge i_clk);
        check_eq(i_irq, 1'b1, "o_irq after a failed completion write");
        poll_bits(REG_STATUS, 32'h6, 32'h4, "halted and drained");
        bus.expect_reg(REG_IRQ_STATUS, 32'h2, "IRQ_STATUS fatal");
        bus.expect_reg(REG_FATAL_INFO, {15'h0, 9'h0, 4'h0, FATAL_CPL_WRITE}, "FATAL_INFO");
        bus.expect_reg(REG_FATAL_ADDR, CPL_BASE, "FATAL_ADDR");
        bus.expect_reg(REG_CPL_TAIL, 32'h0, "CPL_TAIL after the failed write");

        // a halted engine fetches nothing
        bus.read_ok(REG_DESC_HEAD, value);
        post_rejects(1);
        repeat (200) @(posedge i_clk);
        bus.expect_reg(REG_DESC_HEAD, value, "DESC_HEAD while halted");
        bus.write_ok(REG_IRQ_STATUS, 32'h2);
        expect_irq_step(1'b1, 1'b0, "fatal cleared");
        bus.expect_reg(REG_STATUS, 32'h5, "STATUS still halted after the event is cleared", 32'h7);

        // RING_SIZE restarts it
        wfec_tb_top.u_axi.clear_errors();
        bus.write_refused(REG_RING_SIZE, 32'h2, "RING_SIZE while enabled and halted");
        bus.write_ok(REG_CTRL, 32'h0);
        setup_rings(2, 32'h1);
        bus.expect_reg(REG_STATUS, 32'h0, "STATUS after the restart");
        bus.expect_reg(REG_CPL_TAIL, 32'h0, "CPL_TAIL after the restart");
        bus.write_ok(REG_CTRL, 32'h1);
        run_rejects(3);
        run_rejects(4);
      end
    endtask

    task test_reset();
      // descriptor reads outstanding
      setup_rings(3, 32'h1);
      wfec_tb_top.u_axi.configure(60, 1, 0, 0, 0, 0, 0, 11);
      bus.write_ok(REG_CTRL, 32'h1);
      post_rejects(4);
      repeat (20) @(posedge i_clk);
      check(wfec_tb_top.u_axi.read_queue.size() > 0, "no read outstanding before the reset");
      wfec_tb_top.reset_engine(5, 1'b1);
      check_after_reset();
      setup_rings(3, 32'h1);
      wfec_tb_top.u_axi.configure(3, 1, 20, 20, 20, 20, 20, 12);
      bus.write_ok(REG_CTRL, 32'h1);
      run_rejects(6);

      // completion write outstanding
      wfec_tb_top.u_axi.set_hold_b(1'b1);
      post_rejects(2);
      for (int i = 0; i < POLL_LIMIT && wfec_tb_top.u_axi.responses_waiting() == 0; i++)
        @(posedge i_clk);
      check(wfec_tb_top.u_axi.responses_waiting() > 0, "no write outstanding before the reset");
      wfec_tb_top.reset_engine(1, 1'b0);
      wfec_tb_top.u_axi.set_hold_b(1'b0);
      check_after_reset();
      setup_rings(1, 32'h1);
      bus.write_ok(REG_CTRL, 32'h1);
      run_rejects(2);
      run_rejects(2);
      run_rejects(1);
    endtask

    // descriptor fields, written straight from the descriptor table
    typedef struct {
      logic [2:0]  opcode;
      logic        harq_en;
      logic [3:0]  max_iter;
      logic [23:0] crc_poly;
      logic [12:0] k;
      logic [15:0] e;
      logic [1:0]  crc_len;
      logic        stop_on_crc;
      logic [14:0] rv_start;
      logic        cc_rate;
      logic [12:0] p0;
      logic        harq_first;
      logic [12:0] q[4];
      logic [8:0]  g[3];
      logic [31:0] source;
      logic [31:0] output_addr;
      logic [31:0] harq;
      logic [31:0] extra[8];
    } fields_t;

    function fields_t base_turbo();
      fields_t f;
      f = '{default: '0};
      f.opcode = OP_TC_DEC;
      f.max_iter = 4'd2;
      f.k = 13'd40;
      f.e = 16'd140;
      f.p0 = 13'd7;
      f.source = 32'h2000_0000;
      f.output_addr = 32'h3000_0000;
      return f;
    endfunction

    function fields_t base_conv(logic [2:0] opcode);
      fields_t f;
      f = '{default: '0};
      f.opcode = opcode;
      f.max_iter = (opcode == OP_CC_DEC) ? 4'd2 : 4'd0;
      f.k = 13'd100;
      f.e = 16'd300;
      f.cc_rate = 1'b1;
      f.g = '{9'o557, 9'o663, 9'o711};
      f.source = 32'h2000_0000;
      f.output_addr = 32'h3000_0000;
      return f;
    endfunction

    function void write_descriptor(logic [31:0] base, fields_t f);
      logic [31:0] words[8];
      bit turbo;
      turbo = (f.opcode == OP_TC_DEC) || (f.opcode == OP_TC_ENC);
      words = '{default: '0};
      words[0] = {f.crc_poly, f.max_iter, f.harq_en, f.opcode};
      words[1] = {f.stop_on_crc, f.crc_len, f.e, f.k};
      words[2] = {2'b00, f.harq_first, f.p0, f.cc_rate, f.rv_start};
      if (turbo) begin
        words[3] = {3'b000, f.q[1], 3'b000, f.q[0]};
        words[4] = {3'b000, f.q[3], 3'b000, f.q[2]};
      end else begin
        words[3] = {5'b00000, f.g[2], f.g[1], f.g[0]};
      end
      words[5] = f.source;
      words[6] = f.output_addr;
      words[7] = f.harq;
      for (int w = 0; w < 8; w++) wfec_tb_top.u_axi.write_word(base + 4 * w, words[w] | f.extra[w]);
    endfunction

    // Every descriptor here fails admission, so the expected record needs no model. Each entry
    // changes a known-good descriptor so that one check, or a known set of checks, fails.
    task test_admit();
      fields_t jobs[$];
      int unsigned details[$];
      fields_t f;
      logic [PTR_W-1:0] first;

      // check 1, also when later checks fail too
      for (int op = 4; op < 8; op++) begin
        f = base_turbo();
        f.opcode = 3'(op);
        jobs.push_back(f);
        details.push_back(1);
      end
      f = base_turbo();
      f.opcode = 3'd5;
      f.k = '0;
      f.e = '0;
      jobs.push_back(f);
      details.push_back(1);

      // check 2, every reserved bit of a turbo decoder job (word 7 is free without harq_en)
      foreach (f.extra[w]) begin
        logic [31:0] reserved_bits[8] = '{
            32'h0,
            32'h0,
            32'hC000_8000,
            32'hE000_E000,
            32'hE000_E000,
            32'h0,
            32'h0,
            32'h0
        };
        for (int b = 0; b < 32; b++) begin
          if (!reserved_bits[w][b]) continue;
          f = base_turbo();
          f.extra[w] = 32'h1 << b;
          jobs.push_back(f);
          details.push_back(2);
        end
      end

      // checks 3 to 7
      f   = base_turbo();
      f.k = 13'd39;
      jobs.push_back(f);
      details.push_back(3);
      f.k = 13'd6145;
      jobs.push_back(f);
      details.push_back(3);
      f   = base_turbo();
      f.e = '0;
      jobs.push_back(f);
      details.push_back(4);
      f.k = '0;
      jobs.push_back(f);
      details.push_back(3);
      f = base_turbo();
      f.rv_start = 15'd136;
      jobs.push_back(f);
      details.push_back(5);
      f = base_turbo();
      f.max_iter = '0;
      jobs.push_back(f);
      details.push_back(6);
      f = base_turbo();
      f.crc_len = 2'd3;
      jobs.push_back(f);
      details.push_back(7);
      f = base_turbo();
      f.stop_on_crc = 1'b1;
      jobs.push_back(f);
      details.push_back(7);
      f = base_turbo();
      f.crc_len = CRC_16;
      f.crc_poly = 24'h01_1021;
      jobs.push_back(f);
      details.push_back(7);

      // checks 8 and 9
      f = base_turbo();
      f.source = 32'h2000_0004;
      jobs.push_back(f);
      details.push_back(8);
      f = base_turbo();
      f.output_addr = 32'h3000_0001;
      jobs.push_back(f);
      details.push_back(8);
      f = base_turbo();
      f.harq_en = 1'b1;
      f.harq = 32'h3000_1002;
      jobs.push_back(f);
      details.push_back(8);
      f = base_turbo();
      f.harq_first = 1'b1;
      jobs.push_back(f);
      details.push_back(9);

      // checks 10 to 13 against Kn = 48
      f = base_turbo();
      f.p0 = 13'd8;
      jobs.push_back(f);
      details.push_back(10);
      f.p0 = 13'd49;
      jobs.push_back(f);
      details.push_back(10);
      f.p0 = 13'd3;
      jobs.push_back(f);
      details.push_back(11);
      f = base_turbo();
      f.q[3] = 13'd48;
      jobs.push_back(f);
      details.push_back(12);
      f = base_turbo();
      f.p0 = 13'd1;
      f.q[2] = 13'd1;
      jobs.push_back(f);
      details.push_back(13);


      setup_rings(6, 32'h0);
      bus.write_ok(REG_CTRL, 32'h1);
      first = desc_tail;
      foreach (jobs[i]) begin
        write_descriptor(DESC_BASE + DESC_BYTES * (int'(desc_tail) & (ring_size() - 1)), jobs[i]);
        posted_opcode[int'(desc_tail)] = jobs[i].opcode;
        desc_tail = (desc_tail + 1) & ptr_mask();
      end
      bus.write_ok(REG_DESC_TAIL, 32'(desc_tail));
      wait_cpl_tail(desc_tail, "admission jobs");
      foreach (jobs[i]) begin
        logic [PTR_W-1:0] ptr;
        logic [31:0] base;
        logic [31:0] w0;
        ptr = (first + PTR_W'(i)) & ptr_mask();
        base = CPL_BASE + CPL_BYTES * (int'(ptr) & (ring_size() - 1));
        w0 = 32'(int'(ptr) & (ring_size() - 1));
        w0[10:8] = jobs[i].opcode;
        w0[15:12] = ERR_ILLEGAL;
        w0[31] = !ptr[ring_log2];
        check_eq(wfec_tb_top.u_axi.read_word(base), w0, $sformatf("admission job %0d word 0", i));
        check_eq(wfec_tb_top.u_axi.read_word(base + 4), details[i], $sformatf(
                 "admission job %0d check number", i));
      end
      bus.write_ok(REG_CPL_HEAD, 32'(desc_tail));
      check(jobs.size() < ring_size(), "admission jobs must fit the ring");
    endtask

    task check_after_reset();
      bus.expect_reg(REG_STATUS, 32'h0, "STATUS after reset");
      bus.expect_reg(REG_CTRL, 32'h0, "CTRL after reset");
      bus.expect_reg(REG_RING_SIZE, 32'h8, "RING_SIZE after reset");
      bus.expect_reg(REG_DESC_BASE, 32'h0, "DESC_BASE after reset");
      bus.expect_reg(REG_DESC_HEAD, 32'h0, "DESC_HEAD after reset");
      bus.expect_reg(REG_DESC_TAIL, 32'h0, "DESC_TAIL after reset");
      bus.expect_reg(REG_CPL_TAIL, 32'h0, "CPL_TAIL after reset");
      bus.expect_reg(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS after reset");
      bus.expect_reg(REG_IRQ_ENABLE, 32'h0, "IRQ_ENABLE after reset");
      check_eq(i_irq, 1'b0, "o_irq after reset");
    endtask

  endclass

  task automatic run(string name);
    wfec_tb_directed_tests tests;
    tests = new;
    case (name)
      "builtin_regs":  tests.test_regs();
      "builtin_ring":  tests.test_ring();
      "builtin_irq":   tests.test_irq();
      "builtin_fatal": tests.test_fatal();
      "builtin_reset": tests.test_reset();
      "builtin_admit": tests.test_admit();
      default:         fail($sformatf("unknown test %s", name));
    endcase
  endtask

endmodule

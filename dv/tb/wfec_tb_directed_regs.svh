class wfec_tb_directed_regs extends wfec_tb_directed_firmware;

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

    // Every test addresses registers by their package names, so the package offsets are
    // compared with the register table once here.
    check_eq(REG_ID, 12'h000, "offset of ID");
    check_eq(REG_STATUS, 12'h004, "offset of STATUS");
    check_eq(REG_CTRL, 12'h008, "offset of CTRL");
    check_eq(REG_DESC_BASE, 12'h010, "offset of DESC_BASE");
    check_eq(REG_CPL_BASE, 12'h014, "offset of CPL_BASE");
    check_eq(REG_RING_SIZE, 12'h018, "offset of RING_SIZE");
    check_eq(REG_DESC_TAIL, 12'h020, "offset of DESC_TAIL");
    check_eq(REG_DESC_HEAD, 12'h024, "offset of DESC_HEAD");
    check_eq(REG_CPL_HEAD, 12'h028, "offset of CPL_HEAD");
    check_eq(REG_CPL_TAIL, 12'h02C, "offset of CPL_TAIL");
    check_eq(REG_IRQ_STATUS, 12'h030, "offset of IRQ_STATUS");
    check_eq(REG_IRQ_ENABLE, 12'h034, "offset of IRQ_ENABLE");
    check_eq(REG_WDOG_LIMIT, 12'h038, "offset of WDOG_LIMIT");
    check_eq(REG_ABORT, 12'h03C, "offset of ABORT");
    check_eq(REG_ERR_INJECT, 12'h040, "offset of ERR_INJECT");
    check_eq(REG_FATAL_INFO, 12'h044, "offset of FATAL_INFO");
    check_eq(REG_FATAL_ADDR, 12'h048, "offset of FATAL_ADDR");

    // reset values
    bus.expect_reg(REG_ID, ID_RESET, "ID");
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
    repeat (2) @(posedge i_clk);
    check_eq(i_irq, 1'b0, "o_irq with an abort miss pending and every enable clear");
    bus.write_ok(REG_IRQ_STATUS, 32'h4);
    bus.expect_reg(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS after clearing the abort miss");
    check_eq(i_irq, 1'b0, "o_irq with every enable clear");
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

  task check_after_reset();
    bus.expect_reg(REG_STATUS, 32'h0, "STATUS after reset");
    bus.expect_reg(REG_CTRL, 32'h0, "CTRL after reset");
    bus.expect_reg(REG_RING_SIZE, 32'h8, "RING_SIZE after reset");
    bus.expect_reg(REG_DESC_BASE, 32'h0, "DESC_BASE after reset");
    bus.expect_reg(REG_CPL_BASE, 32'h0, "CPL_BASE after reset");
    bus.expect_reg(REG_DESC_HEAD, 32'h0, "DESC_HEAD after reset");
    bus.expect_reg(REG_DESC_TAIL, 32'h0, "DESC_TAIL after reset");
    bus.expect_reg(REG_CPL_HEAD, 32'h0, "CPL_HEAD after reset");
    bus.expect_reg(REG_CPL_TAIL, 32'h0, "CPL_TAIL after reset");
    bus.expect_reg(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS after reset");
    bus.expect_reg(REG_IRQ_ENABLE, 32'h0, "IRQ_ENABLE after reset");
    check_eq(i_irq, 1'b0, "o_irq after reset");
  endtask

endclass

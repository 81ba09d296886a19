class wfec_tb_directed_irq extends wfec_tb_directed_firmware;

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
          bus.access(1'b1, REG_CPL_HEAD, 32'((tail + 1) & ptr_mask()), 4'b1111, unused, err, 1'b0);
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
      wfec_tb_top.u_axi.add_error(1'b1, CPL_BASE, CPL_BASE + RECORD_BYTES * ring_size(), 2'(resp));
      bus.write_ok(REG_CTRL, 32'h1);
      post_rejects(2);
      for (int i = 0; i < 20 * POLL_LIMIT && !i_irq; i++) @(posedge i_clk);
      check_eq(i_irq, 1'b1, "o_irq after a failed completion write");
      poll_bits(REG_STATUS, 32'h6, 32'h4, "halted and drained");
      bus.expect_reg(REG_IRQ_STATUS, 32'h2, "IRQ_STATUS fatal");
      bus.expect_reg(REG_FATAL_INFO, {15'h0, 9'h0, 4'h0, CAUSE_CPL_WRITE}, "FATAL_INFO");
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

endclass

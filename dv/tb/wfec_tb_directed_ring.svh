class wfec_tb_directed_ring extends wfec_tb_directed_firmware;

  task test_ring();
    logic [31:0] value;
    logic [PTR_W-1:0] head;
    logic [PTR_W-1:0] tail;
    logic [PTR_W-1:0] withdrawn;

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
    bus.expect_reg(REG_DESC_HEAD, 32'(desc_tail), "DESC_HEAD before RING_SIZE");
    bus.expect_reg(REG_DESC_TAIL, 32'(desc_tail), "DESC_TAIL before RING_SIZE");
    bus.expect_reg(REG_CPL_HEAD, 32'(desc_tail), "CPL_HEAD before RING_SIZE");
    bus.expect_reg(REG_CPL_TAIL, 32'(desc_tail), "CPL_TAIL before RING_SIZE");
    ring_log2 = 1;
    wfec_tb_top.u_axi.fill(CPL_BASE, RECORD_BYTES * ring_size(), 8'h00);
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

    // A doorbell taken back with fetching off is accepted, and its descriptor is never read.
    // In the loop above the fetch is decided before the second write arrives, so that loop
    // does not reach this case.
    bus.write_ok(REG_CTRL, 32'h0);
    withdrawn = desc_tail;
    post_rejects(1);
    bus.write_ok(REG_DESC_TAIL, 32'(withdrawn));
    bus.expect_reg(REG_DESC_TAIL, 32'(withdrawn), "DESC_TAIL after a doorbell taken back");
    bus.write_ok(REG_CTRL, 32'h1);
    repeat (300) @(posedge i_clk);
    bus.expect_reg(REG_DESC_HEAD, 32'(withdrawn), "DESC_HEAD after a doorbell taken back");
    bus.expect_reg(REG_CPL_TAIL, 32'(withdrawn), "CPL_TAIL after a doorbell taken back");
    bus.write_ok(REG_DESC_TAIL, 32'(desc_tail));
    wait_cpl_tail(desc_tail, "job after its doorbell was taken back");
    check_reject(withdrawn);
    bus.write_ok(REG_CPL_HEAD, 32'(desc_tail));
  endtask

endclass

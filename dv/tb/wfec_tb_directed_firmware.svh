class wfec_tb_directed_firmware;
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
    wfec_tb_top.u_axi.fill(CPL_BASE, RECORD_BYTES * ring_size(), 8'h00);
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
      base   = DESC_BASE + DESCRIPTOR_BYTES * slot;
      opcode = 3'd4 + 3'(rng.below(4));
      wfec_tb_top.u_axi.write_word(base, {28'(rng.next64()), 1'b0, opcode});
      for (int w = 1; w < 8; w++) wfec_tb_top.u_axi.write_word(base + 4 * w, 32'(rng.next64()));
      posted_opcode[int'(desc_tail)] = opcode;
      desc_tail = (desc_tail + 1) & ptr_mask();
    end
    if (doorbell) bus.write_ok(REG_DESC_TAIL, 32'(desc_tail));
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
    base = CPL_BASE + RECORD_BYTES * slot;
    w0 = 32'(slot);
    w0[10:8] = posted_opcode[int'(ptr)];
    w0[15:12] = CODE_ILLEGAL;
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

  // o_irq is registered, so the first level is seen one edge after the write and the second
  // one edge later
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

endclass

class wfec_tb_directed_admit extends wfec_tb_directed_firmware;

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
    f.opcode = OPCODE_TC_DEC;
    f.max_iter = 4'd2;
    f.k = 13'd40;
    f.e = 16'd140;
    f.p0 = 13'd7;
    f.source = 32'h2000_0000;
    f.output_addr = 32'h3000_0000;
    return f;
  endfunction

  function void write_descriptor(logic [31:0] base, fields_t f);
    logic [31:0] words[8];
    bit turbo;
    turbo = (f.opcode == OPCODE_TC_DEC) || (f.opcode == OPCODE_TC_ENC);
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
    f.crc_len = CRC_LEN_16;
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
    check(jobs.size() < ring_size(), "admission jobs must fit the ring");
    bus.write_ok(REG_CTRL, 32'h1);
    first = desc_tail;
    foreach (jobs[i]) begin
      write_descriptor(DESC_BASE + DESCRIPTOR_BYTES * (int'(desc_tail) & (ring_size() - 1)),
                       jobs[i]);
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
      base = CPL_BASE + RECORD_BYTES * (int'(ptr) & (ring_size() - 1));
      w0 = 32'(int'(ptr) & (ring_size() - 1));
      w0[10:8] = jobs[i].opcode;
      w0[15:12] = CODE_ILLEGAL;
      w0[31] = !ptr[ring_log2];
      check_eq(wfec_tb_top.u_axi.read_word(base), w0, $sformatf("admission job %0d word 0", i));
      check_eq(wfec_tb_top.u_axi.read_word(base + 4), details[i], $sformatf(
               "admission job %0d check number", i));
      check_eq(wfec_tb_top.u_axi.read_word(base + 12), 32'h0, $sformatf(
               "admission job %0d word 3", i));
    end
    bus.write_ok(REG_CPL_HEAD, 32'(desc_tail));
  endtask

endclass

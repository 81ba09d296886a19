class wfec_tb_err_found extends wfec_tb_err_firmware;

  // units whose parity errors are placed against a stop
  localparam int unsigned UNIT_VIT = 0;
  localparam int unsigned UNIT_ENC = 1;
  localparam int unsigned UNIT_HARD = 2;
  localparam int NO_ABORT = -100;

  // cycles from the start of an ABORT write to the cycle the controller takes it
  longint unsigned abort_lead = 0;

  function string unit_name(int unsigned unit);
    unique case (unit)
      UNIT_VIT: return "survivor parity error";
      UNIT_ENC: return "encoder parity error";
      default:  return "hard-decision parity error";
    endcase
  endfunction

  function int unsigned unit_job(int unsigned unit);
    unique case (unit)
      UNIT_VIT: return CONV;
      UNIT_ENC: return ENCODE;
      default:  return PARITY;
    endcase
  endfunction

  function int unsigned unit_group(int unsigned unit);
    unique case (unit)
      UNIT_VIT: return GROUP_SURVIVORS;
      UNIT_ENC: return GROUP_LLR_SYSTEMATIC + 2;
      default:  return GROUP_HARD_DECISIONS;
    endcase
  endfunction

  function longint unsigned unit_found(int unsigned unit);
    unique case (unit)
      UNIT_VIT: return vit_found;
      UNIT_ENC: return enc_found;
      default:  return hard_found;
    endcase
  endfunction

  // an ABORT of an empty slot is a miss, cleared again
  task measure_abort_lead(string what);
    longint unsigned start;
    @(posedge i_clk);
    start = cycle;
    abort_taken = 0;
    reg_write(REG_ABORT, 32'(slot_of(desc_tail)));
    repeat (2) @(posedge i_clk);
    if (abort_taken == 0) begin
      fail({what, ": the controller took no ABORT write"});
      give_up();
    end
    abort_lead = abort_taken - start;
    reg_write(REG_IRQ_STATUS, 32'h4);
  endtask

  task abort_at(logic [PTR_W-1:0] ptr, longint unsigned target);
    longint unsigned unused;
    while (cycle + abort_lead < target) @(posedge i_clk);
    abort(ptr, unused);
  endtask

  // The reference cycle is the start of the last Viterbi pass, of the encoder's interleaved
  // copy or the end of the turbo Execute step. The held hard decisions are flipped in the RAM
  // model, because ERR_INJECT cannot reach them after the final CRC pass.
  task run_once(int unsigned unit, longint unsigned arm, int offset, longint unsigned found_rel,
                logic [31:0] limit, output logic [PTR_W-1:0] ptr,
                output longint unsigned reference);
    string what;
    longint unsigned start;
    what = unit_name(unit);
    setup(3, limit);
    vit_found = 0;
    enc_found = 0;
    hard_found = 0;
    abort_taken = 0;
    start = cycle;
    post(unit_job(unit), ptr);
    forever begin
      @(posedge i_clk);
      if (unit == UNIT_VIT && wfec_tb_top.u_dut.u_vit.state_r == VIT_RUN &&
          int'(wfec_tb_top.u_dut.u_vit.pass_r) == int'(wfec_tb_top.u_dut.u_vit.max_iter_r))
        break;
      if (unit == UNIT_ENC && wfec_tb_top.u_dut.u_enc.state_r == ENC_COPY) break;
      if (unit == UNIT_HARD && wfec_tb_top.u_dut.u_iter.o_done) break;
      if (cycle > start + WAIT_LIMIT) begin
        fail({what, ": the job never reached its reference point"});
        give_up();
      end
    end
    reference = cycle;
    if (unit == UNIT_HARD) begin
      flip_held(7);
    end else begin
      while (cycle < reference + arm) @(posedge i_clk);
      reg_write(REG_ERR_INJECT, 32'(unit_group(unit)));
    end
    if (offset != NO_ABORT) abort_at(ptr, reference + found_rel + longint'(offset));
    wait_record(ptr, what);
  endtask

  task expect_no_halt(string what);
    logic [31:0] status;
    reg_read(REG_IRQ_STATUS, status);
    check(status[IRQ_BIT_FATAL] == 1'b0, $sformatf("%s: IRQ_STATUS %h, fatal event", what,
                                                   status));
    reg_read(REG_STATUS, status);
    check(!status[ST_HALTED], $sformatf("%s: STATUS %h halted", what, status));
  endtask

  // arming time at which the injected word is read, with the cycle and watchdog count then
  task calibrate(int unsigned unit, output longint unsigned arm,
                 output longint unsigned found_rel, output longint unsigned count);
    string what;
    logic [PTR_W-1:0] ptr;
    logic [31:0] w0;
    longint unsigned reference;
    string text;
    what = unit_name(unit);
    for (arm = 0; arm < 32; arm++) begin
      run_once(unit, arm, NO_ABORT, 0, 32'h0, ptr, reference);
      w0 = wfec_tb_top.u_axi.read_word(record_addr(ptr));
      if (w0[15:12] != CODE_NONE) begin
        expect_error(ptr, CODE_PARITY, unit_group(unit), {what, ", no stop"});
        consume(ptr);
        if (unit_found(unit) <= reference) begin
          fail({what, ": no cycle of the error seen"});
          give_up();
        end
        found_rel = unit_found(unit) - reference;
        count = longint'(found_count);
        text = $sformatf("%s: armed %0d cycles after the reference, found %0d cycles after it",
                         what, arm, found_rel);
        if (figures.size() == 0 || figures[$] != text) figures.push_back(text);
        recover(unit_job(unit), what);
        return;
      end
      check_clean(ptr, {what, ", injected word never read"});
      consume(ptr);
      if (unit == UNIT_HARD) break;
    end
    fail({what, ": no arming time gave a parity error"});
    give_up();
  endtask

  // ABORT taken around the cycle the unit finds the error
  task sweep_abort(int unsigned unit, int first, int last);
    string what;
    string point;
    logic [PTR_W-1:0] ptr;
    longint unsigned arm;
    longint unsigned found_rel;
    longint unsigned count;
    longint unsigned reference;
    what = unit_name(unit);
    setup(3, 32'h0);
    measure_abort_lead(what);
    calibrate(unit, arm, found_rel, count);
    for (int offset = first; offset <= last; offset++) begin
      point = $sformatf("%s, ABORT taken %0d cycles after it is found", what, offset);
      run_once(unit, arm, offset, found_rel, 32'h0, ptr, reference);
      check_eq(abort_taken, reference + found_rel + longint'(offset), {point, ": ABORT cycle"});
      if (offset >= 0) begin
        check_eq(unit_found(unit), reference + found_rel, {point, ": cycle of the error"});
        expect_error(ptr, CODE_PARITY, unit_group(unit), point);
      end else begin
        expect_error(ptr, CODE_ABORT, STEP_WRITE_BACK, point);
      end
      expect_no_halt(point);
      consume(ptr);
      recover(unit_job(unit), point);
    end
    recover(SMALL, what);
  endtask

  // The watchdog limit is set to expire offset cycles after the error is found. The error's
  // stop restarts the count as the drain timer, so the engine must not halt.
  task sweep_watchdog(int unsigned unit);
    string what;
    string point;
    logic [PTR_W-1:0] ptr;
    longint unsigned arm;
    longint unsigned found_rel;
    longint unsigned count;
    longint unsigned reference;
    what = unit_name(unit);
    setup(3, 32'h0);
    calibrate(unit, arm, found_rel, count);
    for (int offset = 0; offset <= 2; offset++) begin
      point = $sformatf("%s, watchdog expiring %0d cycles after it is found", what, offset);
      run_once(unit, arm, NO_ABORT, found_rel, 32'(count + 1 + longint'(offset)), ptr,
               reference);
      check_eq(unit_found(unit), reference + found_rel, {point, ": cycle of the error"});
      check_eq(longint'(found_count), count, {point, ": watchdog count at the error"});
      expect_error(ptr, CODE_PARITY, unit_group(unit), point);
      expect_no_irq_event(point);
      consume(ptr);
      reg_write(REG_WDOG_LIMIT, 32'h0);
      recover(unit_job(unit), point);
    end
    recover(SMALL, what);
  endtask

  task test_vit_parity_stop();
    sweep_abort(UNIT_VIT, 0, 2);
    sweep_watchdog(UNIT_VIT);
  endtask

  task test_enc_parity_stop();
    sweep_abort(UNIT_ENC, 0, 2);
    sweep_watchdog(UNIT_ENC);
  endtask

  task test_hard_parity_stop();
    sweep_abort(UNIT_HARD, -2, 2);
  endtask
endclass

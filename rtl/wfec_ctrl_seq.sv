module wfec_ctrl_seq
  import wfec_pkg::*;
#(
    parameter int unsigned ROB_W  = 2,
    parameter int unsigned HALVES = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // accepted job
    input  logic             i_job_valid,
    input  job_t             i_job,
    input  logic [ROB_W-1:0] i_job_rob,
    input  logic [     31:0] i_job_cycles,
    output logic             o_job_take,

    // records formed, one port per buffer half
    output logic [HALVES-1:0]            o_rec_valid,
    output logic [HALVES-1:0][ROB_W-1:0] o_rec_index,
    output cpl_t [HALVES-1:0]            o_rec,

    // abort, watchdog and halt
    input  logic        i_abort,
    input  logic [ 7:0] i_abort_index,
    output logic        o_abort_hit,
    input  logic        i_freeze,
    input  logic [31:0] i_wdog_limit,
    output logic        o_hang,
    input  logic        i_halt,
    input  logic        i_clear,
    output logic        o_busy,
    output logic        o_draining,

    // load step
    output logic                o_load_start,
    output job_t                o_load_job,
    output logic                o_port_half,
    output logic                o_load_flush,
    output logic                o_load_stop,
    input  logic                i_load_done,
    input  stage_result_t       i_load_result,
    input  logic                i_load_err,
    input  logic          [7:0] i_load_err_detail,

    // execute step
    output logic          [EXEC_UNITS-1:0]      o_exec_start,
    output job_t                                o_exec_job,
    output logic                                o_exec_half,
    output logic                                o_exec_flush,
    input  logic          [EXEC_UNITS-1:0]      i_exec_done,
    input  stage_result_t [EXEC_UNITS-1:0]      i_exec_result,
    input  logic          [EXEC_UNITS-1:0][3:0] i_exec_parity,

    // write-back step
    output logic          [WB_UNITS-1:0]      o_wb_start,
    output job_t                              o_wb_job,
    output logic                              o_wb_flush,
    input  logic          [WB_UNITS-1:0]      i_wb_done,
    input  stage_result_t [WB_UNITS-1:0]      i_wb_result,
    input  logic          [WB_UNITS-1:0][3:0] i_wb_parity,
    input  logic                              i_wb_err,
    input  err_code_e                         i_wb_err_code,
    input  logic          [         7:0]      i_wb_err_detail,
    input  logic                              i_wb_err_same,
    input  logic          [         3:0]      i_wb_err_client
);

  localparam int unsigned UNITS = EXEC_UNITS;
  localparam int unsigned HALF_W = $clog2(HALVES);
  localparam int unsigned LOAD_UNIT = 0;
  localparam logic [1:0] STEP_LOAD = 2'd1;
  localparam logic [1:0] STEP_EXEC = 2'd2;
  localparam logic [1:0] STEP_WB = 2'd3;
  localparam logic [31:0] COUNT_MAX = '1;

  function automatic logic [UNITS-1:0] exec_units(input opcode_e op);
    unique case (op)
      OP_TC_DEC: return UNITS'(1) << EXEC_ITER;
      OP_CC_DEC: return UNITS'(1) << EXEC_VIT;
      default:   return UNITS'(1) << EXEC_ENC;
    endcase
  endfunction

  function automatic logic [UNITS-1:0] wb_units(input opcode_e op, input logic harq_en);
    unique case (op)
      OP_TC_DEC: return (UNITS'(1) << WB_ITER) | (harq_en ? UNITS'(1) << WB_RATEDM : '0);
      OP_CC_DEC: return UNITS'(1) << WB_VIT;
      default:   return UNITS'(1) << WB_RATEDM;
    endcase
  endfunction

  // the rate-matching write-back reads its half through the load-side port
  function automatic logic wb_uses_port(input opcode_e op, input logic harq_en);
    logic [UNITS-1:0] started;
    started = wb_units(op, harq_en);
    return started[WB_RATEDM];
  endfunction

  function automatic logic [31:0] bump(input logic [31:0] count);
    return count == COUNT_MAX ? count : count + 32'd1;
  endfunction

  // half state
  logic [HALVES-1:0] busy_r, busy_nxt;
  logic [1:0] step_r[HALVES], step_nxt[HALVES];
  logic [UNITS-1:0] pend_r[HALVES], pend_nxt[HALVES];
  logic [HALVES-1:0] flushed_r, flushed_nxt;
  logic [HALVES-1:0] starting_r, starting_nxt;
  err_code_e err_r[HALVES], err_nxt[HALVES];
  logic [7:0] detail_r[HALVES], detail_nxt[HALVES];
  stage_result_t info_r[HALVES], info_nxt[HALVES];
  logic [31:0] cycles_r[HALVES], cycles_nxt[HALVES];
  logic [31:0] count_r[HALVES], count_nxt[HALVES];
  logic [ROB_W-1:0] rob_r[HALVES], rob_nxt[HALVES];
  job_t job_r[HALVES], job_nxt[HALVES];

  // step outputs
  logic load_start_r;
  logic [UNITS-1:0] exec_start_r, exec_start_nxt;
  logic [UNITS-1:0] wb_start_r, wb_start_nxt;
  logic [HALF_W-1:0] exec_half_r, exec_half_nxt;
  logic [HALF_W-1:0] port_half_r;

  // step occupancy
  logic load_occ, exec_occ, wb_occ;
  logic [HALF_W-1:0] load_half, wb_half, free_half;
  logic load_running, wb_port_running, any_free, harq_older;

  // per half decisions
  logic [UNITS-1:0] done_vec[HALVES], pend_after[HALVES];
  stage_result_t [UNITS-1:0] res[HALVES];
  stage_result_t info_now[HALVES];
  logic [HALVES-1:0] has_err, unit_err, abort_hit, abort_apply, wdog_fire, err_set;
  logic [HALVES-1:0] early_err, new_err, replace, forming, flush, stop_flush, hang;
  logic [HALVES-1:0] to_exec, to_wb;
  err_code_e unit_code[HALVES], early_code[HALVES], new_code[HALVES], set_code[HALVES];
  err_code_e rec_code[HALVES];
  logic [7:0] unit_detail[HALVES], early_detail[HALVES], new_detail[HALVES], set_detail[HALVES];
  logic [7:0] rec_detail[HALVES];
  logic [HALVES-1:0] load_live, exec_live, wb_live;
  logic [HALVES-1:0] exec_parity, wb_parity;
  logic [3:0] exec_group[HALVES], wb_group[HALVES];
  logic load_flush_r, exec_flush_r, wb_flush_r;
  logic wb_port_start;
  logic take;

  always_comb begin
    load_occ = 1'b0;
    exec_occ = 1'b0;
    wb_occ = 1'b0;
    load_half = '0;
    wb_half = '0;
    free_half = '0;
    any_free = 1'b0;
    harq_older = 1'b0;
    for (int h = HALVES - 1; h >= 0; h--) begin
      if (busy_r[h] && step_r[h] == STEP_LOAD) begin
        load_occ  = 1'b1;
        load_half = HALF_W'(h);
      end
      if (busy_r[h] && step_r[h] == STEP_EXEC) exec_occ = 1'b1;
      if (busy_r[h] && step_r[h] == STEP_WB) begin
        wb_occ  = 1'b1;
        wb_half = HALF_W'(h);
      end
      if (!busy_r[h]) begin
        any_free  = 1'b1;
        free_half = HALF_W'(h);
      end
      if (busy_r[h] && job_r[h].harq_en) harq_older = 1'b1;
    end
    load_running = load_occ && pend_r[load_half] != '0;
    wb_port_running = wb_occ && pend_r[wb_half][WB_RATEDM];
  end

  // unit answers, stop causes and step moves of each half
  always_comb begin
    wb_port_start = 1'b0;
    for (int h = 0; h < HALVES; h++) begin
      done_vec[h] = '0;
      res[h] = '0;
      unique case (step_r[h])
        STEP_LOAD: begin
          done_vec[h][LOAD_UNIT] = i_load_done;
          res[h][LOAD_UNIT] = i_load_result;
        end
        STEP_EXEC: begin
          done_vec[h] = i_exec_done;
          res[h] = i_exec_result;
        end
        default: begin
          done_vec[h] = i_wb_done;
          res[h] = i_wb_result;
        end
      endcase
      done_vec[h] = busy_r[h] ? done_vec[h] & pend_r[h] : '0;
      pend_after[h] = pend_r[h] & ~done_vec[h];

      // lowest unit wins when two fail together
      unit_err[h] = 1'b0;
      unit_code[h] = ERR_NONE;
      unit_detail[h] = '0;
      info_now[h] = info_r[h];
      for (int u = UNITS - 1; u >= 0; u--) begin
        if (done_vec[h][u] && res[h][u].err != ERR_NONE) begin
          unit_err[h] = 1'b1;
          unit_code[h] = res[h][u].err;
          unit_detail[h] = res[h][u].err_detail;
        end
        if (done_vec[h][u] && step_r[h] == STEP_EXEC) begin
          info_now[h].iters_used = info_now[h].iters_used | res[h][u].iters_used;
          info_now[h].crc_checked = info_now[h].crc_checked | res[h][u].crc_checked;
          info_now[h].crc_ok = info_now[h].crc_ok | res[h][u].crc_ok;
          info_now[h].tb_ok = info_now[h].tb_ok | res[h][u].tb_ok;
        end
        if (done_vec[h][u] && step_r[h] == STEP_WB) begin
          info_now[h].harq_wr = harq_wr_e'(info_now[h].harq_wr | res[h][u].harq_wr);
        end
      end

      has_err[h] = err_r[h] != ERR_NONE;

      // Errors are taken when they are seen, not with the unit's done, which waits for the
      // outstanding bursts. A unit clears its result at its start, so that cycle is skipped.
      load_live[h] = busy_r[h] && step_r[h] == STEP_LOAD && pend_r[h][LOAD_UNIT] && !starting_r[h];
      exec_live[h] = busy_r[h] && step_r[h] == STEP_EXEC && pend_r[h] != '0 && !starting_r[h];
      wb_live[h] = busy_r[h] && step_r[h] == STEP_WB && pend_r[h] != '0 && !starting_r[h];

      // parity groups the units show before their done, lowest unit first
      exec_parity[h] = 1'b0;
      exec_group[h] = '0;
      wb_parity[h] = 1'b0;
      wb_group[h] = '0;
      for (int u = UNITS - 1; u >= 0; u--) begin
        if (exec_live[h] && pend_r[h][u] && i_exec_parity[u] != '0) begin
          exec_parity[h] = 1'b1;
          exec_group[h]  = i_exec_parity[u];
        end
        if (wb_live[h] && pend_r[h][u] && i_wb_parity[u] != '0) begin
          wb_parity[h] = 1'b1;
          wb_group[h]  = i_wb_parity[u];
        end
      end

      early_err[h] = 1'b0;
      early_code[h] = ERR_NONE;
      early_detail[h] = '0;
      if (load_live[h] && i_load_err) begin
        early_err[h] = 1'b1;
        early_code[h] = ERR_BUS;
        early_detail[h] = i_load_err_detail;
      end else if (load_live[h] && i_load_result.err == ERR_PARITY) begin
        early_err[h] = 1'b1;
        early_code[h] = ERR_PARITY;
        early_detail[h] = i_load_result.err_detail;
      end else if (wb_live[h] && i_wb_err) begin
        early_err[h] = 1'b1;
        early_code[h] = i_wb_err_code;
        early_detail[h] = i_wb_err_detail;
      end else if (wb_live[h] && pend_r[h][WB_RATEDM] && i_wb_result[WB_RATEDM].err == ERR_PARITY) begin
        early_err[h] = 1'b1;
        early_code[h] = ERR_PARITY;
        early_detail[h] = i_wb_result[WB_RATEDM].err_detail;
      end else if (exec_parity[h]) begin
        early_err[h] = 1'b1;
        early_code[h] = ERR_PARITY;
        early_detail[h] = 8'(exec_group[h]);
      end else if (wb_parity[h]) begin
        early_err[h] = 1'b1;
        early_code[h] = ERR_PARITY;
        early_detail[h] = 8'(wb_group[h]);
      end
      early_err[h] = early_err[h] && !has_err[h] && !i_halt;
      unit_err[h] = unit_err[h] && !has_err[h] && !i_halt;
      new_err[h] = early_err[h] || unit_err[h];
      new_code[h] = early_err[h] ? early_code[h] : unit_code[h];
      new_detail[h] = early_err[h] ? early_detail[h] : unit_detail[h];

      // a failed write word replaces the error response of its own request
      replace[h] = wb_live[h] && has_err[h] && !i_halt && i_wb_err && i_wb_err_same &&
          i_wb_err_code == ERR_PARITY && err_r[h] == ERR_BUS &&
          detail_r[h][3:0] == i_wb_err_client;
      rec_code[h] = replace[h] ? ERR_PARITY : new_err[h] ? new_code[h] : err_r[h];
      rec_detail[h] = replace[h] ? i_wb_err_detail : new_err[h] ? new_detail[h] : detail_r[h];

      // a record forms when the job is done with its steps or has stopped and drained
      forming[h] = busy_r[h] && !i_halt && pend_after[h] == '0 &&
          (has_err[h] || new_err[h] || (step_r[h] == STEP_WB && pend_r[h] != '0));

      abort_hit[h] = i_abort && !i_halt && busy_r[h] && !forming[h] &&
          8'(job_r[h].tag) == i_abort_index;
      abort_apply[h] = abort_hit[h] && !has_err[h] && !new_err[h];
      wdog_fire[h] = busy_r[h] && !has_err[h] && !new_err[h] && !i_halt &&
          i_wdog_limit != '0 && pend_after[h] != '0 &&
          33'(count_r[h]) + 33'd1 >= 33'(i_wdog_limit);
      err_set[h] = new_err[h] || abort_apply[h] || wdog_fire[h];
      set_code[h] = new_err[h] ? new_code[h] : abort_apply[h] ? ERR_ABORT : ERR_WATCHDOG;
      set_detail[h] = new_err[h] ? new_detail[h] : 8'(step_r[h]);

      // drain limit after a stop
      hang[h] = busy_r[h] && has_err[h] && !i_halt && i_wdog_limit != '0 &&
          pend_after[h] != '0 && 33'(count_r[h]) + 33'd1 >= 33'(i_wdog_limit);

      flush[h] = busy_r[h] && (has_err[h] || i_halt) && pend_after[h] != '0 &&
          !flushed_r[h] && !starting_r[h];

      // the flush of a stop leaves with the stop's own register
      stop_flush[h] = busy_r[h] && err_set[h] && pend_after[h] != '0;

      // A step move needs every unit done in an earlier cycle, so no answer and no watchdog
      // can stop the job in the cycle of the move, and an abort write holds every move. The
      // answers of this cycle therefore stay off the moves and the load take behind them.
      to_exec[h] = busy_r[h] && !has_err[h] && pend_r[h] == '0 &&
          step_r[h] == STEP_LOAD && !exec_occ && !i_freeze && !i_halt;
      to_wb[h] = busy_r[h] && !has_err[h] && pend_r[h] == '0 &&
          step_r[h] == STEP_EXEC && !wb_occ && !i_freeze && !i_halt &&
          (!wb_uses_port(job_r[h].opcode, job_r[h].harq_en) || !load_running);
      if (to_wb[h] && wb_uses_port(job_r[h].opcode, job_r[h].harq_en)) wb_port_start = 1'b1;
    end
  end

  // a load needs a free half and the load-side port, and waits for older harq write-backs
  assign take = i_job_valid && any_free && !load_occ && !i_freeze && !i_halt &&
      !wb_port_running && !wb_port_start &&
      !(i_job.harq_en && !i_job.harq_first && harq_older);
  assign o_job_take = take;

  always_comb begin
    exec_start_nxt = '0;
    wb_start_nxt   = '0;
    exec_half_nxt  = exec_half_r;
    for (int h = 0; h < HALVES; h++) begin
      busy_nxt[h] = busy_r[h];
      step_nxt[h] = step_r[h];
      pend_nxt[h] = pend_r[h];
      flushed_nxt[h] = flushed_r[h];
      starting_nxt[h] = 1'b0;
      err_nxt[h] = err_r[h];
      detail_nxt[h] = detail_r[h];
      info_nxt[h] = info_r[h];
      cycles_nxt[h] = cycles_r[h];
      count_nxt[h] = count_r[h];
      rob_nxt[h] = rob_r[h];
      job_nxt[h] = job_r[h];

      if (busy_r[h]) begin
        cycles_nxt[h] = bump(cycles_r[h]);
        pend_nxt[h]   = pend_after[h];
        info_nxt[h]   = info_now[h];
        if (flush[h] || stop_flush[h]) flushed_nxt[h] = 1'b1;

        // watchdog while a step runs, then the drain timer from the first stop
        if (err_set[h]) begin
          err_nxt[h] = set_code[h];
          detail_nxt[h] = set_detail[h];
          count_nxt[h] = '0;
        end else if (replace[h]) begin
          err_nxt[h] = ERR_PARITY;
          detail_nxt[h] = i_wb_err_detail;
        end
        if (!err_set[h] && pend_r[h] != '0 && !i_halt) begin
          count_nxt[h] = bump(count_r[h]);
        end

        if (forming[h]) begin
          busy_nxt[h] = 1'b0;
        end else if (to_exec[h]) begin
          step_nxt[h] = STEP_EXEC;
          pend_nxt[h] = exec_units(job_r[h].opcode);
          flushed_nxt[h] = 1'b0;
          starting_nxt[h] = 1'b1;
          exec_start_nxt = exec_start_nxt | exec_units(job_r[h].opcode);
          exec_half_nxt = HALF_W'(h);
        end else if (to_wb[h]) begin
          step_nxt[h] = STEP_WB;
          pend_nxt[h] = wb_units(job_r[h].opcode, job_r[h].harq_en);
          flushed_nxt[h] = 1'b0;
          starting_nxt[h] = 1'b1;
          wb_start_nxt = wb_start_nxt | wb_units(job_r[h].opcode, job_r[h].harq_en);
        end
      end else if (take && free_half == HALF_W'(h)) begin
        busy_nxt[h] = 1'b1;
        step_nxt[h] = STEP_LOAD;
        pend_nxt[h] = UNITS'(1) << LOAD_UNIT;
        flushed_nxt[h] = 1'b0;
        starting_nxt[h] = 1'b1;
        err_nxt[h] = ERR_NONE;
        detail_nxt[h] = '0;
        info_nxt[h] = '0;
        cycles_nxt[h] = bump(i_job_cycles);
        count_nxt[h] = '0;
        rob_nxt[h] = i_job_rob;
        job_nxt[h] = i_job;
      end

      if (i_clear) busy_nxt[h] = 1'b0;
    end
  end

  // records
  always_comb begin
    for (int h = 0; h < HALVES; h++) begin
      o_rec_valid[h] = forming[h];
      o_rec_index[h] = rob_r[h];
      o_rec[h] = '0;
      o_rec[h].tag = job_r[h].tag;
      o_rec[h].opcode = job_r[h].opcode;
      o_rec[h].err = rec_code[h];
      o_rec[h].err_detail = rec_detail[h];
      o_rec[h].cycles = cycles_r[h];
      o_rec[h].harq_wr = info_now[h].harq_wr;
      if (rec_code[h] == ERR_NONE) begin
        o_rec[h].iters_used = info_now[h].iters_used;
        o_rec[h].crc_checked = info_now[h].crc_checked;
        o_rec[h].crc_ok = info_now[h].crc_ok;
        o_rec[h].tb_ok = info_now[h].tb_ok;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= '0;
      flushed_r <= '0;
      starting_r <= '0;
      load_start_r <= 1'b0;
      exec_start_r <= '0;
      wb_start_r <= '0;
      exec_half_r <= '0;
      port_half_r <= '0;
      for (int h = 0; h < HALVES; h++) begin
        step_r[h] <= STEP_LOAD;
        pend_r[h] <= '0;
        err_r[h] <= ERR_NONE;
        detail_r[h] <= '0;
        info_r[h] <= '0;
        cycles_r[h] <= '0;
        count_r[h] <= '0;
        rob_r[h] <= '0;
        job_r[h] <= '0;
      end
    end else begin
      busy_r <= busy_nxt;
      flushed_r <= flushed_nxt;
      starting_r <= starting_nxt;
      load_start_r <= take;
      exec_start_r <= exec_start_nxt;
      wb_start_r <= wb_start_nxt;
      exec_half_r <= exec_half_nxt;
      port_half_r <= o_port_half;
      step_r <= step_nxt;
      pend_r <= pend_nxt;
      err_r <= err_nxt;
      detail_r <= detail_nxt;
      info_r <= info_nxt;
      cycles_r <= cycles_nxt;
      count_r <= count_nxt;
      rob_r <= rob_nxt;
      job_r <= job_nxt;
    end
  end

  // step ports
  assign o_load_start = load_start_r;
  assign o_load_job = job_r[load_half];
  assign o_port_half = load_running ? load_half : wb_occ ? wb_half : port_half_r;
  assign o_exec_start = exec_start_r;
  assign o_exec_job = job_r[exec_half_r];
  assign o_exec_half = exec_half_r;
  assign o_wb_start = wb_start_r;
  assign o_wb_job = job_r[wb_half];

  // The flushes are registered, so no unit's done reaches another unit in the same cycle. A
  // stop's flush leaves with the stop's own register, in the cycle the stop is recorded, so a
  // unit can see it in the cycle of its own done and ignores it there.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_flush_r <= 1'b0;
      exec_flush_r <= 1'b0;
      wb_flush_r   <= 1'b0;
    end else begin
      load_flush_r <= 1'b0;
      exec_flush_r <= 1'b0;
      wb_flush_r   <= 1'b0;
      for (int h = 0; h < HALVES; h++) begin
        if ((flush[h] || stop_flush[h]) && step_r[h] == STEP_LOAD) load_flush_r <= 1'b1;
        if ((flush[h] || stop_flush[h]) && step_r[h] == STEP_EXEC) exec_flush_r <= 1'b1;
        if ((flush[h] || stop_flush[h]) && step_r[h] == STEP_WB) wb_flush_r <= 1'b1;
      end
    end
  end

  assign o_load_flush = load_flush_r;
  assign o_exec_flush = exec_flush_r;
  assign o_wb_flush = wb_flush_r;

  assign o_abort_hit = |abort_hit;
  assign o_hang = |hang;

  always_comb begin
    o_busy = 1'b0;
    for (int h = 0; h < HALVES; h++) begin
      if (busy_r[h] && pend_r[h] != '0) o_busy = 1'b1;
    end
  end

  // the dma holds the read bursts of a job stopped in Load from the cycle after the stop
  always_comb begin
    o_load_stop = 1'b0;
    for (int h = 0; h < HALVES; h++) begin
      if (busy_r[h] && step_r[h] == STEP_LOAD && err_r[h] != ERR_NONE) o_load_stop = 1'b1;
    end
  end

  // a stopped job waits for the done of every unit it started
  always_comb begin
    o_draining = 1'b0;
    for (int h = 0; h < HALVES; h++) begin
      if (busy_r[h] && has_err[h] && pend_r[h] != '0) o_draining = 1'b1;
    end
  end

`ifndef SYNTHESIS
  logic [HALVES-1:0] in_load, in_exec, in_wb;
  logic [UNITS-1:0] exec_pend, wb_pend;
  always_comb begin
    exec_pend = '0;
    wb_pend   = '0;
    for (int h = 0; h < HALVES; h++) begin
      in_load[h] = busy_r[h] && step_r[h] == STEP_LOAD;
      in_exec[h] = busy_r[h] && step_r[h] == STEP_EXEC;
      in_wb[h]   = busy_r[h] && step_r[h] == STEP_WB;
      if (in_exec[h]) exec_pend = exec_pend | pend_r[h];
      if (in_wb[h]) wb_pend = wb_pend | pend_r[h];
    end
  end

  // each step holds one job and each half one step
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(in_load));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(in_exec));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(in_wb));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(load_running && wb_port_running));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   load_running |-> o_port_half == load_half);

  // unit handshakes
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load_done |-> load_running);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_exec_done & ~exec_pend) == '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_wb_done & ~wb_pend) == '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_load_start |-> !i_load_done);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_exec_start & i_exec_done) == '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_wb_start & i_wb_done) == '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load_err |-> load_occ);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wb_err |-> wb_occ);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_load_flush |-> load_running);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_exec_flush |-> exec_pend != '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wb_flush |-> wb_pend != '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_exec_start != '0 |-> $onehot(
      o_exec_start
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (forming & ~busy_r) == '0);
  // a step move never meets a stop or a record of the same half
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ((to_exec | to_wb) & (err_set | forming)) == '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(abort_hit));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clear |-> !o_busy);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> i_job.err == ERR_NONE);

  // errors by the step that raised them
  logic [HALVES-1:0] step_load, step_exec, step_wb;
  logic [HALVES-1:0] bus_err, parity_err;
  always_comb begin
    for (int h = 0; h < HALVES; h++) begin
      step_load[h]  = step_r[h] == STEP_LOAD;
      step_exec[h]  = step_r[h] == STEP_EXEC;
      step_wb[h]    = step_r[h] == STEP_WB;
      bus_err[h]    = new_err[h] && new_code[h] == ERR_BUS;
      parity_err[h] = new_err[h] && new_code[h] == ERR_PARITY;
    end
  end

  c_bus_load :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |(bus_err & step_load));
  c_bus_wb :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |(bus_err & step_wb));
  c_parity_load :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |(parity_err & step_load));
  c_parity_exec :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |(parity_err & step_exec));
  c_parity_wb :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |(parity_err & step_wb));
  c_wdog_load :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |(wdog_fire & step_load));
  c_wdog_exec :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |(wdog_fire & step_exec));
  c_wdog_wb :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |(wdog_fire & step_wb));
  c_abort_load :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |(abort_apply & step_load));
  c_abort_exec :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |(abort_apply & step_exec));
  c_abort_wb :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |(abort_apply & step_wb));
  c_wdog_expiry :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |wdog_fire);
  c_drain_hang_step :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_hang);
`endif

endmodule

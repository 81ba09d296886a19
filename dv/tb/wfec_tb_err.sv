module wfec_tb_err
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
  localparam logic [31:0] OUTPUT_AREA = 32'h3000_0000;
  localparam logic [31:0] HARQ_AREA = 32'h3800_0000;
  localparam longint unsigned RECOVERY_LIMIT = 2000;
  localparam longint unsigned WAIT_LIMIT = 400_000;
  localparam int unsigned POLL_LIMIT = 4000;
  localparam longint unsigned HANG_LIMIT = 1000;

  // jobs of the catalogue case err_jobs, by position
  localparam int unsigned SMALL = 0;
  localparam int unsigned MEDIUM = 1;
  localparam int unsigned LONG_LOAD = 2;
  localparam int unsigned LONG_EXEC = 3;
  localparam int unsigned PARITY = 4;
  localparam int unsigned SHORT = 5;
  localparam int unsigned ENC_LONG = 6;
  localparam int unsigned ENC_SHORT = 7;
  localparam int unsigned CONV = 8;
  localparam int unsigned ENCODE = 9;
  localparam int unsigned CATALOG_JOBS = 10;

  // bus error clients, as the interface specification gives them
  localparam logic [3:0] CLIENT_DESCRIPTOR = 4'd0;
  localparam logic [3:0] CLIENT_LOAD = 4'd1;
  localparam logic [3:0] CLIENT_HARQ_READ = 4'd2;
  localparam logic [3:0] CLIENT_OUTPUT = 4'd4;
  localparam logic [3:0] CLIENT_HARQ_WRITE = 4'd5;
  localparam logic [1:0] SLVERR = 2'b10;

  // RAM groups
  localparam int unsigned GROUP_LLR_SYSTEMATIC = 1;
  localparam int unsigned GROUP_BOUNDARY = 5;
  localparam int unsigned GROUP_HARD_DECISIONS = 6;
  localparam int unsigned GROUP_SURVIVORS = 7;
  localparam int unsigned GROUP_DMA_READ = 8;
  localparam int unsigned GROUP_DMA_WRITE = 9;
  localparam int unsigned GROUP_COMPLETION = 10;

  localparam int unsigned STEP_WAITING = 0;
  localparam int unsigned STEP_LOAD = 1;
  localparam int unsigned STEP_EXECUTE = 2;
  localparam int unsigned STEP_WRITE_BACK = 3;

  class wfec_tb_catalog_job;
    logic [31:0] words[8];
    logic [31:0] w0;
    logic [31:0] w1;
    logic [31:0] w3;
    wfec_tb_record outs[$];
  endclass

  wfec_tb_catalog_job catalog[$];
  wfec_tb_record preloads[longint unsigned];
  wfec_tb_scoreboard board = new;

  // firmware view of the rings
  int unsigned ring_log2 = 3;
  logic [PTR_W-1:0] desc_tail = '0;
  logic [PTR_W-1:0] cpl_head = '0;
  logic [31:0] posted_words[int][8];
  int posted_job[int];
  string figures[$];

  // best-state searches of the Viterbi unit: starts, and streams cut by a stop
  longint unsigned search_starts[$];
  int unsigned search_cuts = 0;
  logic search_prev = 1'b0;
  always @(posedge i_clk) begin
    if (wfec_tb_top.u_dut.u_vit.u_metric.i_search && !search_prev) search_starts.push_back(cycle);
    if (wfec_tb_top.u_dut.u_vit.u_metric.i_search && wfec_tb_top.u_dut.u_vit.abort &&
        wfec_tb_top.u_dut.u_vit.group_r != '1)
      search_cuts++;
    search_prev <= wfec_tb_top.u_dut.u_vit.u_metric.i_search;
  end

  // first cycle of a parity error found by the Viterbi unit, the encoder and the turbo
  // write-back, the job's watchdog count then, and the cycle the controller takes an ABORT
  longint unsigned vit_found = 0;
  longint unsigned enc_found = 0;
  longint unsigned hard_found = 0;
  logic [31:0] found_count = '0;
  longint unsigned abort_taken = 0;
  always @(posedge i_clk) begin
    if (wfec_tb_top.u_dut.u_vit.fault && vit_found == 0) begin
      vit_found = cycle;
      found_count =
          wfec_tb_top.u_dut.u_ctrl.u_seq.count_r[wfec_tb_top.u_dut.u_ctrl.u_seq.exec_half_r];
    end
    if (wfec_tb_top.u_dut.u_enc.fault && enc_found == 0) begin
      enc_found = cycle;
      found_count =
          wfec_tb_top.u_dut.u_ctrl.u_seq.count_r[wfec_tb_top.u_dut.u_ctrl.u_seq.exec_half_r];
    end
    if (wfec_tb_top.u_dut.u_iter.o_wb_parity_group != '0 && hard_found == 0) hard_found = cycle;
    if (wfec_tb_top.u_dut.u_ctrl.wr_abort) abort_taken = cycle;
  end

  `include "wfec_tb_err_firmware.svh"
  `include "wfec_tb_err_faults.svh"
  `include "wfec_tb_err_aborts.svh"
  `include "wfec_tb_err_halts.svh"
  `include "wfec_tb_err_stops.svh"
  `include "wfec_tb_err_writes.svh"

  function automatic bit stops_test(string name);
    string names[15] = '{
        "builtin_err_stop_wb_stall",
        "builtin_err_stop_wb_late_b",
        "builtin_err_load_stop_bus",
        "builtin_err_load_stop_other",
        "builtin_err_write_stop_out",
        "builtin_err_write_stop_harq",
        "builtin_err_write_stop_par",
        "builtin_err_write_stop_cpl",
        "builtin_err_first_load",
        "builtin_err_first_write",
        "builtin_err_first_harq_read",
        "builtin_err_drain_timer",
        "builtin_err_tail_race",
        "builtin_err_drain_stop",
        "builtin_err_search_stop"
    };
    foreach (names[i]) if (names[i] == name) return 1'b1;
    return 1'b0;
  endfunction
  `include "wfec_tb_err_first.svh"
  `include "wfec_tb_err_found.svh"

  task automatic run(string name);
    wfec_tb_err_faults faults;
    wfec_tb_err_aborts aborts;
    wfec_tb_err_halts  halts;
    wfec_tb_err_stops  stops;
    wfec_tb_err_writes writes;
    wfec_tb_err_first  first;
    wfec_tb_err_found  found;
    faults = new;
    first  = new;
    aborts = new;
    halts  = new;
    stops  = new;
    writes = new;
    found  = new;

    // tests of stops and write errors take their jobs from the catalogue err_stops
    if (stops_test(name)) begin
      stops.load_catalog(stops.STOP_CATALOG_JOBS);
      if (errors > 0) return;
      case (name)
        "builtin_err_stop_wb_stall":    stops.test_stop_wb_stall();
        "builtin_err_stop_wb_late_b":   stops.test_stop_wb_late_b();
        "builtin_err_load_stop_bus":    stops.test_load_stop_bus();
        "builtin_err_load_stop_other":  stops.test_load_stop_other();
        "builtin_err_write_stop_out":   stops.test_write_stop_output();
        "builtin_err_write_stop_harq":  stops.test_write_stop_harq();
        "builtin_err_write_stop_par":   stops.test_write_stop_parity();
        "builtin_err_write_stop_cpl":   stops.test_write_stop_cpl();
        "builtin_err_first_load":       stops.test_first_load();
        "builtin_err_first_write":      stops.test_first_write();
        "builtin_err_first_harq_read":  stops.test_first_harq_read();
        "builtin_err_drain_timer":      stops.test_drain_timer();
        "builtin_err_tail_race":        stops.test_tail_race();
        "builtin_err_drain_stop":       stops.test_drain_stop();
        "builtin_err_search_stop":      stops.test_search_stop();
        default: ;
      endcase
      foreach (figures[i]) note(figures[i]);
      return;
    end

    faults.load_catalog();
    if (errors > 0) return;
    case (name)
      "builtin_err_bus":             faults.test_bus();
      "builtin_err_illegal":         faults.test_illegal();
      "builtin_err_parity":          faults.test_parity();
      "builtin_err_held_parity":     faults.test_held_parity();
      "builtin_err_inject_reads":    faults.test_inject_reads();
      "builtin_err_slow_fetch":      faults.test_slow_fetch();
      "builtin_err_wdog":            halts.test_wdog();
      "builtin_err_wdog_pause":      halts.test_wdog_pause();
      "builtin_err_hang":            halts.test_hang();
      "builtin_err_fatal":           halts.test_fatal();
      "builtin_err_inject_cpl":      halts.test_inject_cpl();
      "builtin_err_abort":           aborts.test_abort();
      "builtin_err_abort_full":      aborts.test_abort_full();
      "builtin_err_abort_miss":      aborts.test_abort_miss();
      "builtin_err_abort_wb_wait":   aborts.test_abort_wb_wait();
      "builtin_err_abort_load_end":  aborts.test_abort_load_end();
      "builtin_err_harq_stop":       aborts.test_harq_stop();
      "builtin_err_inject_hwr":      aborts.test_inject_hwr();
      "builtin_err_small_ring":      aborts.test_small_ring();
      "builtin_err_out_stop":        writes.test_out_stop();
      "builtin_err_out_stop_short":  writes.test_out_stop_short();
      "builtin_err_out_inject_stop": writes.test_out_inject_stop();
      "builtin_err_harq_write_stop": writes.test_harq_write_stop();
      "builtin_err_first":           first.test_first();
      "builtin_err_drain_start":     first.test_drain_start();
      "builtin_err_vit_stop":        first.test_vit_stop();
      "builtin_err_tail_withdraw":   first.test_tail_withdraw();
      "builtin_err_vit_parity_stop": found.test_vit_parity_stop();
      "builtin_err_enc_parity_stop": found.test_enc_parity_stop();
      "builtin_err_hard_parity_stop": found.test_hard_parity_stop();
      default: begin
        fail($sformatf("unknown test %s", name));
        return;
      end
    endcase
    foreach (figures[i]) note(figures[i]);
  endtask

endmodule

module tb_wfec_vit;
  import wfec_pkg::*;

  localparam int MODE_NONE = 0;
  localparam int MODE_LLR_ERR = 1;
  localparam int MODE_LLR_ERR_UNUSED = 2;
  localparam int MODE_EXEC_FLUSH = 3;
  localparam int MODE_SURV_INJECT = 4;
  localparam int MODE_WB_BUS_ERR = 5;
  localparam int MODE_WB_FLUSH = 6;
  localparam int MAX_JOBS = 256;
  localparam int FLUSH_DONE_MAX = 4;
  localparam int TIMEOUT = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  // dut
  logic start;
  job_t job;
  logic flush;
  logic done;
  stage_result_t result;
  logic wb_start;
  job_t wb_job;
  logic wb_flush;
  logic wb_done;
  stage_result_t wb_result;
  llr_port_req_t buf_req;
  llr_port_rsp_t buf_rsp;
  logic out_req_valid;
  dma_req_t out_req;
  logic out_req_ready;
  logic out_beat_valid;
  logic [AXI_DW-1:0] out_beat;
  logic out_beat_ready;
  logic out_done;
  logic out_err;
  logic [1:0] out_resp;
  logic out_flush;
  ram_group_e inject_group;
  logic inject_taken;
  logic [3:0] parity_group;

  wfec_vit dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_start         (start),
      .i_job           (job),
      .i_flush         (flush),
      .o_done          (done),
      .o_result        (result),
      .o_parity_group  (parity_group),
      .i_wb_start      (wb_start),
      .i_wb_job        (wb_job),
      .i_wb_flush      (wb_flush),
      .o_wb_done       (wb_done),
      .o_wb_result     (wb_result),
      .o_buf_req       (buf_req),
      .i_buf_rsp       (buf_rsp),
      .o_out_req_valid (out_req_valid),
      .o_out_req       (out_req),
      .i_out_req_ready (out_req_ready),
      .o_out_beat_valid(out_beat_valid),
      .o_out_beat      (out_beat),
      .i_out_beat_ready(out_beat_ready),
      .i_out_done      (out_done),
      .i_out_err       (out_err),
      .i_out_resp      (out_resp),
      .i_out_parity    (1'b0),
      .o_out_flush     (out_flush),
      .i_inject_group  (inject_group),
      .o_inject_taken  (inject_taken)
  );

  // vectors
  int count;
  int job_k[MAX_JOBS];
  int job_rate3[MAX_JOBS];
  int job_g[MAX_JOBS][3];
  int job_iter[MAX_JOBS];
  int job_mode[MAX_JOBS];
  int job_arg[MAX_JOBS];
  int exp_err[MAX_JOBS];
  int exp_detail[MAX_JOBS];
  int exp_passes[MAX_JOBS];
  int exp_tb_ok[MAX_JOBS];
  int llr[MAX_JOBS][$];
  byte exp_bytes[MAX_JOBS][$];
  int errors = 0;
  int checks = 0;

  task automatic fail(input string msg);
    $display("FAIL %s", msg);
    errors++;
  endtask

  task automatic read_vectors(input string path);
    int fd, n;
    string tag;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    n = $fscanf(fd, "%d", count);
    if (count > MAX_JOBS) $fatal(1, "too many jobs");
    for (int i = 0; i < count; i++) begin
      int r;
      n = $fscanf(
          fd,
          "%s %d %d %d %d %d %d %d %d %d %d %d %d",
          tag,
          job_k[i],
          job_rate3[i],
          job_g[i][0],
          job_g[i][1],
          job_g[i][2],
          job_iter[i],
          job_mode[i],
          job_arg[i],
          exp_err[i],
          exp_detail[i],
          exp_passes[i],
          exp_tb_ok[i]
      );
      if (n != 13 || tag != "job") $fatal(1, "bad job line %0d", i);
      r = job_rate3[i] ? 3 : 2;
      for (int e = 0; e < r * job_k[i]; e++) begin
        int v;
        n = $fscanf(fd, "%d", v);
        llr[i].push_back(v);
      end
      for (int b = 0; b < (job_k[i] + 7) / 8; b++) begin
        int v;
        n = $fscanf(fd, "%h", v);
        exp_bytes[i].push_back(byte'(v));
      end
    end
    $fclose(fd);
  endtask

  // llr buffer, two halves, read data two cycles after the request
  logic [LLR_W-1:0] mem[2][LLR_RAMS][LLR_WORDS][LLR_ENTRIES];
  logic mem_err[2][LLR_RAMS][LLR_WORDS][LLR_ENTRIES];
  int exec_half = 0;
  llr_port_req_t req_q;

  always_ff @(posedge clk) begin
    req_q <= buf_req;
    for (int j = 0; j < LLR_RAMS; j++) begin
      if (req_q[j].en) begin
        for (int e = 0; e < LLR_ENTRIES; e++) begin
          buf_rsp[j].rdata[e] <= mem[exec_half][j][req_q[j].addr][e];
          buf_rsp[j].rerr[e]  <= mem_err[exec_half][j][req_q[j].addr][e];
        end
      end
      if (buf_req[j].en && buf_req[j].we) fail("write on the execute port");
      if (buf_req[j].en && 32'(buf_req[j].addr) >= LLR_WORDS) fail("llr address out of range");
    end
  end

  task automatic load_half(input int i, input int half);
    int r;
    r = job_rate3[i] ? 3 : 2;
    for (int j = 0; j < LLR_RAMS; j++) begin
      for (int w = 0; w < LLR_WORDS; w++) begin
        for (int e = 0; e < LLR_ENTRIES; e++) begin
          mem[half][j][w][e] = LLR_W'($urandom_range(0, 63));
          mem_err[half][j][w][e] = 1'b0;
        end
      end
    end
    for (int t = 0; t < job_k[i]; t++) begin
      for (int j = 0; j < r; j++) begin
        mem[half][j][t/8][t%8] = LLR_W'(llr[i][r*t+j]);
      end
    end
    if (job_mode[i] == MODE_LLR_ERR || job_mode[i] == MODE_LLR_ERR_UNUSED) begin
      int ram, addr;
      ram = job_arg[i] / 1024;
      addr = job_arg[i] % 1024;
      mem_err[half][ram][addr/8][addr%8] = 1'b1;
      // lanes 1 to 3 are never consumed
      mem_err[half][0][addr/8][8+addr%8] = 1'b1;
      mem_err[half][1][addr/8][31] = 1'b1;
    end
  endtask

  function automatic job_t make_job(input int i);
    job_t j;
    j = '0;
    j.opcode = OP_CC_DEC;
    j.tag = TAG_W'(i);
    j.k = K_W'(job_k[i]);
    j.cc_rate = job_rate3[i][0];
    j.g0 = 9'(job_g[i][0]);
    j.g1 = 9'(job_g[i][1]);
    j.g2 = 9'(job_g[i][2]);
    j.max_iter = 4'(job_iter[i]);
    j.out_addr = 32'h1000_0000 + 32'(i) * 32'h100;
    return j;
  endfunction

  // write-back queue and buffer ownership
  int wb_queue[$];
  bit wb_finished[MAX_JOBS];
  bit exec_finished = 0;
  int cur_wb = -1;

  // execute side
  task automatic run_exec();
    for (int i = 0; i < count; i++) begin
      int cycles;
      int half;
      int exec_err;
      half = i % 2;

      // a half is free once the job two back has left write-back
      if (i >= 2) wait (wb_finished[i-2]);
      load_half(i, half);
      @(negedge clk);
      exec_half = half;
      start = 1'b1;
      job = make_job(i);
      if (job_mode[i] == MODE_SURV_INJECT) inject_group = GRP_SURVIVOR;
      @(negedge clk);
      start = 1'b0;
      job = '0;
      cycles = 1;
      while (!done) begin
        if (job_mode[i] == MODE_EXEC_FLUSH && cycles == job_arg[i]) flush = 1'b1;
        else flush = 1'b0;
        @(negedge clk);
        cycles++;
        if (cycles > TIMEOUT) $fatal(1, "job %0d: execute timeout", i);
      end
      flush = 1'b0;
      checks++;

      if (job_mode[i] == MODE_EXEC_FLUSH) begin
        if (cycles > job_arg[i] + FLUSH_DONE_MAX)
          fail($sformatf("job %0d: flush took %0d cycles", i, cycles - job_arg[i]));
        wb_finished[i] = 1;
        $display("job %0d flushed after %0d cycles", i, cycles);
        continue;
      end

      exec_err = (job_mode[i] >= MODE_WB_BUS_ERR) ? 0 : exp_err[i];
      if (32'(result.err) != exec_err)
        fail($sformatf("job %0d: err %0d, expected %0d", i, result.err, exec_err));
      if (exec_err != 0 || result.err != ERR_NONE) begin
        if (32'(result.err_detail) != exp_detail[i])
          fail($sformatf("job %0d: detail %0d, expected %0d", i, result.err_detail, exp_detail[i]));
        wb_finished[i] = 1;
        $display("job %0d: err %0d detail %0d after %0d cycles", i, result.err, result.err_detail,
                 cycles);
        continue;
      end
      if (32'(result.iters_used) != exp_passes[i])
        fail($sformatf("job %0d: passes %0d, expected %0d", i, result.iters_used, exp_passes[i]));
      if (32'(result.tb_ok) != exp_tb_ok[i])
        fail($sformatf("job %0d: tb_ok %0d, expected %0d", i, result.tb_ok, exp_tb_ok[i]));
      if (result.crc_checked || result.crc_ok || result.harq_wr != HARQ_NONE)
        fail($sformatf("job %0d: unexpected result fields", i));

      // four passes of K = 512 within 4 * 4 * 512 + 512 + 100
      if (cycles > exp_passes[i] * 4 * job_k[i] + job_k[i] + 100)
        fail($sformatf("job %0d: %0d cycles over the bound", i, cycles));
      $display("job %0d: K %0d passes %0d tb_ok %0d in %0d cycles", i, job_k[i], result.iters_used,
               result.tb_ok, cycles);
      wb_queue.push_back(i);
    end
    exec_finished = 1;
  endtask

  // parity injection request held until taken
  int inject_taken_count = 0;
  always @(posedge clk) begin
    if (inject_taken) begin
      inject_taken_count++;
      inject_group <= GRP_NONE;
    end
  end

  // write-back side and the output client
  task automatic run_wb();
    while (!(exec_finished && wb_queue.size() == 0)) begin
      int i;
      int beats, got;
      byte data[$];
      bit flushed;
      if (wb_queue.size() == 0) begin
        @(negedge clk);
        continue;
      end
      i = wb_queue.pop_front();
      cur_wb = i;
      @(negedge clk);
      wb_start = 1'b1;
      wb_job   = make_job(i);
      @(negedge clk);
      wb_start = 1'b0;
      wb_job   = '0;

      // request
      while (!out_req_valid) @(negedge clk);
      repeat ($urandom_range(0, 3)) @(negedge clk);
      if (out_req.addr != make_job(i).out_addr) fail($sformatf("job %0d: output address", i));
      if (32'(out_req.bytes) != (job_k[i] + 7) / 8) fail($sformatf("job %0d: output bytes", i));
      out_req_ready = 1'b1;
      @(negedge clk);
      out_req_ready = 1'b0;

      // beats with random stalls
      beats = (job_k[i] + 63) / 64;
      got = 0;
      flushed = 0;
      while (got < beats && !flushed) begin
        if (job_mode[i] == MODE_WB_FLUSH && got == job_arg[i] % beats) begin
          wb_flush = 1'b1;
          @(negedge clk);
          wb_flush = 1'b0;
          while (!out_flush) @(negedge clk);
          flushed = 1;
          break;
        end
        out_beat_ready = ($urandom_range(0, 3) != 0);
        if (out_beat_valid && out_beat_ready) begin
          for (int b = 0; b < 8; b++) data.push_back(out_beat[8*b+:8]);
          got++;
        end
        @(negedge clk);
      end
      out_beat_ready = 1'b0;
      repeat ($urandom_range(1, 6)) @(negedge clk);
      if (out_beat_valid && !flushed) fail($sformatf("job %0d: beat past the end", i));

      out_done = 1'b1;
      out_err  = (job_mode[i] == MODE_WB_BUS_ERR);
      out_resp = (job_mode[i] == MODE_WB_BUS_ERR) ? 2'(job_arg[i]) : 2'd0;
      @(negedge clk);
      out_done = 1'b0;
      out_err  = 1'b0;
      out_resp = '0;
      for (int c = 0; c < 8 && !wb_done; c++) @(negedge clk);
      if (!wb_done) fail($sformatf("job %0d: no write-back done", i));
      checks++;

      if (job_mode[i] == MODE_WB_BUS_ERR) begin
        if (wb_result.err != ERR_BUS || 32'(wb_result.err_detail) != exp_detail[i])
          fail($sformatf(
               "job %0d: write-back err %0d detail %0h", i, wb_result.err, wb_result.err_detail));
      end else if (!flushed) begin
        if (wb_result.err != ERR_NONE) fail($sformatf("job %0d: write-back err", i));
        for (int b = 0; b < exp_bytes[i].size(); b++) begin
          if (data[b] != exp_bytes[i][b]) begin
            fail($sformatf(
                 "job %0d: byte %0d is %02h, expected %02h", i, b, data[b], exp_bytes[i][b]));
            break;
          end
        end
        // the rest of the last beat is not written, but must be zero
        for (int b = exp_bytes[i].size(); b < data.size(); b++) begin
          if (data[b] != 0) fail($sformatf("job %0d: byte %0d past the end not zero", i, b));
        end
      end
      @(negedge clk);
      wb_finished[i] = 1;
      cur_wb = -1;
    end
  endtask

  // shared outputs are zero when the unit is idle
  bit exec_active = 0;
  always @(posedge clk) begin
    if (rst_n) begin
      if (start) exec_active = 1;
      else if (done) exec_active = 0;
      if (!exec_active && !start && buf_req != '0) fail("llr request while idle");
      if (cur_wb < 0 && (out_req_valid || out_req != '0 || out_beat_valid || out_beat != '0 ||
                         out_flush))
        fail("output client driven while idle");
      if (!done && result != '0) fail("result without done");
      if (!wb_done && wb_result != '0) fail("write-back result without done");
    end
  end

  // a parity error is shown in the cycle ahead of the done that reports it
  logic [3:0] group_prev = '0;
  always @(posedge clk) begin
    if (rst_n) begin
      if (done && result.err == ERR_PARITY && 32'(group_prev) != 32'(result.err_detail))
        fail($sformatf("parity group %0d ahead of the done, detail %0d", group_prev,
                       result.err_detail));
      if (done && result.err != ERR_PARITY && group_prev != '0)
        fail($sformatf("parity group %0d ahead of a done without a parity error", group_prev));
      if (parity_group != '0 && !exec_active) fail("parity group while idle");
      if (parity_group != '0 && done) fail("parity group with the done");
      group_prev = parity_group;
    end
  end

  initial begin
    string path;
    start = 0;
    job = '0;
    flush = 0;
    wb_start = 0;
    wb_job = '0;
    wb_flush = 0;
    out_req_ready = 0;
    out_beat_ready = 0;
    out_done = 0;
    out_err = 0;
    out_resp = '0;
    inject_group = GRP_NONE;
    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "no +vectors");
    read_vectors(path);
    repeat (4) @(negedge clk);
    rst_n <= 1'b1;
    repeat (2) @(negedge clk);
    fork
      run_exec();
      run_wb();
    join
    repeat (10) @(negedge clk);
    if (inject_taken_count != 3)
      fail($sformatf("%0d injections taken, expected 3", inject_taken_count));
    if (errors == 0 && checks > 0) begin
      $display("PASS: %0d jobs, %0d checks", count, checks);
    end else begin
      $display("FAILED: %0d errors", errors);
      $fatal(1);
    end
    $finish;
  end

endmodule

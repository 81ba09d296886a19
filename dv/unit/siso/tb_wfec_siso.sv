module tb_wfec_siso;
  import wfec_pkg::*;

  localparam int unsigned DONE_SLACK = 40;
  localparam int unsigned FLUSH_QUIET = 64;
  localparam int unsigned INJECT_DELAY = 4;
  localparam int unsigned TIMEOUT = 4000;
  localparam int INJECT_STORE_STEP = 10;
  localparam int INJECT_STORE_LATE_STEP = 40;

  // inject field of a half-iteration
  localparam int INJECT_NONE = 0;
  localparam int INJECT_STORE = 1;
  localparam int INJECT_BOUND = 2;
  localparam int INJECT_STORE_LATE = 3;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic hi_start;
  logic hi_dec;
  logic hi_first;
  logic [M_W-1:0] hi_m;
  logic flush;
  logic hi_done;
  logic step_valid;
  siso_in_t step;
  step_tag_t step_tag;
  logic out_valid;
  siso_out_t out;
  step_tag_t out_tag;
  logic parity_err;
  ram_group_e inject_group;
  logic inject_taken;

  wfec_siso u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_hi_start    (hi_start),
      .i_hi_dec      (hi_dec),
      .i_hi_first    (hi_first),
      .i_hi_m        (hi_m),
      .i_flush       (flush),
      .o_hi_done     (hi_done),
      .i_step_valid  (step_valid),
      .i_step        (step),
      .i_step_tag    (step_tag),
      .o_out_valid   (out_valid),
      .o_out         (out),
      .o_out_tag     (out_tag),
      .o_parity_err  (parity_err),
      .i_inject_group(inject_group),
      .o_inject_taken(inject_taken)
  );

  always #5 clk = ~clk;

  // one half-iteration as read from the vector file
  int m;
  int dec;
  int first;
  int gaps;
  int flush_at;
  int inject;
  int expect_perr;
  int sys_in[][LANES];
  int par_in[][LANES];
  int apri_in[][LANES];
  int bank_in[][LANES];
  int extr_exp[][LANES];
  int hard_exp[][LANES];

  // scoreboard
  int errors = 0;
  int checked = 0;
  int half_iterations = 0;
  int seen[];
  int outputs;
  int perr_count;
  int taken_count;
  int taken_store;
  int taken_bound;
  int done_count;
  longint cycle = 0;
  longint first_step_cycle;
  longint done_cycle;
  int worst_latency = -1000;
  bit active = 1'b0;
  bit step_seen = 1'b0;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string text);
    errors++;
    if (errors <= 20) $display("ERROR h=%0d dec=%0d m=%0d: %s", half_iterations, dec, m, text);
  endtask

  // monitor
  always @(posedge clk) begin
    if (rst_n) begin
      if (step_valid && !step_seen) begin
        first_step_cycle = cycle;
        step_seen = 1'b1;
      end
      if (out_valid) begin
        int t;
        t = int'(out_tag.addr);
        if (!active) begin
          fail("output outside a half-iteration");
        end else if (t >= m) begin
          fail($sformatf("output tag %0d out of range", t));
        end else begin
          if (seen[t] != 0) fail($sformatf("step %0d returned twice", t));
          seen[t]++;
          outputs++;
          for (int lane = 0; lane < LANES; lane++) begin
            int extr;
            extr = int'($signed(out.extr[lane]));
            checked++;
            if (extr != extr_exp[t][lane] || int'(out.hard[lane]) != hard_exp[t][lane]) begin
              fail($sformatf(
                   "t=%0d lane=%0d extr %0d hard %0d, expected %0d %0d",
                   t,
                   lane,
                   extr,
                   out.hard[lane],
                   extr_exp[t][lane],
                   hard_exp[t][lane]
                   ));
            end
            if (int'(out_tag.bank[lane]) != bank_in[t][lane]) begin
              fail($sformatf(
                   "t=%0d lane=%0d bank %0d, expected %0d",
                   t,
                   lane,
                   out_tag.bank[lane],
                   bank_in[t][lane]
                   ));
            end
          end
        end
      end
      if (hi_done) begin
        done_count++;
        done_cycle = cycle;
        if (!active) fail("done outside a half-iteration");
        if (out_valid) fail("done together with an output");
      end
      if (parity_err) perr_count++;
      if (inject_taken) begin
        taken_count++;
        if (inject_group != GRP_BOUNDARY) fail("inject taken while not armed");
      end
      // which RAM of the group stored the inverted parity
      if (u_dut.u_store.i_inject && u_dut.u_store.i_we) taken_store++;
      if (u_dut.u_bound.i_inject && u_dut.u_bound.i_we) taken_bound++;
    end
  end

  // ctrl clears the selector one cycle after it is taken
  int arm_requests = 0;
  int arm_served = 0;

  always @(posedge clk) begin
    if (!rst_n || inject_taken) begin
      inject_group <= GRP_NONE;
    end else if (arm_served != arm_requests) begin
      inject_group <= GRP_BOUNDARY;
      arm_served   <= arm_requests;
    end
  end

  task automatic read_half_iteration(input int fd, output bit more);
    string kind;
    int code;
    int tag;
    code = $fscanf(fd, " %s", kind);
    if (code != 1 || kind != "H") begin
      more = 1'b0;
      return;
    end
    more = 1'b1;
    code = $fscanf(fd, " %d %d %d %d %d %d %d", dec, first, m, gaps, flush_at, inject, expect_perr);
    if (code != 7) $fatal(1, "bad header");
    sys_in   = new[m];
    par_in   = new[m];
    apri_in  = new[m];
    bank_in  = new[m];
    extr_exp = new[m];
    hard_exp = new[m];
    for (int t = 0; t < m; t++) begin
      code = 0;
      for (int lane = 0; lane < LANES; lane++) code += $fscanf(fd, " %d", sys_in[t][lane]);
      for (int lane = 0; lane < LANES; lane++) code += $fscanf(fd, " %d", par_in[t][lane]);
      for (int lane = 0; lane < LANES; lane++) code += $fscanf(fd, " %d", apri_in[t][lane]);
      code += $fscanf(fd, " %d", tag);
      for (int lane = 0; lane < LANES; lane++) code += $fscanf(fd, " %d", bank_in[t][lane]);
      if (code != 4 * LANES + 1 || tag != t) $fatal(1, "bad step line %0d", t);
    end
    for (int t = 0; t < m; t++) begin
      code = 0;
      for (int lane = 0; lane < LANES; lane++) code += $fscanf(fd, " %d", extr_exp[t][lane]);
      for (int lane = 0; lane < LANES; lane++) code += $fscanf(fd, " %d", hard_exp[t][lane]);
      if (code != 2 * LANES) $fatal(1, "bad result line %0d", t);
    end
  endtask

  task automatic drive_step(input int t);
    step_valid <= 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      step.sys[lane] <= LLR_W'(sys_in[t][lane]);
      step.par[lane] <= LLR_W'(par_in[t][lane]);
      step.apri[lane] <= EXT_W'(apri_in[t][lane]);
      step_tag.bank[lane] <= 2'(bank_in[t][lane]);
    end
    step_tag.addr <= ADDR_W'(t);
  endtask

  task automatic run_half_iteration();
    int t;
    int limit;
    int wait_cycles;
    step_seen = 1'b0;
    seen = new[m];
    outputs = 0;
    perr_count = 0;
    taken_count = 0;
    taken_store = 0;
    taken_bound = 0;
    done_count = 0;
    active = 1'b1;

    @(posedge clk);
    hi_start <= 1'b1;
    hi_dec   <= dec[0];
    hi_first <= first[0];
    hi_m     <= M_W'(m);
    t = 0;

    // every third half-iteration brings its first step with the start
    if (gaps == 0 && flush_at < 0 && half_iterations % 3 == 1) begin
      drive_step(t);
      t++;
    end
    @(posedge clk);
    hi_start <= 1'b0;

    limit = (flush_at >= 0) ? flush_at : m;
    while (t < limit) begin
      if (gaps != 0 && ($urandom_range(3) == 0)) begin
        step_valid <= 1'b0;
      end else begin
        drive_step(t);
        if (inject == INJECT_STORE && t == INJECT_STORE_STEP) arm_requests++;
        if (inject == INJECT_STORE_LATE && t == INJECT_STORE_LATE_STEP) arm_requests++;
        t++;
      end
      @(posedge clk);
    end
    step_valid <= 1'b0;

    if (flush_at >= 0) begin
      flush <= 1'b1;
      @(posedge clk);
      flush <= 1'b0;
      repeat (FLUSH_QUIET) @(posedge clk);
      if (done_count != 0) fail("done after flush");
      active = 1'b0;
      half_iterations++;
      return;
    end

    if (inject == INJECT_BOUND) begin
      repeat (INJECT_DELAY) @(posedge clk);
      arm_requests++;
    end

    wait_cycles = 0;
    while (done_count == 0 && wait_cycles < TIMEOUT) begin
      @(posedge clk);
      wait_cycles++;
    end
    // back-to-back half-iterations, except after bubbles
    if (gaps != 0) repeat (8) @(posedge clk);
    active = 1'b0;

    if (done_count != 1) fail($sformatf("%0d done pulses", done_count));
    if (outputs != m) fail($sformatf("%0d outputs for %0d steps", outputs, m));
    if (gaps == 0 && done_count == 1) begin
      int latency;
      latency = int'(done_cycle - first_step_cycle);
      if (latency - m > worst_latency) worst_latency = latency - m;
      if (latency > m + int'(DONE_SLACK)) begin
        fail($sformatf("done %0d cycles after the first step, limit %0d", latency, m + DONE_SLACK));
      end
    end
    if (inject != INJECT_NONE && taken_count != 1) begin
      fail($sformatf("inject taken %0d times", taken_count));
    end
    if (inject == INJECT_NONE && taken_count != 0) fail("inject taken while not armed");
    if (inject == INJECT_BOUND && (taken_bound != 1 || taken_store != 0)) begin
      fail($sformatf(
           "boundary inject landed %0d times there, %0d times in the window store",
           taken_bound,
           taken_store
           ));
    end
    if ((inject == INJECT_STORE || inject == INJECT_STORE_LATE) &&
        (taken_store != 1 || taken_bound != 0)) begin
      fail($sformatf(
           "store inject landed %0d times there, %0d times in the boundary RAM",
           taken_store,
           taken_bound
           ));
    end
    if (inject == INJECT_NONE && (taken_store != 0 || taken_bound != 0)) begin
      fail("inverted parity written while not armed");
    end
    if (perr_count != expect_perr) begin
      fail($sformatf("%0d parity error pulses, expected %0d", perr_count, expect_perr));
    end
    half_iterations++;
  endtask

  initial begin
    string path;
    int fd;
    bit more;
    hi_start = 1'b0;
    hi_dec = 1'b0;
    hi_first = 1'b0;
    hi_m = '0;
    flush = 1'b0;
    step_valid = 1'b0;
    step = '0;
    step_tag = '0;
    if (!$value$plusargs("vectors=%s", path)) path = "build/siso/vectors.txt";
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    more = 1'b1;
    while (more) begin
      read_half_iteration(fd, more);
      if (more) run_half_iteration();
    end
    $fclose(fd);

    $display("siso: %0d half-iterations, %0d lane results checked, worst done latency M+%0d",
             half_iterations, checked, worst_latency);
    if (half_iterations == 0 || checked == 0) fail("nothing checked");
    if (errors != 0) $fatal(1, "siso: FAIL with %0d errors", errors);
    $display("siso: PASS");
    $finish;
  end

endmodule

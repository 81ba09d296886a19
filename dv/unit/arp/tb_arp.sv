module tb_arp;
  import wfec_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic chk_start;
  logic [K_W-1:0] chk_kn;
  logic [K_W-1:0] chk_p0;
  logic [3:0][K_W-1:0] chk_q;
  logic chk_done;
  logic chk_ok;
  logic [3:0] chk_detail;
  logic gen_start;
  logic gen_interleaved;
  logic [M_W-1:0] gen_m;
  logic [K_W-1:0] gen_kn;
  logic [K_W-1:0] gen_p0;
  logic [3:0][K_W-1:0] gen_q;
  logic gen_valid;
  step_tag_t gen_tag;
  logic gen_last;
  logic gen_ready;

  wfec_arp dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_chk_start      (chk_start),
      .i_chk_kn         (chk_kn),
      .i_chk_p0         (chk_p0),
      .i_chk_q          (chk_q),
      .o_chk_done       (chk_done),
      .o_chk_ok         (chk_ok),
      .o_chk_detail     (chk_detail),
      .i_gen_start      (gen_start),
      .i_gen_interleaved(gen_interleaved),
      .i_gen_m          (gen_m),
      .i_gen_kn         (gen_kn),
      .i_gen_p0         (gen_p0),
      .i_gen_q          (gen_q),
      .o_gen_valid      (gen_valid),
      .o_gen_tag        (gen_tag),
      .o_gen_last       (gen_last),
      .i_gen_ready      (gen_ready)
  );

  int errors = 0;
  int checks = 0;
  int streams = 0;
  int verdicts[16];

  // reference
  function automatic int gcd(int a, int b);
    while (b != 0) begin
      int t;
      t = a % b;
      a = b;
      b = t;
    end
    return a;
  endfunction

  function automatic int expect_detail(int kn, int p0, int q[4]);
    bit seen[4];
    if (p0 % 2 == 0 || p0 >= kn) return 10;
    if (gcd(p0, kn) != 1) return 11;
    for (int i = 0; i < 4; i++) if (q[i] >= kn) return 12;
    for (int i = 0; i < 4; i++) begin
      int v;
      v = (p0 * i + q[i]) % 4;
      if (seen[v]) return 13;
      seen[v] = 1'b1;
    end
    return 0;
  endfunction

  function automatic bit is_native(int kn);
    return kn % 16 == 0 && kn % 7 != 0 && kn >= 48 && kn <= 6144;
  endfunction

  task automatic run_check(int kn, int p0, int q[4]);
    int want;
    int cycles;
    want = expect_detail(kn, p0, q);
    @(negedge clk);
    chk_start = 1'b1;
    chk_kn = K_W'(kn);
    chk_p0 = K_W'(p0);
    for (int i = 0; i < 4; i++) chk_q[i] = K_W'(q[i]);
    @(negedge clk);
    chk_start = 1'b0;
    chk_kn = 'x;
    chk_p0 = 'x;
    chk_q = 'x;
    cycles = 1;
    while (!chk_done) begin
      @(negedge clk);
      cycles++;
      if (cycles > 64) begin
        $error("check kn %0d p0 %0d: no done within 64 cycles", kn, p0);
        errors++;
        return;
      end
    end
    checks++;
    verdicts[want]++;
    if (chk_ok != (want == 0) || (want != 0 && int'(chk_detail) != want)) begin
      $error("check kn %0d p0 %0d q %0d %0d %0d %0d: got ok %0d detail %0d, want %0d", kn, p0,
             q[0], q[1], q[2], q[3], chk_ok, chk_detail, want);
      errors++;
    end
    @(negedge clk);
    if (chk_done) begin
      $error("done longer than one cycle");
      errors++;
    end
  endtask

  task automatic run_stream(int kn, int p0, int q[4], bit interleaved, int stall_pct);
    int m;
    int t;
    int cycles;
    bit hit[];
    m   = kn / 4;
    hit = new[kn];
    @(negedge clk);
    gen_start = 1'b1;
    gen_interleaved = interleaved;
    gen_m = M_W'(m);
    gen_kn = K_W'(kn);
    gen_p0 = K_W'(p0);
    for (int i = 0; i < 4; i++) gen_q[i] = K_W'(q[i]);
    @(negedge clk);
    gen_start = 1'b0;
    gen_kn = 'x;
    gen_p0 = 'x;
    gen_q = 'x;
    gen_m = 'x;
    t = 0;
    cycles = 0;
    while (t < m) begin
      gen_ready = ($urandom_range(99) >= stall_pct);
      @(posedge clk);
      cycles++;
      if (gen_valid && gen_ready) begin
        bit bank_used[4];
        for (int s = 0; s < 4; s++) begin
          int j;
          int pi;
          int pos;
          j   = s * m + t;
          pi  = interleaved ? (p0 * j + q[j%4]) % kn : j;
          pos = int'(gen_tag.bank[s]) * m + int'(gen_tag.addr);
          if (int'(gen_tag.addr) != pi % m || int'(gen_tag.bank[s]) != pi / m) begin
            $error("kn %0d p0 %0d t %0d s %0d: got addr %0d bank %0d, want %0d %0d", kn, p0, t, s,
                   gen_tag.addr, gen_tag.bank[s], pi % m, pi / m);
            errors++;
          end
          if (bank_used[gen_tag.bank[s]]) begin
            $error("kn %0d t %0d: bank %0d used twice", kn, t, gen_tag.bank[s]);
            errors++;
          end
          bank_used[gen_tag.bank[s]] = 1'b1;
          if (hit[pos]) begin
            $error("kn %0d t %0d: position hit twice", kn, t);
            errors++;
          end
          hit[pos] = 1'b1;
        end
        if (gen_last != (t == m - 1)) begin
          $error("kn %0d t %0d: last %0d", kn, t, gen_last);
          errors++;
        end
        t++;
      end
      @(negedge clk);
      if (cycles > 4 * m + 100) begin
        $error("kn %0d: stream stalled at t %0d", kn, t);
        errors++;
        break;
      end
    end
    gen_ready = 1'b1;
    foreach (hit[i]) begin
      if (!hit[i]) begin
        $error("kn %0d: position %0d never presented", kn, i);
        errors++;
        break;
      end
    end
    repeat (3) @(negedge clk);
    if (gen_valid) begin
      $error("kn %0d: valid after the last step", kn);
      errors++;
    end
    if (stall_pct == 0 && cycles > m + 3) begin
      $error("kn %0d: %0d cycles for %0d steps", kn, cycles, m);
      errors++;
    end
    streams++;
  endtask

  function automatic void valid_params(int kn, output int p0, output int q[4]);
    int order[4] = '{0, 1, 2, 3};
    do p0 = 2 * $urandom_range(kn / 2 - 1) + 1; while (gcd(p0, kn) != 1);
    order.shuffle();
    for (int i = 0; i < 4; i++) begin
      int base;
      base = $urandom_range(kn - 1) & ~3;
      q[i] = base + ((order[i] - p0 * i) % 4 + 4) % 4;
      if (q[i] >= kn) q[i] -= 4;
    end
  endfunction

  initial begin
    int p0;
    int q[4];
    int kn_list[$];
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    chk_start = 1'b0;
    gen_start = 1'b0;
    gen_ready = 1'b1;
    chk_kn = '0;
    chk_p0 = '0;
    chk_q = '0;
    gen_interleaved = 1'b0;
    gen_m = '0;
    gen_kn = '0;
    gen_p0 = '0;
    gen_q = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int kn = 48; kn <= 6144; kn += 16) if (is_native(kn)) kn_list.push_back(kn);

    foreach (kn_list[n]) begin
      int kn;
      kn = kn_list[n];

      // accepted sets, one streamed with stalls and one at full rate
      valid_params(kn, p0, q);
      run_check(kn, p0, q);
      run_stream(kn, p0, q, 1'b1, (n % 3 == 0) ? 30 : 0);
      if (n % 8 == 0) begin
        valid_params(kn, p0, q);
        run_check(kn, p0, q);
        run_stream(kn, p0, q, 1'b1, 0);
        run_stream(kn, 1, '{0, 0, 0, 0}, 1'b0, 10);
      end

      // each failing check alone and random sets
      valid_params(kn, p0, q);
      run_check(kn, p0 - 1, q);
      run_check(kn, (p0 + kn < 8192) ? p0 + kn : kn + 1, q);
      run_check(kn, kn - 1 + 2 * $urandom_range(1), q);
      valid_params(kn, p0, q);
      begin
        int odd_factor;
        odd_factor = 1;
        for (int f = 3; f < 100; f += 2)
        if (kn % f == 0) begin
          odd_factor = f;
          break;
        end
        if (odd_factor > 1)
          run_check(kn, odd_factor * (2 * $urandom_range(kn / (2 * odd_factor) - 1) + 1), q);
      end
      valid_params(kn, p0, q);
      q[$urandom_range(3)] = kn + $urandom_range(100);
      run_check(kn, p0, q);
      valid_params(kn, p0, q);
      q[1] = (q[0] + p0 * 3 + 4 * $urandom_range(kn / 8)) % kn;
      run_check(kn, p0, q);
      for (int r = 0; r < 4; r++) begin
        int qq[4];
        for (int i = 0; i < 4; i++) qq[i] = $urandom_range(kn + kn / 8);
        run_check(kn, $urandom_range(kn + 20), qq);
      end
    end

    // edge values
    run_check(48, 0, '{0, 1, 2, 3});
    run_check(6144, 6143, '{6143, 6142, 6141, 6140});
    run_check(6144, 1, '{0, 0, 0, 0});
    run_check(6144, 1, '{0, 1, 2, 3});

    $display(
        "arp: %0d checks (ok %0d, 10: %0d, 11: %0d, 12: %0d, 13: %0d), %0d streams, %0d errors",
        checks, verdicts[0], verdicts[10], verdicts[11], verdicts[12], verdicts[13], streams,
        errors);
    if (errors != 0 || verdicts[0] == 0 || verdicts[10] == 0 || verdicts[11] == 0 ||
        verdicts[12] == 0 || verdicts[13] == 0)
      $fatal(1, "arp unit test FAILED");
    $display("arp unit test PASSED");
    $finish;
  end

endmodule

package wfec_tb_pkg;

  // run status
  longint unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned error_limit = 100;
  int unsigned verbose = 0;

  function automatic void fail(string msg);
    errors++;
    $display("[%0d] ERROR %s", cycle, msg);
    if (errors == error_limit) begin
      $display("[%0d] ERROR stopping after %0d errors", cycle, errors);
      $finish;
    end
  endfunction

  function automatic void note(string msg);
    $display("[%0d] %s", cycle, msg);
  endfunction

  function automatic void check(bit ok, string msg);
    checks++;
    if (!ok) fail(msg);
  endfunction

  function automatic void check_eq(longint unsigned got, longint unsigned exp, string what);
    checks++;
    if (got !== exp) fail($sformatf("%s: expected %h, got %h", what, exp, got));
  endfunction

  // Values of the interface specification are written out here rather than taken from wfec_pkg,
  // so that a wrong package constant fails a test instead of moving the expectation with it.
  localparam logic [31:0] ID_RESET = 32'h5746_0100;
  localparam int unsigned DESCRIPTOR_BYTES = 32;
  localparam int unsigned RECORD_BYTES = 16;

  // STATUS and IRQ_STATUS bits
  localparam int unsigned ST_BUSY = 1;
  localparam int unsigned ST_HALTED = 2;
  localparam int unsigned IRQ_BIT_PENDING = 0;
  localparam int unsigned IRQ_BIT_FATAL = 1;
  localparam int unsigned IRQ_BIT_MISS = 2;

  // error codes
  localparam logic [3:0] CODE_NONE = 4'd0;
  localparam logic [3:0] CODE_BUS = 4'd1;
  localparam logic [3:0] CODE_PARITY = 4'd2;
  localparam logic [3:0] CODE_ILLEGAL = 4'd3;
  localparam logic [3:0] CODE_WATCHDOG = 4'd4;
  localparam logic [3:0] CODE_ABORT = 4'd5;

  // halt causes
  localparam logic [3:0] CAUSE_CPL_WRITE = 4'd1;
  localparam logic [3:0] CAUSE_BUS_HANG = 4'd2;

  // xorshift64*, seeded through splitmix64 so that small seeds spread
  class wfec_tb_rng;
    longint unsigned state;

    function new(longint unsigned seed = 1);
      reseed(seed);
    endfunction

    function void reseed(longint unsigned seed);
      longint unsigned z;
      z = seed + 64'h9E37_79B9_7F4A_7C15;
      z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
      z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
      z = z ^ (z >> 31);
      state = (z == 0) ? 64'h1 : z;
    endfunction

    function longint unsigned next64();
      state = state ^ (state >> 12);
      state = state ^ (state << 25);
      state = state ^ (state >> 27);
      return state * 64'h2545_F491_4F6C_DD1D;
    endfunction

    function int unsigned below(int unsigned limit);
      longint unsigned r;
      r = next64() >> 32;
      return (limit == 0) ? 0 : int'(r % limit);
    endfunction

    // true in percent out of 100 calls on average
    function bit chance(int unsigned percent);
      return below(100) < percent;
    endfunction
  endclass

  // scenario text
  class wfec_tb_record;
    string kind;
    int unsigned line;
    longint unsigned num[$];
    string word;
    byte unsigned bytes[$];
  endclass

  function automatic int hex_digit(byte c);
    if (c >= "0" && c <= "9") return int'(c - "0");
    if (c >= "a" && c <= "f") return int'(c - "a") + 10;
    if (c >= "A" && c <= "F") return int'(c - "A") + 10;
    return -1;
  endfunction

  function automatic bit parse_hex(string text, output longint unsigned value);
    value = 0;
    if (text.len() == 0 || text.len() > 16) return 0;
    for (int i = 0; i < text.len(); i++) begin
      int digit;
      digit = hex_digit(text.getc(i));
      if (digit < 0) return 0;
      value = (value << 4) | longint'(digit);
    end
    return 1;
  endfunction

  function automatic bit parse_hex_bytes(string text, ref byte unsigned bytes[$]);
    bytes.delete();
    if (text.len() % 2 != 0) return 0;
    for (int i = 0; i < text.len(); i += 2) begin
      int high;
      int low;
      high = hex_digit(text.getc(i));
      low  = hex_digit(text.getc(i + 1));
      if (high < 0 || low < 0) return 0;
      bytes.push_back(byte'(high * 16 + low));
    end
    return 1;
  endfunction

  function automatic void split_words(string text, ref string words[$]);
    int start;
    words.delete();
    start = -1;
    for (int i = 0; i <= text.len(); i++) begin
      byte c;
      c = (i < text.len()) ? text.getc(i) : 8'd32;
      if (c == 8'd32 || c == 8'd9 || c == 8'd10 || c == 8'd13) begin
        if (start >= 0) words.push_back(text.substr(start, i - 1));
        start = -1;
      end else if (start < 0) begin
        start = i;
      end
    end
  endfunction

  class wfec_tb_scenario;
    wfec_tb_record records[$];
    string path;

    function int expected_args(string kind);
      case (kind)
        "cfg":        return 5;
        "axi":        return 8;
        "err":        return 3;
        "mem":        return 1;
        "post":       return 1;
        "wait":       return 1;
        "cpl":        return 4;
        "out":        return 1;
        "throughput": return 1;
        "abort":      return 2;
        "halt":       return 3;
        "bits2llr":   return 3;
        "inject":     return 1;
        "race":       return 3;
        "settle":     return 1;
        "dump":       return 2;
        default:      return -1;
      endcase
    endfunction

    // every syntax problem is reported, so one run shows them all
    function bit load(string file_name);
      int fd;
      int line_no;
      bit ok;
      string text;
      string words[$];
      path = file_name;
      records.delete();
      ok = 1;
      fd = $fopen(file_name, "r");
      if (fd == 0) begin
        fail($sformatf("cannot open scenario %s", file_name));
        return 0;
      end
      line_no = 0;
      while ($fgets(
          text, fd
      ) > 0) begin
        wfec_tb_record record;
        int first;
        int nargs;
        line_no++;
        split_words(text, words);
        if (words.size() == 0) continue;
        if (words[0].getc(0) == "#") continue;
        record = new;
        record.kind = words[0];
        record.line = line_no;
        nargs = expected_args(record.kind);
        if (nargs < 0) begin
          fail($sformatf("%s:%0d: unknown record '%s'", file_name, line_no, record.kind));
          ok = 0;
          continue;
        end
        first = 1;
        if (record.kind == "err") begin
          record.word = words[1];
          first = 2;
          if (words.size() < 2 || (record.word != "read" && record.word != "write")) begin
            fail($sformatf("%s:%0d: err needs read or write", file_name, line_no));
            ok = 0;
            continue;
          end
        end
        if (words.size() != first + nargs + ((record.kind == "mem" || record.kind == "out") ? 1 : 0)) begin
          fail($sformatf("%s:%0d: wrong number of fields for '%s'", file_name, line_no, record.kind
               ));
          ok = 0;
          continue;
        end
        for (int i = first; i < first + nargs; i++) begin
          longint unsigned value;
          if (!parse_hex(words[i], value)) begin
            fail($sformatf("%s:%0d: bad hex field '%s'", file_name, line_no, words[i]));
            ok = 0;
          end
          record.num.push_back(value);
        end
        if (record.kind == "mem" || record.kind == "out") begin
          if (!parse_hex_bytes(words[first+nargs], record.bytes)) begin
            fail($sformatf("%s:%0d: bad byte string", file_name, line_no));
            ok = 0;
          end
        end
        records.push_back(record);
      end
      $fclose(fd);
      if (records.size() == 0) begin
        fail($sformatf("scenario %s has no records", file_name));
        ok = 0;
      end
      return ok;
    endfunction
  endclass

  // completion record fields
  typedef struct {
    int unsigned line;
    int unsigned slot;
    logic [31:0] w0;
    logic [31:0] w1;
    logic [31:0] w3;
  } cpl_expect_t;

  function automatic string cpl_fields(logic [31:0] w0, logic [31:0] w1);
    return $sformatf(
        "idx %0d op %0d err %0d crc_chk %0d crc_ok %0d tb_ok %0d harq %0d iters %0d phase %0d detail %0d",
        w0[7:0],
        w0[10:8],
        w0[15:12],
        w0[16],
        w0[17],
        w0[18],
        w0[20:19],
        w0[25:21],
        w0[31],
        w1[7:0]
    );
  endfunction

  class wfec_tb_scoreboard;
    cpl_expect_t expected[$];
    int unsigned matched;
    int unsigned compared;
    int unsigned out_regions;
    int unsigned print_limit = 64;

    function void clear();
      expected.delete();
      matched = 0;
      compared = 0;
      out_regions = 0;
    endfunction

    function void add(int unsigned line, int unsigned slot, logic [31:0] w0, logic [31:0] w1,
                      logic [31:0] w3);
      cpl_expect_t entry;
      entry.line = line;
      entry.slot = slot;
      entry.w0   = w0;
      entry.w1   = w1;
      entry.w3   = w3;
      expected.push_back(entry);
    endfunction

    function int unsigned remaining();
      return expected.size() - compared;
    endfunction

    // words 0, 1 and 3 are exact, word 2 (cycles) is informative only
    function void compare_cpl(int unsigned slot, logic [31:0] w0, logic [31:0] w1, logic [31:0] w2,
                              logic [31:0] w3);
      cpl_expect_t entry;
      bit ok;
      checks++;
      if (compared >= expected.size()) begin
        fail($sformatf(
             "unexpected completion %0d at slot %0d: %s", compared, slot, cpl_fields(w0, w1)));
        compared++;
        return;
      end
      entry = expected[compared];
      ok = (slot == entry.slot) && (w0 === entry.w0) && (w1 === entry.w1) && (w3 === entry.w3);
      if (ok) begin
        matched++;
        // the cycle count is informative, so it is logged and never compared
        note($sformatf(
             "cpl %0d slot %0d ok: %s cycles %0d", compared, slot, cpl_fields(w0, w1), w2));
      end else begin
        fail($sformatf(
             "cpl %0d (scenario line %0d) at slot %0d differs%s",
             compared,
             entry.line,
             slot,
             (slot == entry.slot) ? "" : $sformatf(
                 ", expected slot %0d", entry.slot
             )
             ));
        if (w0 !== entry.w0)
          $display(
              "    w0 expected %h (%s)\n    w0 got      %h (%s)",
              entry.w0,
              cpl_fields(
                  entry.w0, entry.w1
              ),
              w0,
              cpl_fields(
                  w0, w1
              )
          );
        if (w1 !== entry.w1) $display("    w1 expected %h, got %h", entry.w1, w1);
        if (w3 !== entry.w3) $display("    w3 expected %h, got %h", entry.w3, w3);
      end
      compared++;
    endfunction

    function void compare_bytes(int unsigned line, longint unsigned addr, byte unsigned exp[$],
                                byte unsigned got[$]);
      int unsigned bad;
      checks++;
      out_regions++;
      bad = 0;
      for (int i = 0; i < exp.size(); i++) begin
        if (got[i] !== exp[i]) begin
          if (bad < print_limit)
            $display(
                "[%0d] ERROR out (scenario line %0d) byte %h: expected %h, got %h",
                cycle,
                line,
                addr + longint'(i),
                exp[i],
                got[i]
            );
          bad++;
        end
      end
      if (bad != 0)
        fail($sformatf(
             "out region %h (scenario line %0d): %0d of %0d bytes differ",
             addr,
             line,
             bad,
             exp.size()
             ));
    endfunction
  endclass

endpackage

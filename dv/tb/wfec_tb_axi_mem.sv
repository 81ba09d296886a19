module wfec_tb_axi_mem
  import wfec_pkg::*;
  import wfec_tb_pkg::*;
#(
    parameter int unsigned MAX_RD = AXI_MAX_RD,
    parameter int unsigned MAX_WR = AXI_MAX_WR,
    parameter int unsigned BOUNDARY = 128,
    parameter logic [AXI_IDW-1:0] RD_ID = '0,
    parameter logic [AXI_IDW-1:0] WR_ID = '0
) (
    input logic i_clk,
    input logic i_rst_n,

    // read address
    input  logic [AXI_IDW-1:0] i_arid,
    input  logic [ AXI_AW-1:0] i_araddr,
    input  logic [        7:0] i_arlen,
    input  logic [        2:0] i_arsize,
    input  logic [        1:0] i_arburst,
    input  logic               i_arlock,
    input  logic [        3:0] i_arcache,
    input  logic [        2:0] i_arprot,
    input  logic               i_arvalid,
    output logic               o_arready,

    // read data
    output logic [AXI_IDW-1:0] o_rid,
    output logic [ AXI_DW-1:0] o_rdata,
    output logic [        1:0] o_rresp,
    output logic               o_rlast,
    output logic               o_rvalid,
    input  logic               i_rready,

    // write address
    input  logic [AXI_IDW-1:0] i_awid,
    input  logic [ AXI_AW-1:0] i_awaddr,
    input  logic [        7:0] i_awlen,
    input  logic [        2:0] i_awsize,
    input  logic [        1:0] i_awburst,
    input  logic               i_awlock,
    input  logic [        3:0] i_awcache,
    input  logic [        2:0] i_awprot,
    input  logic               i_awvalid,
    output logic               o_awready,

    // write data
    input  logic [AXI_DW-1:0] i_wdata,
    input  logic [AXI_SW-1:0] i_wstrb,
    input  logic              i_wlast,
    input  logic              i_wvalid,
    output logic              o_wready,

    // write response
    output logic [AXI_IDW-1:0] o_bid,
    output logic [        1:0] o_bresp,
    output logic               o_bvalid,
    input  logic               i_bready
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [3:0] CACHE_VALUE = 4'b0010;
  localparam logic [2:0] PROT_VALUE = 3'b010;

  typedef struct {
    logic [AXI_AW-1:0] addr;
    int unsigned beats;
    int unsigned beat;
    longint unsigned ready_cycle;
    bit hang;
  } read_burst_t;

  typedef struct {
    logic [AXI_AW-1:0] addr;
    int unsigned beats;
    logic [1:0] resp;
  } write_burst_t;

  typedef struct {
    logic [AXI_DW-1:0] data;
    logic [AXI_SW-1:0] strb;
    logic last;
    longint unsigned cycle;
  } write_beat_t;

  typedef struct {
    longint unsigned ready_cycle;
    logic [1:0] resp;
    logic [AXI_AW-1:0] addr;
  } write_resp_t;

  typedef struct {
    bit write;
    logic [AXI_AW-1:0] low;
    logic [AXI_AW-1:0] high;
    logic [1:0] resp;
  } error_range_t;

  // handshake log, kept only while logging is on
  typedef struct {
    longint unsigned cycle;
    logic [AXI_AW-1:0] addr;
    logic [1:0] resp;
  } bus_event_t;

  // backing store and settings
  byte unsigned memory[longint unsigned];
  error_range_t error_ranges[$];
  error_range_t hang_ranges[$];
  int unsigned rd_latency = 1;
  int unsigned wr_latency = 1;
  int unsigned ar_stall = 0;
  int unsigned aw_stall = 0;
  int unsigned w_stall = 0;
  int unsigned r_gap = 0;
  int unsigned b_gap = 0;
  bit hold_b = 1'b0;
  int unsigned ar_hold = 0;
  error_range_t delay_ranges[$];
  int unsigned delay_cycles[$];

  // AWREADY falls for the first write address in the trigger range and stays low until released
  bit aw_trigger = 1'b0;
  bit aw_held = 1'b0;
  logic [AXI_AW-1:0] aw_trigger_low = '0;
  logic [AXI_AW-1:0] aw_trigger_high = '0;
  longint unsigned aw_held_cycle = 0;
  logic awready_r;
  bit aw_catch;
  bit hold_writes = 1'b0;
  bit hold_b_at = 1'b0;
  logic [AXI_AW-1:0] hold_b_addr = '0;
  bit guard_writes = 1'b0;
  error_range_t write_ranges[$];
  logic [AXI_AW-1:0] watch_low = '0;
  logic [AXI_AW-1:0] watch_high = '0;

  wfec_tb_rng rng_ar = new(1);
  wfec_tb_rng rng_aw = new(2);
  wfec_tb_rng rng_w = new(3);
  wfec_tb_rng rng_r = new(4);
  wfec_tb_rng rng_b = new(5);

  // transaction state
  read_burst_t read_queue[$];
  write_burst_t write_queue[$];
  write_beat_t beat_queue[$];
  write_resp_t resp_queue[$];
  int unsigned write_beat = 0;
  bit write_dropped = 1'b0;
  int unsigned writes_open = 0;

  // statistics
  longint unsigned ar_count = 0;
  longint unsigned aw_count = 0;
  longint unsigned r_beats = 0;
  longint unsigned w_beats = 0;
  longint unsigned watch_ok = 0;
  longint unsigned last_b_cycle = 0;

  // AR and AW carry the burst address, R the beat address, B the burst address, and W0 the
  // beat address of every W beat without strobes
  bit logging = 1'b0;
  bus_event_t ar_log[$];
  bus_event_t r_log[$];
  bus_event_t aw_log[$];
  bus_event_t b_log[$];
  bus_event_t w0_log[$];

  // W carries the beat address, with resp 2 for a beat without strobes
  bus_event_t w_log[$];

  // AR and AW again, stamped with the first cycle of their valid
  bus_event_t ar_req_log[$];
  bus_event_t aw_req_log[$];
  longint unsigned ar_since = 0;
  longint unsigned aw_since = 0;
  bit ar_waiting = 1'b0;
  bit aw_waiting = 1'b0;

  function automatic void configure(int unsigned read_lat, int unsigned write_lat,
                                    int unsigned ar_pct, int unsigned aw_pct, int unsigned w_pct,
                                    int unsigned r_pct, int unsigned b_pct, longint unsigned seed);
    rd_latency = (read_lat == 0) ? 1 : read_lat;
    wr_latency = (write_lat == 0) ? 1 : write_lat;
    ar_stall = ar_pct;
    aw_stall = aw_pct;
    w_stall = w_pct;
    r_gap = r_pct;
    b_gap = b_pct;
    rng_ar.reseed(seed * 8 + 1);
    rng_aw.reseed(seed * 8 + 2);
    rng_w.reseed(seed * 8 + 3);
    rng_r.reseed(seed * 8 + 4);
    rng_b.reseed(seed * 8 + 5);
  endfunction

  function automatic void add_error(bit write, logic [AXI_AW-1:0] low, logic [AXI_AW-1:0] high,
                                    logic [1:0] resp);
    error_range_t range;
    range.write = write;
    range.low   = low;
    range.high  = high;
    range.resp  = resp;
    error_ranges.push_back(range);
  endfunction

  function automatic void clear_errors();
    error_ranges.delete();
  endfunction

  // a read burst that touches [low, high) is accepted and never answered
  function automatic void add_hang(logic [AXI_AW-1:0] low, logic [AXI_AW-1:0] high);
    error_range_t range;
    range.write = 1'b0;
    range.low   = low;
    range.high  = high;
    range.resp  = RESP_OKAY;
    hang_ranges.push_back(range);
  endfunction

  function automatic void clear_hangs();
    hang_ranges.delete();
  endfunction

  // held bursts are answered from now on, a latency after the release
  function automatic void release_hangs();
    hang_ranges.delete();
    foreach (read_queue[i]) begin
      if (read_queue[i].hang) read_queue[i].ready_cycle = cycle + rd_latency - 1;
      read_queue[i].hang = 1'b0;
    end
  endfunction

  function automatic bit hangs(logic [AXI_AW-1:0] low, logic [AXI_AW-1:0] high);
    foreach (hang_ranges[i])
    if (low < hang_ranges[i].high && high > hang_ranges[i].low) return 1'b1;
    return 1'b0;
  endfunction

  function automatic void start_log();
    ar_log.delete();
    r_log.delete();
    aw_log.delete();
    b_log.delete();
    w_log.delete();
    w0_log.delete();
    ar_req_log.delete();
    aw_req_log.delete();
    logging = 1'b1;
  endfunction

  function automatic void log_event(ref bus_event_t log[$], input logic [AXI_AW-1:0] addr,
                                    input logic [1:0] resp);
    bus_event_t entry;
    if (!logging) return;
    entry.cycle = cycle;
    entry.addr  = addr;
    entry.resp  = resp;
    log.push_back(entry);
  endfunction

  function automatic void log_request(ref bus_event_t log[$], input longint unsigned since,
                                      input logic [AXI_AW-1:0] addr);
    bus_event_t entry;
    if (!logging) return;
    entry.cycle = since;
    entry.addr  = addr;
    entry.resp  = RESP_OKAY;
    log.push_back(entry);
  endfunction

  // with the guard on, a write outside every listed range is an error
  function automatic void allow_writes(logic [AXI_AW-1:0] low, logic [AXI_AW-1:0] high);
    error_range_t range;
    range.write = 1'b1;
    range.low   = low;
    range.high  = high;
    range.resp  = RESP_OKAY;
    write_ranges.push_back(range);
    guard_writes = 1'b1;
  endfunction

  function automatic void clear_allowed();
    write_ranges.delete();
    guard_writes = 1'b0;
  endfunction

  function automatic bit write_allowed(logic [AXI_AW-1:0] addr);
    if (!guard_writes) return 1'b1;
    foreach (write_ranges[i])
    if (addr >= write_ranges[i].low && addr < write_ranges[i].high) return 1'b1;
    return 1'b0;
  endfunction

  // read bursts that touch [low, high) are answered that many cycles later
  function automatic void add_read_delay(logic [AXI_AW-1:0] low, logic [AXI_AW-1:0] high,
                                         int unsigned extra);
    error_range_t range;
    range.write = 1'b0;
    range.low   = low;
    range.high  = high;
    range.resp  = RESP_OKAY;
    delay_ranges.push_back(range);
    delay_cycles.push_back(extra);
  endfunction

  function automatic void clear_read_delays();
    delay_ranges.delete();
    delay_cycles.delete();
  endfunction

  function automatic int unsigned read_delay(logic [AXI_AW-1:0] low, logic [AXI_AW-1:0] high);
    int unsigned extra;
    extra = 0;
    foreach (delay_ranges[i])
    if (low < delay_ranges[i].high && high > delay_ranges[i].low && delay_cycles[i] > extra)
      extra = delay_cycles[i];
    return extra;
  endfunction

  function automatic void hold_aw_at(logic [AXI_AW-1:0] low, logic [AXI_AW-1:0] high);
    aw_trigger_low  = low;
    aw_trigger_high = high;
    aw_trigger      = 1'b1;
    aw_held         = 1'b0;
    aw_held_cycle   = 0;
  endfunction

  function automatic void release_aw();
    aw_trigger = 1'b0;
    aw_held    = 1'b0;
  endfunction

  // a release drops the hold of one burst's response too
  function automatic void set_hold_b(bit hold);
    hold_b = hold;
    if (!hold) hold_b_at = 1'b0;
  endfunction

  // the response to the burst at one address waits for set_hold_b(0), and every later one
  function automatic void set_hold_b_at(logic [AXI_AW-1:0] addr);
    hold_b_at   = 1'b1;
    hold_b_addr = addr;
  endfunction

  // ARREADY low for the next cycles
  function automatic void set_hold_ar(int unsigned cycles);
    ar_hold = cycles;
  endfunction

  // AWREADY and WREADY stay low from the next edge while held
  function automatic void set_hold_writes(bit hold);
    hold_writes = hold;
  endfunction

  // B responses to bursts inside [low, high) are counted in watch_ok
  function automatic void set_watch(logic [AXI_AW-1:0] low, logic [AXI_AW-1:0] high);
    watch_low  = low;
    watch_high = high;
    watch_ok   = 0;
  endfunction

  function automatic int unsigned responses_waiting();
    return resp_queue.size();
  endfunction

  // cycle of the first handshake at or after a cycle with an address in [low, high), 0 for none
  function automatic longint unsigned first_in(ref bus_event_t log[$], input logic [AXI_AW-1:0] low,
                                               input logic [AXI_AW-1:0] high,
                                               input longint unsigned after, input bit errors_only);
    int first;
    int last;
    first = 0;
    last  = log.size();
    while (first < last) begin
      int middle;
      middle = (first + last) / 2;
      if (log[middle].cycle < after) first = middle + 1;
      else last = middle;
    end
    for (int i = first; i < log.size(); i++)
    if (log[i].addr >= low && log[i].addr < high && (!errors_only || log[i].resp != RESP_OKAY))
      return log[i].cycle;
    return 0;
  endfunction

  function automatic longint unsigned first_event(string channel, logic [AXI_AW-1:0] low,
                                                  logic [AXI_AW-1:0] high, longint unsigned after,
                                                  bit errors_only);
    case (channel)
      "ar": return first_in(ar_log, low, high, after, errors_only);
      "r": return first_in(r_log, low, high, after, errors_only);
      "aw": return first_in(aw_log, low, high, after, errors_only);
      "b": return first_in(b_log, low, high, after, errors_only);
      "w": return first_in(w_log, low, high, after, errors_only);
      "w0": return first_in(w0_log, low, high, after, errors_only);
      default: return 0;
    endcase
  endfunction

  // handshakes from cycle first to cycle last with an address in [low, high)
  function automatic int unsigned count_in(
      ref bus_event_t log[$], input logic [AXI_AW-1:0] low, input logic [AXI_AW-1:0] high,
      input longint unsigned first, input longint unsigned last);
    int unsigned count;
    count = 0;
    foreach (log[i])
    if (log[i].cycle >= first && log[i].cycle <= last && log[i].addr >= low && log[i].addr < high)
      count++;
    return count;
  endfunction

  function automatic int unsigned count_events(string channel, logic [AXI_AW-1:0] low,
                                               logic [AXI_AW-1:0] high, longint unsigned first,
                                               longint unsigned last);
    case (channel)
      "ar": return count_in(ar_log, low, high, first, last);
      "r": return count_in(r_log, low, high, first, last);
      "aw": return count_in(aw_log, low, high, first, last);
      "b": return count_in(b_log, low, high, first, last);
      "w": return count_in(w_log, low, high, first, last);
      "w0": return count_in(w0_log, low, high, first, last);
      default: return 0;
    endcase
  endfunction

  // write bursts with an address in [low, high) accepted after a cycle
  function automatic int unsigned writes_after(logic [AXI_AW-1:0] low, logic [AXI_AW-1:0] high,
                                               longint unsigned after);
    int unsigned count;
    count = 0;
    foreach (aw_log[i]) if (aw_log[i].cycle > after && aw_log[i].addr >= low && aw_log[i].addr < high) count++;
    return count;
  endfunction

  // cycle of the latest OKAY response of a write burst that starts in [low, high), 0 for none
  function automatic longint unsigned last_okay(logic [AXI_AW-1:0] low, logic [AXI_AW-1:0] high);
    for (int i = b_log.size() - 1; i >= 0; i--)
    if (b_log[i].addr >= low && b_log[i].addr < high && b_log[i].resp == RESP_OKAY)
      return b_log[i].cycle;
    return 0;
  endfunction

  function automatic void write_byte(longint unsigned addr, byte unsigned value);
    memory[addr] = value;
  endfunction

  function automatic byte unsigned read_byte(longint unsigned addr);
    return memory.exists(addr) ? memory[addr] : 8'h00;
  endfunction

  function automatic void write_word(longint unsigned addr, logic [31:0] value);
    for (int i = 0; i < 4; i++) memory[addr+i] = value[8*i+:8];
  endfunction

  function automatic logic [31:0] read_word(longint unsigned addr);
    logic [31:0] value;
    for (int i = 0; i < 4; i++) value[8*i+:8] = read_byte(addr + i);
    return value;
  endfunction

  function automatic void fill(longint unsigned addr, int unsigned count, byte unsigned value);
    for (int unsigned i = 0; i < count; i++) memory[addr+i] = value;
  endfunction

  // the latest range that a burst touches decides, so an OKAY range ends an earlier error range
  function automatic logic [1:0] range_resp(bit write, logic [AXI_AW-1:0] low,
                                            logic [AXI_AW-1:0] high);
    for (int i = error_ranges.size() - 1; i >= 0; i--) begin
      if (error_ranges[i].write == write && low < error_ranges[i].high &&
          high > error_ranges[i].low)
        return error_ranges[i].resp;
    end
    return RESP_OKAY;
  endfunction

  function automatic logic [AXI_DW-1:0] read_beat(logic [AXI_AW-1:0] addr);
    logic [AXI_DW-1:0] data;
    for (int i = 0; i < AXI_SW; i++) data[8*i+:8] = read_byte(longint'(addr) + i);
    return data;
  endfunction

  function automatic void reset_state();
    read_queue.delete();
    write_queue.delete();
    beat_queue.delete();
    resp_queue.delete();
    write_beat  = 0;
    writes_open = 0;
    ar_waiting  = 1'b0;
    aw_waiting  = 1'b0;
    ar_hold     = 0;
    aw_trigger  = 1'b0;
    aw_held     = 1'b0;
  endfunction

  function automatic void check_address(
      string channel, logic [AXI_IDW-1:0] id, logic [AXI_AW-1:0] addr, logic [7:0] len,
      logic [2:0] size, logic [1:0] burst, logic lock, logic [3:0] cache, logic [2:0] prot);
    int unsigned bytes;
    logic [AXI_IDW-1:0] expected_id;
    bytes = (int'(len) + 1) * AXI_SW;
    expected_id = (channel == "AW") ? WR_ID : RD_ID;
    check(id == expected_id, $sformatf("%s id %0d, expected %0d", channel, id, expected_id));
    check(size == 3'd3, $sformatf("%s size %0d, expected 3", channel, size));
    check(burst == BURST_INCR, $sformatf("%s burst %0d, expected INCR", channel, burst));
    check(len <= 8'd15, $sformatf("%s len %0d above 15 at %h", channel, len, addr));
    check(lock == 1'b0, $sformatf("%s lock set", channel));
    check(cache == CACHE_VALUE, $sformatf("%s cache %b, expected %b", channel, cache, CACHE_VALUE));
    check(prot == PROT_VALUE, $sformatf("%s prot %b, expected %b", channel, prot, PROT_VALUE));
    check(addr[2:0] == 3'b000, $sformatf("%s address %h not 8-byte aligned", channel, addr));
    check(int'(addr[11:0]) + bytes <= 4096, $sformatf(
          "%s burst %h len %0d crosses 4 KB", channel, addr, len));
    check(int'(addr % BOUNDARY) + bytes <= BOUNDARY, $sformatf(
          "%s burst %h len %0d crosses a %0d-byte boundary", channel, addr, len, BOUNDARY));
  endfunction

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      reset_state();
      o_arready <= 1'b0;
      awready_r <= 1'b0;
      o_wready  <= 1'b0;
      o_rvalid  <= 1'b0;
      o_rid     <= '0;
      o_rdata   <= '0;
      o_rresp   <= RESP_OKAY;
      o_rlast   <= 1'b0;
      o_bvalid  <= 1'b0;
      o_bid     <= '0;
      o_bresp   <= RESP_OKAY;
    end else begin

      // engine must never stall R, W or B
      if (writes_open > 0 && write_queue.size() > 0 && !i_wvalid)
        fail($sformatf("o_wvalid low with %0d write bursts waiting for data", write_queue.size()));

      // the held AWREADY is latched only after this edge's handshake
      if (aw_catch) begin
        aw_held = 1'b1;
        aw_trigger = 1'b0;
        aw_held_cycle = cycle;
      end

      // read address
      if (i_arvalid && o_arready) begin
        read_burst_t burst;
        check_address("AR", i_arid, i_araddr, i_arlen, i_arsize, i_arburst, i_arlock, i_arcache,
                      i_arprot);
        check(read_queue.size() < MAX_RD, $sformatf(
              "read burst %h issued with %0d outstanding", i_araddr, read_queue.size()));
        burst.addr = i_araddr;
        burst.beats = int'(i_arlen) + 1;
        burst.beat = 0;
        burst.ready_cycle = cycle + rd_latency - 1 +
            read_delay(i_araddr, i_araddr + AXI_AW'(burst.beats * AXI_SW));
        burst.hang = hangs(i_araddr, i_araddr + AXI_AW'(burst.beats * AXI_SW));
        read_queue.push_back(burst);
        ar_count++;
        log_event(ar_log, i_araddr, RESP_OKAY);
        log_request(ar_req_log, ar_waiting ? ar_since : cycle, i_araddr);
        ar_waiting = 1'b0;
      end else if (i_arvalid && !ar_waiting) begin
        ar_waiting = 1'b1;
        ar_since   = cycle;
      end
      // the draw is taken in every cycle, so a hold leaves the stall sequence unchanged
      o_arready <= !rng_ar.chance(ar_stall) && ar_hold == 0;
      if (ar_hold != 0) ar_hold--;

      // read data, in order
      if (o_rvalid && i_rready) begin
        r_beats++;
        log_event(r_log, read_queue[0].addr + AXI_AW'(read_queue[0].beat * AXI_SW), o_rresp);
        read_queue[0].beat++;
        if (read_queue[0].beat == read_queue[0].beats) void'(read_queue.pop_front());
      end
      if (!o_rvalid || i_rready) begin
        if (read_queue.size() > 0 && !read_queue[0].hang && cycle >= read_queue[0].ready_cycle &&
            !rng_r.chance(
                r_gap
            )) begin
          logic [AXI_AW-1:0] beat_addr;
          beat_addr = read_queue[0].addr + AXI_AW'(read_queue[0].beat * AXI_SW);
          o_rvalid <= 1'b1;
          o_rid    <= RD_ID;
          o_rdata  <= read_beat(beat_addr);
          o_rresp  <= range_resp(1'b0, beat_addr, beat_addr + AXI_SW);
          o_rlast  <= (read_queue[0].beat + 1 == read_queue[0].beats);
        end else begin
          o_rvalid <= 1'b0;
          o_rlast  <= 1'b0;
        end
      end

      // write address
      if (i_awvalid && o_awready) begin
        write_burst_t burst;
        check_address("AW", i_awid, i_awaddr, i_awlen, i_awsize, i_awburst, i_awlock, i_awcache,
                      i_awprot);
        check(writes_open < MAX_WR, $sformatf(
              "write burst %h issued with %0d outstanding", i_awaddr, writes_open));
        burst.addr  = i_awaddr;
        burst.beats = int'(i_awlen) + 1;
        burst.resp  = range_resp(1'b1, i_awaddr, i_awaddr + AXI_AW'(burst.beats * AXI_SW));
        write_queue.push_back(burst);
        writes_open++;
        aw_count++;
        log_event(aw_log, i_awaddr, RESP_OKAY);
        log_request(aw_req_log, aw_waiting ? aw_since : cycle, i_awaddr);
        aw_waiting = 1'b0;
      end else if (i_awvalid && !aw_waiting) begin
        aw_waiting = 1'b1;
        aw_since   = cycle;
      end
      awready_r <= !hold_writes && !rng_aw.chance(aw_stall);

      // write data, matched to addresses in order
      if (i_wvalid && o_wready) begin
        write_beat_t beat;
        beat.data  = i_wdata;
        beat.strb  = i_wstrb;
        beat.last  = i_wlast;
        beat.cycle = cycle;
        beat_queue.push_back(beat);
        w_beats++;
      end
      o_wready <= !hold_writes && !rng_w.chance(w_stall);
      while (write_queue.size() > 0 && beat_queue.size() > 0) begin
        write_beat_t beat;
        logic [AXI_AW-1:0] beat_addr;
        bit last;
        beat = beat_queue.pop_front();
        beat_addr = write_queue[0].addr + AXI_AW'(write_beat * AXI_SW);
        last = (write_beat + 1 == write_queue[0].beats);
        check(beat.last == last, $sformatf(
              "WLAST %0d on beat %0d of %0d at %h",
              beat.last,
              write_beat,
              write_queue[0].beats,
              beat_addr
              ));
        if (logging && beat.strb == 8'h00) begin
          bus_event_t entry;
          entry.cycle = beat.cycle;
          entry.addr  = beat_addr;
          entry.resp  = RESP_OKAY;
          w0_log.push_back(entry);
        end

        // a beat dropped for bad buffer parity and the rest of its burst carry no strobes
        if (write_dropped)
          check(beat.strb == 8'h00, $sformatf("strobes %b after a dropped beat at %h", beat.strb,
                                              beat_addr));
        else if (beat.strb == 8'h00)
          write_dropped = 1'b1;
        else if (last)
          check(
              beat.strb == 8'hFF || beat.strb == 8'h7F || beat.strb == 8'h3F ||
                beat.strb == 8'h1F || beat.strb == 8'h0F || beat.strb == 8'h07 ||
                beat.strb == 8'h03 || beat.strb == 8'h01,
              $sformatf("last beat strobes %b at %h", beat.strb, beat_addr));
        else
          check(beat.strb == 8'hFF, $sformatf(
                "strobes %b on beat %0d of %0d at %h",
                beat.strb,
                write_beat,
                write_queue[0].beats,
                beat_addr
                ));
        log_event(w_log, beat_addr, (beat.strb == 8'h00) ? 2'b10 : RESP_OKAY);
        for (int i = 0; i < AXI_SW; i++) begin
          if (beat.strb[i] && !write_allowed(beat_addr + i)) begin
            fail($sformatf(
                 "write to %h outside the output buffers and the completion ring", beat_addr + i));
            break;
          end
        end
        if (write_queue[0].resp == RESP_OKAY) begin
          for (int i = 0; i < AXI_SW; i++)
          if (beat.strb[i]) memory[longint'(beat_addr)+i] = beat.data[8*i+:8];
        end
        write_beat++;
        if (last) begin
          write_resp_t resp;
          resp.ready_cycle = cycle + wr_latency - 1;
          resp.resp = write_queue[0].resp;
          resp.addr = write_queue[0].addr;
          resp_queue.push_back(resp);
          void'(write_queue.pop_front());
          write_beat = 0;
          write_dropped = 1'b0;
        end
      end

      // write response, in order
      if (o_bvalid && i_bready) begin
        write_resp_t resp;
        resp = resp_queue.pop_front();
        writes_open--;
        last_b_cycle = cycle;
        log_event(b_log, resp.addr, resp.resp);
        if (resp.resp == RESP_OKAY && resp.addr >= watch_low && resp.addr < watch_high) watch_ok++;
      end
      if (!o_bvalid || i_bready) begin
        if (resp_queue.size() > 0 && !hold_b &&
            !(hold_b_at && resp_queue[0].addr == hold_b_addr) &&
            cycle >= resp_queue[0].ready_cycle && !rng_b.chance(
                b_gap
            )) begin
          o_bvalid <= 1'b1;
          o_bid    <= WR_ID;
          o_bresp  <= resp_queue[0].resp;
        end else begin
          o_bvalid <= 1'b0;
        end
      end
    end
  end

  always_comb
    aw_catch = aw_trigger && i_awvalid && i_awaddr >= aw_trigger_low &&
        i_awaddr < aw_trigger_high;
  assign o_awready = awready_r && !aw_held && !aw_catch;

  // handshake rules
  logic past_valid = 1'b0;
  always_ff @(posedge i_clk) past_valid <= 1'b1;

  property stable_while_stalled(valid, ready, payload);
    @(posedge i_clk) disable iff (!i_rst_n) valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  ar_stable :
  assert property (stable_while_stalled(
      i_arvalid,
      o_arready,
      {
        i_arid, i_araddr, i_arlen, i_arsize, i_arburst, i_arlock, i_arcache, i_arprot
      }
  ))
  else fail("AR payload changed or valid dropped while stalled");

  aw_stable :
  assert property (stable_while_stalled(
      i_awvalid,
      o_awready,
      {
        i_awid, i_awaddr, i_awlen, i_awsize, i_awburst, i_awlock, i_awcache, i_awprot
      }
  ))
  else fail("AW payload changed or valid dropped while stalled");

  w_stable :
  assert property (stable_while_stalled(i_wvalid, o_wready, {i_wdata, i_wstrb, i_wlast}))
  else fail("W payload changed or valid dropped while stalled");

  readies_high :
  assert property (@(posedge i_clk) past_valid && i_rst_n && $past(
      i_rst_n
  ) |-> i_rready && i_bready)
  else fail($sformatf("o_rready %b o_bready %b out of reset", i_rready, i_bready));

  quiet_in_reset :
  assert property (@(posedge i_clk) past_valid && !i_rst_n && $past(
      !i_rst_n
  ) |-> !i_arvalid && !i_awvalid && !i_wvalid && !i_rready && !i_bready)
  else fail("AXI valid or ready high in reset");

endmodule

module tb_wfec_dmd_ctrl_fetch;
  import wfec_dmd_pkg::*;

  // built with 3-bit descriptor numbers and a ring of four, so the numbers wrap every 8 reads
  localparam int NUMBERS = 1 << TAG_W;
  localparam int RING = 1 << RING_MAX_LOG2;
  localparam int HOLD = 200;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  logic [PTR_W-1:0] desc_tail;
  logic [PTR_W-1:0] rpt_tail;
  logic rpt_done;
  logic rpt_done_half;
  logic [PTR_W-1:0] desc_head;
  logic [PTR_W-1:0] desc_read;
  logic busy;
  logic rd_valid;
  logic [AXI_AW-1:0] rd_addr;
  logic beat_valid;
  logic [AXI_DW-1:0] beat_data;
  logic beat_last;
  logic [CHANNELS-1:0] dispatch;
  dmd_burst_t burst;
  logic abort_hit;
  logic rpt_valid;
  dmd_rpt_t rpt;

  wfec_dmd_ctrl_fetch u_fetch (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_enable       (1'b1),
      .i_halted       (1'b0),
      .i_flush        (1'b0),
      .i_ring_restart (1'b0),
      .i_desc_base    ('0),
      .i_ring_log2    (4'(RING_MAX_LOG2)),
      .i_desc_tail    (desc_tail),
      .i_rpt_tail     (rpt_tail),
      .i_rpt_done     (rpt_done),
      .i_rpt_done_half(rpt_done_half),
      .o_desc_head    (desc_head),
      .o_desc_read    (desc_read),
      .o_busy         (busy),
      .o_rd_valid     (rd_valid),
      .o_rd_addr      (rd_addr),
      .i_rd_ready     (1'b1),
      .i_beat_valid   (beat_valid),
      .i_beat_data    (beat_data),
      .i_beat_err     (1'b0),
      .i_beat_parity  (1'b0),
      .i_beat_resp    (2'b00),
      .i_beat_last    (beat_last),
      .i_ch_enable    ('1),
      .i_ch_r         ({CHANNELS{R_W'(4)}}),
      .i_ch_start     ('0),
      .i_uw_written   ('1),
      .i_time         ('0),
      .o_dispatch     (dispatch),
      .o_burst        (burst),
      .i_slot_free    ('1),
      .i_abort_valid  (1'b0),
      .i_abort_tag    ('0),
      .o_abort_hit    (abort_hit),
      .o_rpt_valid    (rpt_valid),
      .o_rpt          (rpt),
      .i_rpt_ready    (1'b1)
  );

  int errors = 0;
  int reads = 0;
  int cycle = 0;
  logic [TAG_W-1:0] dispatched_tag;
  int dispatches = 0;
  logic [TAG_W-1:0] report_tags[$];
  logic [TAG_W-1:0] all_report_tags[$];
  int beat_number[$];
  int beat = 0;
  bit release_held = 1'b0;

  task automatic fail(input string text);
    $display("[%0d] ERROR %s", cycle, text);
    errors++;
  endtask

  // descriptor 0 is legal and is dispatched, every later one fails check 1
  function automatic logic [AXI_DW-1:0] descriptor_beat(input int number, input int index);
    logic [7:0][31:0] words;
    words = '0;
    words[1] = 32'd100000;
    words[2] = 32'd64;
    if (number != 0) words[0] = 32'h8;
    return {words[2*index+1], words[2*index]};
  endfunction

  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
    desc_tail <= desc_head + PTR_W'(RING);
  end

  // reads, four beats each in issue order from the cycle after the request is taken
  always @(negedge clk) begin
    beat_valid = 1'b0;
    beat_last  = 1'b0;
    if (beat_number.size() > 0) begin
      beat_valid = 1'b1;
      beat_data = descriptor_beat(beat_number[0], beat);
      beat_last = beat == 3;
      beat = (beat + 1) % 4;
      if (beat_last) void'(beat_number.pop_front());
    end
    if (rst_n && rd_valid) begin
      beat_number.push_back(reads);
      reads++;
    end
  end

  // each report is written in the cycle after it is queued, and the dispatched burst stays in
  // flight until the test releases it
  always @(negedge clk) begin
    rpt_done = 1'b0;
    rpt_done_half = 1'b0;
    if (rst_n && rpt_valid) begin
      report_tags.push_back(rpt.tag);
      all_report_tags.push_back(rpt.tag);
      if (rpt.status != ST_ILLEGAL) fail($sformatf("report status %0d", rpt.status));
    end
    if (rst_n && dispatch != '0) begin
      dispatched_tag = burst.tag;
      dispatches++;
    end
    if (release_held) begin
      release_held = 1'b0;
      rpt_done = 1'b1;
      rpt_done_half = dispatched_tag[TAG_W-1];
      rpt_tail = rpt_tail + PTR_W'(1);
    end else if (report_tags.size() > 0) begin
      rpt_done = 1'b1;
      rpt_done_half = report_tags.pop_front() >> (TAG_W - 1);
      rpt_tail = rpt_tail + PTR_W'(1);
    end
  end

  initial begin
    rpt_tail   = '0;
    beat_valid = 1'b0;
    beat_last  = 1'b0;
    beat_data  = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // numbers 0 to 7 are read, 4 (the first of the upper half) without waiting
    wait (reads == NUMBERS || cycle > 2000);
    if (reads != NUMBERS)
      fail($sformatf("%0d reads before the wrap, expected %0d", reads, NUMBERS));
    if (dispatches != 1 || dispatched_tag != '0) fail("descriptor 0 not dispatched");

    // number 0 comes round again while burst 0 is in flight, with room in the ring
    repeat (HOLD) @(negedge clk);
    if (reads != NUMBERS) fail("read of number 0 while burst 0 is in flight");
    if (PTR_W'(desc_read - rpt_tail) >= PTR_W'(RING)) fail("the ring is full, so nothing is shown");
    if (desc_read == desc_tail) fail("no descriptor posted, so nothing is shown");

    // its report lets the fetch go on, and the next read carries number 0 again
    release_held = 1'b1;
    repeat (20) @(negedge clk);
    if (reads <= NUMBERS) fail("no read after burst 0 reported");
    wait (all_report_tags.size() >= NUMBERS || cycle > 4000);
    if (all_report_tags.size() < NUMBERS || all_report_tags[NUMBERS-1] != '0) begin
      fail("the read after the wrap does not carry number 0");
    end
    if (errors == 0) $display("dmd_ctrl fetch wrap test PASSED (%0d reads)", reads);
    else $display("dmd_ctrl fetch wrap test FAILED (%0d errors)", errors);
    $finish;
  end

endmodule

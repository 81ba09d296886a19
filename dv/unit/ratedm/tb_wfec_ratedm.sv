module tb_wfec_ratedm;
  import wfec_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  logic start;
  job_t job;
  logic done;
  stage_result_t result;

  logic load_req_valid, load_req_ready, load_raw, load_flush;
  dma_req_t load_req;
  logic load_beat_valid, load_beat_ready;
  dma_rd_beat_t load_beat;
  logic load_done, load_err;
  logic [1:0] load_resp;

  logic hrd_req_valid, hrd_beat_ready, hrd_flush;
  dma_req_t hrd_req;

  logic wb_done;
  stage_result_t wb_result;
  logic out_req_valid, out_beat_valid, out_flush;
  dma_req_t out_req;
  logic [AXI_DW-1:0] out_beat;
  logic hwr_req_valid, hwr_beat_valid, hwr_flush;
  dma_req_t hwr_req;
  logic [AXI_DW-1:0] hwr_beat;

  llr_load_req_t buf_req;
  logic buf_cancel;

  wfec_ratedm u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_start          (start),
      .i_job            (job),
      .i_flush          (1'b0),
      .o_done           (done),
      .o_result         (result),
      .i_wb_start       (1'b0),
      .i_wb_job         ('0),
      .i_wb_flush       (1'b0),
      .o_wb_done        (wb_done),
      .o_wb_result      (wb_result),
      .o_load_req_valid (load_req_valid),
      .o_load_req       (load_req),
      .o_load_raw       (load_raw),
      .i_load_req_ready (load_req_ready),
      .i_load_beat_valid(load_beat_valid),
      .i_load_beat      (load_beat),
      .o_load_beat_ready(load_beat_ready),
      .i_load_done      (load_done),
      .i_load_err       (load_err),
      .i_load_resp      (load_resp),
      .o_load_flush     (load_flush),
      .o_hrd_req_valid  (hrd_req_valid),
      .o_hrd_req        (hrd_req),
      .i_hrd_req_ready  (1'b0),
      .i_hrd_beat_valid (1'b0),
      .i_hrd_beat       ('0),
      .o_hrd_beat_ready (hrd_beat_ready),
      .i_hrd_done       (1'b0),
      .i_hrd_err        (1'b0),
      .i_hrd_resp       (2'b00),
      .o_hrd_flush      (hrd_flush),
      .o_out_req_valid  (out_req_valid),
      .o_out_req        (out_req),
      .i_out_req_ready  (1'b0),
      .o_out_beat_valid (out_beat_valid),
      .o_out_beat       (out_beat),
      .i_out_beat_ready (1'b0),
      .i_out_done       (1'b0),
      .i_out_err        (1'b0),
      .i_out_resp       (2'b00),
      .i_out_parity     (1'b0),
      .o_out_flush      (out_flush),
      .o_hwr_req_valid  (hwr_req_valid),
      .o_hwr_req        (hwr_req),
      .i_hwr_req_ready  (1'b0),
      .o_hwr_beat_valid (hwr_beat_valid),
      .o_hwr_beat       (hwr_beat),
      .i_hwr_beat_ready (1'b0),
      .i_hwr_done       (1'b0),
      .i_hwr_err        (1'b0),
      .i_hwr_resp       (2'b00),
      .i_hwr_parity     (1'b0),
      .i_hwr_burst      (1'b0),
      .o_hwr_flush      (hwr_flush),
      .o_buf_req        (buf_req),
      .o_buf_cancel     (buf_cancel),
      .i_buf_rsp        ('0)
  );

  int errors = 0;
  int checks = 0;

  function automatic void check(bit ok, string msg);
    checks++;
    if (!ok) begin
      errors++;
      $display("ERROR %s", msg);
    end
  endfunction

  function automatic void expect_result(stage_result_t outcome, err_code_e code, logic [7:0] detail,
                                        string what);
    string seen;
    seen = $sformatf("code %0d detail %h", outcome.err, outcome.err_detail);
    check(outcome.err == code && outcome.err_detail == detail, {what, ": ", seen});
  endfunction

  // A convolutional encoder job of 40 bits loads one beat. The beat carries the given flags and
  // the done follows it after gap cycles. With a gap of one the beat is still in the skid buffer
  // when the done arrives.
  task automatic encode_job(input logic beat_err, input logic beat_parity, input int unsigned gap,
                            input logic done_err, input logic [1:0] done_resp,
                            output stage_result_t outcome, output bit held);
    bit finished;
    job = '0;
    job.opcode = OP_CC_ENC;
    job.k = K_W'(40);
    job.m = M_W'(40);
    job.src_addr = 32'h1000_0000;
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;

    // request
    while (!load_req_valid) @(posedge clk);
    load_req_ready <= 1'b1;
    @(posedge clk);
    load_req_ready <= 1'b0;

    // one beat
    load_beat.data   <= {8{8'h5a}};
    load_beat.last   <= 1'b1;
    load_beat.err    <= beat_err;
    load_beat.parity <= beat_parity;
    load_beat.resp   <= 2'b00;
    load_beat_valid  <= 1'b1;
    @(negedge clk);
    while (!load_beat_ready) @(negedge clk);
    @(posedge clk);
    load_beat_valid <= 1'b0;
    repeat (gap - 1) @(posedge clk);

    // done
    load_done <= 1'b1;
    load_err  <= done_err;
    load_resp <= done_resp;
    #1;
    held = u_dut.load_beat_valid;
    @(posedge clk);
    load_done <= 1'b0;
    load_err  <= 1'b0;
    load_resp <= 2'b00;

    finished = 1'b0;
    for (int i = 0; i < 100 && !finished; i++) begin
      #1;
      if (done) begin
        finished = 1'b1;
        outcome  = result;
      end
      @(posedge clk);
    end
    check(finished, "the load step never reported done");
    repeat (4) @(posedge clk);
  endtask

  initial begin
    stage_result_t outcome;
    bit held;
    start = 1'b0;
    job = '0;
    load_req_ready = 1'b0;
    load_beat_valid = 1'b0;
    load_beat = '0;
    load_done = 1'b0;
    load_err = 1'b0;
    load_resp = 2'b00;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // clean beat and done
    encode_job(1'b0, 1'b0, 3, 1'b0, 2'b00, outcome, held);
    check(!held, "clean job: the skid buffer still held the beat at the done");
    expect_result(outcome, ERR_NONE, 8'h00, "clean job");

    // error response once the beat has been taken
    encode_job(1'b0, 1'b0, 3, 1'b1, 2'b10, outcome, held);
    check(!held, "late bus error: the skid buffer still held the beat at the done");
    expect_result(outcome, ERR_BUS, {2'b00, 2'b10, 4'(CLI_LOAD)}, "late bus error");

    // a failed word still in the skid buffer when an error done arrives decides the code
    encode_job(1'b1, 1'b1, 1, 1'b1, 2'b10, outcome, held);
    check(held, "held parity: the beat had left the skid buffer before the done");
    expect_result(outcome, ERR_PARITY, 8'(GRP_DMA), "held parity");

    // the same with a clean done, then a clean job
    encode_job(1'b1, 1'b1, 1, 1'b0, 2'b00, outcome, held);
    check(held, "held parity, clean done: the beat had left the skid buffer before the done");
    expect_result(outcome, ERR_PARITY, 8'(GRP_DMA), "held parity, clean done");
    encode_job(1'b0, 1'b0, 1, 1'b0, 2'b00, outcome, held);
    expect_result(outcome, ERR_NONE, 8'h00, "job after a stop");

    if (errors == 0) $display("ratedm unit test PASSED, %0d checks", checks);
    else $display("ratedm unit test FAILED, %0d of %0d checks", errors, checks);
    $finish;
  end

  initial begin
    #200000;
    $display("ratedm unit test FAILED, timeout");
    $finish;
  end

endmodule

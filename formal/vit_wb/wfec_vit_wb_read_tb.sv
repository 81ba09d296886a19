module wfec_vit_wb_read_tb
  import wfec_pkg::*;
;

  localparam int unsigned CYCLES = 200000;

  typedef struct packed {
    logic              done;
    stage_result_t     result;
    logic              busy;
    logic              out_req_valid;
    dma_req_t          out_req;
    logic              out_beat_valid;
    logic [AXI_DW-1:0] out_beat;
    logic              out_flush;
  } wb_out_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic start;
  job_t job;
  logic flush;
  logic [CC_KMAX-1:0] bits;
  logic out_req_ready;
  logic out_beat_ready;
  logic out_done;
  logic out_err;
  logic [1:0] out_resp;
  wb_out_t text;
  wb_out_t read;
  int errors = 0;
  int wrapped_loads = 0;
  int beats = 0;

  wfec_vit_wb_m34 u_text (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_start         (start),
      .i_job           (job),
      .i_flush         (flush),
      .o_done          (text.done),
      .o_result        (text.result),
      .o_busy          (text.busy),
      .i_bits          (bits),
      .o_out_req_valid (text.out_req_valid),
      .o_out_req       (text.out_req),
      .i_out_req_ready (out_req_ready),
      .o_out_beat_valid(text.out_beat_valid),
      .o_out_beat      (text.out_beat),
      .i_out_beat_ready(out_beat_ready),
      .i_out_done      (out_done),
      .i_out_err       (out_err),
      .i_out_resp      (out_resp),
      .o_out_flush     (text.out_flush)
  );

  wfec_vit_wb_m34_read u_read (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_start         (start),
      .i_job           (job),
      .i_flush         (flush),
      .o_done          (read.done),
      .o_result        (read.result),
      .o_busy          (read.busy),
      .i_bits          (bits),
      .o_out_req_valid (read.out_req_valid),
      .o_out_req       (read.out_req),
      .i_out_req_ready (out_req_ready),
      .o_out_beat_valid(read.out_beat_valid),
      .o_out_beat      (read.out_beat),
      .i_out_beat_ready(out_beat_ready),
      .i_out_done      (out_done),
      .i_out_err       (out_err),
      .i_out_resp      (out_resp),
      .o_out_flush     (read.out_flush)
  );

  // K over the whole field, so that the beat count wraps and the index reaches the top bit
  initial begin
    start = 1'b0;
    job = '0;
    flush = 1'b0;
    bits = '0;
    out_req_ready = 1'b0;
    out_beat_ready = 1'b0;
    out_done = 1'b0;
    out_err = 1'b0;
    out_resp = '0;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      #1 clk = 1'b1;
      #1 clk = 1'b0;
      rst_n = (cycle >= 2);
      start = ($urandom_range(0, 7) == 0);
      job.k = K_W'($urandom);
      job.out_addr = AXI_AW'($urandom);
      flush = ($urandom_range(0, 255) == 0);
      for (int w = 0; w < CC_KMAX / 32; w++) bits[32*w+:32] = $urandom;
      out_req_ready = 1'($urandom);
      out_beat_ready = ($urandom_range(0, 3) != 0);
      out_done = ($urandom_range(0, 63) == 0);
      out_err = 1'($urandom);
      out_resp = 2'($urandom);
      #1;
      if (u_text.beat_load && u_text.state_r != WB_REQ && u_text.beat_index_r[$bits(
              u_text.beat_index_r
          )-1]) begin
        wrapped_loads++;
      end
      if (text.out_beat_valid) beats++;
      if (text != read) errors++;
    end
    if (errors == 0 && wrapped_loads > 0) begin
      $display(
          "RESULT PASS the two copies agree in %0d cycles and %0d beats, %0d loads past the top",
          CYCLES, beats, wrapped_loads);
    end else begin
      $display("RESULT FAIL the two copies differ in %0d of %0d cycles, %0d loads past the top",
               errors, CYCLES, wrapped_loads);
    end
    $finish;
  end

endmodule

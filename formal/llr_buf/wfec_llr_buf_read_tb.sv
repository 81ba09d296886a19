module wfec_llr_buf_read_tb
  import wfec_pkg::*;
;

  localparam int unsigned CYCLES = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic port_half;
  logic exec_half;
  llr_load_req_t port_req;
  logic port_cancel;
  llr_port_req_t exec_req;
  llr_port_rsp_t port_rsp_text;
  llr_port_rsp_t exec_rsp_text;
  llr_port_rsp_t port_rsp_read;
  llr_port_rsp_t exec_rsp_read;
  logic inject_taken_text;
  logic inject_taken_read;
  llr_port_rsp_t port_rsp_gold;
  llr_port_rsp_t exec_rsp_gold;
  logic inject_taken_gold;
  logic port_half_q = 1'b0;
  logic port_en_q = 1'b0;
  int errors = 0;
  int gold_differs = 0;

  wfec_llr_buf_m28 u_text (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_port_half   (port_half),
      .i_exec_half   (exec_half),
      .i_port_req    (port_req),
      .i_port_cancel (port_cancel),
      .o_port_rsp    (port_rsp_text),
      .i_exec_req    (exec_req),
      .o_exec_rsp    (exec_rsp_text),
      .i_inject_group(GRP_NONE),
      .o_inject_taken(inject_taken_text)
  );

  wfec_llr_buf_m28_read u_read (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_port_half   (port_half),
      .i_exec_half   (exec_half),
      .i_port_req    (port_req),
      .i_port_cancel (port_cancel),
      .o_port_rsp    (port_rsp_read),
      .i_exec_req    (exec_req),
      .o_exec_rsp    (exec_rsp_read),
      .i_inject_group(GRP_NONE),
      .o_inject_taken(inject_taken_read)
  );

  // the unchanged buffer shows that the stimulus tells the two selects apart
  wfec_llr_buf u_gold (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_port_half   (port_half),
      .i_exec_half   (exec_half),
      .i_port_req    (port_req),
      .i_port_cancel (port_cancel),
      .o_port_rsp    (port_rsp_gold),
      .i_exec_req    (exec_req),
      .o_exec_rsp    (exec_rsp_gold),
      .i_inject_group(GRP_NONE),
      .o_inject_taken(inject_taken_gold)
  );

  // random requests on both ports, halves changing at any cycle
  function automatic llr_load_req_t random_load_req();
    llr_load_req_t req;
    for (int r = 0; r < LLR_RAMS; r++) begin
      req[r].en = 1'($urandom);
      req[r].we = 1'($urandom);
      req[r].addr = WADDR_W'($urandom_range(0, LLR_WORDS - 1));
      req[r].lane = 2'($urandom);
      for (int e = 0; e < WORD_ENTRIES; e++) begin
        req[r].wmask[e] = 1'($urandom);
        req[r].wdata[e] = LLR_W'($urandom);
      end
    end
    return req;
  endfunction

  function automatic llr_port_req_t random_req();
    llr_port_req_t req;
    for (int r = 0; r < LLR_RAMS; r++) begin
      req[r].en = 1'($urandom);
      req[r].we = 1'($urandom);
      req[r].addr = WADDR_W'($urandom_range(0, LLR_WORDS - 1));
      for (int e = 0; e < LLR_ENTRIES; e++) begin
        req[r].wmask[e] = 1'($urandom);
        req[r].wdata[e] = LLR_W'($urandom);
      end
    end
    return req;
  endfunction

  initial begin
    port_half = 1'b0;
    exec_half = 1'b1;
    port_req  = '0;
    port_cancel = 1'b0;
    exec_req  = '0;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      #1 clk = 1'b1;
      #1 clk = 1'b0;
      rst_n = (cycle >= 2);
      port_half = 1'($urandom);
      exec_half = 1'($urandom);
      port_req = random_load_req();
      port_cancel = ($urandom_range(0, 7) == 0);
      exec_req = random_req();

      // one half a port while both are active, as the buffer asserts; the load request reaches
      // the RAMs a cycle after it is offered
      if (port_half_q == exec_half && port_en_q &&
          |{exec_req[0].en, exec_req[1].en, exec_req[2].en}) begin
        exec_req = '0;
      end
      port_half_q = port_half;
      port_en_q = |{port_req[0].en, port_req[1].en, port_req[2].en} && !port_cancel;
      #1;
      if (exec_rsp_text != exec_rsp_read || port_rsp_text != port_rsp_read ||
          inject_taken_text != inject_taken_read) begin
        errors++;
      end
      if (exec_rsp_gold != exec_rsp_text) gold_differs++;
    end
    if (errors == 0 && gold_differs > 0) begin
      $display("RESULT PASS the two copies agree in %0d cycles, the original differs in %0d",
               CYCLES, gold_differs);
    end else begin
      $display("RESULT FAIL the two copies differ in %0d of %0d cycles, the original in %0d",
               errors, CYCLES, gold_differs);
    end
    $finish;
  end

endmodule

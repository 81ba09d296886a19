module wfec_ram_map_fifo #(
    parameter int unsigned WIDTH  = 67,
    parameter int unsigned DEPTH  = 64,
    parameter int unsigned SEED   = 1,
    parameter int unsigned CYCLES = 20000
) (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_done,
    output int   o_checks,
    output int   o_errors
);

  localparam int unsigned CW = $clog2(DEPTH + 1);

  // one streaming phase in this many cycles
  localparam int unsigned PHASE = 400;
  localparam int unsigned STREAM = 256;
  localparam int unsigned FILL = DEPTH / 2;

  // startup cycles allowed before the stream runs at one word a cycle
  localparam int unsigned STREAM_SLACK = 3;

  logic             clear;
  logic             push;
  logic [WIDTH-1:0] wdata;
  logic             inject;
  logic             pop;
  logic [WIDTH-1:0] rdata;
  logic             rerr;
  logic             empty;
  logic             full;
  logic [   CW-1:0] count;

  wfec_fifo_ram #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_clear (clear),
      .i_push  (push),
      .i_wdata (wdata),
      .i_inject(inject),
      .i_pop   (pop),
      .o_rdata (rdata),
      .o_rerr  (rerr),
      .o_empty (empty),
      .o_full  (full),
      .o_count (count)
  );

  typedef struct {
    bit [WIDTH-1:0] data;
    bit err;
  } word_t;

  word_t model[$];

  function automatic bit [WIDTH-1:0] random_data();
    bit [WIDTH-1:0] data;
    for (int i = 0; i < WIDTH; i += 32) begin
      data = (data << 32) | WIDTH'($urandom());
    end
    return data;
  endfunction

  task automatic fail(input string what);
    o_errors++;
    $display("wfec_fifo_ram %0dx%0d: %s", DEPTH, WIDTH, what);
  endtask

  initial begin
    automatic int unsigned waiting = 0;
    automatic int unsigned push_pct = 50;
    automatic int unsigned pop_pct = 50;
    automatic int unsigned stream_pops = 0;
    automatic bit streaming = 1'b0;

    void'($urandom(SEED));
    o_done = 1'b0;
    o_checks = 0;
    o_errors = 0;
    {clear, push, wdata, inject, pop} = '0;
    wait (i_rst_n);

    for (int n = 0; n < CYCLES; n++) begin
      automatic int unsigned step = n % PHASE;
      @(negedge i_clk);

      // outputs against the model
      o_checks++;
      if (32'(count) != model.size())
        fail($sformatf("count %0d, expected %0d", count, model.size()));
      if (full != (model.size() == DEPTH))
        fail($sformatf("full %b at %0d words", full, model.size()));
      if (!empty && model.size() == 0) fail("not empty without words");
      if (!empty && (rdata !== model[0].data || rerr !== model[0].err)) begin
        fail($sformatf("head %h/%b, expected %h/%b", rdata, rerr, model[0].data, model[0].err));
      end

      // a stored word reaches the head within the read latency
      waiting = (empty && model.size() != 0) ? waiting + 1 : 0;
      if (waiting > 3) fail("head word late");

      // rates change every 50 cycles, a stream runs once per phase
      if (n % 50 == 0) begin
        push_pct = $urandom_range(100);
        pop_pct  = $urandom_range(100);
      end
      streaming = step >= FILL && step < FILL + STREAM;

      clear = !streaming && $urandom_range(999) == 0;
      if (step < FILL) begin
        push = !full;
        pop  = 1'b0;
      end else if (streaming) begin
        pop  = !empty;
        push = !full || pop;
      end else begin
        pop  = !empty && $urandom_range(99) < pop_pct;
        push = (!full || pop) && $urandom_range(99) < push_pct;
      end
      wdata  = random_data();
      inject = $urandom_range(15) == 0;

      // one word a cycle while streaming
      if (step == FILL) stream_pops = 0;
      if (streaming && pop) stream_pops++;
      if (step == FILL + STREAM - 1) begin
        o_checks++;
        if (stream_pops + STREAM_SLACK < STREAM) begin
          fail($sformatf("%0d pops in a %0d-cycle stream", stream_pops, STREAM));
        end
      end

      if (pop) void'(model.pop_front());
      if (push) model.push_back('{data: wdata, err: inject});
      if (clear) model.delete();
    end
    {clear, push, pop} = '0;
    o_done = 1'b1;
  end

endmodule

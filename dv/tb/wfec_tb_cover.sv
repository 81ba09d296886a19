module wfec_tb_cover
  import wfec_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // apb
    input logic              i_psel,
    input logic              i_penable,
    input logic              i_pwrite,
    input logic [APB_AW-1:0] i_paddr,
    input logic [APB_DW-1:0] i_pwdata,
    input logic              i_pready,
    input logic              i_pslverr,

    // axi read
    input logic [AXI_AW-1:0] i_araddr,
    input logic [       7:0] i_arlen,
    input logic              i_arvalid,
    input logic              i_arready,
    input logic [AXI_DW-1:0] i_rdata,
    input logic [       1:0] i_rresp,
    input logic              i_rlast,
    input logic              i_rvalid,
    input logic              i_rready,

    // axi write
    input logic [AXI_AW-1:0] i_awaddr,
    input logic [       7:0] i_awlen,
    input logic              i_awvalid,
    input logic              i_awready,
    input logic [AXI_DW-1:0] i_wdata,
    input logic              i_wvalid,
    input logic              i_wready,
    input logic [       1:0] i_bresp,
    input logic              i_bvalid,
    input logic              i_bready
);

  localparam int unsigned NONE = 255;
  localparam int unsigned LATENCY_MIN = 2;
  localparam int unsigned LATENCY_LONG = 20;

  typedef struct {
    logic [AXI_AW-1:0] addr;
    int unsigned beats;
    int unsigned beat;
    bit okay;
    logic [31:0] words[8];
  } burst_t;

  // firmware set-up seen on APB
  logic [AXI_AW-1:0] desc_base = '0;
  logic [AXI_AW-1:0] cpl_base = '0;
  int unsigned ring_log2 = RING_MAX_LOG2;
  logic [PTR_W-1:0] cpl_head = '0;
  logic [PTR_W-1:0] cpl_tail = '0;

  // descriptors by ring index, as last fetched
  logic [31:0] desc_words[1 << RING_MAX_LOG2][8];
  bit desc_valid[1 << RING_MAX_LOG2];

  burst_t reads[$];
  burst_t writes[$];
  burst_t written[$];
  logic [AXI_DW-1:0] beats[$];

  // read latency of a burst issued with no other read outstanding
  bit ar_waited = 1'b0;
  bit lone_read = 1'b0;
  bit lone_stalled = 1'b0;
  int unsigned lone_cycles = 0;

  // sampled values, NONE where a point does not apply
  int unsigned opcode_ok;
  int unsigned turbo_k;
  int unsigned k_mult7;
  int unsigned odd_filler;
  int unsigned e_class;
  int unsigned rv_quarter;
  int unsigned code_class;
  int unsigned crc_len;
  int unsigned crc_ok;
  int unsigned stop_class;
  int unsigned cc_passes;
  int unsigned cc_tb_ok;
  int unsigned err_code;
  int unsigned bus_client;
  int unsigned bus_resp;
  int unsigned cc_out_resp;
  int unsigned ring_size_class;
  int unsigned phase;
  int unsigned harq_class;
  int unsigned latency_class;
  int unsigned stalled;

  covergroup cg_job;
    cp_opcode: coverpoint opcode_ok {
      bins tc_dec = {OP_TC_DEC};
      bins cc_dec = {OP_CC_DEC};
      bins tc_enc = {OP_TC_ENC};
      bins cc_enc = {OP_CC_ENC};
    }
    cp_turbo_k: coverpoint turbo_k {bins k40 = {40}; bins k4096 = {4096}; bins k6144 = {6144};}
    cp_k_mult7: coverpoint k_mult7 {bins yes = {1};}
    cp_odd_filler: coverpoint odd_filler {bins yes = {1};}
    cp_e_vs_ncb: coverpoint e_class {bins below = {0}; bins at = {1}; bins above = {2};}
    cp_rv_quarter: coverpoint rv_quarter {bins quarter[] = {[0 : 3]};}
    cp_code: coverpoint code_class {bins turbo = {0}; bins conv = {1};}
    x_code_e: cross cp_code, cp_e_vs_ncb;
    x_code_rv: cross cp_code, cp_rv_quarter;
    cp_crc_len: coverpoint crc_len {bins crc16 = {CRC_16}; bins crc24 = {CRC_24};}
    cp_crc_ok: coverpoint crc_ok {bins fail = {0}; bins pass = {1};}
    x_crc: cross cp_crc_len, cp_crc_ok;
    cp_stop: coverpoint stop_class {
      bins early_stop = {0}; bins limit_with_stop_on = {1}; bins limit_without_stop = {2};
    }
    cp_cc_passes: coverpoint cc_passes {bins passes[] = {[1 : 4]};}
    cp_cc_tb_ok: coverpoint cc_tb_ok {bins no_bite = {0}; bins bite = {1};}
    x_cc_passes_tb_ok: cross cp_cc_passes, cp_cc_tb_ok;
    cp_err_code: coverpoint err_code {
      bins bus = {ERR_BUS};
      bins parity = {ERR_PARITY};
      bins illegal = {ERR_ILLEGAL};
      bins watchdog = {ERR_WATCHDOG};
      bins abort = {ERR_ABORT};
    }
    cp_bus_client: coverpoint bus_client {
      bins descriptor = {CLI_DESC};
      bins load = {CLI_LOAD};
      bins harq_read = {CLI_HARQ_RD};
      bins output_write = {CLI_OUT};
      bins harq_write = {CLI_HARQ_WR};
    }
    cp_bus_resp: coverpoint bus_resp {bins slverr = {2}; bins decerr = {3};}
    cp_cc_out_resp: coverpoint cc_out_resp {bins slverr = {2}; bins decerr = {3};}
    cp_ring: coverpoint ring_size_class {bins ring2 = {1}; bins ring256 = {8};}
    cp_phase: coverpoint phase {bins first_pass = {1}; bins wrapped = {0};}
    x_ring_phase: cross cp_ring, cp_phase;
    cp_harq: coverpoint harq_class {
      bins first_attempt = {0};
      bins combine = {1};
      bins skipped_after_error = {2};
      bins partly_written = {3};
    }
  endgroup

  covergroup cg_read;
    cp_latency: coverpoint latency_class {bins minimum = {0}; bins long = {1};}
    cp_stalled: coverpoint stalled {bins free = {0}; bins backpressure = {1};}
    x_latency_stall: cross cp_latency, cp_stalled;
  endgroup

  cg_job  job_cov = new;
  cg_read read_cov = new;

  function automatic int unsigned field(logic [31:0] words[8], int unsigned word, int unsigned lsb,
                                        int unsigned width);
    return int'((words[word] >> lsb) & ((32'd1 << width) - 1));
  endfunction

  function automatic int unsigned native_size(int unsigned k);
    int unsigned kn;
    kn = (k + 15) / 16 * 16;
    if (kn % 7 == 0) kn += 16;
    return kn;
  endfunction

  function automatic bit in_range(logic [AXI_AW-1:0] addr, logic [AXI_AW-1:0] base,
                                  int unsigned bytes);
    return addr >= base && addr < base + AXI_AW'(bytes << ring_log2);
  endfunction

  function automatic int unsigned ring_fill();
    return int'((cpl_tail - cpl_head) & PTR_W'((1 << (ring_log2 + 1)) - 1));
  endfunction

  function automatic void clear_samples();
    opcode_ok = NONE;
    turbo_k = NONE;
    k_mult7 = NONE;
    odd_filler = NONE;
    e_class = NONE;
    rv_quarter = NONE;
    code_class = NONE;
    crc_len = NONE;
    crc_ok = NONE;
    stop_class = NONE;
    cc_passes = NONE;
    cc_tb_ok = NONE;
    err_code = NONE;
    bus_client = NONE;
    bus_resp = NONE;
    cc_out_resp = NONE;
    ring_size_class = NONE;
    phase = NONE;
    harq_class = NONE;
  endfunction

  // one completion record and, where it was fetched cleanly, its descriptor
  function automatic void sample_completion(logic [31:0] w0, logic [31:0] w1);
    int unsigned slot;
    int unsigned opcode;
    int unsigned code;
    logic [31:0] words[8];
    clear_samples();
    slot = int'(w0[7:0]);
    opcode = int'(w0[10:8]);
    code = int'(w0[15:12]);
    ring_size_class = ring_log2;
    phase = int'(w0[31]);
    if (code != ERR_NONE) begin
      err_code = code;
      if (code == ERR_BUS) begin
        bus_client = int'(w1[3:0]);
        bus_resp   = int'(w1[5:4]);
        if (opcode == OP_CC_DEC && w1[3:0] == CLI_OUT) cc_out_resp = int'(w1[5:4]);
      end
    end

    if (desc_valid[slot] && code != ERR_ILLEGAL && field(desc_words[slot], 0, 0, 3) == opcode) begin
      int unsigned k;
      int unsigned e;
      int unsigned rv;
      int unsigned ncb;
      int unsigned max_iter;
      int unsigned iters;
      bit turbo;
      words = desc_words[slot];
      k = field(words, 1, 0, 13);
      e = field(words, 1, 13, 16);
      rv = field(words, 2, 0, 15);
      max_iter = field(words, 0, 4, 4);
      iters = int'(w0[25:21]);
      turbo = opcode == OP_TC_DEC || opcode == OP_TC_ENC;
      if (turbo) ncb = 3 * native_size(k) - (native_size(k) - k);
      else ncb = (field(words, 2, 15, 1) != 0 ? 3 : 2) * k;

      // a job that ended with an error says nothing of its block
      if (code == ERR_NONE && ncb != 0) begin
        opcode_ok  = opcode;
        code_class = turbo ? 0 : 1;
        e_class    = (e < ncb) ? 0 : (e == ncb) ? 1 : 2;
        rv_quarter = 4 * rv / ncb;
        if (turbo) begin
          turbo_k = k;
          k_mult7 = (k % 7 == 0) ? 1 : 0;
          odd_filler = (native_size(k) - k) % 2;
        end
        if (opcode == OP_TC_DEC) begin
          if (w0[16]) begin
            crc_len = field(words, 1, 29, 2);
            crc_ok  = int'(w0[17]);
          end
          if (field(words, 1, 31, 1) != 0 && iters < 2 * max_iter) stop_class = 0;
          else if (iters == 2 * max_iter) stop_class = field(words, 1, 31, 1) != 0 ? 1 : 2;
        end
        if (opcode == OP_CC_DEC) begin
          cc_passes = iters;
          cc_tb_ok  = int'(w0[18]);
        end
      end

      // write-back of the HARQ buffer
      if (opcode == OP_TC_DEC && field(words, 0, 3, 1) != 0) begin
        case (w0[20:19])
          HARQ_FULL: if (code == ERR_NONE) harq_class = field(words, 2, 29, 1) != 0 ? 0 : 1;
          HARQ_PARTIAL: harq_class = 3;
          default: harq_class = (code != ERR_NONE) ? 2 : NONE;
        endcase
      end
    end
    job_cov.sample();
  endfunction

  // events seen by the cover properties below
  bit apb_done;
  bit abort_written;
  bit ring_full;
  int unsigned writes_out = 0;

  assign apb_done = i_psel && i_penable && i_pready;
  assign abort_written = apb_done && i_pwrite && !i_pslverr && i_paddr == REG_ABORT;
  assign ring_full = ring_fill() == (1 << ring_log2);

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      reads.delete();
      writes.delete();
      written.delete();
      beats.delete();
      ring_log2  = RING_MAX_LOG2;
      cpl_head   = '0;
      cpl_tail   = '0;
      desc_base  = '0;
      cpl_base   = '0;
      writes_out = 0;
      ar_waited  = 1'b0;
      lone_read  = 1'b0;
      foreach (desc_valid[i]) desc_valid[i] = 1'b0;
    end else begin

      // ring set-up and the consumer pointer
      if (apb_done && i_pwrite && !i_pslverr) begin
        case (i_paddr)
          REG_DESC_BASE: desc_base = i_pwdata;
          REG_CPL_BASE: cpl_base = i_pwdata;
          REG_RING_SIZE: begin
            ring_log2 = int'(i_pwdata[3:0]);
            cpl_head  = '0;
            cpl_tail  = '0;
            foreach (desc_valid[i]) desc_valid[i] = 1'b0;
          end
          REG_CPL_HEAD: cpl_head = PTR_W'(i_pwdata);
          default: ;
        endcase
      end

      // read bursts
      if (i_arvalid && !i_arready) ar_waited = 1'b1;
      if (lone_read) lone_cycles++;
      if (i_arvalid && i_arready) begin
        burst_t burst;
        burst.addr  = i_araddr;
        burst.beats = int'(i_arlen) + 1;
        burst.beat  = 0;
        burst.okay  = 1'b1;
        if (reads.size() == 0 && !lone_read) begin
          lone_read = 1'b1;
          lone_stalled = ar_waited;
          lone_cycles = 0;
        end
        reads.push_back(burst);
        ar_waited = 1'b0;
      end
      if (i_rvalid && i_rready && reads.size() > 0) begin
        if (lone_read) begin
          latency_class = (lone_cycles <= LATENCY_MIN) ? 0 : (lone_cycles >= LATENCY_LONG) ? 1 : NONE;
          stalled = lone_stalled;
          read_cov.sample();
          lone_read = 1'b0;
        end
        if (reads[0].beat < 4) begin
          reads[0].words[2*reads[0].beat]   = i_rdata[31:0];
          reads[0].words[2*reads[0].beat+1] = i_rdata[63:32];
        end
        if (i_rresp != 2'b00) reads[0].okay = 1'b0;
        reads[0].beat++;
        if (i_rlast) begin
          burst_t burst;
          burst = reads.pop_front();
          if (burst.beats == 4 && burst.okay && in_range(burst.addr, desc_base, DESC_BYTES)) begin
            int unsigned slot;
            slot = int'((burst.addr - desc_base) / DESC_BYTES);
            desc_words[slot] = burst.words;
            desc_valid[slot] = 1'b1;
          end
        end
      end

      // write bursts, data matched to addresses in order
      if (i_awvalid && i_awready) begin
        burst_t burst;
        burst.addr  = i_awaddr;
        burst.beats = int'(i_awlen) + 1;
        burst.beat  = 0;
        burst.okay  = 1'b1;
        writes.push_back(burst);
        writes_out++;
      end
      if (i_wvalid && i_wready) beats.push_back(i_wdata);
      while (writes.size() > 0 && beats.size() > 0) begin
        logic [AXI_DW-1:0] data;
        data = beats.pop_front();
        if (writes[0].beat < 4) begin
          writes[0].words[2*writes[0].beat]   = data[31:0];
          writes[0].words[2*writes[0].beat+1] = data[63:32];
        end
        writes[0].beat++;
        if (writes[0].beat == writes[0].beats) written.push_back(writes.pop_front());
      end

      // a completion counts once its response is OKAY
      if (i_bvalid && i_bready && written.size() > 0) begin
        burst_t burst;
        burst = written.pop_front();
        writes_out--;
        if (i_bresp == 2'b00 && burst.beats == 2 && in_range(burst.addr, cpl_base, CPL_BYTES)) begin
          sample_completion(burst.words[0], burst.words[1]);
          cpl_tail = (cpl_tail + 1) & PTR_W'((1 << (ring_log2 + 1)) - 1);
        end
      end
    end
  end

  // ring and abort corners seen at the ports
  c_cpl_ring_full :
  cover property (@(posedge i_clk) i_rst_n && ring_full);

  c_cpl_ring_full_size2 :
  cover property (@(posedge i_clk) i_rst_n && ring_full && ring_log2 == 1);

  c_abort_write_out_ring_full :
  cover property (@(posedge i_clk) i_rst_n && abort_written && ring_full && writes_out > 0);

  c_abort_write_out :
  cover property (@(posedge i_clk) i_rst_n && abort_written && writes_out > 0);

endmodule

bind wfec_tb_top wfec_tb_cover u_cover (
    .i_clk    (clk),
    .i_rst_n  (rst_n),
    .i_psel   (apb.psel),
    .i_penable(apb.penable),
    .i_pwrite (apb.pwrite),
    .i_paddr  (apb.paddr),
    .i_pwdata (apb.pwdata),
    .i_pready (apb.pready),
    .i_pslverr(apb.pslverr),
    .i_araddr (araddr),
    .i_arlen  (arlen),
    .i_arvalid(arvalid),
    .i_arready(arready),
    .i_rdata  (rdata),
    .i_rresp  (rresp),
    .i_rlast  (rlast),
    .i_rvalid (rvalid),
    .i_rready (rready),
    .i_awaddr (awaddr),
    .i_awlen  (awlen),
    .i_awvalid(awvalid),
    .i_awready(awready),
    .i_wdata  (wdata),
    .i_wvalid (wvalid),
    .i_wready (wready),
    .i_bresp  (bresp),
    .i_bvalid (bvalid),
    .i_bready (bready)
);

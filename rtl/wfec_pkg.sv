`ifndef WFEC_KMAX
`define WFEC_KMAX 6144
`endif

package wfec_pkg;

  // sizes
  parameter int unsigned KMAX = `WFEC_KMAX;
  parameter int unsigned LANES = 4;
  parameter int unsigned MMAX = KMAX / LANES;
  parameter int unsigned WIN = 32;
  parameter int unsigned NWIN_MAX = (MMAX + WIN - 1) / WIN;
  parameter int unsigned WORD_ENTRIES = 8;
  parameter int unsigned LLR_WORDS = MMAX / WORD_ENTRIES;
  parameter int unsigned KMIN = 40;
  parameter int unsigned CC_KMAX = 512;
  parameter int unsigned CC_KMIN = 40;

  // widths
  parameter int unsigned K_W = 13;
  parameter int unsigned M_W = 11;
  parameter int unsigned ADDR_W = $clog2(MMAX);
  parameter int unsigned WADDR_W = $clog2(LLR_WORDS);
  parameter int unsigned NCB_W = 15;
  parameter int unsigned E_W = 16;
  parameter int unsigned LLR_W = 6;
  parameter int unsigned EXT_W = 7;
  parameter int unsigned SM_W = 10;
  parameter int unsigned PM_W = 11;
  parameter int unsigned APP_W = 12;
  parameter int unsigned TC_STATES = 8;
  parameter int unsigned CC_STATES = 256;
  parameter int unsigned CC_ACS = 64;
  parameter int unsigned HI_W = 5;
  parameter int unsigned CRC_MAX = 24;
  parameter int unsigned RAM_RD_LAT = 2;

  parameter logic signed [LLR_W-1:0] LLR_MAX = 6'sd31;
  parameter logic signed [EXT_W-1:0] EXT_MAX = 7'sd63;

  // bus
  parameter int unsigned AXI_AW = 32;
  parameter int unsigned AXI_DW = 64;
  parameter int unsigned AXI_SW = AXI_DW / 8;
  parameter int unsigned AXI_IDW = 4;
  parameter int unsigned AXI_MAX_BEATS = 16;
  parameter int unsigned AXI_MAX_RD = 4;
  parameter int unsigned AXI_MAX_WR = 2;
  parameter int unsigned APB_AW = 12;
  parameter int unsigned APB_DW = 32;
  parameter int unsigned BYTES_W = 16;

  // ring
  parameter int unsigned RING_MAX_LOG2 = 8;
  parameter int unsigned PTR_W = RING_MAX_LOG2 + 1;
  parameter int unsigned TAG_W = RING_MAX_LOG2;
  parameter int unsigned DESC_BYTES = 32;
  parameter int unsigned CPL_BYTES = 16;
  parameter int unsigned PREFETCH = 4;

  // units that take part in the execute and write-back steps
  parameter int unsigned EXEC_UNITS = 3;
  parameter int unsigned EXEC_ITER = 0;
  parameter int unsigned EXEC_VIT = 1;
  parameter int unsigned EXEC_ENC = 2;
  parameter int unsigned WB_UNITS = 3;
  parameter int unsigned WB_ITER = 0;
  parameter int unsigned WB_VIT = 1;
  parameter int unsigned WB_RATEDM = 2;


  parameter logic [31:0] ID_VALUE = 32'h5746_0100;

  // register offsets
  typedef enum logic [APB_AW-1:0] {
    REG_ID         = 12'h000,
    REG_STATUS     = 12'h004,
    REG_CTRL       = 12'h008,
    REG_DESC_BASE  = 12'h010,
    REG_CPL_BASE   = 12'h014,
    REG_RING_SIZE  = 12'h018,
    REG_DESC_TAIL  = 12'h020,
    REG_DESC_HEAD  = 12'h024,
    REG_CPL_HEAD   = 12'h028,
    REG_CPL_TAIL   = 12'h02C,
    REG_IRQ_STATUS = 12'h030,
    REG_IRQ_ENABLE = 12'h034,
    REG_WDOG_LIMIT = 12'h038,
    REG_ABORT      = 12'h03C,
    REG_ERR_INJECT = 12'h040,
    REG_FATAL_INFO = 12'h044,
    REG_FATAL_ADDR = 12'h048
  } reg_addr_e;

  parameter int unsigned IRQ_CPL = 0;
  parameter int unsigned IRQ_FATAL = 1;
  parameter int unsigned IRQ_ABORT_MISS = 2;

  typedef enum logic [2:0] {
    OP_TC_DEC = 3'd0,
    OP_CC_DEC = 3'd1,
    OP_TC_ENC = 3'd2,
    OP_CC_ENC = 3'd3
  } opcode_e;

  typedef enum logic [3:0] {
    ERR_NONE     = 4'd0,
    ERR_BUS      = 4'd1,
    ERR_PARITY   = 4'd2,
    ERR_ILLEGAL  = 4'd3,
    ERR_WATCHDOG = 4'd4,
    ERR_ABORT    = 4'd5
  } err_code_e;

  typedef enum logic [1:0] {
    CRC_NONE = 2'd0,
    CRC_16   = 2'd1,
    CRC_24   = 2'd2
  } crc_len_e;

  typedef enum logic [1:0] {
    HARQ_NONE    = 2'd0,
    HARQ_PARTIAL = 2'd1,
    HARQ_FULL    = 2'd2
  } harq_wr_e;

  typedef enum logic [3:0] {
    FATAL_NONE      = 4'd0,
    FATAL_CPL_WRITE = 4'd1,
    FATAL_BUS_HANG  = 4'd2
  } fatal_cause_e;

  // parity-protected RAM groups, also the ERR_INJECT selector
  typedef enum logic [3:0] {
    GRP_NONE     = 4'd0,
    GRP_LLR_SYS  = 4'd1,
    GRP_LLR_P1   = 4'd2,
    GRP_LLR_P2   = 4'd3,
    GRP_EXTR     = 4'd4,
    GRP_BOUNDARY = 4'd5,
    GRP_HARD     = 4'd6,
    GRP_SURVIVOR = 4'd7,
    GRP_DMA      = 4'd8,
    GRP_DMA_WR   = 4'd9,
    GRP_CPL      = 4'd10
  } ram_group_e;

  // error detail for bus errors
  typedef enum logic [3:0] {
    CLI_DESC    = 4'd0,
    CLI_LOAD    = 4'd1,
    CLI_HARQ_RD = 4'd2,
    CLI_CPL     = 4'd3,
    CLI_OUT     = 4'd4,
    CLI_HARQ_WR = 4'd5
  } dma_client_e;

  // descriptor field positions
  parameter int unsigned D0_OPCODE_LSB = 0;
  parameter int unsigned D0_HARQ_EN = 3;
  parameter int unsigned D0_ITER_LSB = 4;
  parameter int unsigned D0_POLY_LSB = 8;
  parameter int unsigned D1_K_LSB = 0;
  parameter int unsigned D1_E_LSB = 13;
  parameter int unsigned D1_CRC_LEN_LSB = 29;
  parameter int unsigned D1_STOP = 31;
  parameter int unsigned D2_RV_LSB = 0;
  parameter int unsigned D2_CC_RATE = 15;
  parameter int unsigned D2_P0_LSB = 16;
  parameter int unsigned D2_HARQ_FIRST = 29;
  parameter int unsigned D3_G0_LSB = 0;
  parameter int unsigned D3_G1_LSB = 9;
  parameter int unsigned D3_G2_LSB = 18;

  typedef logic [7:0][31:0] desc_t;

  // decoded job, formed at admission
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [PTR_W-1:0] slot;
    opcode_e opcode;
    err_code_e err;
    logic [7:0] err_detail;
    logic harq_en;
    logic harq_first;
    logic [3:0] max_iter;
    logic [CRC_MAX-1:0] crc_poly;
    crc_len_e crc_len;
    logic stop_on_crc;
    logic [K_W-1:0] k;
    logic [K_W-1:0] kn;
    logic [4:0] filler;
    logic [M_W-1:0] m;
    logic [NCB_W-1:0] ncb;
    logic [E_W-1:0] e;
    logic [NCB_W-1:0] rv_start;
    logic cc_rate;
    logic [8:0] g0;
    logic [8:0] g1;
    logic [8:0] g2;
    logic [K_W-1:0] p0;
    logic [3:0][K_W-1:0] q;
    logic [AXI_AW-1:0] src_addr;
    logic [AXI_AW-1:0] out_addr;
    logic [AXI_AW-1:0] harq_addr;
  } job_t;

  // what a stage reports when it ends
  typedef struct packed {
    err_code_e err;
    logic [7:0] err_detail;
    logic [HI_W-1:0] iters_used;
    logic crc_checked;
    logic crc_ok;
    logic tb_ok;
    harq_wr_e harq_wr;
  } stage_result_t;

  typedef struct packed {
    logic [31:0] reserved3;
    logic [31:0] cycles;
    logic [23:0] reserved1;
    logic [7:0] err_detail;
    logic phase;
    logic [4:0] reserved0b;
    logic [HI_W-1:0] iters_used;
    harq_wr_e harq_wr;
    logic tb_ok;
    logic crc_ok;
    logic crc_checked;
    err_code_e err;
    logic reserved0a;
    opcode_e opcode;
    logic [TAG_W-1:0] tag;
  } cpl_t;

  // DMA client requests and streams
  typedef struct packed {
    logic [AXI_AW-1:0]  addr;
    logic [BYTES_W-1:0] bytes;
  } dma_req_t;

  // err marks a word that must not be used, parity says that a read buffer found it corrupt
  typedef struct packed {
    logic [AXI_DW-1:0] data;
    logic last;
    logic err;
    logic parity;
    logic [1:0] resp;
  } dma_rd_beat_t;

  // turbo step passed into the SISO with its write-back tag
  typedef struct packed {
    logic [LANES-1:0][LLR_W-1:0] sys;
    logic [LANES-1:0][LLR_W-1:0] par;
    logic [LANES-1:0][EXT_W-1:0] apri;
  } siso_in_t;

  typedef struct packed {
    logic [ADDR_W-1:0] addr;
    logic [LANES-1:0][1:0] bank;
  } step_tag_t;

  typedef struct packed {
    logic [LANES-1:0][EXT_W-1:0] extr;
    logic [LANES-1:0] hard;
  } siso_out_t;

  typedef logic [TC_STATES-1:0][SM_W-1:0] tc_metrics_t;

  function automatic logic [K_W-1:0] native_size(input logic [K_W-1:0] k);
    logic [K_W-1:0] up16;
    up16 = (k + K_W'(15)) & ~K_W'(15);
    return mod7_is_zero(up16) ? up16 + K_W'(16) : up16;
  endfunction

  // octal digit sum folds the value below 64, then a compare chain
  function automatic logic mod7_is_zero(input logic [K_W-1:0] v);
    logic [5:0] fold1;
    logic [3:0] fold2;
    fold1 = 6'(v[2:0]) + 6'(v[5:3]) + 6'(v[8:6]) + 6'(v[11:9]) + 6'(v[12]);
    fold2 = 4'(fold1[2:0]) + 4'(fold1[5:3]);
    return (fold2 == 4'd0) || (fold2 == 4'd7) || (fold2 == 4'd14);
  endfunction

  function automatic logic [LLR_W-1:0] sat_add_llr(input logic [LLR_W-1:0] a,
                                                   input logic [LLR_W-1:0] b);
    logic signed [LLR_W:0] sum;
    sum = $signed({a[LLR_W-1], a}) + $signed({b[LLR_W-1], b});
    if (sum > $signed({1'b0, LLR_MAX})) return LLR_MAX;
    if (sum < -$signed({1'b0, LLR_MAX})) return -LLR_MAX;
    return sum[LLR_W-1:0];
  endfunction

  // one LLR RAM port: a word is 8 consecutive addresses of all four lanes,
  // entry lane * 8 + (address mod 8)
  parameter int unsigned LLR_ENTRIES = LANES * WORD_ENTRIES;
  parameter int unsigned LLR_RAMS = 3;
  parameter int unsigned RAM_SYS = 0;
  // the load port of the LLR buffer registers its request ahead of the RAMs, so its read data
  // appears one cycle later than that of the execute port
  parameter int unsigned LLR_PORT_RD_LAT = RAM_RD_LAT + 1;
  parameter int unsigned RAM_P1 = 1;
  parameter int unsigned RAM_P2 = 2;

  typedef struct packed {
    logic en;
    logic we;
    logic [WADDR_W-1:0] addr;
    logic [LLR_ENTRIES-1:0] wmask;
    logic [LLR_ENTRIES-1:0][LLR_W-1:0] wdata;
  } llr_req_t;

  typedef struct packed {
    logic [LLR_ENTRIES-1:0][LLR_W-1:0] rdata;
    logic [LLR_ENTRIES-1:0] rerr;
  } llr_rsp_t;

  typedef llr_req_t [LLR_RAMS-1:0] llr_port_req_t;

  // a load port request names one lane of a word, because every writer on the load side fills
  // entries of one lane at a time; the buffer spreads it over the word after its register
  typedef struct packed {
    logic en;
    logic we;
    logic [WADDR_W-1:0] addr;
    logic [1:0] lane;
    logic [WORD_ENTRIES-1:0] wmask;
    logic [WORD_ENTRIES-1:0][LLR_W-1:0] wdata;
  } llr_lane_req_t;

  typedef llr_lane_req_t [LLR_RAMS-1:0] llr_load_req_t;
  typedef llr_rsp_t [LLR_RAMS-1:0] llr_port_rsp_t;

  // unit state machines

  // rate matching output engine
  typedef enum logic [2:0] {
    OUT_IDLE,
    OUT_SPLIT,
    OUT_PLACE,
    OUT_RUN,
    OUT_WAIT,
    OUT_STOP
  } rdm_out_state_e;

  // admission
  typedef enum logic [2:0] {
    ADM_IDLE,
    ADM_NATIVE,
    ADM_SIZE,
    ADM_CHECK,
    ADM_INTERLEAVER,
    ADM_READY
  } adm_state_e;

  // rate de-matching load engine
  typedef enum logic [2:0] {
    RDM_IDLE,
    RDM_INIT,
    RDM_STREAM,
    RDM_FLUSH,
    RDM_DRAIN,
    RDM_STOP,
    RDM_RAW
  } rdm_state_e;

  // output write-back client
  typedef enum logic [2:0] {
    WB_IDLE,
    WB_REQ,
    WB_STREAM,
    WB_FLUSH,
    WB_WAIT,
    WB_DONE
  } wb_state_e;

  // turbo execute sequencer
  typedef enum logic [2:0] {
    IT_IDLE,
    IT_HI_START,
    IT_RUN,
    IT_HI_END,
    IT_CRC_WAIT,
    IT_DRAIN,
    IT_DONE
  } iter_state_e;

  // completion writer
  typedef enum logic [2:0] {
    CW_IDLE,
    CW_REQ,
    CW_LOW,
    CW_HIGH,
    CW_RESP
  } cpl_state_e;

  // viterbi execute sequencer
  typedef enum logic [2:0] {
    VIT_IDLE,
    VIT_PREP,
    VIT_RUN,
    VIT_SEARCH,
    VIT_TRACE,
    VIT_DONE
  } vit_state_e;

  // encoder
  typedef enum logic [3:0] {
    ENC_IDLE,
    ENC_MOD7,
    ENC_COPY,
    ENC_RUN1,
    ENC_CIRC,
    ENC_RUN2,
    ENC_SEED,
    ENC_CC_RUN,
    ENC_FINISH,
    ENC_DONE
  } enc_state_e;

  // crc pass
  typedef enum logic [2:0] {
    PASS_IDLE,
    PASS_WAIT,
    PASS_READ,
    PASS_DRAIN,
    PASS_MUL,
    PASS_CHECK
  } crc_pass_state_e;

endpackage

// sizes that the proofs reduce
`ifndef WFEC_DMD_CHANNELS
`define WFEC_DMD_CHANNELS 8
`endif
`ifndef WFEC_DMD_SBUF_DEPTH
`define WFEC_DMD_SBUF_DEPTH 512
`endif
`ifndef WFEC_DMD_RING_LOG2
`define WFEC_DMD_RING_LOG2 8
`endif
`ifndef WFEC_DMD_SEQ_W
`define WFEC_DMD_SEQ_W 16
`endif

package wfec_dmd_pkg;

  // channels and sample path
  parameter int unsigned CHANNELS = `WFEC_DMD_CHANNELS;
  parameter int unsigned CH_W = $clog2(CHANNELS);
  parameter int unsigned SMP_W = 12;
  parameter int unsigned IQ_W = 16;
  parameter int unsigned NCO_W = 32;
  parameter int unsigned R_MIN = 4;
  parameter int unsigned R_MAX = 256;
  parameter int unsigned R_W = 9;
  parameter int unsigned GAIN_W = 16;
  parameter int unsigned LOAD_FRAC = 24;
  parameter int unsigned LOAD_W = LOAD_FRAC + 1;
  parameter int unsigned TB_W = 48;
  parameter int unsigned TIME_W = 32;

  // matched filter
  parameter int unsigned MF_TAPS = 32;
  parameter int unsigned MF_COEFS = MF_TAPS / 2;
  parameter int unsigned COEF_W = 16;
  parameter int unsigned COEF_SETS = 4;
  parameter int unsigned CSET_W = $clog2(COEF_SETS);

  // sample buffer, four samples a word
  parameter int unsigned SBUF_DEPTH = `WFEC_DMD_SBUF_DEPTH;
  parameter int unsigned SBUF_GROUP = 4;
  parameter int unsigned SBUF_WORDS = SBUF_DEPTH / SBUF_GROUP;
  parameter int unsigned SBUF_WADDR_W = $clog2(SBUF_WORDS);
  parameter int unsigned SIDX_W = 32;

  // symbol store
  parameter int unsigned SSTORE_DEPTH = 512;
  parameter int unsigned SSTORE_AW = $clog2(SSTORE_DEPTH);
  parameter int unsigned SYM_W = 16;

  // burst limits
  parameter int unsigned UW_SLOTS = 4;
  parameter int unsigned UW_IDX_W = $clog2(UW_SLOTS);
  parameter int unsigned UW_MAX = 64;
  parameter int unsigned UW_LEN_W = 7;
  parameter int unsigned W_MAX = 8;
  parameter int unsigned W_W = 4;
  parameter int unsigned CAND_MAX = 4 * W_MAX + 1;
  parameter int unsigned NDATA_MIN = 64;
  parameter int unsigned NDATA_MAX = 9216;
  parameter int unsigned NDATA_W = 14;
  parameter int unsigned PL_MAX = 16;
  parameter int unsigned PL_W = 5;
  parameter int unsigned PP_MIN = 16;
  parameter int unsigned PP_MAX = 1024;
  parameter int unsigned PP_W = 11;
  parameter int unsigned NSYM_W = 15;
  parameter int unsigned LLR_W = 6;
  parameter logic signed [LLR_W-1:0] LLR_MAX = 6'sd31;
  parameter int unsigned LLR_BYTES_W = 15;

  // bus
  parameter int unsigned AXI_AW = 32;
  parameter int unsigned AXI_DW = 64;
  parameter int unsigned AXI_SW = AXI_DW / 8;
  parameter int unsigned AXI_IDW = 4;
  parameter int unsigned AXI_MAX_BEATS = 16;
  parameter int unsigned AXI_MAX_RD = 2;
  parameter int unsigned AXI_MAX_WR = 2;
  parameter int unsigned APB_AW = 12;
  parameter int unsigned APB_DW = 32;

  // rings
  parameter int unsigned RING_MAX_LOG2 = `WFEC_DMD_RING_LOG2;
  parameter int unsigned PTR_W = RING_MAX_LOG2 + 1;
  // a burst's tag is its descriptor number, whose low bits are the ring index
  parameter int unsigned TAG_W = `WFEC_DMD_SEQ_W;
  parameter int unsigned DESC_BYTES = 32;
  parameter int unsigned RPT_BYTES = 32;
  parameter int unsigned PREFETCH = 4;

  parameter logic [31:0] ID_VALUE = 32'h5744_0100;

  // register offsets, per-channel registers at REG_CH_BASE + 16 * channel
  typedef enum logic [APB_AW-1:0] {
    REG_ID            = 12'h000,
    REG_STATUS        = 12'h004,
    REG_CTRL          = 12'h008,
    REG_DESC_BASE     = 12'h010,
    REG_RPT_BASE      = 12'h014,
    REG_RING_SIZE     = 12'h018,
    REG_DESC_TAIL     = 12'h020,
    REG_DESC_HEAD     = 12'h024,
    REG_RPT_HEAD      = 12'h028,
    REG_RPT_TAIL      = 12'h02C,
    REG_IRQ_STATUS    = 12'h030,
    REG_IRQ_ENABLE    = 12'h034,
    REG_WDOG_LIMIT    = 12'h038,
    REG_ABORT         = 12'h03C,
    REG_ERR_INJECT    = 12'h040,
    REG_FATAL_INFO    = 12'h044,
    REG_FATAL_ADDR    = 12'h048,
    REG_TIME_LO       = 12'h050,
    REG_TIME_HI       = 12'h054,
    REG_CH_ENABLE     = 12'h058,
    REG_THRESHOLD     = 12'h05C,
    REG_LOOP_GAIN     = 12'h060,
    REG_LATE_COUNT    = 12'h064,
    REG_MISSED_COUNT  = 12'h068,
    REG_OVERRUN_COUNT = 12'h06C
  } reg_addr_e;

  parameter logic [APB_AW-1:0] REG_CH_BASE = 12'h100;
  parameter logic [APB_AW-1:0] REG_CH_STRIDE = 12'h010;
  parameter logic [APB_AW-1:0] CH_R_OFFSET = 12'h000;
  parameter logic [APB_AW-1:0] CH_GAIN_OFFSET = 12'h004;
  parameter logic [APB_AW-1:0] CH_CSET_OFFSET = 12'h008;
  parameter logic [APB_AW-1:0] CH_NCO_OFFSET = 12'h00C;

  // coefficient sets, two coefficients a word; uw table, 32 symbols a word
  parameter logic [APB_AW-1:0] REG_COEF_BASE = 12'h200;
  parameter int unsigned COEF_WORDS = COEF_SETS * MF_COEFS / 2;
  parameter logic [APB_AW-1:0] REG_UW_BASE = 12'h300;
  parameter int unsigned UW_WORDS_PER_SLOT = UW_MAX * 2 / 32;
  parameter int unsigned UW_WORDS = UW_SLOTS * UW_WORDS_PER_SLOT;

  parameter int unsigned IRQ_RPT = 0;
  parameter int unsigned IRQ_FATAL = 1;
  parameter int unsigned IRQ_ABORT_MISS = 2;
  parameter int unsigned IRQ_LOAD = 3;

  // report status, the engine's codes where the meaning is the same
  typedef enum logic [3:0] {
    ST_OK       = 4'd0,
    ST_BUS      = 4'd1,
    ST_PARITY   = 4'd2,
    ST_ILLEGAL  = 4'd3,
    ST_WATCHDOG = 4'd4,
    ST_ABORT    = 4'd5,
    ST_NO_UW    = 4'd6,
    ST_LATE     = 4'd7,
    ST_OVERRUN  = 4'd8
  } dmd_status_e;

  typedef enum logic [3:0] {
    FATAL_NONE      = 4'd0,
    FATAL_RPT_WRITE = 4'd1
  } dmd_fatal_e;

  // parity-protected stores, also the ERR_INJECT selector
  typedef enum logic [3:0] {
    GRP_NONE   = 4'd0,
    GRP_MF     = 4'd1,
    GRP_SBUF   = 4'd2,
    GRP_SSTORE = 4'd3,
    GRP_OUT    = 4'd4,
    GRP_DMA_RD = 4'd5,
    GRP_RPT    = 4'd6
  } dmd_group_e;

  // uw length codes
  typedef enum logic [1:0] {
    UW_32 = 2'd0,
    UW_48 = 2'd1,
    UW_64 = 2'd2
  } uw_len_e;

  // descriptor field positions
  parameter int unsigned D0_CH_LSB = 0;
  parameter int unsigned D0_W_LSB = 4;
  parameter int unsigned D0_UW_IDX_LSB = 8;
  parameter int unsigned D0_UW_LEN_LSB = 10;
  parameter int unsigned D0_PL_LSB = 12;
  parameter int unsigned D0_PP_LSB = 17;
  parameter int unsigned D0_GAIN_FIXED = 28;
  parameter int unsigned D2_NDATA_LSB = 0;
  parameter int unsigned D2_GAIN_LSB = 16;

  typedef logic [7:0][31:0] desc_t;
  typedef logic [7:0][31:0] rpt_words_t;

  // samples between the front-end units
  typedef struct packed {
    logic [CH_W-1:0] ch;
    logic signed [IQ_W-1:0] i;
    logic signed [IQ_W-1:0] q;
  } dmd_smp_t;

  typedef struct packed {
    logic [CH_W-1:0] ch;
    logic signed [IQ_W-1:0] i;
    logic signed [IQ_W-1:0] q;
    logic err;
  } dmd_mf_smp_t;

  // one sample buffer word
  typedef struct packed {
    logic signed [IQ_W-1:0] i;
    logic signed [IQ_W-1:0] q;
  } dmd_iq_t;

  typedef struct packed {
    dmd_iq_t [SBUF_GROUP-1:0] smp;
    logic [SBUF_GROUP-1:0] err;
  } dmd_sbuf_word_t;

  typedef struct packed {
    logic [CH_W-1:0]   ch;
    logic [SIDX_W-1:0] idx;
  } dmd_sbuf_rd_t;

  // burst as decoded by the controller
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [CH_W-1:0] ch;
    logic [W_W-1:0] w;
    logic [UW_IDX_W-1:0] uw_idx;
    logic [UW_LEN_W-1:0] uw_len;
    logic [PL_W-1:0] pl;
    logic [PP_W-1:0] pp;
    logic [NDATA_W-1:0] ndata;
    logic gain_fixed;
    logic [GAIN_W-1:0] gain;
    logic [AXI_AW-1:0] out_addr;
    logic [SIDX_W-1:0] nominal;
    logic [SIDX_W-1:0] span_start;
    logic [SIDX_W-1:0] span_end;
    logic [TIME_W-1:0] deadline;
  } dmd_burst_t;

  // acquisition result, widths as in the report
  typedef struct packed {
    logic found;
    logic err;
    logic [SIDX_W-1:0] start;
    logic [5:0] frac;
    logic signed [15:0] offset;
    logic signed [15:0] freq;
    logic signed [15:0] phase;
    logic [15:0] amp;
    logic [15:0] esn0;
    logic [GAIN_W-1:0] gain;
    logic [31:0] metric;
    logic [31:0] thr_prod;
  } dmd_acq_result_t;

  // timing-corrected symbol into the carrier unit
  typedef struct packed {
    logic [CH_W-1:0] ch;
    logic signed [SYM_W-1:0] i;
    logic signed [SYM_W-1:0] q;
    logic err;
  } dmd_sym_t;

  // derotated data symbol into the demapper
  typedef struct packed {
    logic [CH_W-1:0] ch;
    logic signed [SYM_W-1:0] i;
    logic signed [SYM_W-1:0] q;
    logic last;
    logic err;
  } dmd_dsym_t;

  // dma clients
  typedef struct packed {
    logic [AXI_AW-1:0] addr;
    logic [4:0] beats;
  } dmd_rd_req_t;

  typedef struct packed {
    logic [AXI_AW-1:0] addr;
    logic [4:0] beats;
    logic [CH_W-1:0] ch;
    logic [3:0] pad_bytes;
    logic last;
  } dmd_wr_req_t;

  typedef struct packed {
    logic [AXI_DW-1:0] data;
    logic err;
  } dmd_wr_beat_t;

  typedef struct packed {
    logic [CH_W-1:0] ch;
    logic [4:0] beats;
    logic [3:0] pad_bytes;
    logic err;
    logic final_burst;
  } dmd_wr_resp_t;

  // wfec_dmd_trk
  parameter int unsigned TRK_FRAC_W = 24;
  parameter int unsigned TRK_POS_W = SIDX_W + TRK_FRAC_W;
  parameter int unsigned TRK_PHASE_W = 6;
  parameter int unsigned TRK_PHASES = 1 << TRK_PHASE_W;
  parameter int unsigned TRK_TAPS = 4;
  parameter int unsigned TRK_COEF_W = 16;
  parameter int unsigned TRK_COEF_FRAC = 14;
  parameter int unsigned TRK_LEAD = 2;
  parameter int unsigned TRK_WINDOW = 2 * TRK_LEAD + 1;
  parameter int unsigned TRK_REACH = SBUF_DEPTH - SBUF_GROUP;
  parameter int unsigned TRK_ERR_W = 34;
  parameter int unsigned TRK_PROP_W = 20;
  parameter int unsigned TRK_RATE_W = 16;
  parameter int unsigned TRK_SHIFT_W = 6;
  parameter int unsigned TRK_SHIFT_OFF = 34;
  parameter int unsigned LOOP_GAIN_KP_LSB = 0;
  parameter int unsigned LOOP_GAIN_KI_LSB = 8;
  parameter int unsigned TRK_TAG_DEPTH = 4;
  parameter int unsigned TRK_LANE_W = $clog2(SBUF_GROUP);
  parameter int unsigned TRK_WORD_W = SIDX_W - TRK_LANE_W;
  parameter int unsigned TRK_AHEAD = 3;
  parameter int unsigned TRK_CACHE_WORDS = 4;

  typedef logic signed [TRK_COEF_W-1:0] trk_coef_t;

  typedef enum logic [2:0] {
    TRK_IDLE  = 3'd0,
    TRK_SPAN  = 3'd1,
    TRK_REQ   = 3'd2,
    TRK_ACQ   = 3'd3,
    TRK_TRACK = 3'd4
  } trk_state_e;

  typedef struct packed {
    logic [CH_W-1:0] ch;
    logic [TRK_LANE_W-1:0] lane;
    logic [TRK_PHASE_W-1:0] phase;
    logic first;
  } trk_ctx_t;

  // wfec_dmd_ctrl
  parameter int unsigned SPAN_LEAD = 2;
  parameter int unsigned SPAN_LAG = 2;
  parameter int unsigned GROUPS = 7;
  parameter int unsigned RPT_QUEUE = PREFETCH + 2 * CHANNELS;
  parameter int unsigned D1_START_LSB = 0;
  parameter int unsigned D3_ADDR_LSB = 0;
  parameter int unsigned CHECK_W = 4;
  parameter int unsigned WDOG_W = 32;
  parameter int unsigned LLR_OUT_W = 5;
  parameter int unsigned THRESHOLD_W = 16;

  typedef enum logic [2:0] {
    SLOT_FREE    = 3'd0,
    SLOT_PENDING = 3'd1,
    SLOT_RUN     = 3'd2,
    SLOT_WRITE   = 3'd3,
    SLOT_DONE    = 3'd4
  } dmd_slot_e;

  // report fields before the phase bit is added
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [CH_W-1:0] ch;
    dmd_status_e status;
    logic [7:0] detail;
    logic [31:0] metric;
    logic [31:0] thr_prod;
    logic signed [15:0] offset;
    logic signed [15:0] freq;
    logic signed [15:0] phase;
    logic [15:0] amp;
    logic [15:0] esn0;
    logic signed [15:0] rate;
    logic [LLR_BYTES_W-1:0] llr_bytes;
    logic [GAIN_W-1:0] gain;
  } dmd_rpt_t;

  // time of sample 0 of a channel before its enable time, floor(31 * R / 2) + 2
  function automatic logic [TB_W-1:0] sample0_lead(input logic [R_W-1:0] r);
    logic [R_W+4:0] times31;
    times31 = {r, 5'd0} - {5'd0, r};
    return TB_W'(times31 >> 1) + TB_W'(2);
  endfunction

  // wfec_dmd_acq
  parameter int unsigned THR_W = 16;
  parameter int unsigned ACQ_SEG = 16;
  parameter int unsigned ACQ_SEGS = UW_MAX / ACQ_SEG;
  parameter int unsigned ACQ_SEG_W = $clog2(ACQ_SEGS);
  parameter int unsigned ACQ_K_W = $clog2(CAND_MAX + 2);
  parameter int unsigned ACQ_PAIRS_W = $clog2(2 * W_MAX + UW_MAX + 2);
  parameter int unsigned ACQ_TERM_W = IQ_W + 2;
  parameter int unsigned ACQ_PART_W = ACQ_TERM_W + 2;
  parameter int unsigned ACQ_SUM_W = ACQ_TERM_W + 4;
  parameter int unsigned ACQ_ROUND = 6;
  parameter int unsigned ACQ_T_W = 16;
  parameter int unsigned ACQ_SQ_W = 2 * ACQ_T_W - 2;
  parameter int unsigned ACQ_METRIC_W = 32;
  parameter int unsigned ACQ_SPOW_SHIFT = 8;
  parameter int unsigned ACQ_SPOW_W = 2 * IQ_W - ACQ_SPOW_SHIFT;
  parameter int unsigned ACQ_POW_W = ACQ_SPOW_W + $clog2(UW_MAX);
  parameter int unsigned ACQ_THR_SHIFT = 12;
  parameter int unsigned ACQ_FIFO_DEPTH = 8;
  parameter int unsigned ACQ_CYCLES_MAX = 384;
  parameter int unsigned FRAC_MAX = 16;
  parameter int unsigned CORDIC_STEPS = 16;
  parameter int unsigned CORDIC_STEP_W = $clog2(CORDIC_STEPS);
  parameter int unsigned CORDIC_W = 20;
  parameter int unsigned CORDIC_IN_W = 16;
  parameter int unsigned ANGLE_W = 20;
  parameter int unsigned ANGLE_OUT_W = 16;

  typedef struct packed {
    logic signed [ACQ_T_W-1:0] re;
    logic signed [ACQ_T_W-1:0] im;
  } dmd_acq_seg_t;

  // wfec_dmd_ddc
  parameter int unsigned NCO_TABLE_BITS = 10;
  parameter int unsigned NCO_QUARTER = 2 ** (NCO_TABLE_BITS - 2);
  parameter int unsigned NCO_QUARTER_W = NCO_TABLE_BITS - 2;
  parameter int unsigned SINE_W = 16;
  parameter int unsigned MIX_W = 16;
  parameter int unsigned MIX_SHIFT = 12;
  parameter int unsigned CIC_STAGES = 4;
  parameter int unsigned CIC_W = 48;
  parameter int unsigned GAIN_SHIFT_W = 5;
  parameter int unsigned GAIN_MANT_W = 11;
  parameter int unsigned GAIN_FRAC = 10;
  parameter int unsigned GAIN_V_W = 24;
  parameter int unsigned DDC_QUEUE_DEPTH = CHANNELS;
  parameter logic [LOAD_W-1:0] LOAD_ONE = LOAD_W'(1) << LOAD_FRAC;

  // wfec_dmd_mf
  parameter int unsigned MF_PAIRS = MF_TAPS / 2;
  parameter int unsigned MF_PAIR_AW = $clog2(MF_PAIRS);
  parameter int unsigned COEF_FRAC = 15;
  parameter int unsigned MF_SUM_W = IQ_W + 1;
  parameter int unsigned MF_PROD_W = MF_SUM_W + COEF_W;
  parameter int unsigned MF_ACC_W = MF_PROD_W + $clog2(MF_COEFS);
  parameter int unsigned MF_QUEUE_DEPTH = 5;

  // wfec_dmd_sbuf
  parameter int unsigned SBUF_LANE_W = $clog2(SBUF_GROUP);
  parameter int unsigned SBUF_RD_LATENCY = 3;

  // wfec_dmd_car and wfec_dmd_demap
  parameter int unsigned CAR_SUM_W = 22;
  parameter int unsigned CAR_TERM_W = 18;
  parameter int unsigned CAR_ANG_W = 16;
  parameter int unsigned CAR_PH_W = 20;
  parameter int unsigned CAR_WB_W = 32;
  parameter int unsigned CAR_FREQ_W = 29;
  parameter int unsigned CAR_ACC_W = 28;
  parameter int unsigned CAR_POS_W = 17;
  parameter int unsigned CAR_BLK_W = 10;
  parameter int unsigned CAR_N_CAP = 32;
  parameter int unsigned CAR_PAIR_W = 46;
  parameter int unsigned CAR_RS_W = 20;
  parameter int unsigned CAR_TAB_W = 10;
  parameter int unsigned CAR_TRIG_W = 16;
  parameter int unsigned CAR_QUEUE = 2;
  parameter int unsigned CAR_SEG = 16;
  parameter int unsigned OUT_WORDS = 32;
  parameter int unsigned OUT_SLOT_W = $clog2(OUT_WORDS);
  parameter int unsigned OUT_REQS = 16;

  typedef enum logic [1:0] {
    CAR_UW    = 2'd0,
    CAR_DATA  = 2'd1,
    CAR_PILOT = 2'd2
  } car_kind_e;

  // burst figures as the carrier unit latches them
  typedef struct packed {
    logic [UW_IDX_W-1:0] uw_idx;
    logic [UW_LEN_W-1:0] uw_len;
    logic [PL_W-1:0] pl;
    logic [PP_W-1:0] pp;
    logic [PP_W:0] spacing;
    logic [NDATA_W-1:0] ndata;
    logic [1:0] ahead;
    logic no_pilots;
  } car_par_t;

  // one phase point for the fit
  typedef struct packed {
    logic [CH_W-1:0] ch;
    logic epoch;
    logic pilot;
    logic [1:0] seg;
    logic seg_last;
    logic [CAR_BLK_W-1:0] blk;
    logic blk_last;
    logic signed [CAR_SUM_W-1:0] re;
    logic signed [CAR_SUM_W-1:0] im;
    logic err;
  } car_point_t;

  // derotation state of one or more data groups
  typedef struct packed {
    logic [CAR_PH_W-1:0] th;
    logic signed [CAR_FREQ_W-1:0] freq;
    logic [CAR_POS_W-1:0] centre;
    logic err;
    logic final_state;
  } car_state_t;

endpackage

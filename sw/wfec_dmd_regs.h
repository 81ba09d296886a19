#ifndef WFEC_DMD_REGS_H
#define WFEC_DMD_REGS_H

#include <stdint.h>

/* register offsets */
#define WFEC_DMD_ID             0x000u
#define WFEC_DMD_STATUS         0x004u
#define WFEC_DMD_CTRL           0x008u
#define WFEC_DMD_DESC_BASE      0x010u
#define WFEC_DMD_RPT_BASE       0x014u
#define WFEC_DMD_RING_SIZE      0x018u
#define WFEC_DMD_DESC_TAIL      0x020u
#define WFEC_DMD_DESC_HEAD      0x024u
#define WFEC_DMD_RPT_HEAD       0x028u
#define WFEC_DMD_RPT_TAIL       0x02Cu
#define WFEC_DMD_IRQ_STATUS     0x030u
#define WFEC_DMD_IRQ_ENABLE     0x034u
#define WFEC_DMD_WDOG_LIMIT     0x038u
#define WFEC_DMD_ABORT          0x03Cu  /* descriptor number, as in a report's seq */
#define WFEC_DMD_ERR_INJECT     0x040u
#define WFEC_DMD_FATAL_INFO     0x044u
#define WFEC_DMD_FATAL_ADDR     0x048u
#define WFEC_DMD_TIME_LO        0x050u
#define WFEC_DMD_TIME_HI        0x054u
#define WFEC_DMD_CH_ENABLE      0x058u
#define WFEC_DMD_THRESHOLD      0x05Cu
#define WFEC_DMD_LOOP_GAIN      0x060u
#define WFEC_DMD_LATE_COUNT     0x064u
#define WFEC_DMD_MISSED_COUNT   0x068u
#define WFEC_DMD_OVERRUN_COUNT  0x06Cu

#define WFEC_DMD_ID_VALUE       0x57440100u

/* per-channel registers */
#define WFEC_DMD_CHANNELS       8u
#define WFEC_DMD_CH_R(c)        (0x100u + 16u * (uint32_t)(c))
#define WFEC_DMD_CH_GAIN(c)     (0x104u + 16u * (uint32_t)(c))
#define WFEC_DMD_CH_CSET(c)     (0x108u + 16u * (uint32_t)(c))
#define WFEC_DMD_CH_NCO(c)      (0x10Cu + 16u * (uint32_t)(c))
#define WFEC_DMD_R_MIN          4u
#define WFEC_DMD_R_MAX          256u

/* coefficient sets, two coefficients a word, eight words a set */
#define WFEC_DMD_COEF(set, k)   (0x200u + 32u * (uint32_t)(set) + 4u * ((uint32_t)(k) >> 1))
#define WFEC_DMD_COEF_SETS      4u
#define WFEC_DMD_COEFS          16u

/* uw table, sixteen symbols a word as {b1, b0} pairs, four words a slot */
#define WFEC_DMD_UW(slot, k)    (0x300u + 16u * (uint32_t)(slot) + 4u * (uint32_t)(k))
#define WFEC_DMD_UW_SLOTS       4u

/* STATUS */
#define WFEC_DMD_STATUS_ENABLED       (1u << 0)
#define WFEC_DMD_STATUS_BUSY          (1u << 1)
#define WFEC_DMD_STATUS_HALTED        (1u << 2)
#define WFEC_DMD_STATUS_INFLIGHT(v)   (((v) >> 8) & 0x1FFu)

/* CTRL */
#define WFEC_DMD_CTRL_ENABLE          (1u << 0)

/* IRQ_STATUS and IRQ_ENABLE */
#define WFEC_DMD_IRQ_RPT              (1u << 0)
#define WFEC_DMD_IRQ_FATAL            (1u << 1)
#define WFEC_DMD_IRQ_ABORT_MISS       (1u << 2)
#define WFEC_DMD_IRQ_LOAD             (1u << 3)

/* FATAL_INFO */
#define WFEC_DMD_FATAL_CAUSE(v)       ((v) & 0xFu)
#define WFEC_DMD_FATAL_RPT_TAIL(v)    (((v) >> 8) & 0x1FFu)
#define WFEC_DMD_FATAL_DESC_HEAD(v)   (((v) >> 20) & 0x1FFu)
#define WFEC_DMD_FATAL_RPT_WRITE      1u

/* ERR_INJECT groups */
#define WFEC_DMD_GRP_MF               1u
#define WFEC_DMD_GRP_SBUF             2u
#define WFEC_DMD_GRP_SSTORE           3u
#define WFEC_DMD_GRP_OUT              4u
#define WFEC_DMD_GRP_DMA_RD           5u
#define WFEC_DMD_GRP_RPT              6u

/* report status */
#define WFEC_DMD_ST_OK                0u
#define WFEC_DMD_ST_BUS               1u
#define WFEC_DMD_ST_PARITY            2u
#define WFEC_DMD_ST_ILLEGAL           3u
#define WFEC_DMD_ST_WATCHDOG          4u
#define WFEC_DMD_ST_ABORT             5u
#define WFEC_DMD_ST_NO_UW             6u
#define WFEC_DMD_ST_LATE              7u
#define WFEC_DMD_ST_OVERRUN           8u

/* uw length codes */
#define WFEC_DMD_UW_32                0u
#define WFEC_DMD_UW_48                1u
#define WFEC_DMD_UW_64                2u

/* descriptor, eight little-endian words, words 4 to 7 zero */
typedef struct {
  uint32_t word[8];
} wfec_dmd_desc_t;

#define WFEC_DMD_D0(ch, w, uw_index, uw_length, pl, pp, gain_fixed) \
  (((uint32_t)(ch) & 0x7u) | (((uint32_t)(w) & 0xFu) << 4) | \
   (((uint32_t)(uw_index) & 3u) << 8) | (((uint32_t)(uw_length) & 3u) << 10) | \
   (((uint32_t)(pl) & 0x1Fu) << 12) | (((uint32_t)(pp) & 0x7FFu) << 17) | \
   (((uint32_t)(gain_fixed) & 1u) << 28))
#define WFEC_DMD_D2(n, gain) \
  (((uint32_t)(n) & 0x3FFFu) | (((uint32_t)(gain) & 0xFFFFu) << 16))

/* report, eight little-endian words */
typedef struct {
  uint32_t word[8];
} wfec_dmd_rpt_t;

#define WFEC_DMD_RPT_INDEX(w0)        ((w0) & 0xFFu)
#define WFEC_DMD_RPT_CHANNEL(w0)      (((w0) >> 8) & 0x7u)
#define WFEC_DMD_RPT_STATUS(w0)       (((w0) >> 12) & 0xFu)
#define WFEC_DMD_RPT_DETAIL(w0)       (((w0) >> 16) & 0xFFu)
#define WFEC_DMD_RPT_PHASE(w0)        (((w0) >> 31) & 1u)
#define WFEC_DMD_RPT_OFFSET(w3)       ((int16_t)((w3) & 0xFFFFu))
#define WFEC_DMD_RPT_FREQ(w3)         ((int16_t)((w3) >> 16))
#define WFEC_DMD_RPT_PHASE_EST(w4)    ((int16_t)((w4) & 0xFFFFu))
#define WFEC_DMD_RPT_AMPLITUDE(w4)    ((w4) >> 16)
#define WFEC_DMD_RPT_ESN0(w5)         ((w5) & 0xFFFFu)
#define WFEC_DMD_RPT_RATE(w5)         ((int16_t)((w5) >> 16))
#define WFEC_DMD_RPT_LLR_BYTES(w6)    ((w6) & 0x7FFFu)
#define WFEC_DMD_RPT_SEQ(w6)          ((w6) >> 16)
#define WFEC_DMD_RPT_GAIN(w7)         ((w7) & 0xFFFFu)

#endif

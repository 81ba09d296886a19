#ifndef WFEC_REGS_H
#define WFEC_REGS_H

#include <stdint.h>

/* register offsets */
#define WFEC_ID          0x000u
#define WFEC_STATUS      0x004u
#define WFEC_CTRL        0x008u
#define WFEC_DESC_BASE   0x010u
#define WFEC_CPL_BASE    0x014u
#define WFEC_RING_SIZE   0x018u
#define WFEC_DESC_TAIL   0x020u
#define WFEC_DESC_HEAD   0x024u
#define WFEC_CPL_HEAD    0x028u
#define WFEC_CPL_TAIL    0x02Cu
#define WFEC_IRQ_STATUS  0x030u
#define WFEC_IRQ_ENABLE  0x034u
#define WFEC_WDOG_LIMIT  0x038u
#define WFEC_ABORT       0x03Cu
#define WFEC_ERR_INJECT  0x040u
#define WFEC_FATAL_INFO  0x044u
#define WFEC_FATAL_ADDR  0x048u

#define WFEC_ID_VALUE    0x57460100u

/* STATUS */
#define WFEC_STATUS_ENABLED        (1u << 0)
#define WFEC_STATUS_BUSY           (1u << 1)
#define WFEC_STATUS_HALTED         (1u << 2)
#define WFEC_STATUS_INFLIGHT(v)    (((v) >> 8) & 0x1FFu)

/* CTRL */
#define WFEC_CTRL_ENABLE           (1u << 0)

/* IRQ_STATUS and IRQ_ENABLE */
#define WFEC_IRQ_CPL               (1u << 0)
#define WFEC_IRQ_FATAL             (1u << 1)
#define WFEC_IRQ_ABORT_MISS        (1u << 2)

/* FATAL_INFO */
#define WFEC_FATAL_CAUSE(v)        ((v) & 0xFu)
#define WFEC_FATAL_PTR(v)          (((v) >> 8) & 0x1FFu)
#define WFEC_FATAL_CPL_WRITE       1u
#define WFEC_FATAL_BUS_HANG        2u

/* ERR_INJECT groups */
#define WFEC_GRP_LLR_SYS           1u
#define WFEC_GRP_LLR_P1            2u
#define WFEC_GRP_LLR_P2            3u
#define WFEC_GRP_EXTRINSIC         4u
#define WFEC_GRP_BOUNDARY          5u
#define WFEC_GRP_HARD              6u
#define WFEC_GRP_SURVIVOR          7u
#define WFEC_GRP_DMA               8u
#define WFEC_GRP_DMA_WR            9u
#define WFEC_GRP_CPL              10u

/* opcodes */
#define WFEC_OP_TC_DEC             0u
#define WFEC_OP_CC_DEC             1u
#define WFEC_OP_TC_ENC             2u
#define WFEC_OP_CC_ENC             3u

/* completion error codes */
#define WFEC_ERR_NONE              0u
#define WFEC_ERR_BUS               1u
#define WFEC_ERR_PARITY            2u
#define WFEC_ERR_ILLEGAL           3u
#define WFEC_ERR_WATCHDOG          4u
#define WFEC_ERR_ABORT             5u

/* CRC length field */
#define WFEC_CRC_NONE              0u
#define WFEC_CRC_16                1u
#define WFEC_CRC_24                2u

/* descriptor, eight little-endian words */
typedef struct {
  uint32_t word[8];
} wfec_desc_t;

#define WFEC_D0(op, harq_en, iters, crc_poly) \
  (((uint32_t)(op) & 0x7u) | (((uint32_t)(harq_en) & 1u) << 3) | \
   (((uint32_t)(iters) & 0xFu) << 4) | (((uint32_t)(crc_poly) & 0xFFFFFFu) << 8))
#define WFEC_D1(k, e, crc_len, stop) \
  (((uint32_t)(k) & 0x1FFFu) | (((uint32_t)(e) & 0xFFFFu) << 13) | \
   (((uint32_t)(crc_len) & 3u) << 29) | (((uint32_t)(stop) & 1u) << 31))
#define WFEC_D2(rv_start, cc_rate, p0, harq_first) \
  (((uint32_t)(rv_start) & 0x7FFFu) | (((uint32_t)(cc_rate) & 1u) << 15) | \
   (((uint32_t)(p0) & 0x1FFFu) << 16) | (((uint32_t)(harq_first) & 1u) << 29))
#define WFEC_D_PAIR(lo, hi) \
  (((uint32_t)(lo) & 0x1FFFu) | (((uint32_t)(hi) & 0x1FFFu) << 16))
#define WFEC_D3_GENS(g0, g1, g2) \
  (((uint32_t)(g0) & 0x1FFu) | (((uint32_t)(g1) & 0x1FFu) << 9) | \
   (((uint32_t)(g2) & 0x1FFu) << 18))

/* completion record, four little-endian words */
typedef struct {
  uint32_t word[4];
} wfec_cpl_t;

#define WFEC_CPL_INDEX(w0)         ((w0) & 0xFFu)
#define WFEC_CPL_OPCODE(w0)        (((w0) >> 8) & 0x7u)
#define WFEC_CPL_ERR(w0)           (((w0) >> 12) & 0xFu)
#define WFEC_CPL_CRC_CHECKED(w0)   (((w0) >> 16) & 1u)
#define WFEC_CPL_CRC_OK(w0)        (((w0) >> 17) & 1u)
#define WFEC_CPL_TB_OK(w0)         (((w0) >> 18) & 1u)
#define WFEC_CPL_HARQ_WRITTEN(w0)  (((w0) >> 19) & 3u)
#define WFEC_CPL_ITERS(w0)         (((w0) >> 21) & 0x1Fu)
#define WFEC_CPL_PHASE(w0)         (((w0) >> 31) & 1u)
#define WFEC_CPL_DETAIL(w1)        ((w1) & 0xFFu)

#endif

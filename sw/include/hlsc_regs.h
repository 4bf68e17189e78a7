/* Register map of the Henrietta-LSC lockstep and rollback subsystem. */
#ifndef HLSC_REGS_H
#define HLSC_REGS_H

#include <stdint.h>

/* OFFSETS */
#define HLSC_ID              0x000u
#define HLSC_CTRL            0x004u
#define HLSC_LATENCY         0x008u
#define HLSC_STATUS          0x00Cu
#define HLSC_IRQ_STATUS      0x010u
#define HLSC_IRQ_ENABLE      0x014u
#define HLSC_WR_TIMEOUT      0x018u
#define HLSC_LAST_VSEQ       0x01Cu
#define HLSC_FF_INFO         0x020u
#define HLSC_FF_DIFF         0x024u
#define HLSC_FF_PC           0x028u
#define HLSC_LAST_EVENT      0x02Cu
#define HLSC_WERR_ADDR       0x030u
#define HLSC_WERR_RESP       0x034u
#define HLSC_STAT_ROLLBACK   0x040u
#define HLSC_STAT_STALL      0x044u
#define HLSC_STAT_VERIFY     0x048u
#define HLSC_STAT_REPLAY     0x04Cu
#define HLSC_STAT_RBTIME     0x050u
#define HLSC_BUCKET(src)     (0x080u + 4u * (uint32_t)(src))
#define HLSC_THRESH(src)     (0x0A0u + 4u * (uint32_t)(src))
#define HLSC_LEAK(src)       (0x0C0u + 4u * (uint32_t)(src))
#define HLSC_REGION_BASE(n)  (0x100u + 16u * (uint32_t)(n))
#define HLSC_REGION_MASK(n)  (0x104u + 16u * (uint32_t)(n))
#define HLSC_REGION_CTRL(n)  (0x108u + 16u * (uint32_t)(n))

#define HLSC_ID_VALUE        0x484C0100u
#define HLSC_NUM_REGIONS     4u

/* CTRL */
#define HLSC_CTRL_MODE_MASK      0x3u
#define HLSC_CTRL_RESYNC         (1u << 4)
#define HLSC_MODE_SPLIT          0u
#define HLSC_MODE_DETECT         1u
#define HLSC_MODE_ROLLBACK       2u

/* LATENCY */
#define HLSC_LATENCY_MIN         8u
#define HLSC_LATENCY_MAX         256u
#define HLSC_LATENCY_RESET       64u

/* WR_TIMEOUT */
#define HLSC_WR_TIMEOUT_MIN      1u
#define HLSC_WR_TIMEOUT_RESET    6u
#define HLSC_WR_TIMEOUT_MAX      6u

/* STATUS */
#define HLSC_STATUS_MODE_MASK    0x3u
#define HLSC_STATUS_SAFE         (1u << 2)
#define HLSC_STATUS_ROLLBACK     (1u << 3)
#define HLSC_STATUS_RESYNC       (1u << 4)
#define HLSC_STATUS_REPLAY       (1u << 5)
#define HLSC_STATUS_PENDING      (1u << 6)
#define HLSC_STATUS_LATENCY_SHIFT 16u
#define HLSC_STATUS_LATENCY_MASK (0x1FFu << 16)

/* IRQ_STATUS and IRQ_ENABLE */
#define HLSC_IRQ_FAULT           (1u << 0)
#define HLSC_IRQ_SAFE            (1u << 1)
#define HLSC_IRQ_WERR            (1u << 2)
#define HLSC_IRQ_ROLLBACK        (1u << 3)
#define HLSC_IRQ_RESYNC          (1u << 4)

/* LAST_VSEQ */
#define HLSC_LAST_VSEQ_VALID     (1u << 31)
#define HLSC_LAST_VSEQ_SEQ_MASK  0xFFFFu

/* FF_INFO */
#define HLSC_FF_VALID            (1u << 31)
#define HLSC_FF_SRC_SHIFT        24u
#define HLSC_FF_SRC_MASK         (0x7u << 24)
#define HLSC_FF_SLOT             (1u << 20)
#define HLSC_FF_SEQ_MASK         0xFFFFu

/* FF_DIFF */
#define HLSC_DIFF_KIND           (1u << 0)
#define HLSC_DIFF_PC             (1u << 1)
#define HLSC_DIFF_INSN           (1u << 2)
#define HLSC_DIFF_NPC            (1u << 3)
#define HLSC_DIFF_RD             (1u << 4)
#define HLSC_DIFF_VAL            (1u << 5)
#define HLSC_DIFF_STRB           (1u << 6)
#define HLSC_DIFF_CSR            (1u << 7)

/* LAST_EVENT */
#define HLSC_EVT_VALID           (1u << 31)
#define HLSC_EVT_LINES_SHIFT     24u
#define HLSC_EVT_LINES_MASK      (0x1Fu << 24)
#define HLSC_EVT_KIND_SHIFT      16u
#define HLSC_EVT_KIND_MASK       (0x3u << 16)
#define HLSC_EVT_SEQ_MASK        0xFFFFu
#define HLSC_EVT_KIND_IRQ        0u
#define HLSC_EVT_KIND_NMI        1u
#define HLSC_EVT_KIND_WAKE       2u

/* WERR_RESP */
#define HLSC_WERR_VALID          (1u << 31)
#define HLSC_WERR_RESP_MASK      0x3u

/* FAULT SOURCES */
#define HLSC_FSRC_COMPARE        0u
#define HLSC_FSRC_TIMING         1u
#define HLSC_FSRC_LOADADDR       2u
#define HLSC_FSRC_LEADBUS        3u
#define HLSC_FSRC_REPLAY         4u
#define HLSC_FSRC_WRERR          5u
#define HLSC_FSRC_HALTTO         6u
#define HLSC_NUM_FSRC            7u

/* REGION_CTRL */
#define HLSC_REGION_EN           (1u << 0)

#endif

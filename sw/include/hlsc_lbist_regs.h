/* Register map of the Henrietta-LSC key-on logic BIST. */
#ifndef HLSC_LBIST_REGS_H
#define HLSC_LBIST_REGS_H

#include <stdint.h>

/* OFFSETS */
#define HLSC_LBIST_ID              0x000u
#define HLSC_LBIST_GEOMETRY        0x004u
#define HLSC_LBIST_WIDTHS          0x008u
#define HLSC_LBIST_CTRL            0x010u
#define HLSC_LBIST_CONFIG          0x014u
#define HLSC_LBIST_PATTERNS        0x018u
#define HLSC_LBIST_SEED            0x01Cu
#define HLSC_LBIST_EXPECT          0x020u
#define HLSC_LBIST_STATUS          0x024u
#define HLSC_LBIST_SIGNATURE       0x028u
#define HLSC_LBIST_PROGRESS        0x02Cu
#define HLSC_LBIST_IRQ_STATUS      0x030u
#define HLSC_LBIST_IRQ_ENABLE      0x034u
#define HLSC_LBIST_CHAIN_MASK(k)   (0x100u + 4u * (uint32_t)(k))

/* Words of CHAIN_MASK for a given CHAINS */
#define HLSC_LBIST_CHAIN_MASK_WORDS(chains) (((uint32_t)(chains) + 31u) / 32u)

/* ID */
#define HLSC_LBIST_ID_VALUE        0x4C420100u
#define HLSC_LBIST_ID_CODE_SHIFT   16u
#define HLSC_LBIST_ID_CODE_MASK    (0xFFFFu << 16)
#define HLSC_LBIST_ID_CODE         0x4C42u
#define HLSC_LBIST_ID_MAJOR_SHIFT  8u
#define HLSC_LBIST_ID_MAJOR_MASK   (0xFFu << 8)
#define HLSC_LBIST_ID_MINOR_MASK   0xFFu

/* GEOMETRY */
#define HLSC_LBIST_GEOMETRY_CHAINS_MASK     0xFFFFu
#define HLSC_LBIST_GEOMETRY_CHAIN_LEN_SHIFT 16u
#define HLSC_LBIST_GEOMETRY_CHAIN_LEN_MASK  (0xFFFFu << 16)

/* WIDTHS */
#define HLSC_LBIST_WIDTHS_CHANNELS_MASK     0xFFu
#define HLSC_LBIST_WIDTHS_PRPG_W_SHIFT      8u
#define HLSC_LBIST_WIDTHS_PRPG_W_MASK       (0xFFu << 8)
#define HLSC_LBIST_WIDTHS_MISR_W_SHIFT      16u
#define HLSC_LBIST_WIDTHS_MISR_W_MASK       (0xFFu << 16)
#define HLSC_LBIST_WIDTHS_RST_CYCLES_SHIFT  24u
#define HLSC_LBIST_WIDTHS_RST_CYCLES_MASK   (0xFFu << 24)

/* CTRL */
#define HLSC_LBIST_CTRL_START      (1u << 0)
#define HLSC_LBIST_CTRL_ABORT      (1u << 1)
#define HLSC_LBIST_CTRL_KEY_SHIFT  16u
#define HLSC_LBIST_CTRL_KEY_MASK   (0xFFFFu << 16)
#define HLSC_LBIST_KEY             0xB157u
#define HLSC_LBIST_CTRL_START_CMD  ((HLSC_LBIST_KEY << 16) | HLSC_LBIST_CTRL_START)
#define HLSC_LBIST_CTRL_ABORT_CMD  ((HLSC_LBIST_KEY << 16) | HLSC_LBIST_CTRL_ABORT)

/* CONFIG */
#define HLSC_LBIST_CONFIG_SHIFT_DIV_MASK   0x3u
#define HLSC_LBIST_CONFIG_SE_SETTLE_SHIFT  4u
#define HLSC_LBIST_CONFIG_SE_SETTLE_MASK   (0xFu << 4)
#define HLSC_LBIST_CONFIG_TWO_PULSES       (1u << 8)
#define HLSC_LBIST_SHIFT_DIV_1             0u
#define HLSC_LBIST_SHIFT_DIV_2             1u
#define HLSC_LBIST_SHIFT_DIV_4             2u
#define HLSC_LBIST_SHIFT_DIV_8             3u
#define HLSC_LBIST_SE_SETTLE_MIN           1u
#define HLSC_LBIST_SE_SETTLE_MAX           15u

/* Shift divider D of a SHIFT_DIV code */
#define HLSC_LBIST_SHIFT_DIV_CYCLES(code)  (1u << ((uint32_t)(code) & 0x3u))

#define HLSC_LBIST_CONFIG_VALUE(div_code, settle, two_pulses)          \
  ((((uint32_t)(div_code)) & HLSC_LBIST_CONFIG_SHIFT_DIV_MASK) |       \
   ((((uint32_t)(settle)) << 4) & HLSC_LBIST_CONFIG_SE_SETTLE_MASK) |  \
   ((two_pulses) ? HLSC_LBIST_CONFIG_TWO_PULSES : 0u))

/* PATTERNS */
#define HLSC_LBIST_PATTERNS_MASK   0xFFFFu
#define HLSC_LBIST_PATTERNS_MAX    65535u

/* STATUS */
#define HLSC_LBIST_STATUS_BUSY         (1u << 0)
#define HLSC_LBIST_STATUS_DONE         (1u << 1)
#define HLSC_LBIST_STATUS_RESULT_SHIFT 2u
#define HLSC_LBIST_STATUS_RESULT_MASK  (0x3u << 2)
#define HLSC_LBIST_STATUS_CAUSE_SHIFT  4u
#define HLSC_LBIST_STATUS_CAUSE_MASK   (0x7u << 4)
#define HLSC_LBIST_STATUS_KEYON        (1u << 7)
#define HLSC_LBIST_STATUS_ATE_MODE     (1u << 8)
#define HLSC_LBIST_STATUS_ATE_BYPASS   (1u << 9)
#define HLSC_LBIST_STATUS_PIN_ALARM    (1u << 10)
#define HLSC_LBIST_STATUS_PHASE_SHIFT  12u
#define HLSC_LBIST_STATUS_PHASE_MASK   (0x7u << 12)

#define HLSC_LBIST_STATUS_RESULT(status) \
  (((uint32_t)(status) & HLSC_LBIST_STATUS_RESULT_MASK) >> HLSC_LBIST_STATUS_RESULT_SHIFT)
#define HLSC_LBIST_STATUS_CAUSE(status) \
  (((uint32_t)(status) & HLSC_LBIST_STATUS_CAUSE_MASK) >> HLSC_LBIST_STATUS_CAUSE_SHIFT)
#define HLSC_LBIST_STATUS_PHASE(status) \
  (((uint32_t)(status) & HLSC_LBIST_STATUS_PHASE_MASK) >> HLSC_LBIST_STATUS_PHASE_SHIFT)

/* RESULT, also on lbist_result */
/* Only PASS is a pass. Every other value, 00 and 11 included, counts as not passed. */
#define HLSC_LBIST_RESULT_PASS     0x1u
#define HLSC_LBIST_RESULT_FAIL     0x2u

/* CAUSE */
#define HLSC_LBIST_CAUSE_NONE        0u
#define HLSC_LBIST_CAUSE_RUNNING     1u
#define HLSC_LBIST_CAUSE_PASS        2u
#define HLSC_LBIST_CAUSE_MISMATCH    3u
#define HLSC_LBIST_CAUSE_DISAGREE    4u
#define HLSC_LBIST_CAUSE_ABORT       5u
#define HLSC_LBIST_CAUSE_INCOMPLETE  6u

/* PHASE */
#define HLSC_LBIST_PHASE_IDLE        0u
#define HLSC_LBIST_PHASE_INIT        1u
#define HLSC_LBIST_PHASE_LOAD        2u
#define HLSC_LBIST_PHASE_SETTLE      3u
#define HLSC_LBIST_PHASE_CAPTURE     4u
#define HLSC_LBIST_PHASE_EXIT_SETTLE 5u
#define HLSC_LBIST_PHASE_EXIT_RESET  6u
#define HLSC_LBIST_PHASE_ATE         7u

/* PROGRESS */
#define HLSC_LBIST_PROGRESS_MASK   0xFFFFu

/* IRQ_STATUS and IRQ_ENABLE */
#define HLSC_LBIST_IRQ_DONE        (1u << 0)
#define HLSC_LBIST_IRQ_ALARM       (1u << 1)

#endif

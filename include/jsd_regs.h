#ifndef JSD_REGS_H
#define JSD_REGS_H

#include <stdint.h>

/* REGISTERS */
#define JSD_ID                 0x000u
#define JSD_VERSION            0x004u
#define JSD_CTRL               0x008u
#define JSD_STATUS             0x00Cu
#define JSD_PROD_IDX           0x010u
#define JSD_CONS_IDX           0x014u
#define JSD_ABORT              0x018u
#define JSD_LAST_STAT          0x01Cu
#define JSD_IRQ_STATUS         0x020u
#define JSD_IRQ_ENABLE         0x024u
#define JSD_PERF_CTRL          0x030u
#define JSD_CYCLES_LO          0x034u
#define JSD_CYCLES_HI          0x038u
#define JSD_BUSY_LO            0x03Cu
#define JSD_BUSY_HI            0x040u
#define JSD_PAIRS_LO           0x044u
#define JSD_PAIRS_HI           0x048u
#define JSD_VECTORS            0x04Cu
#define JSD_JOB_STAT(n)        (0x400u + 4u * (uint32_t)(n))
#define JSD_RING(n, w)         (0x800u + 32u * (uint32_t)(n) + 4u * (uint32_t)(w))

#define JSD_ID_VALUE           0x4A534400u

/* VERSION */
#define JSD_VERSION_NUMBER_MASK    0x0000FFFFu
#define JSD_VERSION_STREAM         (1u << 16)
#define JSD_VERSION_ENG_LOG2_SHIFT 20
#define JSD_VERSION_ENG_LOG2_MASK  (0xFu << JSD_VERSION_ENG_LOG2_SHIFT)
#define JSD_VERSION_ENGINES_SHIFT  24
#define JSD_VERSION_ENGINES_MASK   (0xFFu << JSD_VERSION_ENGINES_SHIFT)

/* CTRL, STATUS, ABORT */
#define JSD_CTRL_ENABLE        (1u << 0)
#define JSD_STATUS_BUSY        (1u << 0)
#define JSD_STATUS_FULL        (1u << 1)
#define JSD_ABORT_GO           (1u << 0)

/* RING INDICES, MODULO 128 */
#define JSD_RING_ENTRIES       64u
#define JSD_IDX_MASK           0x7Fu
#define JSD_IDX_ENTRY_MASK     0x3Fu
#define JSD_IDX_WRAP           (1u << 6)

/* STATUS WORDS (JOB_STAT AND LAST_STAT) */
#define JSD_STAT_ENTRY_MASK    0x3Fu
#define JSD_STAT_DONE          (1u << 8)
#define JSD_STAT_ABORTED       (1u << 9)
#define JSD_STAT_BAD_DESC      (1u << 10)
#define JSD_STAT_SINGULAR      (1u << 11)
#define JSD_STAT_BUS_ERR       (1u << 12)

/* IRQ_STATUS AND IRQ_ENABLE */
#define JSD_IRQ_DONE           (1u << 0)
#define JSD_IRQ_ERROR          (1u << 1)
#define JSD_IRQ_SINGULAR       (1u << 2)

/* PERF_CTRL */
#define JSD_PERF_EN            (1u << 0)
#define JSD_PERF_CLEAR         (1u << 1)

/* DESCRIPTOR, EIGHT WORDS */
#define JSD_DESC_WORDS         8u

/* word 0 */
#define JSD_D0_NT_SHIFT        0
#define JSD_D0_NT_MASK         (0xFu << JSD_D0_NT_SHIFT)
#define JSD_D0_NR_SHIFT        4
#define JSD_D0_NR_MASK         (0xFu << JSD_D0_NR_SHIFT)
#define JSD_D0_OUT_HARD        (1u << 8)
#define JSD_D0_SIGMA_PER_SC    (1u << 9)
#define JSD_D0_IRQ             (1u << 10)
#define JSD_D0_LOOKAHEAD       (1u << 11)
#define JSD_D0_CLIP_SHIFT      16
#define JSD_D0_CLIP_MASK       (0x7Fu << JSD_D0_CLIP_SHIFT)
#define JSD_D0_LLR_SHIFT_SHIFT 24
#define JSD_D0_LLR_SHIFT_MASK  (0x3Fu << JSD_D0_LLR_SHIFT_SHIFT)
#define JSD_D0_RESERVED        0xC080F000u

/* word 1 */
#define JSD_D1_BUDGET_SHIFT    0
#define JSD_D1_BUDGET_MASK     (0xFFFFu << JSD_D1_BUDGET_SHIFT)
#define JSD_D1_SIGMA2INV_SHIFT 16
#define JSD_D1_SIGMA2INV_MASK  (0xFFFFu << JSD_D1_SIGMA2INV_SHIFT)
#define JSD_BUDGET_UNBOUNDED   0xFFFFu
#define JSD_BUDGET_MAX         1024u

/* word 2 */
#define JSD_D2_NSC_SHIFT       0
#define JSD_D2_NSC_MASK        (0xFFFFu << JSD_D2_NSC_SHIFT)
#define JSD_D2_REUSE_SHIFT     16
#define JSD_D2_REUSE_MASK      (0xFFu << JSD_D2_REUSE_SHIFT)
#define JSD_D2_RESERVED        0xFF000000u

/* word 3, one QAM code per stream */
#define JSD_D3_QAM_SHIFT(s)    (4u * (uint32_t)(s))
#define JSD_D3_QAM_MASK(s)     (0xFu << JSD_D3_QAM_SHIFT(s))

/* words 4 to 7, addresses of 40 bits, 16-byte aligned */
#define JSD_D4_H_ADDR_LO       4u
#define JSD_D5_Y_ADDR_LO       5u
#define JSD_D6_O_ADDR_LO       6u
#define JSD_D7_H_ADDR_HI_SHIFT 0
#define JSD_D7_Y_ADDR_HI_SHIFT 8
#define JSD_D7_O_ADDR_HI_SHIFT 16
#define JSD_D7_RESERVED        0xFF000000u
#define JSD_ADDR_ALIGN         16u

/* QAM CODES */
#define JSD_QAM_4              1u
#define JSD_QAM_16             2u
#define JSD_QAM_64             3u
#define JSD_QAM_256            4u
#define JSD_QAM_1024           5u
#define JSD_QAM_4096           6u

#endif

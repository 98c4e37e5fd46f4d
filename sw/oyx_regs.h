/* Oyonnax-MIMO register interface */

#ifndef OYX_REGS_H
#define OYX_REGS_H

/* Register offsets in bytes */
#define OYX_REG_ID 0x000u
#define OYX_REG_VERSION 0x004u
#define OYX_REG_CTRL 0x008u
#define OYX_REG_STATUS 0x00Cu
#define OYX_REG_IRQ_STATUS 0x010u
#define OYX_REG_IRQ_ENABLE 0x014u
#define OYX_REG_ENTRIES 0x018u
#define OYX_REG_CONFIG 0x01Cu
#define OYX_REG_PERF_CYCLES 0x020u
#define OYX_REG_PERF_QR_BUSY 0x024u
#define OYX_REG_PERF_EQ_BUSY 0x028u
#define OYX_REG_DESC_BASE 0x040u
#define OYX_REG_DESC_PUSH 0x080u
#define OYX_REG_DESC_HIGH_BASE 0x090u
#define OYX_REG_DESC(word)                                   \
  ((word) < 16u ? OYX_REG_DESC_BASE + 4u * (word)            \
                : OYX_REG_DESC_HIGH_BASE + 4u * ((word) - 16u))
#define OYX_REG_CMPL_BASE 0x0C0u
#define OYX_REG_CMPL(word) (OYX_REG_CMPL_BASE + 4u * (word))
#define OYX_REG_CMPL_POP 0x0E0u

/* Identification */
#define OYX_ID_VALUE 0x4F59584Du
#define OYX_VERSION_VALUE 0x00010003u
#define OYX_VERSION_MAJOR_SHIFT 16u
#define OYX_VERSION_MAJOR_MASK 0xFFFF0000u
#define OYX_VERSION_MINOR_SHIFT 0u
#define OYX_VERSION_MINOR_MASK 0x0000FFFFu

/* CTRL */
#define OYX_CTRL_ENABLE (1u << 0)
#define OYX_CTRL_ABORT (1u << 1)
#define OYX_CTRL_FLUSH (1u << 2)
#define OYX_CTRL_SOFT_RESET (1u << 3)
#define OYX_CTRL_PERF_CLEAR (1u << 4)

/* STATUS */
#define OYX_STATUS_BUSY (1u << 0)
#define OYX_STATUS_SOFT_RESET_ACTIVE (1u << 1)
#define OYX_STATUS_DESC_LEVEL_SHIFT 8u
#define OYX_STATUS_DESC_LEVEL_MASK 0x00001F00u
#define OYX_STATUS_JOBS_ACTIVE_SHIFT 16u
#define OYX_STATUS_JOBS_ACTIVE_MASK 0x00070000u
#define OYX_STATUS_CMPL_LEVEL_SHIFT 24u
#define OYX_STATUS_CMPL_LEVEL_MASK 0x1F000000u

/* IRQ_STATUS and IRQ_ENABLE */
#define OYX_IRQ_DONE (1u << 0)
#define OYX_IRQ_ERROR (1u << 1)
#define OYX_IRQ_OVERFLOW (1u << 2)
#define OYX_IRQ_SOFT_RESET_DONE (1u << 3)
#define OYX_IRQ_ALL 0x0000000Fu

/* ENTRIES */
#define OYX_ENTRIES_SHIFT 0u
#define OYX_ENTRIES_MASK 0x0000001Fu

/* CONFIG */
#define OYX_CONFIG_MAX_M_SHIFT 0u
#define OYX_CONFIG_MAX_M_MASK 0x0000001Fu
#define OYX_CONFIG_MAX_N_SHIFT 8u
#define OYX_CONFIG_MAX_N_MASK 0x00001F00u

/* Queue sizes */
#define OYX_QUEUE_DEPTH 16u
#define OYX_MAX_JOBS_ACTIVE 4u
#define OYX_DESC_WORDS 20u
#define OYX_CMPL_WORDS 8u

/* Descriptor word 0 */
#define OYX_DESC_TAG_SHIFT 0u
#define OYX_DESC_TAG_MASK 0x0000FFFFu
#define OYX_DESC_IRQ (1u << 16)

/* Descriptor word 1, shape. M runs up to CONFIG.MAX_M, and 16 is written as 0. */
#define OYX_DESC_M_SHIFT 0u
#define OYX_DESC_M_MASK 0x0000000Fu
#define OYX_DESC_N_SHIFT 4u
#define OYX_DESC_N_MASK 0x000000F0u
#define OYX_DESC_QM_SHIFT 8u
#define OYX_DESC_QM_MASK 0x00000F00u
#define OYX_DESC_S_SHIFT 12u
#define OYX_DESC_S_MASK 0x0000F000u
#define OYX_DESC_TWO_OCC (1u << 16)
#define OYX_DESC_IRC (1u << 17)
#define OYX_DESC_INTERP (1u << 18)
#define OYX_DESC_SPLIT_SHIFT 20u
#define OYX_DESC_SPLIT_MASK 0x00F00000u

/* Descriptor word 2, PRB range */
#define OYX_DESC_PRB_START_SHIFT 0u
#define OYX_DESC_PRB_START_MASK 0x000001FFu
#define OYX_DESC_PRB_COUNT_SHIFT 16u
#define OYX_DESC_PRB_COUNT_MASK 0x01FF0000u

/* Descriptor word indices */
#define OYX_DESC_WORD_TAG 0u
#define OYX_DESC_WORD_SHAPE 1u
#define OYX_DESC_WORD_PRB 2u
#define OYX_DESC_WORD_H_BASE 3u
#define OYX_DESC_WORD_H_PRB_STRIDE 4u
#define OYX_DESC_WORD_H_OCC_STRIDE 5u
#define OYX_DESC_WORD_NOISE_BASE 6u
#define OYX_DESC_WORD_NOISE_PRB_STRIDE 7u
#define OYX_DESC_WORD_IQ_BASE 8u
#define OYX_DESC_WORD_IQ_SYM_STRIDE 9u
#define OYX_DESC_WORD_IQ_PRB_STRIDE 10u
#define OYX_DESC_WORD_LLR_BASE 11u
#define OYX_DESC_WORD_LLR_SYM_STRIDE 12u
#define OYX_DESC_WORD_LLR_PRB_STRIDE 13u
#define OYX_DESC_WORD_SINR_BASE 14u
#define OYX_DESC_WORD_SINR_PRB_STRIDE 15u
#define OYX_DESC_WORD_WEIGHT0 16u
#define OYX_DESC_WORD_WEIGHT1 17u
#define OYX_DESC_WORD_WEIGHT2 18u
#define OYX_DESC_WORD_WEIGHT3 19u

/* Descriptor words 16 to 19, WEIGHT[s] of data symbol s in units of 1/128 */
#define OYX_DESC_WEIGHT_COUNT 14u
#define OYX_DESC_WEIGHT_MAX 128u
#define OYX_DESC_WEIGHT_WORD(s) (OYX_DESC_WORD_WEIGHT0 + (s) / 4u)
#define OYX_DESC_WEIGHT_SHIFT(s) (8u * ((s) % 4u))
#define OYX_DESC_WEIGHT_MASK(s) (0xFFu << OYX_DESC_WEIGHT_SHIFT(s))
#define OYX_DESC_WEIGHT_GET(s, value) \
  (((value) & OYX_DESC_WEIGHT_MASK(s)) >> OYX_DESC_WEIGHT_SHIFT(s))
#define OYX_DESC_WEIGHT_SET(s, weight) \
  (((weight) << OYX_DESC_WEIGHT_SHIFT(s)) & OYX_DESC_WEIGHT_MASK(s))

/* Descriptor limits */
#define OYX_MAX_S 14u
#define OYX_NUM_PRB 273u
#define OYX_H_ALIGN 32u
#define OYX_NOISE_ALIGN 4u
#define OYX_COV_ALIGN 32u
#define OYX_IQ_ALIGN 32u
#define OYX_LLR_ALIGN 2u
#define OYX_SINR_ALIGN 32u
#define OYX_SINR_OCC_OFFSET 16u

/* Completion record words */
#define OYX_CMPL_WORD_TAG 0u
#define OYX_CMPL_WORD_FAIL_ADDR 1u
#define OYX_CMPL_WORD_RE_COUNT 2u
#define OYX_CMPL_WORD_SAT_COUNT 3u
#define OYX_CMPL_WORD_TASKS 4u
#define OYX_CMPL_WORD_CYCLES 5u
#define OYX_CMPL_WORD_IRC 6u

/* Completion record word 0 */
#define OYX_CMPL_TAG_SHIFT 0u
#define OYX_CMPL_TAG_MASK 0x0000FFFFu
#define OYX_CMPL_STATUS_SHIFT 16u
#define OYX_CMPL_STATUS_MASK 0x000F0000u

/* Completion record word 4 */
#define OYX_CMPL_SINGULAR_SHIFT 0u
#define OYX_CMPL_SINGULAR_MASK 0x0000FFFFu
#define OYX_CMPL_FLOORED_SHIFT 16u
#define OYX_CMPL_FLOORED_MASK 0xFFFF0000u

/* Completion record word 6, IRC jobs */
#define OYX_CMPL_IRC_FLOORED_SHIFT 0u
#define OYX_CMPL_IRC_FLOORED_MASK 0x0000FFFFu
#define OYX_CMPL_IRC_DIAG_SHIFT 16u
#define OYX_CMPL_IRC_DIAG_MASK 0xFFFF0000u

/* Completion status codes */
#define OYX_CMPL_STATUS_OK 0u
#define OYX_CMPL_STATUS_INVALID_DESCRIPTOR 1u
#define OYX_CMPL_STATUS_AXI_READ_ERROR 2u
#define OYX_CMPL_STATUS_AXI_WRITE_ERROR 3u
#define OYX_CMPL_STATUS_ABORTED 4u
#define OYX_CMPL_STATUS_FLUSHED 5u
#define OYX_CMPL_STATUS_SOFT_RESET 6u

/* Extract and insert a field by its name */
#define OYX_FIELD_GET(name, value) (((value) & name##_MASK) >> name##_SHIFT)
#define OYX_FIELD_SET(name, field) (((field) << name##_SHIFT) & name##_MASK)

#endif /* OYX_REGS_H */

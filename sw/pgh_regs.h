/* Pronghorn-LDPC register map */

#ifndef PGH_REGS_H
#define PGH_REGS_H

#include <stdint.h>

#define PGH_ID_VALUE 0x50474831u

/* Global registers */
#define PGH_ID 0x000u
#define PGH_CONTROL 0x004u
#define PGH_STATUS 0x008u
#define PGH_IRQ_STATUS 0x00Cu
#define PGH_IRQ_ENABLE 0x010u
#define PGH_TABLE_INDEX 0x014u
#define PGH_TABLE_DATA 0x018u
#define PGH_TABLE_CONTROL 0x01Cu
#define PGH_CHAN_TIMEOUT 0x020u
#define PGH_ENGINE_CYCLES(p) (0x040u + 4u * (uint32_t)(p))

#define PGH_NUM_PARTITIONS 8u
#define PGH_TABLE_WORDS 304u
#define PGH_REFRESH_DEPTH 16u
#define PGH_PREFETCH_DEPTH 4u

/* Partition registers */
#define PGH_PART_BASE(p) (0x100u + 0x80u * (uint32_t)(p))
#define PGH_RING_BASE 0x00u
#define PGH_RING_SIZE 0x04u
#define PGH_RING_PRODUCER 0x08u
#define PGH_RING_CONSUMER 0x0Cu
#define PGH_CPL_BASE 0x10u
#define PGH_CPL_SIZE 0x14u
#define PGH_CPL_CONSUMER 0x18u
#define PGH_CPL_PRODUCER 0x1Cu
#define PGH_PART_CONTROL 0x20u
#define PGH_PART_STATUS 0x24u
#define PGH_REGION 0x28u
#define PGH_SCHEDULE 0x2Cu
#define PGH_LIMITS 0x30u
#define PGH_OFFSETS 0x34u
#define PGH_RETRY_A 0x38u
#define PGH_RETRY_B 0x3Cu
#define PGH_REFRESH 0x40u
#define PGH_LUT(k) (0x44u + 4u * (uint32_t)(k))
#define PGH_PATROL_BLOCKS 0x58u
#define PGH_PATROL_TARGET 0x5Cu
#define PGH_PATROL_BUDGET 0x60u
#define PGH_RANK 0x64u
#define PGH_PATROL_PAGES 0x68u
#define PGH_PART_REG(p, offset) (PGH_PART_BASE(p) + (offset))

/* CONTROL */
#define PGH_CONTROL_QUIESCE (1u << 0)
#define PGH_CONTROL_SCRUB (1u << 1)

/* STATUS */
#define PGH_STATUS_IDLE (1u << 0)
#define PGH_STATUS_TABLE_LOADED (1u << 1)
#define PGH_STATUS_TABLE_FAULT (1u << 2)
#define PGH_STATUS_INIT_DONE (1u << 3)
/* TABLE_DATA and TABLE_CONTROL commit get PSLVERR while this bit is clear */
#define PGH_STATUS_ENGINES_IDLE (1u << 4)

/* IRQ_STATUS and IRQ_ENABLE */
#define PGH_IRQ_RECORD(p) (1u << (uint32_t)(p))
#define PGH_IRQ_ERROR(p) (1u << (8u + (uint32_t)(p)))
#define PGH_IRQ_TABLE_FAULT (1u << 20)
#define PGH_IRQ_APPLY (1u << 21)
#define PGH_IRQ_ALL 0x0030FFFFu

/* Safety registers */
#define PGH_SAFE_IRQ_STATUS 0xC00u
#define PGH_SAFE_IRQ_ENABLE 0xC04u
#define PGH_FIRST_ERROR 0xC08u
#define PGH_FIRST_ERROR_ADDRESS 0xC0Cu
#define PGH_SOURCES 0xC10u
#define PGH_CHANNEL_FAULT(c) (0xC20u + 4u * (uint32_t)(c))
#define PGH_TMR_COUNT(s) (0xC40u + 4u * (uint32_t)(s))
#define PGH_ECC_CORRECTED(r) (0xD00u + 4u * (uint32_t)(r))
#define PGH_ECC_UNCORRECTABLE(r) (0xE00u + 4u * (uint32_t)(r))
#define PGH_COUNTER_MASK 0xFFFFu

/* SAFE_IRQ_STATUS and SAFE_IRQ_ENABLE */
#define PGH_SAFE_IRQ_TMR (1u << 0)
#define PGH_SAFE_IRQ_ECC_CORRECTED (1u << 1)
#define PGH_SAFE_IRQ_ECC_UNCORRECTABLE (1u << 2)
#define PGH_SAFE_IRQ_CHANNEL_FAULT (1u << 3)
#define PGH_SAFE_IRQ_ALL 0xFu

/* FIRST_ERROR and FIRST_ERROR_ADDRESS */
#define PGH_FIRST_ERROR_SOURCE_MASK 0xFFu
#define PGH_FIRST_ERROR_VALID (1u << 31)
#define PGH_FIRST_ERROR_WORD_MASK 0xFFFFu
#define PGH_FIRST_ERROR_BANK_SHIFT 16u
#define PGH_FIRST_ERROR_BANK_MASK 0xFFu

/* SOURCES */
#define PGH_SOURCES_TMR_MASK 0xFFu
#define PGH_SOURCES_RAM_SHIFT 8u
#define PGH_SOURCES_RAM_MASK 0xFFu

/* TMR sources */
#define PGH_TMR_REGS 0u
#define PGH_TMR_LADDER 1u
#define PGH_TMR_CHAN 2u
#define PGH_TMR_LLR 3u
#define PGH_TMR_MATCH 4u
#define PGH_TMR_LDPC(e) (5u + (uint32_t)(e))
#define PGH_TMR_BCH_ARB 9u
#define PGH_TMR_BCH(d) (10u + (uint32_t)(d))
#define PGH_TMR_CPL 12u
#define PGH_TMR_SCRUB 13u
#define PGH_TMR_SAFE 14u
#define PGH_TMR_RESET_SYNC 15u
#define PGH_NUM_TMR_SOURCES 16u

/* RAM sources */
#define PGH_RAM_PREFETCH 0u
#define PGH_RAM_DESCRIPTOR 1u
#define PGH_RAM_LINK 2u
#define PGH_RAM_CHAN(c) (3u + (uint32_t)(c))
#define PGH_RAM_LLR(b) (11u + (uint32_t)(b))
#define PGH_RAM_LDPC_INPUT(e) (27u + 7u * (uint32_t)(e))
#define PGH_RAM_LDPC_TABLE(e) (28u + 7u * (uint32_t)(e))
#define PGH_RAM_LDPC_APP(e) (29u + 7u * (uint32_t)(e))
#define PGH_RAM_LDPC_SUMMARY(e) (30u + 7u * (uint32_t)(e))
#define PGH_RAM_LDPC_SIGN(e) (31u + 7u * (uint32_t)(e))
#define PGH_RAM_LDPC_QUEUE(e) (32u + 7u * (uint32_t)(e))
#define PGH_RAM_LDPC_HARD(e) (33u + 7u * (uint32_t)(e))
#define PGH_RAM_BCH(d) (55u + (uint32_t)(d))
#define PGH_RAM_CPL_OPEN 57u
#define PGH_RAM_CPL_FINISH 58u
#define PGH_NUM_RAM_SOURCES 59u

/* TABLE_INDEX, TABLE_DATA and TABLE_CONTROL */
#define PGH_TABLE_INDEX_MASK 0x1FFu
#define PGH_TABLE_DATA_MASK 0x7FFFFFFFu
#define PGH_TABLE_COMMIT (1u << 0)
#define PGH_TABLE_UNLOAD (1u << 1)

/* CHAN_TIMEOUT, in cycles of the 64 MHz clock, 0 disables the timer */
#define PGH_CHAN_TIMEOUT_MASK 0x00FFFFFFu
#define PGH_CHAN_TIMEOUT_RESET 0x00010000u
#define PGH_NUM_CHANNELS 8u

/* Ring registers */
#define PGH_RING_BASE_ALIGN 32u
#define PGH_CPL_BASE_ALIGN 16u
#define PGH_RING_SIZE_MASK 0xFu
#define PGH_RING_SIZE_MAX 12u
#define PGH_RING_INDEX_MASK 0xFFFFu

/* PART_CONTROL */
#define PGH_PART_ENABLE (1u << 0)
#define PGH_PART_APPLY (1u << 1)
#define PGH_PART_CLEAR_ERROR (1u << 2)

/* PART_STATUS */
#define PGH_PART_STATUS_ENABLED (1u << 0)
#define PGH_PART_STATUS_APPLY_PENDING (1u << 1)
#define PGH_PART_STATUS_APPLY_REFUSED (1u << 2)
#define PGH_PART_STATUS_ERROR (1u << 3)
#define PGH_PART_STATUS_IN_FLIGHT (1u << 4)

/* REGION */
#define PGH_REGION_FIRST_SHIFT 0u
#define PGH_REGION_FIRST_MASK 0x7Fu
#define PGH_REGION_COUNT_SHIFT 8u
#define PGH_REGION_COUNT_MASK 0x7Fu
#define PGH_HOST_CONTEXTS 120u

/* SCHEDULE */
#define PGH_SCHEDULE_MASK_SHIFT 0u
#define PGH_SCHEDULE_MASK_MASK 0xFu
#define PGH_SCHEDULE_WEIGHT_SHIFT 8u
#define PGH_SCHEDULE_WEIGHT_MASK 0xFu
#define PGH_SCHEDULE_QUOTA_SHIFT 16u
#define PGH_SCHEDULE_QUOTA_MASK 0x1Fu
#define PGH_SCHEDULE_RESERVE_SHIFT 24u
#define PGH_SCHEDULE_RESERVE_MASK 0x1Fu
#define PGH_NUM_BUFFERS 16u

/* LIMITS */
#define PGH_LIMITS_HARD_SHIFT 0u
#define PGH_LIMITS_HARD_MASK 0x3Fu
#define PGH_LIMITS_SOFT_SHIFT 8u
#define PGH_LIMITS_SOFT_MASK 0x3Fu
#define PGH_LIMITS_ERASED_SHIFT 16u
#define PGH_LIMITS_ERASED_MASK 0x7FFFu

/* OFFSETS */
#define PGH_OFFSETS_BASE_SHIFT 0u
#define PGH_OFFSETS_BASE_MASK 0x1Fu
#define PGH_OFFSETS_SOFT_SHIFT 8u
#define PGH_OFFSETS_SOFT_MASK 0x1Fu
#define PGH_OFFSETS_SOFT_ENABLE (1u << 16)
#define PGH_OFFSETS_RETRY_COUNT_SHIFT 24u
#define PGH_OFFSETS_RETRY_COUNT_MASK 0x7u

/* RETRY_A holds offsets 0 to 3, RETRY_B offsets 4 to 6 */
#define PGH_RETRY_SHIFT(k) (8u * ((uint32_t)(k) % 4u))
#define PGH_RETRY_MASK 0x1Fu

/* REFRESH */
#define PGH_REFRESH_STEP_SHIFT 0u
#define PGH_REFRESH_STEP_MASK 0xFu
#define PGH_REFRESH_CORRECTED_SHIFT 16u
#define PGH_REFRESH_CORRECTED_MASK 0x7FFFu

/* LUT: step 2k in bits 15:0 of LUT[k], step 2k + 1 in bits 31:16 */
#define PGH_LUT_STEP_SHIFT(step) (16u * ((uint32_t)(step) % 2u))
#define PGH_LUT_ENTRY_SHIFT(strong, center) (4u * (2u * (uint32_t)(strong) + (uint32_t)(center)))
#define PGH_LUT_ENTRY_MASK 0xFu
#define PGH_LUT_HARD_DEFAULT 0x97C4u
#define PGH_LUT_SOFT_DEFAULT 0x97E2u

/* PATROL_BLOCKS, PATROL_TARGET, PATROL_BUDGET and PATROL_PAGES */
#define PGH_PATROL_FIRST_BLOCK_SHIFT 0u
#define PGH_PATROL_LAST_BLOCK_SHIFT 16u
#define PGH_PATROL_BLOCK_MASK 0xFFFu
#define PGH_PATROL_CHANNELS_SHIFT 0u
#define PGH_PATROL_CHANNELS_MASK 0xFFu
#define PGH_PATROL_DIES_SHIFT 8u
#define PGH_PATROL_DIES_MASK 0xFFu
#define PGH_PATROL_ENABLE (1u << 31)
#define PGH_PATROL_BUDGET_MASK 0xFFFFFu
#define PGH_PATROL_BUDGET_MAX 8192u
#define PGH_PATROL_FIRST_PAGE_SHIFT 0u
#define PGH_PATROL_LAST_PAGE_SHIFT 16u
#define PGH_PATROL_PAGE_MASK 0x3FFu

/* Booked cost of one decode, in engine cycles */
#define PGH_DECODE_COST(limit) (((uint32_t)(limit) + 1u) * 320u + 64u)

/* Descriptor in the ring, 32 bytes */
typedef struct {
  uint32_t destination;
  uint32_t word1;
  uint32_t word2;
  uint32_t reserved[5];
} pgh_descriptor_t;

#define PGH_DESC_TAG_SHIFT 0u
#define PGH_DESC_TAG_MASK 0xFFFFu
#define PGH_DESC_CHANNEL_SHIFT 16u
#define PGH_DESC_CHANNEL_MASK 0xFu
#define PGH_DESC_CODEWORD_SHIFT 20u
#define PGH_DESC_CODEWORD_MASK 0xFu
#define PGH_DESC_DIE_SHIFT 24u
#define PGH_DESC_DIE_MASK 0x7u
#define PGH_DESC_BLOCK_SHIFT 0u
#define PGH_DESC_BLOCK_MASK 0xFFFu
#define PGH_DESC_PAGE_SHIFT 16u
#define PGH_DESC_PAGE_MASK 0x3FFu
#define PGH_DESC_DESTINATION_ALIGN 16u

/* Completion record, 16 bytes */
typedef struct {
  uint32_t word0;
  uint32_t word1;
  uint32_t destination;
  uint32_t zero;
} pgh_completion_t;

#define PGH_CPL_TAG_SHIFT 0u
#define PGH_CPL_TAG_MASK 0xFFFFu
#define PGH_CPL_STATUS_SHIFT 16u
#define PGH_CPL_STATUS_MASK 0xFu
#define PGH_CPL_STEP_SHIFT 20u
#define PGH_CPL_STEP_MASK 0xFu
#define PGH_CPL_ITERATIONS_SHIFT 24u
#define PGH_CPL_ITERATIONS_MASK 0x3Fu
#define PGH_CPL_REFRESH (1u << 30)
#define PGH_CPL_PHASE (1u << 31)
#define PGH_CPL_LDPC_CORRECTED_SHIFT 0u
#define PGH_CPL_LDPC_CORRECTED_MASK 0x7FFFu
#define PGH_CPL_BCH_CORRECTED_SHIFT 16u
#define PGH_CPL_BCH_CORRECTED_MASK 0xFu

/* Completion status */
#define PGH_CPL_STATUS_OK 0u
#define PGH_CPL_STATUS_ERASED 1u
#define PGH_CPL_STATUS_UNCORRECTABLE 2u
#define PGH_CPL_STATUS_DESCRIPTOR_ERROR 3u
#define PGH_CPL_STATUS_CHANNEL_ERROR 4u
#define PGH_CPL_STATUS_BUS_ERROR 5u
#define PGH_CPL_STATUS_MEMORY_ERROR 6u

/* Scrub registers */
#define PGH_SCRUB_IRQ_STATUS 0x800u
#define PGH_SCRUB_IRQ_ENABLE 0x804u
#define PGH_SCRUB_PERIOD 0x808u
#define PGH_SCRUB_LIMIT 0x80Cu
#define PGH_REFRESH_COUNT 0x810u
#define PGH_REFRESH_HEAD0 0x814u
#define PGH_REFRESH_HEAD1 0x818u
#define PGH_REFRESH_POP 0x81Cu
#define PGH_REFRESH_DROPPED 0x820u
#define PGH_RAM_SOURCES 0x824u
#define PGH_RAM_LATE(k) (0x830u + 4u * (uint32_t)(k))
#define PGH_PATROL_REG(p, offset) (0x840u + 0x20u * (uint32_t)(p) + (offset))
#define PGH_PATROL_READS 0x00u
#define PGH_PATROL_CORRECTED 0x04u
#define PGH_PATROL_RETRIED 0x08u
#define PGH_PATROL_UNCORRECTABLE 0x0Cu
#define PGH_PATROL_ERRORS 0x10u
#define PGH_PATROL_POSITION 0x14u
#define PGH_PATROL_BALANCE 0x18u
#define PGH_PATROL_PASSES 0x1Cu
#define PGH_RAM_PASSES(r) (0xA00u + 4u * (uint32_t)(r))

#define PGH_BUDGET_WINDOW 65536u

/* SCRUB_IRQ_STATUS and SCRUB_IRQ_ENABLE */
#define PGH_SCRUB_IRQ_REFRESH (1u << 0)
#define PGH_SCRUB_IRQ_DROPPED (1u << 1)
#define PGH_SCRUB_IRQ_LATE (1u << 2)
#define PGH_SCRUB_IRQ_ALL 0x7u

/* REFRESH_COUNT, REFRESH_HEAD0 and REFRESH_HEAD1 */
#define PGH_REFRESH_COUNT_MASK 0x1Fu
#define PGH_HEAD0_PARTITION_SHIFT 0u
#define PGH_HEAD0_PARTITION_MASK 0x7u
#define PGH_HEAD0_CHANNEL_SHIFT 4u
#define PGH_HEAD0_CHANNEL_MASK 0x7u
#define PGH_HEAD0_DIE_SHIFT 8u
#define PGH_HEAD0_DIE_MASK 0x7u
#define PGH_HEAD0_REASON_STEP (1u << 16)
#define PGH_HEAD0_REASON_CORRECTED (1u << 17)
#define PGH_HEAD0_REASON_UNCORRECTABLE (1u << 18)
#define PGH_HEAD0_VALID (1u << 31)
#define PGH_HEAD1_BLOCK_SHIFT 0u
#define PGH_HEAD1_BLOCK_MASK 0xFFFu

/* PATROL_POSITION */
#define PGH_POSITION_CODEWORD_SHIFT 0u
#define PGH_POSITION_CODEWORD_MASK 0x7u
#define PGH_POSITION_CHANNEL_SHIFT 3u
#define PGH_POSITION_CHANNEL_MASK 0x7u
#define PGH_POSITION_DIE_SHIFT 6u
#define PGH_POSITION_DIE_MASK 0x7u
#define PGH_POSITION_PAGE_SHIFT 9u
#define PGH_POSITION_PAGE_MASK 0x3FFu
#define PGH_POSITION_BLOCK_SHIFT 19u
#define PGH_POSITION_BLOCK_MASK 0xFFFu

#endif /* PGH_REGS_H */

#ifndef TVN_REGS_H
#define TVN_REGS_H

#include <stdint.h>

/* identification and status */
#define TVN_ID_OFFSET                  0x000u
#define TVN_ID_VALUE                   0x54564E01u

#define TVN_BUILD_OFFSET               0x004u
#define TVN_BUILD_BITFLIP              (1u << 0)
#define TVN_BUILD_TRACKER              (1u << 1)
#define TVN_BUILD_STATS                (1u << 2)
#define TVN_BUILD_Z_SHIFT              16
#define TVN_BUILD_Z_MASK               0xFFFF0000u

#define TVN_STATUS_OFFSET              0x008u
#define TVN_STATUS_RESET               0x00000001u
#define TVN_STATUS_IDLE                (1u << 0)
#define TVN_STATUS_BUSY_TAGS_SHIFT     8
#define TVN_STATUS_BUSY_TAGS_MASK      0x00003F00u

#define TVN_WRITE_STATUS_OFFSET        0x00Cu
#define TVN_WRITE_STATUS_RESET         0x00000001u
#define TVN_WRITE_STATUS_IDLE          (1u << 0)
#define TVN_WRITE_STATUS_WAITING_SHIFT 8
#define TVN_WRITE_STATUS_WAITING_MASK  0x00000700u

/* interrupt */
#define TVN_IRQ_STATUS_OFFSET          0x010u
#define TVN_IRQ_ENABLE_OFFSET          0x014u
#define TVN_IRQ_BUSY_TAG               (1u << 0)
#define TVN_IRQ_BAD_OPCODE             (1u << 1)
#define TVN_IRQ_UNKNOWN_ID             (1u << 2)
#define TVN_IRQ_BAD_LENGTH             (1u << 3)
#define TVN_IRQ_READ_FAULT             (1u << 4)
#define TVN_IRQ_MISCORRECTION          (1u << 5)
#define TVN_IRQ_TIMEOUT                (1u << 6)
#define TVN_IRQ_WRITE_LENGTH           (1u << 7)
#define TVN_IRQ_STRIPE_MISMATCH        (1u << 8)
#define TVN_IRQ_REBUILD_CRC            (1u << 9)
#define TVN_IRQ_ALL                    0x000003FFu

/*
 * Configuration registers and tables accept writes only while
 * TVN_STATUS_IDLE is set. A write at any other time ends in PSLVERR and the
 * register keeps its value.
 */
#define TVN_ERASED_THRESHOLD_OFFSET    0x020u
#define TVN_ERASED_THRESHOLD_RESET     0x00000100u
#define TVN_ERASED_THRESHOLD_MASK      0x0000FFFFu

#define TVN_MS_CONFIG_OFFSET           0x024u
#define TVN_MS_CONFIG_RESET            0x00000003u
#define TVN_MS_CONFIG_OFFSET_MASK      0x00000003u

#define TVN_ITER_LIMITS_OFFSET         0x028u
#define TVN_ITER_LIMITS_RESET          0x00141410u
#define TVN_ITER_LIMITS_HARD_SHIFT     0
#define TVN_ITER_LIMITS_SOFT2_SHIFT    8
#define TVN_ITER_LIMITS_SOFT3_SHIFT    16
#define TVN_ITER_LIMITS_FIELD_MASK     0x3Fu
#define TVN_ITER_LIMIT_MIN             1u
#define TVN_ITER_LIMIT_MAX             20u

#define TVN_RETRY_ENTRIES_OFFSET       0x02Cu
#define TVN_RETRY_ENTRIES_RESET        0x04444444u
#define TVN_RETRY_ENTRIES_SHIFT(p)     (4u * (p))
#define TVN_RETRY_ENTRIES_FIELD_MASK   0xFu
#define TVN_RETRY_ENTRIES_MAX          8u

#define TVN_SOFT_STEPS_OFFSET          0x030u
#define TVN_SOFT_STEPS_RESET           0x00000404u
#define TVN_SOFT_STEPS_SOFT2_SHIFT     0
#define TVN_SOFT_STEPS_SOFT3_SHIFT     8
#define TVN_SOFT_STEPS_FIELD_MASK      0xFu

#define TVN_SWEEP_CONFIG_OFFSET        0x034u
#define TVN_SWEEP_CONFIG_RESET         0x00200409u
#define TVN_SWEEP_CONFIG_STEPS_SHIFT   0
#define TVN_SWEEP_CONFIG_STEPS_MASK    0xFu
#define TVN_SWEEP_CONFIG_STEP_SHIFT    8
#define TVN_SWEEP_CONFIG_STEP_MASK     0xFu
#define TVN_SWEEP_CONFIG_MARGIN_SHIFT  16
#define TVN_SWEEP_CONFIG_MARGIN_MASK   0xFFFFu
#define TVN_SWEEP_STEPS_MIN            2u
#define TVN_SWEEP_STEPS_MAX            15u

#define TVN_BF_CONFIG_OFFSET           0x038u
#define TVN_BF_CONFIG_RESET            0x00000008u
#define TVN_BF_CONFIG_PASS_CAP_MASK    0xFu
#define TVN_BF_PASS_CAP_MIN            1u
#define TVN_BF_PASS_CAP_MAX            8u

#define TVN_REBUILD_CONFIG_OFFSET      0x068u
#define TVN_REBUILD_CONFIG_RESET       0x00000400u
#define TVN_REBUILD_CONFIG_ENABLE      (1u << 0)
#define TVN_REBUILD_CONFIG_RETRIES_SHIFT 8
#define TVN_REBUILD_CONFIG_RETRIES_MASK 0x00000F00u
#define TVN_PEER_RETRIES_MAX           8u

/* counters, 32 bits, wrapping, cleared by any write */
#define TVN_BUSY_TAG_COUNT_OFFSET      0x040u
#define TVN_BAD_OPCODE_COUNT_OFFSET    0x044u
#define TVN_IDLE_CANCEL_COUNT_OFFSET   0x048u
#define TVN_UNKNOWN_ID_COUNT_OFFSET    0x04Cu
#define TVN_BAD_LENGTH_COUNT_OFFSET    0x050u
#define TVN_READ_FAULT_COUNT_OFFSET    0x054u
#define TVN_MISCORRECTION_COUNT_OFFSET 0x058u
#define TVN_TIMEOUT_COUNT_OFFSET       0x05Cu
#define TVN_WRITE_SENT_COUNT_OFFSET    0x060u
#define TVN_WRITE_LENGTH_COUNT_OFFSET  0x064u
#define TVN_REBUILD_START_COUNT_OFFSET 0x074u
#define TVN_REBUILD_DONE_COUNT_OFFSET  0x078u
#define TVN_REBUILD_FAIL_COUNT_OFFSET  0x07Cu
#define TVN_STRIPE_MISMATCH_COUNT_OFFSET 0x080u
#define TVN_REBUILD_CRC_COUNT_OFFSET   0x084u

/*
 * Stripe descriptors and page bits. They may be written while requests are
 * busy, but a write to a descriptor held by a rebuild slot, or to the page
 * bits while any slot is in use, ends in PSLVERR and changes nothing.
 */
#define TVN_REBUILD_PAGE_BITS_OFFSET   0x06Cu
#define TVN_REBUILD_PAGE_BITS_MASK     0x0000001Fu
#define TVN_REBUILD_PAGE_BITS_MAX      24u

#define TVN_REBUILD_STATUS_OFFSET      0x070u
#define TVN_REBUILD_STATUS_SLOTS_MASK  0x00000003u

#define TVN_STRIPES                    16u
#define TVN_STRIPE_MEMBERS_MAX         32u
#define TVN_STRIPE_MEMBERS_MIN         2u
#define TVN_STRIPE_MEMBERS_OFFSET(d)   (0x0C0u + 4u * (d))
#define TVN_STRIPE_MEMBERS_COUNT_MASK  0x0000003Fu
#define TVN_STRIPE_MEMBERS_WRITES_SHIFT 8
#define TVN_STRIPE_MEMBERS_WRITES_MASK 0xFFFFFF00u

#define TVN_STRIPE_MEMBER_OFFSET(d, m) (0x1000u + 0x80u * (d) + 4u * (m))
#define TVN_STRIPE_MEMBER_BLOCK_MASK   0x00FFFFFFu
#define TVN_STRIPE_MEMBER_DIE_SHIFT    24
#define TVN_STRIPE_MEMBER_DIE_MASK     0x1F000000u

/* statistics counters, 32 bits, saturating, cleared by any write */
#define TVN_STATS_TIER_OFFSET(t)       (0x800u + 4u * (t))
#define TVN_STATS_TIERS                7u
#define TVN_STATS_STATUS_OFFSET(s)     (0x820u + 4u * (s))
#define TVN_STATS_BF_PASSES_OFFSET(p)  (0x840u + 4u * (p))
#define TVN_STATS_MS_ITERS_OFFSET(i)   (0x880u + 4u * (i))
#define TVN_STATS_DIE_OFFSET(d)        (0x900u + 4u * (d))
#define TVN_STATS_FIRST_OFFSET         0x800u
#define TVN_STATS_LAST_OFFSET          0x9FCu

/* page types */
#define TVN_PAGE_TLC_LOWER             0u
#define TVN_PAGE_TLC_MIDDLE            1u
#define TVN_PAGE_TLC_UPPER             2u
#define TVN_PAGE_QLC_LOWER             3u
#define TVN_PAGE_QLC_MIDDLE            4u
#define TVN_PAGE_QLC_UPPER             5u
#define TVN_PAGE_QLC_TOP               6u
#define TVN_PAGE_TYPES                 7u

/* read-retry table, byte i of a word is the signed offset of page level i */
#define TVN_RETRY_TABLE_OFFSET         0x200u
#define TVN_RETRY_TABLE_ENTRIES        8u
#define TVN_RETRY_TABLE_WORDS          56u
#define TVN_RETRY_TABLE_ADDR(p, e)     (TVN_RETRY_TABLE_OFFSET + 4u * (8u * (p) + (e)))

static inline uint32_t tvn_retry_table_reset(unsigned entry)
{
    static const int8_t offset[TVN_RETRY_TABLE_ENTRIES] = {-4, 4, -8, 8, -12, 12, -16, 16};
    uint32_t byte = (uint8_t)offset[entry];

    return byte * 0x01010101u;
}

/* llr tables, nibble i of a word is the LLR for input value i */
#define TVN_LLR_TABLE_OFFSET           0x400u
#define TVN_LLR_TABLE_WORDS            168u
#define TVN_LLR_DEPTH_HARD             0u
#define TVN_LLR_DEPTH_SOFT2            1u
#define TVN_LLR_DEPTH_SOFT3            2u
#define TVN_LLR_TABLE_ADDR(p, w, d)    (TVN_LLR_TABLE_OFFSET + 4u * (24u * (p) + 3u * (w) + (d)))
#define TVN_LLR_HARD_RESET             0x000000C4u
#define TVN_LLR_SOFT2_RESET            0x0000AE26u
#define TVN_LLR_SOFT3_RESET            0xADEF1236u

#endif

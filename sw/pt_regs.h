/* =============================================================================
 * pt_regs.h : register map and shootdown memory formats
 * ========================================================================== */

#ifndef PT_REGS_H
#define PT_REGS_H

#include <stdint.h>

/* =============================================================================
 * Global registers, byte offsets on the APB port
 * ========================================================================== */
/* A write completes without wait states and a read takes one. An access to a
 * command page takes two, read or write. */
#define PT_REG_ID                 0x000u
#define PT_REG_BUILD              0x004u
#define PT_REG_ONLINE             0x008u
#define PT_REG_SD_TIMEOUT         0x00Cu
#define PT_REG_ERR_STATUS         0x010u
#define PT_REG_ERR_LO             0x014u
#define PT_REG_ERR_HI             0x018u
#define PT_REG_ERR_CLEAR          0x01Cu
#define PT_REG_PART_CTRL(i)       (0x040u + 0x10u * (uint32_t)(i))
#define PT_REG_PART_VS(i)         (0x044u + 0x10u * (uint32_t)(i))
#define PT_REG_PART_G(i)          (0x048u + 0x10u * (uint32_t)(i))
#define PT_REG_PART_NEST(i)       (0x04Cu + 0x10u * (uint32_t)(i))
#define PT_REG_PART_VS_DEFAULT    0x080u
#define PT_REG_PART_G_DEFAULT     0x084u
#define PT_REG_PART_NEST_DEFAULT  0x088u
#define PT_REG_CNT_SEL(n)         (0x100u + 0x10u * (uint32_t)(n))
#define PT_REG_CNT_LO(n)          (0x104u + 0x10u * (uint32_t)(n))
#define PT_REG_CNT_HI(n)          (0x108u + 0x10u * (uint32_t)(n))
#define PT_REG_CNT_CTRL           0x180u

#define PT_PARTITIONS             4u
#define PT_ERRLOG_DEPTH           16u
#define PT_COUNTERS               8u

/* -----------------------------------------------------------------------------
 * Reset values
 * -------------------------------------------------------------------------- */
#define PT_ID_VALUE               0x50544C42u
#define PT_SD_TIMEOUT_RESET       0x00010000u
#define PT_PART_CTRL_RESET        0x00000000u
#define PT_PART_MASK_RESET        0x00000000u
#define PT_PART_VS_DEFAULT_RESET  0xFFFFFFFFu
#define PT_PART_G_DEFAULT_RESET   0xFFFFFFFFu
#define PT_PART_NEST_DEFAULT_RESET 0x0000FFFFu

/* ONLINE resets to one bit per hart present */
#define PT_ONLINE_RESET(harts)    ((uint32_t)((1ull << (harts)) - 1u))

/* -----------------------------------------------------------------------------
 * BUILD
 * -------------------------------------------------------------------------- */
#define PT_BUILD_HYP              (1u << 0)
#define PT_BUILD_SV57             (1u << 1)
#define PT_BUILD_SV57X4           (1u << 2)
#define PT_BUILD_HARTS_SHIFT      8u
#define PT_BUILD_HARTS_MASK       (0xFFu << PT_BUILD_HARTS_SHIFT)
#define PT_BUILD_CLUSTER_SHIFT    16u
#define PT_BUILD_CLUSTER_MASK     (0x7u << PT_BUILD_CLUSTER_SHIFT)
#define PT_BUILD_MINOR_SHIFT      24u
#define PT_BUILD_MINOR_MASK       (0xFu << PT_BUILD_MINOR_SHIFT)
#define PT_BUILD_MAJOR_SHIFT      28u
#define PT_BUILD_MAJOR_MASK       (0xFu << PT_BUILD_MAJOR_SHIFT)
#define PT_BUILD_MAJOR            1u
#define PT_BUILD_MINOR            1u

/* -----------------------------------------------------------------------------
 * Error log
 * -------------------------------------------------------------------------- */
/* Reading ERR_HI pops the oldest entry, so read ERR_LO first */
#define PT_ERR_STATUS_COUNT_SHIFT 0u
#define PT_ERR_STATUS_COUNT_MASK  (0x1Fu << PT_ERR_STATUS_COUNT_SHIFT)
#define PT_ERR_STATUS_LOST_SHIFT  8u
#define PT_ERR_STATUS_LOST_MASK   (0xFFu << PT_ERR_STATUS_LOST_SHIFT)
#define PT_ERR_STATUS_IRQ         (1u << 16)
#define PT_ERR_CLEAR_LOST         (1u << 0)

/* Entry as a 64-bit value, {ERR_HI, ERR_LO} */
#define PT_ERR_KIND_SHIFT         60u
#define PT_ERR_KIND_MASK          (0xFull << PT_ERR_KIND_SHIFT)
#define PT_ERR_HART_SHIFT         56u
#define PT_ERR_HART_MASK          (0xFull << PT_ERR_HART_SHIFT)
#define PT_ERR_INFO_MASK          0x00FFFFFFFFFFFFFFull

#define PT_ERR_L1_PARITY          1u
#define PT_ERR_L1_MULTIHIT        2u
#define PT_ERR_L2_PARITY          3u
#define PT_ERR_SD_TIMEOUT         4u
#define PT_ERR_SD_MALFORM         5u
#define PT_ERR_SD_PAYLOAD         6u
#define PT_ERR_SD_WRITE           7u
#define PT_ERR_LATE_ACK           8u
#define PT_ERR_L2_MULTIHIT        9u

/* Array error detail */
#define PT_ERR_DTLB               (1ull << 0)
#define PT_ERR_L1_ENTRY_SHIFT     8u
#define PT_ERR_L1_ENTRY_MASK      (0xFFull << PT_ERR_L1_ENTRY_SHIFT)
#define PT_ERR_L2_SP              (1ull << 0)
#define PT_ERR_L2_SET_SHIFT       8u
#define PT_ERR_L2_SET_MASK        (0xFFull << PT_ERR_L2_SET_SHIFT)
#define PT_ERR_L2_WAY_SHIFT       16u
#define PT_ERR_L2_WAY_MASK        (0xFull << PT_ERR_L2_WAY_SHIFT)
#define PT_ERR_L2_SECOND_SHIFT    32u   /* second hit of kind 9, same layout */

/* -----------------------------------------------------------------------------
 * Event counters
 * -------------------------------------------------------------------------- */
/* Read CNT_LO first: it latches bits 47:32 for the next CNT_HI read */
#define PT_CNT_SEL_EVENT_MASK     0x1Fu
#define PT_CNT_SEL_HART_SHIFT     8u
#define PT_CNT_SEL_HART_MASK      (0xFu << PT_CNT_SEL_HART_SHIFT)
#define PT_CNT_SEL_CLUSTER        (1u << 12)
#define PT_CNT_HI_MASK            0xFFFFu
#define PT_CNT_CTRL_FREEZE        (1u << 0)
#define PT_CNT_CTRL_CLEAR         (1u << 1)
#define PT_CNT_WIDTH              48u

/* Cycles from an event to its count */
#define PT_CNT_LATENCY_MIN        4u
#define PT_CNT_LATENCY            9u

#define PT_EV_NONE                0u
#define PT_EV_ITLB_LOOKUP         1u
#define PT_EV_ITLB_MISS           2u
#define PT_EV_DTLB_LOOKUP         3u
#define PT_EV_DTLB_MISS           4u
#define PT_EV_L2_LOOKUP           5u
#define PT_EV_L2_MISS             6u
#define PT_EV_MERGED_MISS         7u
#define PT_EV_WALK                8u
#define PT_EV_WALK_CYCLES         9u
#define PT_EV_WALK_RESTART        10u
#define PT_EV_STALE_FILL          11u
#define PT_EV_SD_REQUEST          12u
#define PT_EV_SD_ACTION           13u
#define PT_EV_HOLD_CYCLES         14u
#define PT_EV_PURGED              15u
#define PT_EV_OVERPURGED          16u
#define PT_EV_ARRAY_ERROR         17u
#define PT_EV_SD_TIMEOUT          18u
#define PT_EV_ACK_DROPPED         19u
#define PT_EV_CYCLES              20u
#define PT_EV_WALK_STALE          21u

static inline uint32_t pt_cnt_sel(uint32_t event, uint32_t hart, int cluster)
{
  return (event & PT_CNT_SEL_EVENT_MASK) |
         ((hart << PT_CNT_SEL_HART_SHIFT) & PT_CNT_SEL_HART_MASK) |
         (cluster ? PT_CNT_SEL_CLUSTER : 0u);
}

/* -----------------------------------------------------------------------------
 * Walk-cache partitions
 * -------------------------------------------------------------------------- */
/* A mask of zero in a valid partition falls back to the matching default
 * mask. In the NATIVE build PART_G and PART_NEST read as zero. */
#define PT_PART_CTRL_VALID        (1u << 31)
#define PT_PART_CTRL_VMID_MASK    0x3FFFu
#define PT_PART_NEST_MASK         0xFFFFu

/* =============================================================================
 * Command pages
 * ========================================================================== */
#define PT_CMD_PAGE(hart)         (0x1000u + 0x40u * (uint32_t)(hart))

#define PT_CMD_PAYLOAD_LO         0x00u
#define PT_CMD_PAYLOAD_HI         0x04u
#define PT_CMD_TARGET(n)          (0x08u + 0x4u * (uint32_t)(n))
#define PT_CMD_DOORBELL           0x18u
#define PT_CMD_STATUS             0x1Cu
#define PT_CMD_WERR               0x20u

/* PAYLOAD_LO holds base bits 31:8 in place, PAYLOAD_HI base bits 55:32 */
#define PT_PAYLOAD_ALIGN          256u
#define PT_PAYLOAD_LO(base)       ((uint32_t)(base) & 0xFFFFFF00u)
#define PT_PAYLOAD_HI(base)       ((uint32_t)((uint64_t)(base) >> 32) & 0x00FFFFFFu)

/* Target mask bit of hart h in cluster c */
#define PT_TARGET_BIT(c, h)       (16u * (uint32_t)(c) + (uint32_t)(h))
#define PT_TARGETS                128u

#define PT_DOORBELL_COUNT_MASK    0xFu
#define PT_MAX_ACTIONS            8u

#define PT_STATUS_SEQ_MASK        0xFFFFu
#define PT_STATUS_REJECT_SHIFT    16u
#define PT_STATUS_REJECT_MASK     (0x7u << PT_STATUS_REJECT_SHIFT)
#define PT_STATUS_WRITE_ERR       (1u << 19)

#define PT_REJECT_NONE            0u
#define PT_REJECT_FULL            1u
#define PT_REJECT_COUNT           2u
#define PT_REJECT_TARGET          3u

/* Reading WERR clears its valid bit and STATUS[19] */
#define PT_WERR_SEQ_MASK          0xFFFFu
#define PT_WERR_VALID             (1u << 16)

/* =============================================================================
 * Payload actions, 16 bytes each at base + 16 * i
 * ========================================================================== */
#define PT_ACT_ADDR               0u
#define PT_ACT_ASID               1u
#define PT_ACT_GPA                2u
#define PT_ACT_VMID               3u
#define PT_ACT_ALL                4u

/* First 64-bit word */
#define PT_ACT_KIND_MASK          0x7ull
#define PT_ACT_SCOPE_VS           (1ull << 3)
#define PT_ACT_USE_ASID           (1ull << 4)
#define PT_ACT_EVERY              (1ull << 5)
#define PT_ACT_PAGES_SHIFT        16u
#define PT_ACT_PAGES_MASK         (0x3FFull << PT_ACT_PAGES_SHIFT)
#define PT_ACT_ASID_SHIFT         32u
#define PT_ACT_ASID_MASK          (0xFFFFull << PT_ACT_ASID_SHIFT)
#define PT_ACT_VMID_SHIFT         48u
#define PT_ACT_VMID_MASK          (0x3FFFull << PT_ACT_VMID_SHIFT)
#define PT_ACT_MAX_PAGES          512u

typedef struct {
  uint64_t ctrl;
  uint64_t addr;  /* VA for ADDR, GPA for GPA, bits 11:0 ignored */
} pt_action_t;

static inline uint64_t pt_action_ctrl(uint32_t kind, uint32_t flags,
                                      uint32_t pages, uint32_t asid, uint32_t vmid)
{
  return ((uint64_t)kind & PT_ACT_KIND_MASK) |
         ((uint64_t)flags & (PT_ACT_SCOPE_VS | PT_ACT_USE_ASID | PT_ACT_EVERY)) |
         (((uint64_t)pages << PT_ACT_PAGES_SHIFT) & PT_ACT_PAGES_MASK) |
         (((uint64_t)asid << PT_ACT_ASID_SHIFT) & PT_ACT_ASID_MASK) |
         (((uint64_t)vmid << PT_ACT_VMID_SHIFT) & PT_ACT_VMID_MASK);
}

/* =============================================================================
 * Status vector, 32 bytes at base + 128
 * ========================================================================== */
#define PT_STATUS_VECTOR_OFS      128u
#define PT_STATUS_VECTOR_BYTES    32u

#define PT_TARGET_NONE            0u
#define PT_TARGET_DONE            1u
#define PT_TARGET_SKIPPED         2u
#define PT_TARGET_TIMEOUT         3u

/* Two bits per target bit t, at bits 2t+1:2t */
static inline uint32_t pt_target_status(const volatile uint32_t *vector, uint32_t target)
{
  return (vector[target / 16u] >> (2u * (target % 16u))) & 0x3u;
}

/* =============================================================================
 * Completion record, 16 bytes at base + 160
 * ========================================================================== */
/* Software clears word 0 before ringing the doorbell and polls the valid bit */
#define PT_COMPLETION_OFS         160u
#define PT_COMPLETION_BYTES       16u

/* 32-bit word 0 */
#define PT_COMPL_SEQ_MASK         0xFFFFu
#define PT_COMPL_VALID            (1u << 16)
#define PT_COMPL_SUBSTITUTED      (1u << 17)
#define PT_COMPL_PAYLOAD_ERR      (1u << 18)

/* 32-bit word 1 */
#define PT_COMPL_DONE_SHIFT       0u
#define PT_COMPL_DONE_MASK        (0xFFu << PT_COMPL_DONE_SHIFT)
#define PT_COMPL_SKIPPED_SHIFT    8u
#define PT_COMPL_SKIPPED_MASK     (0xFFu << PT_COMPL_SKIPPED_SHIFT)
#define PT_COMPL_TIMEOUT_SHIFT    16u
#define PT_COMPL_TIMEOUT_MASK     (0xFFu << PT_COMPL_TIMEOUT_SHIFT)

#endif /* PT_REGS_H */

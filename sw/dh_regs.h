/* -----------------------------------------------------------------------------
 * dh_regs.h : Dehradun-DCOH register offsets, fields and reset values
 * -------------------------------------------------------------------------- */
#ifndef DH_REGS_H
#define DH_REGS_H

/* Registers are 32 bits wide on a 12-bit APB4 byte address. Addresses at or
 * above DH_ADDR_LIMIT complete with PSLVERR. Unlisted addresses below it read
 * 0 and ignore writes. */
#define DH_ADDR_LIMIT                  0x800u

/* =============================================================================
 * Register offsets
 * ========================================================================== */
#define DH_ID                          0x000u
#define DH_VERSION                     0x004u
#define DH_CONFIG                      0x008u
#define DH_PORT_PART                   0x010u
#define DH_WRR_WEIGHT_LO               0x014u
#define DH_WRR_WEIGHT_HI               0x018u
#define DH_IRQ_STATUS                  0x020u
#define DH_IRQ_ENABLE                  0x024u
#define DH_FLUSH_CMD                   0x030u
#define DH_FLUSH_ADDR_LO               0x034u
#define DH_FLUSH_ADDR_HI               0x038u
#define DH_FLUSH_STATUS                0x03Cu
#define DH_ECC_CE_COUNT                0x040u
#define DH_ECC_UE_COUNT                0x044u
#define DH_ECC_UE_ADDR_LO              0x048u
#define DH_ECC_UE_ADDR_HI              0x04Cu
#define DH_PROTO_ERR_COUNT             0x050u
#define DH_PROTO_ERR_LOG               0x054u
#define DH_DROP_COUNT                  0x058u

/* Partition n setup */
#define DH_PART_BASE                   0x100u
#define DH_PART_STRIDE                 0x010u
#define DH_PART_WAYMASK(n)             (DH_PART_BASE + DH_PART_STRIDE * (unsigned)(n) + 0x0u)
#define DH_PART_TRK(n)                 (DH_PART_BASE + DH_PART_STRIDE * (unsigned)(n) + 0x4u)
#define DH_PART_EVICT(n)               (DH_PART_BASE + DH_PART_STRIDE * (unsigned)(n) + 0x8u)
#define DH_PART_POLICY(n)              (DH_PART_BASE + DH_PART_STRIDE * (unsigned)(n) + 0xCu)

/* Partition n counter k, 48 bits. Reading the low word latches the high word
 * of the same counter, so read low then high. */
#define DH_CNT_HITS                    0u
#define DH_CNT_MISSES                  1u
#define DH_CNT_SNOOPS                  2u
#define DH_CNT_EVICTIONS               3u
#define DH_CNT_TRK_FULL                4u
#define DH_NUM_COUNTERS                5u

#define DH_COUNTER_BASE                0x400u
#define DH_COUNTER_PART_STRIDE         0x040u
#define DH_COUNTER_STRIDE              0x008u
#define DH_PART_COUNTER_LO(n, k) \
  (DH_COUNTER_BASE + DH_COUNTER_PART_STRIDE * (unsigned)(n) + DH_COUNTER_STRIDE * (unsigned)(k))
#define DH_PART_COUNTER_HI(n, k)       (DH_PART_COUNTER_LO(n, k) + 0x4u)
#define DH_PART_COUNTER_HI_MASK        0x0000FFFFu
#define DH_COUNTER_WIDTH               48u

/* =============================================================================
 * Identification
 * ========================================================================== */
#define DH_ID_VALUE                    0x44434F48u
#define DH_VERSION_VALUE               0x00000100u
#define DH_VERSION_MASK                0x0000FFFFu

/* CONFIG: ports, partitions minus one, trackers / 2, capacity in KiB / 4 */
#define DH_CONFIG_PORTS_SHIFT          0u
#define DH_CONFIG_PORTS_MASK           0x0000000Fu
#define DH_CONFIG_PARTS_M1_SHIFT       4u
#define DH_CONFIG_PARTS_M1_MASK        0x000000F0u
#define DH_CONFIG_TRK_HALF_SHIFT       8u
#define DH_CONFIG_TRK_HALF_MASK        0x0000FF00u
#define DH_CONFIG_CAP_QUARTER_SHIFT    16u
#define DH_CONFIG_CAP_QUARTER_MASK     0x00FF0000u

/* =============================================================================
 * Ports and arbitration
 * ========================================================================== */
/* Fields of absent ports read 0 and ignore writes. The weight resets are
 * those of eight ports, and a 2-port build reads WRR_WEIGHT_LO as 0x00000101
 * and WRR_WEIGHT_HI as 0 after reset. */
#define DH_PORT_PART_SHIFT(p)          (4u * (unsigned)(p))
#define DH_PORT_PART_MASK(p)           (0x7u << DH_PORT_PART_SHIFT(p))
#define DH_PORT_PART_RESET             0x00000000u

#define DH_WRR_WEIGHT_REG(p)           ((unsigned)(p) < 4u ? DH_WRR_WEIGHT_LO : DH_WRR_WEIGHT_HI)
#define DH_WRR_WEIGHT_SHIFT(p)         (8u * ((unsigned)(p) & 3u))
#define DH_WRR_WEIGHT_MASK(p)          (0xFFu << DH_WRR_WEIGHT_SHIFT(p))
#define DH_WRR_WEIGHT_LO_RESET         0x01010101u
#define DH_WRR_WEIGHT_HI_RESET         0x01010101u

/* =============================================================================
 * Interrupt (IRQ_STATUS is write-one-to-clear, IRQ_ENABLE read-write)
 * ========================================================================== */
#define DH_IRQ_ECC_UE                  (1u << 0)
#define DH_IRQ_ECC_CE                  (1u << 1)
#define DH_IRQ_PROTO                   (1u << 2)
#define DH_IRQ_FLUSH_DONE              (1u << 3)
#define DH_IRQ_DROP                    (1u << 4)
#define DH_IRQ_ALL                     0x0000001Fu
#define DH_IRQ_STATUS_RESET            0x00000000u
#define DH_IRQ_ENABLE_RESET            0x00000000u

/* =============================================================================
 * Flush
 * ========================================================================== */
/* FLUSH_CMD reads 0. A write with byte 0 enabled starts a flush unless one is
 * busy. Only a partition flush reads the partition field, and it is dropped
 * when that partition does not exist. An address flush puts no partition in
 * no-allocate mode. */
#define DH_FLUSH_CMD_OP_SHIFT          0u
#define DH_FLUSH_CMD_OP_MASK           0x00000003u
#define DH_FLUSH_CMD_PART_SHIFT        4u
#define DH_FLUSH_CMD_PART_MASK         0x00000070u
#define DH_FLUSH_NONE                  0u
#define DH_FLUSH_ADDR                  1u
#define DH_FLUSH_PARTITION             2u
#define DH_FLUSH_ALL                   3u
#define DH_FLUSH_CMD_VALUE(op, part) \
  ((((unsigned)(op) << DH_FLUSH_CMD_OP_SHIFT) & DH_FLUSH_CMD_OP_MASK) | \
   (((unsigned)(part) << DH_FLUSH_CMD_PART_SHIFT) & DH_FLUSH_CMD_PART_MASK))

/* FLUSH_ADDR_LO holds paddr[31:6] in place, FLUSH_ADDR_HI paddr[51:32] */
#define DH_FLUSH_ADDR_LO_MASK          0xFFFFFFC0u
#define DH_FLUSH_ADDR_HI_MASK          0x000FFFFFu
#define DH_FLUSH_ADDR_LO_RESET         0x00000000u
#define DH_FLUSH_ADDR_HI_RESET         0x00000000u

#define DH_FLUSH_STATUS_BUSY           (1u << 0)
#define DH_FLUSH_STATUS_DONE           (1u << 1)

/* =============================================================================
 * Error counts and logs (read-only, counts saturate at 0xFFFFFFFF)
 * ========================================================================== */
/* The first uncorrectable error is logged; of several in one cycle, the
 * lowest bank's. */
#define DH_ECC_UE_ADDR_LO_MASK         0xFFFFFFC0u
#define DH_ECC_UE_ADDR_HI_MASK         0x000FFFFFu
#define DH_ECC_UE_ADDR_HI_VALID        (1u << 31)

#define DH_PROTO_ERR_LOG_KIND_SHIFT    0u
#define DH_PROTO_ERR_LOG_KIND_MASK     0x00000007u
#define DH_PROTO_ERR_LOG_CQID_SHIFT    16u
#define DH_PROTO_ERR_LOG_CQID_MASK     0x0FFF0000u
#define DH_PROTO_ERR_LOG_VALID         (1u << 31)

#define DH_PROTO_GO_IDLE               0u
#define DH_PROTO_GO_TWICE              1u
#define DH_PROTO_GO_STATE              2u
#define DH_PROTO_DATA_IDLE             3u
#define DH_PROTO_DATA_NO_DATA          4u
#define DH_PROTO_PULL_READ             5u
#define DH_PROTO_PULL_IDLE             6u
#define DH_PROTO_DATA_TWICE            7u

/* =============================================================================
 * Partition setup fields
 * ========================================================================== */
#define DH_PART_WAYMASK_SHIFT          0u
#define DH_PART_WAYMASK_MASK           0x000000FFu
#define DH_PART_WAYMASK_RESET          0x000000FFu

#define DH_PART_TRK_RESERVE_SHIFT      0u
#define DH_PART_TRK_RESERVE_MASK       0x000000FFu
#define DH_PART_TRK_POOL_CAP_SHIFT     16u
#define DH_PART_TRK_POOL_CAP_MASK      0x00FF0000u
#define DH_PART_TRK_RESET(trackers)    (((unsigned)(trackers) << DH_PART_TRK_POOL_CAP_SHIFT) & \
                                        DH_PART_TRK_POOL_CAP_MASK)

#define DH_PART_EVICT_ENTRIES_SHIFT    0u
#define DH_PART_EVICT_ENTRIES_MASK     0x0000001Fu
#define DH_PART_EVICT_PULLS_SHIFT      8u
#define DH_PART_EVICT_PULLS_MASK       0x00003F00u
#define DH_PART_EVICT_RESET            0x00000000u

#define DH_PART_POLICY_READ_ANY        (1u << 0)
#define DH_PART_POLICY_WRITE_CUR       (1u << 1)
#define DH_PART_POLICY_RESET           0x00000000u

#endif /* DH_REGS_H */

/* ============================================================================
 * ctm_regs.h : Cradock-TM register map
 * ============================================================================ */

#ifndef CTM_REGS_H
#define CTM_REGS_H

#include <stdint.h>

/* ----------------------------------------------------------------------------
 * Geometry
 * ---------------------------------------------------------------------------- */
#define CTM_NUM_PORTS             4u
#define CTM_NUM_CLASSES           8u
#define CTM_NUM_GROUPS            (CTM_NUM_PORTS * CTM_NUM_CLASSES)
#define CTM_BLOCK_ID              0x43544D01u

/* Group index of a port and class pair */
#define CTM_GROUP(port, cls)      ((((uint32_t)(port)) << 3) | ((uint32_t)(cls) & 0x7u))

/* ----------------------------------------------------------------------------
 * Byte addresses
 * ---------------------------------------------------------------------------- */
#define CTM_REG_ID                0x000u
#define CTM_REG_CTRL              0x004u
#define CTM_REG_STATUS            0x008u
#define CTM_REG_COMMIT            0x00Cu
#define CTM_REG_IRQ_STATUS        0x010u
#define CTM_REG_IRQ_ENABLE        0x014u
#define CTM_REG_ERR_COUNT         0x018u
#define CTM_REG_ERR_LOG0          0x020u
#define CTM_REG_ERR_LOG1          0x024u
#define CTM_REG_ERR_POP           0x028u
#define CTM_REG_ECC_CORRECTED     0x030u
#define CTM_REG_FREE_NODES        0x034u
#define CTM_REG_SCRUB             0x038u
#define CTM_REG_LOSSLESS          0x03Cu
#define CTM_REG_NODE_RESERVE      0x040u
#define CTM_REG_NODE_WATER        0x044u
#define CTM_REG_WIRE_OVERHEAD     0x048u
#define CTM_REG_READ_BURST        0x04Cu
#define CTM_REG_TAB_CTRL          0x050u
#define CTM_REG_TAB_WDATA         0x054u
#define CTM_REG_TAB_RDATA         0x058u
#define CTM_REG_TAB_RDATA_HI      0x05Cu
#define CTM_REG_PORT_CREDIT(p)    (0x060u + 4u * (uint32_t)(p))
#define CTM_REG_CLASS_CFG(g)      (0x100u + 4u * (uint32_t)(g))
#define CTM_REG_CLASS_MIN(g)      (0x180u + 4u * (uint32_t)(g))
#define CTM_REG_HEADROOM(g)       (0x200u + 4u * (uint32_t)(g))
#define CTM_REG_XOFF(g)           (0x280u + 4u * (uint32_t)(g))
#define CTM_REG_XON(g)            (0x300u + 4u * (uint32_t)(g))
#define CTM_REG_ECN_CFG(g)        (0x380u + 4u * (uint32_t)(g))
#define CTM_REG_AUDIT_CTRL        0x400u
#define CTM_REG_AUDIT_PERIOD      0x404u
#define CTM_REG_AUDIT_STATUS      0x408u
#define CTM_REG_AUDIT_RET         0x40Cu
#define CTM_REG_PORT_FLUSH        0x410u
#define CTM_REG_QUAR_STATUS       0x414u
#define CTM_REG_QUAR_RELEASE      0x418u
#define CTM_REG_LOST_EVENTS       0x41Cu
#define CTM_REG_QUAR_ENTRY(i)     (0x420u + 4u * (uint32_t)(i))
#define CTM_REG_ECC_UNCORR        0x438u
#define CTM_REG_SCRUB_PASSES      0x43Cu
#define CTM_REG_STACK_LOST        0x440u
#define CTM_REG_REBUILDS          0x444u
#define CTM_REG_SHAPE_RATE(g)     (0x480u + 8u * (uint32_t)(g))
#define CTM_REG_SHAPE_BURST(g)    (0x484u + 8u * (uint32_t)(g))
#define CTM_REG_PORT_RATE(p)      (0x580u + 8u * (uint32_t)(p))
#define CTM_REG_PORT_BURST(p)     (0x584u + 8u * (uint32_t)(p))
#define CTM_REG_LOSS_DROPS        0x600u
#define CTM_REG_QUAR_DROPS        0x604u
#define CTM_REG_ECN_MARKS         0x608u
#define CTM_REG_XOFF_STATUS       0x60Cu

/* ----------------------------------------------------------------------------
 * Ctrl and Status
 * ---------------------------------------------------------------------------- */
#define CTM_CTRL_SCRUB_EN_SHIFT        0u
#define CTM_CTRL_SCRUB_EN_MASK         0x00000001u

#define CTM_STATUS_INIT_DONE_SHIFT     0u
#define CTM_STATUS_INIT_DONE_MASK      0x00000001u

/* Writes to Lossless, NodeReserve, NodeWater, WireOverhead, ClassCfg, ClassMin,
 * Headroom, Xoff, Xon, EcnCfg and the shaper registers take effect at a commit */
#define CTM_COMMIT_GO_SHIFT            0u
#define CTM_COMMIT_GO_MASK             0x00000001u
#define CTM_COMMIT_PENDING_SHIFT       1u
#define CTM_COMMIT_PENDING_MASK        0x00000002u

/* ----------------------------------------------------------------------------
 * Free stacks: StackLost bit c is channel c
 * ---------------------------------------------------------------------------- */
#define CTM_STACK_LOST_MASK            0x0000FFFFu
#define CTM_REBUILDS_SHIFT             0u
#define CTM_REBUILDS_MASK              0x0000FFFFu

/* ----------------------------------------------------------------------------
 * Interrupt: status bit n belongs to error code n (write one to clear)
 * ---------------------------------------------------------------------------- */
#define CTM_IRQ_BIT(code)              (1u << (uint32_t)(code))

/* ----------------------------------------------------------------------------
 * Error log
 * ---------------------------------------------------------------------------- */
#define CTM_ERR_COUNT_SHIFT            0u
#define CTM_ERR_COUNT_MASK             0x000000FFu

#define CTM_ERR_LOG0_CODE_SHIFT        28u
#define CTM_ERR_LOG0_CODE_MASK         0xF0000000u
#define CTM_ERR_LOG0_UNIT_SHIFT        24u
#define CTM_ERR_LOG0_UNIT_MASK         0x0F000000u
#define CTM_ERR_LOG0_QUEUE_SHIFT       0u
#define CTM_ERR_LOG0_QUEUE_MASK        0x0000FFFFu

/* ErrLog1 holds the node identifier of the oldest entry */
#define CTM_ERR_LOG1_NODE_SHIFT        0u
#define CTM_ERR_LOG1_NODE_MASK         0xFFFFFFFFu

/* Error codes */
#define CTM_ERR_NONE                   0u
#define CTM_ERR_ECC_SINGLE             1u
#define CTM_ERR_ECC_DOUBLE             2u
#define CTM_ERR_DOUBLE_FREE            3u
#define CTM_ERR_NODE_RANGE             4u
#define CTM_ERR_OWNER                  5u
#define CTM_ERR_WRITE_RESP             6u
#define CTM_ERR_READ_RESP              7u
#define CTM_ERR_HEADER                 8u
#define CTM_ERR_STACK_LOST             10u
#define CTM_ERR_COUNT_RANGE            11u
#define CTM_ERR_PKT_FORMAT             12u
#define CTM_ERR_LOSSLESS               13u
#define CTM_ERR_UNKNOWN_ID             14u
#define CTM_ERR_QUARANTINE             15u

/* Units that report errors */
#define CTM_UNIT_ING0                  0u
#define CTM_UNIT_ING1                  1u
#define CTM_UNIT_ADM                   2u
#define CTM_UNIT_BUFM                  3u
#define CTM_UNIT_QM                    4u
#define CTM_UNIT_WR                    5u
#define CTM_UNIT_RD0                   6u
#define CTM_UNIT_RD1                   7u
#define CTM_UNIT_EGR0                  8u
#define CTM_UNIT_EGR1                  9u
#define CTM_UNIT_SCH                   10u
#define CTM_UNIT_RAS                   11u
#define CTM_UNIT_CSR                   12u
#define CTM_UNIT_SRAM                  13u

/* ----------------------------------------------------------------------------
 * Containment: audit, port flush, quarantine
 * ---------------------------------------------------------------------------- */
#define CTM_QUAR_ENTRIES               6u

#define CTM_AUDIT_CTRL_START_SHIFT     0u
#define CTM_AUDIT_CTRL_START_MASK      0x00000001u
#define CTM_AUDIT_CTRL_PERIODIC_SHIFT  1u
#define CTM_AUDIT_CTRL_PERIODIC_MASK   0x00000002u

#define CTM_AUDIT_STATUS_BUSY_SHIFT    0u
#define CTM_AUDIT_STATUS_BUSY_MASK     0x00000001u
#define CTM_AUDIT_STATUS_HELD_SHIFT    1u
#define CTM_AUDIT_STATUS_HELD_MASK     0x00000002u
#define CTM_AUDIT_STATUS_COUNT_SHIFT   16u
#define CTM_AUDIT_STATUS_COUNT_MASK    0xFFFF0000u

#define CTM_AUDIT_RET_SHIFT            0u
#define CTM_AUDIT_RET_MASK             0x000FFFFFu

#define CTM_PORT_FLUSH_SHIFT           0u
#define CTM_PORT_FLUSH_MASK            0x0000000Fu

#define CTM_QUAR_STATUS_USED_SHIFT     0u
#define CTM_QUAR_STATUS_USED_MASK      0x00000007u
#define CTM_QUAR_STATUS_REFUSED_SHIFT  16u
#define CTM_QUAR_STATUS_REFUSED_MASK   0xFFFF0000u

#define CTM_QUAR_RELEASE_QUEUE_SHIFT   0u
#define CTM_QUAR_RELEASE_QUEUE_MASK    0x0000FFFFu

#define CTM_LOST_EVENTS_LOG_SHIFT      0u
#define CTM_LOST_EVENTS_LOG_MASK       0x0000FFFFu
#define CTM_LOST_EVENTS_UNIT_SHIFT     16u
#define CTM_LOST_EVENTS_UNIT_MASK      0xFFFF0000u

#define CTM_QUAR_ENTRY_VALID_SHIFT     31u
#define CTM_QUAR_ENTRY_VALID_MASK      0x80000000u
#define CTM_QUAR_ENTRY_FLUSHED_SHIFT   30u
#define CTM_QUAR_ENTRY_FLUSHED_MASK    0x40000000u
#define CTM_QUAR_ENTRY_BREAK_SHIFT     29u
#define CTM_QUAR_ENTRY_BREAK_MASK      0x20000000u
#define CTM_QUAR_ENTRY_CODE_SHIFT      24u
#define CTM_QUAR_ENTRY_CODE_MASK       0x0F000000u
#define CTM_QUAR_ENTRY_QUEUE_SHIFT     0u
#define CTM_QUAR_ENTRY_QUEUE_MASK      0x0000FFFFu

/* ----------------------------------------------------------------------------
 * Scrub, lossless classes, node reserve and watermark
 * ---------------------------------------------------------------------------- */
#define CTM_SCRUB_INTERVAL_SHIFT       0u
#define CTM_SCRUB_INTERVAL_MASK        0x0000FFFFu

#define CTM_LOSSLESS_MASK              0x000000FFu
#define CTM_LOSSLESS_CLASS(c)          (1u << (uint32_t)(c))

/* NodeReserve and NodeWater hold a node count, 20 bits wide in build D, 14 in
 * build S and 15 in the PnR configuration */
#define CTM_NODE_COUNT_BITS_D          20u
#define CTM_NODE_COUNT_BITS_S          14u
#define CTM_NODE_COUNT_BITS_PNR        15u

/* ----------------------------------------------------------------------------
 * Indirect table access
 * ---------------------------------------------------------------------------- */
#define CTM_TAB_CTRL_GO_SHIFT          31u
#define CTM_TAB_CTRL_GO_MASK           0x80000000u
#define CTM_TAB_CTRL_WRITE_SHIFT       30u
#define CTM_TAB_CTRL_WRITE_MASK        0x40000000u
#define CTM_TAB_CTRL_TABLE_SHIFT       24u
#define CTM_TAB_CTRL_TABLE_MASK        0x0F000000u
#define CTM_TAB_CTRL_INDEX_SHIFT       0u
#define CTM_TAB_CTRL_INDEX_MASK        0x0000FFFFu

#define CTM_TAB_QUANTUM                0u
#define CTM_TAB_CNT_ENQ_PKTS           8u
#define CTM_TAB_CNT_ENQ_BYTES          9u
#define CTM_TAB_CNT_DROP_PKTS          10u
#define CTM_TAB_CNT_DROP_BYTES         11u
#define CTM_TAB_CNT_ECN_PKTS           12u

/* A write access to any counter table clears the five counters of the queue */
#define CTM_CNT_PKT_WIDTH              44u
#define CTM_CNT_BYTE_WIDTH             52u

#define CTM_TAB_RDATA_HI_COUNT_SHIFT   0u
#define CTM_TAB_RDATA_HI_COUNT_MASK    0x000FFFFFu
#define CTM_TAB_RDATA_HI_RESTART_SHIFT 31u
#define CTM_TAB_RDATA_HI_RESTART_MASK  0x80000000u

/* Counter value from TabRdata and TabRdataHi, restarted bit removed */
#define CTM_CNT_VALUE(lo, hi)          ((((uint64_t)((hi) & CTM_TAB_RDATA_HI_COUNT_MASK)) << 32) | \
                                        (uint64_t)(uint32_t)(lo))

/* ----------------------------------------------------------------------------
 * Per-port and per-group registers
 * ---------------------------------------------------------------------------- */
#define CTM_PORT_CREDIT_SHIFT          0u
#define CTM_PORT_CREDIT_MASK           0x0000FFFFu

#define CTM_CLASS_CFG_ALPHA_SHIFT      0u
#define CTM_CLASS_CFG_ALPHA_MASK       0x0000000Fu
#define CTM_CLASS_CFG_STRICT_SHIFT     4u
#define CTM_CLASS_CFG_STRICT_MASK      0x00000010u
#define CTM_CLASS_CFG_WEIGHT_SHIFT     8u
#define CTM_CLASS_CFG_WEIGHT_MASK      0x0000FF00u

#define CTM_CLASS_MIN_SHIFT            0u
#define CTM_CLASS_MIN_MASK             0x0000FFFFu

#define CTM_HEADROOM_SHIFT             0u
#define CTM_HEADROOM_MASK              0x0000FFFFu

#define CTM_XOFF_SHIFT                 0u
#define CTM_XOFF_MASK                  0x0000FFFFu

#define CTM_XON_SHIFT                  0u
#define CTM_XON_MASK                   0x0000FFFFu

#define CTM_ECN_CFG_MIN_SHIFT          0u
#define CTM_ECN_CFG_MIN_MASK           0x0000FFFFu
#define CTM_ECN_CFG_RAMP_SHIFT         16u
#define CTM_ECN_CFG_RAMP_MASK          0x000F0000u
#define CTM_ECN_CFG_ENABLE_SHIFT       31u
#define CTM_ECN_CFG_ENABLE_MASK        0x80000000u

/* Reset values of the lossless and ECN registers */
#define CTM_NODE_RESERVE_RESET         64u
#define CTM_NODE_WATER_RESET           0u
#define CTM_XOFF_RESET                 0x0000FFFFu
#define CTM_XON_RESET                  0x0000FFFFu

/* Node reserve rule while any class is lossless: NodeReserve at least the headroom
 * of every lossless group plus this many nodes, and NodeWater at least NodeReserve */
#define CTM_NODE_RESERVE_SLACK         384u

/* ----------------------------------------------------------------------------
 * Shapers: rate in 2^-16 bytes per clock (0 turns the shaper off), burst in bytes
 * ---------------------------------------------------------------------------- */
#define CTM_WIRE_OVERHEAD_SHIFT        0u
#define CTM_WIRE_OVERHEAD_MASK         0x000000FFu

/* ReadBurst: packets per read burst, 1 to 3 in build D, reads 1 in build S */
#define CTM_READ_BURST_SHIFT           0u
#define CTM_READ_BURST_MASK            0x00000003u

#define CTM_SHAPE_RATE_SHIFT           0u
#define CTM_SHAPE_RATE_MASK            0x003FFFFFu
#define CTM_SHAPE_BURST_SHIFT          0u
#define CTM_SHAPE_BURST_MASK           0x000FFFFFu

/* Rate field for a rate in Mb/s at 384 MHz, rounded */
#define CTM_SHAPE_RATE_MBPS(mbps)      ((uint32_t)((((uint64_t)(mbps)) * 65536u + 1536u) / 3072u))

/* ----------------------------------------------------------------------------
 * Field access
 * ---------------------------------------------------------------------------- */
#define CTM_FIELD_GET(reg, field)      (((reg) & field##_MASK) >> field##_SHIFT)
#define CTM_FIELD_SET(value, field)    ((((uint32_t)(value)) << field##_SHIFT) & field##_MASK)

#endif /* CTM_REGS_H */

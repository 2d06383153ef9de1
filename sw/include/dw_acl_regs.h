/* ============================================================================
 * dw_acl_regs.h: Dingwall-ACL register map and codes
 * ============================================================================
 */

#ifndef DW_ACL_REGS_H
#define DW_ACL_REGS_H

/* ----------------------------------------------------------------------------
 * Register offsets (bytes)
 * ----------------------------------------------------------------------------
 */

#define DW_ACL_REG_ID             0x0000u
#define DW_ACL_REG_VERSION        0x0004u
#define DW_ACL_REG_CONFIG         0x0008u
#define DW_ACL_REG_FEATURES       0x000Cu
#define DW_ACL_REG_CTRL           0x0010u
#define DW_ACL_REG_STATUS         0x0014u
#define DW_ACL_REG_IRQ_RAW        0x0020u
#define DW_ACL_REG_IRQ_ENABLE     0x0024u
#define DW_ACL_REG_IRQ_PENDING    0x0028u
#define DW_ACL_REG_RANGE_BASE     0x0100u
#define DW_ACL_REG_BIND_BASE      0x0200u
#define DW_ACL_REG_PROF_BASE      0x0400u
#define DW_ACL_REG_PROF_STRIDE    0x0020u
#define DW_ACL_REG_PROF_CTRL      0x0000u
#define DW_ACL_REG_PROF_MISS_LO   0x0008u
#define DW_ACL_REG_PROF_MISS_HI   0x000Cu
#define DW_ACL_REG_PROF_FAIL_LO   0x0010u
#define DW_ACL_REG_PROF_FAIL_HI   0x0014u
#define DW_ACL_REG_ERR_BASE       0x0800u
#define DW_ACL_REG_ERR_STRIDE     0x0008u
#define DW_ACL_REG_ERR_SEC        0x0000u
#define DW_ACL_REG_ERR_DED        0x0004u
#define DW_ACL_REG_LOG_STATUS     0x0880u
#define DW_ACL_REG_LOG_HEAD0      0x0884u
#define DW_ACL_REG_LOG_HEAD1      0x0888u
#define DW_ACL_REG_LOG_POP        0x088Cu
#define DW_ACL_REG_INJ_CTRL       0x0900u
#define DW_ACL_REG_INJ_ADDR       0x0904u
#define DW_ACL_REG_INJ_BITS       0x0908u
#define DW_ACL_REG_SCRUB_IVL      0x0920u
#define DW_ACL_REG_SCRUB_PASSES   0x0924u
#define DW_ACL_REG_STAT_CMDS      0x0940u
#define DW_ACL_REG_STAT_REFUSED   0x0944u
#define DW_ACL_REG_STAT_MOVES     0x0948u
#define DW_ACL_REG_STAT_UPD_MAX   0x094Cu
#define DW_ACL_REG_STAT_REBUILDS  0x0950u
#define DW_ACL_REG_STAT_RBD_MAX   0x0954u
#define DW_ACL_REG_STAT_BUBBLES   0x0958u
#define DW_ACL_REG_STAT_LOOKUPS   0x095Cu
#define DW_ACL_REG_STAT_RESTORE   0x0960u
#define DW_ACL_REG_SNAP_CTRL      0x0A00u
#define DW_ACL_REG_SNAP_STATUS    0x0A04u
#define DW_ACL_REG_SNAP_PKT_LO    0x0A08u
#define DW_ACL_REG_SNAP_PKT_HI    0x0A0Cu
#define DW_ACL_REG_SNAP_BYTE_LO   0x0A10u
#define DW_ACL_REG_SNAP_BYTE_HI   0x0A14u

/* Indexed registers */
#define DW_ACL_REG_RANGE(i)       (DW_ACL_REG_RANGE_BASE + 4u * (unsigned)(i))
#define DW_ACL_REG_BIND(p)        (DW_ACL_REG_BIND_BASE + 4u * (unsigned)(p))
#define DW_ACL_REG_PROF(n, reg)   (DW_ACL_REG_PROF_BASE + DW_ACL_REG_PROF_STRIDE * (unsigned)(n) + (reg))
#define DW_ACL_REG_ERR(t, kind)   (DW_ACL_REG_ERR_BASE + DW_ACL_REG_ERR_STRIDE * (unsigned)(t) + (kind))

/* Counts */
#define DW_ACL_RANGES             32u
#define DW_ACL_PROFILES           16u
#define DW_ACL_PAIRS_MAX          8u
#define DW_ACL_ERR_TABLES         8u
#define DW_ACL_LOG_DEPTH          16u

/* ----------------------------------------------------------------------------
 * Identity
 * ----------------------------------------------------------------------------
 */

#define DW_ACL_ID_VALUE           0x44574143u
#define DW_ACL_VERSION_VALUE      0x00010000u

#define DW_ACL_CONFIG_ROWS_SHIFT      0u
#define DW_ACL_CONFIG_ROWS_MASK       0x000000FFu
#define DW_ACL_CONFIG_SLOTS_LOG_SHIFT 8u
#define DW_ACL_CONFIG_SLOTS_LOG_MASK  0x0000FF00u
#define DW_ACL_CONFIG_STRIDE_SHIFT    16u
#define DW_ACL_CONFIG_STRIDE_MASK     0x000F0000u
#define DW_ACL_CONFIG_KEY_BITS_SHIFT  24u
#define DW_ACL_CONFIG_KEY_BITS_MASK   0xFF000000u

#define DW_ACL_FEATURES_MOVES     (1u << 0)
#define DW_ACL_FEATURES_SCRUB     (1u << 1)
#define DW_ACL_FEATURES_COUNTERS  (1u << 2)
#define DW_ACL_FEATURES_INJECT    (1u << 3)
#define DW_ACL_FEATURES_ERRLOG    (1u << 4)

/* ----------------------------------------------------------------------------
 * Control, status and interrupts
 * ----------------------------------------------------------------------------
 */

#define DW_ACL_CTRL_SCRUB_EN      (1u << 0)
#define DW_ACL_CTRL_STATS_CLEAR   (1u << 1)

#define DW_ACL_STATUS_INIT_DONE   (1u << 0)
#define DW_ACL_STATUS_ENGINE_BUSY (1u << 1)
#define DW_ACL_STATUS_REPAIR      (1u << 2)
#define DW_ACL_STATUS_LOG_NONEMPTY (1u << 3)

#define DW_ACL_IRQ_SEC            (1u << 0)
#define DW_ACL_IRQ_DED            (1u << 1)
#define DW_ACL_IRQ_SHADOW_LOST    (1u << 2)
#define DW_ACL_IRQ_LOG_OVERFLOW   (1u << 3)
#define DW_ACL_IRQ_CMD_REFUSED    (1u << 4)
#define DW_ACL_IRQ_COUNTER_ERR    (1u << 5)
#define DW_ACL_IRQ_ALL            0x0000003Fu

/* ----------------------------------------------------------------------------
 * Range checkers, bindings and profiles
 * ----------------------------------------------------------------------------
 */

#define DW_ACL_RANGE_LOW_SHIFT    0u
#define DW_ACL_RANGE_LOW_MASK     0x0000FFFFu
#define DW_ACL_RANGE_HIGH_SHIFT   16u
#define DW_ACL_RANGE_HIGH_MASK    0xFFFF0000u
#define DW_ACL_RANGE_RESET        0x0000FFFFu
#define DW_ACL_RANGE_SPORT_FIRST  0u
#define DW_ACL_RANGE_DPORT_FIRST  16u

#define DW_ACL_BIND_PROF_SHIFT    0u
#define DW_ACL_BIND_PROF_MASK     0x0000000Fu
#define DW_ACL_BIND_BOUND         (1u << 8)
#define DW_ACL_BIND_WIDE          (1u << 9)

#define DW_ACL_PROF_KTYPE_SHIFT   0u
#define DW_ACL_PROF_KTYPE_MASK    0x00000003u
#define DW_ACL_PROF_OPT_VLAN      (1u << 4)
#define DW_ACL_PROF_OPT_DSCP      (1u << 5)
#define DW_ACL_PROF_OPT_TCPF      (1u << 6)
#define DW_ACL_PROF_OPT_INPORT    (1u << 7)

enum dw_acl_ktype {
  DW_ACL_KTYPE_IPV4 = 0,
  DW_ACL_KTYPE_IPV6 = 1,
  DW_ACL_KTYPE_L2   = 2
};

/* ----------------------------------------------------------------------------
 * Error counters, log and injection
 * ----------------------------------------------------------------------------
 */

enum dw_acl_err_table {
  DW_ACL_ET_ARRAY   = 0,
  DW_ACL_ET_VALID   = 1,
  DW_ACL_ET_ACTION  = 2,
  DW_ACL_ET_SHADOW  = 3,
  DW_ACL_ET_RIDMAP  = 4,
  DW_ACL_ET_PRIO    = 5,
  DW_ACL_ET_COUNTER = 6,
  DW_ACL_ET_CONFIG  = 7
};

#define DW_ACL_LOG_STATUS_COUNT_SHIFT   0u
#define DW_ACL_LOG_STATUS_COUNT_MASK    0x000000FFu
#define DW_ACL_LOG_STATUS_DROPPED_SHIFT 16u
#define DW_ACL_LOG_STATUS_DROPPED_MASK  0xFFFF0000u

#define DW_ACL_LOG_HEAD0_TABLE_SHIFT    0u
#define DW_ACL_LOG_HEAD0_TABLE_MASK     0x00000007u
#define DW_ACL_LOG_HEAD0_KIND_DED       (1u << 3)
#define DW_ACL_LOG_HEAD0_SYNDROME_SHIFT 4u
#define DW_ACL_LOG_HEAD0_SYNDROME_MASK  0x0000FFF0u
#define DW_ACL_LOG_HEAD1_ADDR_SHIFT     0u
#define DW_ACL_LOG_HEAD1_ADDR_MASK      0x00FFFFFFu

#define DW_ACL_INJ_CTRL_TABLE_SHIFT     0u
#define DW_ACL_INJ_CTRL_TABLE_MASK      0x00000007u
#define DW_ACL_INJ_CTRL_TWO             (1u << 4)
#define DW_ACL_INJ_CTRL_GO              (1u << 31)
#define DW_ACL_INJ_ADDR_MASK            0x00FFFFFFu
#define DW_ACL_INJ_BITS_BIT0_SHIFT      0u
#define DW_ACL_INJ_BITS_BIT0_MASK       0x0000FFFFu
#define DW_ACL_INJ_BITS_BIT1_SHIFT      16u
#define DW_ACL_INJ_BITS_BIT1_MASK       0xFFFF0000u
#define DW_ACL_CT_ADDR_WORD_BYTES       (1u << 12)

/* Configuration log and injection address of the engine copy of a binding:
 * DW_ACL_REG_BIND(p) | DW_ACL_CFG_ADDR_BIND_ENGINE */
#define DW_ACL_CFG_ADDR_BIND_ENGINE     (1u << 16)

/* Scrub interval reset value, 65,000 cycles below 1 ms to leave room for
 * the length of a pass */
#define DW_ACL_SCRUB_IVL_RESET          360000u

/* Counter snapshot */
#define DW_ACL_SNAP_CTRL_RID_SHIFT      0u
#define DW_ACL_SNAP_CTRL_RID_MASK       0x00000FFFu
#define DW_ACL_SNAP_CTRL_CLEAR          (1u << 16)
#define DW_ACL_SNAP_CTRL_GO             (1u << 31)
#define DW_ACL_SNAP_STATUS_DONE         (1u << 0)
#define DW_ACL_SNAP_STATUS_COUNTER_ERR  (1u << 1)

/* ----------------------------------------------------------------------------
 * Actions
 * ----------------------------------------------------------------------------
 */

#define DW_ACL_ACT_PERMIT         (1ull << 0)
#define DW_ACL_ACT_REDIRECT       (1ull << 1)
#define DW_ACL_ACT_MIRROR         (1ull << 2)
#define DW_ACL_ACT_TRAP           (1ull << 3)
#define DW_ACL_ACT_COUNT          (1ull << 4)
#define DW_ACL_ACT_QUEUE_SHIFT    8u
#define DW_ACL_ACT_QUEUE_MASK     0x000000000000FF00ull
#define DW_ACL_ACT_SESSION_SHIFT  16u
#define DW_ACL_ACT_SESSION_MASK   0x0000000000FF0000ull
#define DW_ACL_ACT_USER_SHIFT     32u
#define DW_ACL_ACT_USER_MASK      0xFFFFFFFF00000000ull

/* ----------------------------------------------------------------------------
 * Commands and completions
 * ----------------------------------------------------------------------------
 */

enum dw_acl_opcode {
  DW_ACL_OP_INSERT = 0x01,
  DW_ACL_OP_DELETE = 0x02,
  DW_ACL_OP_MODIFY = 0x03,
  DW_ACL_OP_READ   = 0x04,
  DW_ACL_OP_BIND   = 0x05,
  DW_ACL_OP_FENCE  = 0x06
};

enum dw_acl_status {
  DW_ACL_ST_OK             = 0x00,
  DW_ACL_ST_RID_IN_USE     = 0x01,
  DW_ACL_ST_RID_UNKNOWN    = 0x02,
  DW_ACL_ST_WRONG_WIDTH    = 0x03,
  DW_ACL_ST_TABLE_FULL     = 0x04,
  DW_ACL_ST_PAIR_NOT_EMPTY = 0x05,
  DW_ACL_ST_MALFORMED      = 0x06,
  DW_ACL_ST_LOST_RECORD    = 0x07
};

#endif /* DW_ACL_REGS_H */

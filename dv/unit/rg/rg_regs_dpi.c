/* ============================================================================
 * rg_regs_dpi.c: register header values for the header check
 * ============================================================================
 */

#include "../../../sw/include/dw_acl_regs.h"

/* The simulator may build this file as C++ */
#ifdef __cplusplus
extern "C" {
#endif

static const unsigned int rg_regs_table[] = {
    /* offsets */
    DW_ACL_REG_ID,
    DW_ACL_REG_VERSION,
    DW_ACL_REG_CONFIG,
    DW_ACL_REG_FEATURES,
    DW_ACL_REG_CTRL,
    DW_ACL_REG_STATUS,
    DW_ACL_REG_IRQ_RAW,
    DW_ACL_REG_IRQ_ENABLE,
    DW_ACL_REG_IRQ_PENDING,
    DW_ACL_REG_RANGE(31),
    DW_ACL_REG_BIND(7),
    DW_ACL_REG_PROF(15, DW_ACL_REG_PROF_CTRL),
    DW_ACL_REG_PROF(15, DW_ACL_REG_PROF_MISS_LO),
    DW_ACL_REG_PROF(15, DW_ACL_REG_PROF_MISS_HI),
    DW_ACL_REG_PROF(15, DW_ACL_REG_PROF_FAIL_LO),
    DW_ACL_REG_PROF(15, DW_ACL_REG_PROF_FAIL_HI),
    DW_ACL_REG_ERR(7, DW_ACL_REG_ERR_SEC),
    DW_ACL_REG_ERR(7, DW_ACL_REG_ERR_DED),
    DW_ACL_REG_LOG_STATUS,
    DW_ACL_REG_LOG_HEAD0,
    DW_ACL_REG_LOG_HEAD1,
    DW_ACL_REG_LOG_POP,
    DW_ACL_REG_INJ_CTRL,
    DW_ACL_REG_INJ_ADDR,
    DW_ACL_REG_INJ_BITS,
    DW_ACL_REG_SCRUB_IVL,
    DW_ACL_REG_SCRUB_PASSES,
    DW_ACL_REG_STAT_CMDS,
    DW_ACL_REG_STAT_REFUSED,
    DW_ACL_REG_STAT_MOVES,
    DW_ACL_REG_STAT_UPD_MAX,
    DW_ACL_REG_STAT_REBUILDS,
    DW_ACL_REG_STAT_RBD_MAX,
    DW_ACL_REG_STAT_BUBBLES,
    DW_ACL_REG_STAT_LOOKUPS,
    DW_ACL_REG_STAT_RESTORE,
    DW_ACL_REG_SNAP_CTRL,
    DW_ACL_REG_SNAP_STATUS,
    DW_ACL_REG_SNAP_PKT_LO,
    DW_ACL_REG_SNAP_PKT_HI,
    DW_ACL_REG_SNAP_BYTE_LO,
    DW_ACL_REG_SNAP_BYTE_HI,
    /* identity */
    DW_ACL_ID_VALUE,
    DW_ACL_VERSION_VALUE,
    /* interrupt and feature bits */
    DW_ACL_IRQ_SEC,
    DW_ACL_IRQ_DED,
    DW_ACL_IRQ_SHADOW_LOST,
    DW_ACL_IRQ_LOG_OVERFLOW,
    DW_ACL_IRQ_CMD_REFUSED,
    DW_ACL_IRQ_COUNTER_ERR,
    DW_ACL_FEATURES_MOVES,
    DW_ACL_FEATURES_SCRUB,
    DW_ACL_FEATURES_COUNTERS,
    DW_ACL_FEATURES_INJECT,
    DW_ACL_FEATURES_ERRLOG,
    /* tables */
    DW_ACL_ET_ARRAY,
    DW_ACL_ET_VALID,
    DW_ACL_ET_ACTION,
    DW_ACL_ET_SHADOW,
    DW_ACL_ET_RIDMAP,
    DW_ACL_ET_PRIO,
    DW_ACL_ET_COUNTER,
    DW_ACL_ET_CONFIG,
    /* key types */
    DW_ACL_KTYPE_IPV4,
    DW_ACL_KTYPE_IPV6,
    DW_ACL_KTYPE_L2,
    /* opcodes */
    DW_ACL_OP_INSERT,
    DW_ACL_OP_DELETE,
    DW_ACL_OP_MODIFY,
    DW_ACL_OP_READ,
    DW_ACL_OP_BIND,
    DW_ACL_OP_FENCE,
    /* statuses */
    DW_ACL_ST_OK,
    DW_ACL_ST_RID_IN_USE,
    DW_ACL_ST_RID_UNKNOWN,
    DW_ACL_ST_WRONG_WIDTH,
    DW_ACL_ST_TABLE_FULL,
    DW_ACL_ST_PAIR_NOT_EMPTY,
    DW_ACL_ST_MALFORMED,
    DW_ACL_ST_LOST_RECORD,
    /* profile control fields */
    DW_ACL_PROF_KTYPE_MASK,
    DW_ACL_PROF_OPT_VLAN,
    DW_ACL_PROF_OPT_DSCP,
    DW_ACL_PROF_OPT_TCPF,
    DW_ACL_PROF_OPT_INPORT,
    /* action fields */
    (unsigned int)DW_ACL_ACT_PERMIT,
    (unsigned int)DW_ACL_ACT_REDIRECT,
    (unsigned int)DW_ACL_ACT_MIRROR,
    (unsigned int)DW_ACL_ACT_TRAP,
    (unsigned int)DW_ACL_ACT_COUNT,
    DW_ACL_ACT_QUEUE_SHIFT,
    DW_ACL_ACT_SESSION_SHIFT,
    DW_ACL_ACT_USER_SHIFT,
    /* range checker fields */
    DW_ACL_RANGE_HIGH_SHIFT,
    DW_ACL_RANGE_RESET,
    DW_ACL_RANGES,
    DW_ACL_PROFILES,
    /* counters, snapshot and scrub */
    DW_ACL_CT_ADDR_WORD_BYTES,
    DW_ACL_SCRUB_IVL_RESET,
    DW_ACL_SNAP_CTRL_RID_MASK,
    DW_ACL_SNAP_CTRL_CLEAR,
    DW_ACL_SNAP_CTRL_GO,
    DW_ACL_SNAP_STATUS_DONE,
    DW_ACL_SNAP_STATUS_COUNTER_ERR,
    DW_ACL_CTRL_SCRUB_EN,
    DW_ACL_CTRL_STATS_CLEAR,
    DW_ACL_STATUS_INIT_DONE,
    DW_ACL_STATUS_ENGINE_BUSY,
    DW_ACL_STATUS_REPAIR,
    DW_ACL_STATUS_LOG_NONEMPTY,
    DW_ACL_INJ_CTRL_TWO,
    DW_ACL_INJ_CTRL_GO,
    DW_ACL_CFG_ADDR_BIND_ENGINE};

int rg_regs_count(void);
unsigned int rg_regs_value(int index);

int rg_regs_count(void) { return (int)(sizeof(rg_regs_table) / sizeof(rg_regs_table[0])); }

unsigned int rg_regs_value(int index) {
  if (index < 0 || index >= rg_regs_count()) return 0xDEADBEEFu;
  return rg_regs_table[index];
}

#ifdef __cplusplus
}
#endif

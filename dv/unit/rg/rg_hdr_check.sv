// ============================================================================
// rg_hdr_check.sv: C register header against the shared definitions
// ============================================================================

module rg_hdr_check (
    output int errors
);

  `include "dw_acl_defs.vh"
  `include "dw_rg_regs.vh"

  import "DPI-C" function int rg_regs_count();
  import "DPI-C" function int unsigned rg_regs_value(input int index);

  /* verilator lint_off WIDTHEXPAND */
  int unsigned expected[$] = '{
      // offsets
      REG_ID,
      REG_VERSION,
      REG_CONFIG,
      REG_FEATURES,
      REG_CTRL,
      REG_STATUS,
      REG_IRQ_RAW,
      REG_IRQ_ENABLE,
      REG_IRQ_PENDING,
      REG_RANGE_BASE + 4 * 31,
      REG_BIND_BASE + 4 * 7,
      REG_PROF_BASE + REG_PROF_STRIDE * 15 + REG_PROF_CTRL,
      REG_PROF_BASE + REG_PROF_STRIDE * 15 + REG_PROF_MISS_LO,
      REG_PROF_BASE + REG_PROF_STRIDE * 15 + REG_PROF_MISS_HI,
      REG_PROF_BASE + REG_PROF_STRIDE * 15 + REG_PROF_FAIL_LO,
      REG_PROF_BASE + REG_PROF_STRIDE * 15 + REG_PROF_FAIL_HI,
      REG_ERR_BASE + 8 * 7,
      REG_ERR_BASE + 8 * 7 + 4,
      REG_LOG_STATUS,
      REG_LOG_HEAD0,
      REG_LOG_HEAD1,
      REG_LOG_POP,
      REG_INJ_CTRL,
      REG_INJ_ADDR,
      REG_INJ_BITS,
      REG_SCRUB_IVL,
      REG_SCRUB_PASSES,
      REG_STAT_CMDS,
      REG_STAT_REFUSED,
      REG_STAT_MOVES,
      REG_STAT_UPD_MAX,
      REG_STAT_REBUILDS,
      REG_STAT_RBD_MAX,
      REG_STAT_BUBBLES,
      REG_STAT_LOOKUPS,
      REG_STAT_RESTORE,
      REG_SNAP_CTRL,
      REG_SNAP_STATUS,
      REG_SNAP_PKT_LO,
      REG_SNAP_PKT_HI,
      REG_SNAP_BYTE_LO,
      REG_SNAP_BYTE_HI,
      // identity
      ACL_ID_VALUE,
      ACL_VERSION_VALUE,
      // interrupt and feature bits
      1 <<
      IRQ_SEC,
      1 << IRQ_DED,
      1 << IRQ_SHADOW_LOST,
      1 << IRQ_LOG_OVERFLOW,
      1 << IRQ_CMD_REFUSED,
      1 << IRQ_COUNTER_ERR,
      1 << FT_MOVES,
      1 << FT_SCRUB,
      1 << FT_COUNTERS,
      1 << FT_INJECT,
      1 << FT_ERRLOG,
      // tables
      ET_ARRAY,
      ET_VALID,
      ET_ACTION,
      ET_SHADOW,
      ET_RIDMAP,
      ET_PRIO,
      ET_COUNTER,
      ET_CONFIG,
      // key types
      KTYPE_IPV4,
      KTYPE_IPV6,
      KTYPE_L2,
      // opcodes
      OP_INSERT,
      OP_DELETE,
      OP_MODIFY,
      OP_READ,
      OP_BIND,
      OP_FENCE,
      // statuses
      ST_OK,
      ST_RID_IN_USE,
      ST_RID_UNKNOWN,
      ST_WRONG_WIDTH,
      ST_TABLE_FULL,
      ST_PAIR_NOT_EMPTY,
      ST_MALFORMED,
      ST_LOST_RECORD,
      // profile control fields
      (
      (1 << PC_KTYPE_W) - 1
      ) <<
      PC_KTYPE_LSB,
      1 << PC_OPT_VLAN,
      1 << PC_OPT_DSCP,
      1 << PC_OPT_TCPF,
      1 << PC_OPT_INPORT,
      // action fields
      1 <<
      ACT_PERMIT,
      1 << ACT_REDIRECT,
      1 << ACT_MIRROR,
      1 << ACT_TRAP,
      1 << ACT_COUNT,
      ACT_QUEUE_LSB,
      ACT_SESSION_LSB,
      ACT_USER_LSB,
      // range checker fields
      RANGE_HIGH_LSB,
      32'h0000_FFFF,
      RANGES,
      PROFILES,
      // counters, snapshot and scrub
      1 <<
      CT_ADDR_WORD,
      SCRUB_IVL_RESET,
      ((1 << SNAP_RID_W) - 1) << SNAP_RID_LSB,
      1 << SNAP_CLEAR,
      1 << SNAP_GO,
      1 << SNAP_DONE,
      1 << SNAP_ERR,
      1 << CTRL_SCRUB_EN,
      1 << CTRL_STATS_CLEAR,
      1 << STATUS_INIT_DONE,
      1 << STATUS_BUSY,
      1 << STATUS_REPAIR,
      1 << STATUS_LOG,
      1 << INJ_TWO,
      1 << INJ_GO,
      1 << CFG_ADDR_ENGINE
  };
  /* verilator lint_on WIDTHEXPAND */

  initial begin
    errors = 0;
    if (rg_regs_count() != expected.size()) begin
      $display("ERROR: header table has %0d entries, expected %0d", rg_regs_count(),
               expected.size());
      errors++;
    end else begin
      foreach (expected[index]) begin
        if (rg_regs_value(index) != expected[index]) begin
          $display("ERROR: header entry %0d is 0x%08h, definitions give 0x%08h", index,
                   rg_regs_value(index), expected[index]);
          errors++;
        end
      end
    end
  end

endmodule

// ============================================================================
// dw_rg_regs.vh: register block fields and build features
// ============================================================================

// Column-aligned tables are kept as written
// verilog_format: off

// Features present in this build, reported in FEATURES. The registers of an
// absent feature read zero and ignore writes.
localparam [31:0] RG_FEATURES        = (1 << FT_ERRLOG) | (1 << FT_INJECT) | (1 << FT_COUNTERS) |
                                      (1 << FT_SCRUB) | (1 << FT_MOVES);

// registers beyond the shared map
localparam [15:0] REG_STAT_RESTORE   = 16'h0960;

// CTRL and STATUS fields
localparam integer CTRL_SCRUB_EN     = 0;
localparam integer CTRL_STATS_CLEAR  = 1;
localparam integer STATUS_INIT_DONE  = 0;
localparam integer STATUS_BUSY       = 1;
localparam integer STATUS_REPAIR     = 2;
localparam integer STATUS_LOG        = 3;

// injection fields
localparam integer INJ_BIT_W         = 16;
localparam integer INJ_TABLE_LSB     = 0;
localparam integer INJ_TWO           = 4;
localparam integer INJ_GO            = 31;

// configuration log and injection address: engine copy of a binding
localparam integer CFG_ADDR_ENGINE   = 16;

// Scrub interval. Passes start this far apart, and a word can sit up to one
// pass length later in the next pass, so 65,000 cycles are left below 1 ms.
localparam [31:0] SCRUB_IVL_RESET    = 32'd360000;

// snapshot fields
localparam integer SNAP_RID_LSB      = 0;
localparam integer SNAP_RID_W        = 12;
localparam integer SNAP_CLEAR        = 16;
localparam integer SNAP_GO           = 31;
localparam integer SNAP_DONE         = 0;
localparam integer SNAP_ERR          = 1;

// counter log address: rule ID, then the word (0 packets, 1 bytes)
localparam integer CT_ADDR_WORD      = 12;
// verilog_format: on

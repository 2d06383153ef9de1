// ============================================================================
// dw_sr_defs.vh: scrubber log address fields and table states
// ============================================================================

// Included after dw_acl_defs.vh inside a module body. Each including module
// uses only some of these constants.
/* verilator lint_off UNUSEDPARAM */

// verilog_format: off

// ----------------------------------------------------------------------------
// Log address fields
// ----------------------------------------------------------------------------

localparam integer LA_ROW_LSB     = 18;
localparam integer LA_STAGE_LSB   = 4;
localparam integer LA_WORD_LSB    = 0;
localparam integer LA_POS_LSB     = 0;
localparam integer LA_BOUNDS      = 16;
localparam integer LA_FREE        = 17;

// ----------------------------------------------------------------------------
// Pending-error table
// ----------------------------------------------------------------------------

localparam integer PEND_ENTRIES   = 8;
localparam integer PEND_IDX_W     = 3;
localparam integer PEND_KEY_W     = ERR_TABLE_W + LOG_ADDR_W;

// Merge window after a write-back, a rebuild or a report-only event. Every
// read in an earlier slot reports within the lookup latency limit.
localparam integer PEND_HOLD      = LATENCY_MAX;
localparam integer PEND_HOLD_W    = $clog2(PEND_HOLD + 1);

localparam integer PEND_AGE_W     = 16;

localparam integer PS_W           = 3;
localparam [2:0] PS_FREE          = 3'd0;
localparam [2:0] PS_WB            = 3'd1;
localparam [2:0] PS_WB_OUT        = 3'd2;
localparam [2:0] PS_DED           = 3'd3;
localparam [2:0] PS_DED_OUT       = 3'd4;
localparam [2:0] PS_RBD           = 3'd5;
localparam [2:0] PS_HOLD          = 3'd6;

// ----------------------------------------------------------------------------
// Injection
// ----------------------------------------------------------------------------

localparam integer INJ_BIT_IN_W   = 16;

// verilog_format: on

/* verilator lint_on UNUSEDPARAM */

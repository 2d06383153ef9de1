// ============================================================================
// dw_ct_defs.vh: counter word and pipeline sizes
// ============================================================================

// Included after dw_acl_defs.vh inside a module body. Each including module
// uses only some of these constants.
/* verilator lint_off UNUSEDPARAM */

// verilog_format: off

localparam integer CT_W          = 64;
localparam integer HALF_W        = CT_W / 2;
localparam integer CT_CHK_W      = dw_chk_w(CT_W);
localparam integer CT_CW_W       = CT_W + CT_CHK_W;
localparam integer CT_ROW_W      = 2 * CT_CW_W;
localparam integer FWD           = 4;
localparam integer CLR_CNT_W     = 3;

// verilog_format: on

/* verilator lint_on UNUSEDPARAM */

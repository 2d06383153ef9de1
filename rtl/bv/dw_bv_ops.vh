// ============================================================================
// dw_bv_ops.vh: array stage operations and pipeline depth
// ============================================================================

// Included after dw_acl_defs.vh inside a module body. Each including module
// uses only some of these constants.
/* verilator lint_off UNUSEDPARAM */

// verilog_format: off

// ----------------------------------------------------------------------------
// Stage operations
// ----------------------------------------------------------------------------

localparam integer BV_OP_W       = 3;

localparam [2:0] BV_OP_NONE      = 3'd0;
localparam [2:0] BV_OP_COL       = 3'd1;
localparam [2:0] BV_OP_COLRV     = 3'd2;
localparam [2:0] BV_OP_SCRUB     = 3'd3;
localparam [2:0] BV_OP_REPAIR    = 3'd4;
localparam [2:0] BV_OP_SECWB     = 3'd5;
localparam [2:0] BV_OP_INJ       = 3'd6;
localparam [2:0] BV_OP_INIT      = 3'd7;

// ----------------------------------------------------------------------------
// Valid matrix operations
// ----------------------------------------------------------------------------

localparam [2:0] BV_VOP_NONE     = 3'd0;
localparam [2:0] BV_VOP_REPAIR   = 3'd1;
localparam [2:0] BV_VOP_SECWB    = 3'd2;
localparam [2:0] BV_VOP_INJ      = 3'd3;
localparam [2:0] BV_VOP_SCRUB    = 3'd4;

// ----------------------------------------------------------------------------
// Geometry
// ----------------------------------------------------------------------------

localparam integer VAL_CW_W      = VAL_DATA_W + VAL_CHK_W;
localparam integer VAL_BIT_W     = $clog2(VAL_DATA_W);
localparam integer BV_PAY_W      = STRIDE + TC_STR_W;

// Slot entry to bv_out_*: entry register, valid matrix, one cycle per stage
localparam integer BV_LATENCY    = STAGES + 2;

// verilog_format: on

/* verilator lint_on UNUSEDPARAM */

// ============================================================================
// dw_acl_cfg_proof.vh: proof-size build for formal runs
// ============================================================================

// Column-aligned tables are kept as written
// verilog_format: off
localparam integer CFG_ROWS       = 2;
localparam integer CFG_SLOTS      = 8;
localparam integer CFG_STRIDE     = 2;
localparam integer CFG_KEY_BITS   = 12;
localparam integer CFG_RULE_IDS   = 16;
localparam integer CFG_RES_DEPTH  = 128;
// verilog_format: on

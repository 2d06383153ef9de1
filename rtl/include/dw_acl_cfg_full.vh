// ============================================================================
// dw_acl_cfg_full.vh: full-size build configuration
// ============================================================================

// Column-aligned tables are kept as written
// verilog_format: off
localparam integer CFG_ROWS       = 16;
localparam integer CFG_SLOTS      = 256;
localparam integer CFG_STRIDE     = 4;
localparam integer CFG_KEY_BITS   = 192;
localparam integer CFG_RULE_IDS   = 4096;
localparam integer CFG_RES_DEPTH  = 128;
// verilog_format: on

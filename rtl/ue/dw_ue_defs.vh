// ============================================================================
// dw_ue_defs.vh: update engine token programs and placement results
// ============================================================================

// Each including module uses its own subset
/* verilator lint_save */
/* verilator lint_off UNUSEDPARAM */

localparam [2:0] PRG_NONE = 3'd0;
localparam [2:0] PRG_INSERT = 3'd1;
localparam [2:0] PRG_MODIFY = 3'd2;
localparam [2:0] PRG_DELETE = 3'd3;
localparam [2:0] PRG_ACTION = 3'd4;
localparam [2:0] PRG_BIND = 3'd5;
localparam [2:0] PRG_MOVE = 3'd6;
localparam [2:0] PRG_ERASE = 3'd7;

// Command sequence states
localparam [4:0] EX_IDLE = 5'd0;
localparam [4:0] EX_DECODE = 5'd1;
localparam [4:0] EX_MAP = 5'd2;
localparam [4:0] EX_REC = 5'd3;
localparam [4:0] EX_PLACE = 5'd4;
localparam [4:0] EX_TARGET = 5'd5;
localparam [4:0] EX_BIND = 5'd6;
localparam [4:0] EX_ISSUE = 5'd7;
localparam [4:0] EX_WRITE = 5'd8;
localparam [4:0] EX_RETIRE = 5'd9;
localparam [4:0] EX_BOUND = 5'd10;
localparam [4:0] EX_SCAN = 5'd11;
localparam [4:0] EX_MV_SRC = 5'd12;
localparam [4:0] EX_MV_ISSUE = 5'd13;
localparam [4:0] EX_MV_DST = 5'd14;
localparam [4:0] EX_MV_OLD = 5'd15;
localparam [4:0] EX_PRED = 5'd16;
localparam [4:0] EX_PRED_REC = 5'd17;
localparam [4:0] EX_RS_VAC = 5'd18;
localparam [4:0] EX_RESEND = 5'd19;
localparam [4:0] EX_ERASE = 5'd20;
localparam [4:0] EX_ERASE_WR = 5'd21;
localparam [4:0] EX_FIXED = 5'd22;
localparam [4:0] EX_HOLD = 5'd23;

localparam [1:0] PL_OK = 2'd0;
localparam [1:0] PL_FULL = 2'd1;
localparam [1:0] PL_MOVE = 2'd2;

// Restoration blocks: aligned groups of 16 slots, or the whole row when shorter
localparam integer BLOCK = (SLOTS < 16) ? SLOTS : 16;
localparam integer BLOCK_SH = $clog2(BLOCK);
localparam integer BLOCK_SH_W = (BLOCK_SH > 0) ? BLOCK_SH : 1;
localparam integer BPR = SLOTS / BLOCK;
localparam integer BPR_SH = $clog2(BPR);
localparam integer NBLK = ROWS * BPR;
localparam integer BLK_W = (NBLK > 1) ? $clog2(NBLK) : 1;

/* verilator lint_restore */

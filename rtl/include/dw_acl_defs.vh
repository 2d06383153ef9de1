// ============================================================================
// dw_acl_defs.vh: shared sizes, field layouts and codes
// ============================================================================

// Column-aligned tables are kept as written
// verilog_format: off
`ifdef DW_ACL_CFG_PROOF
`include "dw_acl_cfg_proof.vh"
`elsif DW_ACL_CFG_SMALL
`include "dw_acl_cfg_small.vh"
`else
`include "dw_acl_cfg_full.vh"
`endif

// ----------------------------------------------------------------------------
// SECDED check width
// ----------------------------------------------------------------------------

// Extended Hamming: smallest r with 2^r >= data + r + 1, plus overall parity
function integer dw_chk_w;
  input integer data_w;
  integer r;
  begin
    r = 1;
    while ((1 << r) < (data_w + r + 1)) r = r + 1;
    dw_chk_w = r + 1;
  end
endfunction

// ----------------------------------------------------------------------------
// Array geometry
// ----------------------------------------------------------------------------

localparam integer ROWS       = CFG_ROWS;
localparam integer PAIRS      = CFG_ROWS / 2;
localparam integer SLOTS      = CFG_SLOTS;
localparam integer STRIDE     = CFG_STRIDE;
localparam integer KEY_BITS   = CFG_KEY_BITS;
localparam integer STAGES     = CFG_KEY_BITS / CFG_STRIDE;
localparam integer WORDS      = 1 << CFG_STRIDE;
localparam integer RULE_IDS   = CFG_RULE_IDS;
localparam integer RES_DEPTH  = CFG_RES_DEPTH;

localparam integer ROW_W      = (ROWS > 1) ? $clog2(ROWS) : 1;
localparam integer PAIR_W     = (PAIRS > 1) ? $clog2(PAIRS) : 1;
localparam integer SLOT_W     = $clog2(SLOTS);
localparam integer STAGE_W    = (STAGES > 1) ? $clog2(STAGES) : 1;
localparam integer WORD_W     = STRIDE;
localparam integer POS_W      = ROW_W + SLOT_W;
localparam integer RID_W      = $clog2(RULE_IDS);
localparam integer POSITIONS  = ROWS * SLOTS;

// array word: one bit per slot
localparam integer ARR_DATA_W = SLOTS;
localparam integer ARR_CHK_W  = dw_chk_w(ARR_DATA_W);
localparam integer ARR_CW_W   = ARR_DATA_W + ARR_CHK_W;
localparam integer ARR_BIT_W  = $clog2(ARR_CW_W);

// valid matrix: 64-bit words per row
localparam integer VAL_DATA_W = (SLOTS < 64) ? SLOTS : 64;
localparam integer VWORDS     = SLOTS / VAL_DATA_W;
localparam integer VWORD_W    = (VWORDS > 1) ? $clog2(VWORDS) : 1;
localparam integer VAL_CHK_W  = dw_chk_w(VAL_DATA_W);

// ----------------------------------------------------------------------------
// Rules, profiles and actions
// ----------------------------------------------------------------------------

localparam integer PROFILES   = 16;
localparam integer PROF_W     = 4;
localparam integer PRIO_W     = 16;
localparam integer ACT_W      = 64;
localparam integer LEN_W      = 14;
localparam integer RANGES     = 32;
localparam integer RANGE_W    = 32;

// action table word: action and rule ID under one code
localparam integer AT_DATA_W  = ACT_W + RID_W;
localparam integer AT_CHK_W   = dw_chk_w(AT_DATA_W);
localparam integer AT_CW_W    = AT_DATA_W + AT_CHK_W;

// action fields
localparam integer ACT_PERMIT       = 0;
localparam integer ACT_REDIRECT     = 1;
localparam integer ACT_MIRROR       = 2;
localparam integer ACT_TRAP         = 3;
localparam integer ACT_COUNT        = 4;
localparam integer ACT_QUEUE_LSB    = 8;
localparam integer ACT_QUEUE_W      = 8;
localparam integer ACT_SESSION_LSB  = 16;
localparam integer ACT_SESSION_W    = 8;
localparam integer ACT_USER_LSB     = 32;
localparam integer ACT_USER_W       = 32;

// profile control register fields
localparam integer PROF_CTRL_W      = 8;
localparam integer PC_KTYPE_LSB     = 0;
localparam integer PC_KTYPE_W       = 2;
localparam integer PC_OPT_VLAN      = 4;
localparam integer PC_OPT_DSCP      = 5;
localparam integer PC_OPT_TCPF      = 6;
localparam integer PC_OPT_INPORT    = 7;

localparam [1:0] KTYPE_IPV4         = 2'd0;
localparam [1:0] KTYPE_IPV6         = 2'd1;
localparam [1:0] KTYPE_L2           = 2'd2;

// pair binding state: profile, bound, wide
localparam integer BIND_W           = 6;
localparam integer BD_PROF_LSB      = 0;
localparam integer BD_BOUND         = 4;
localparam integer BD_WIDE          = 5;

// ----------------------------------------------------------------------------
// Lookup beat (512 bits) and tuser
// ----------------------------------------------------------------------------

localparam integer LK_DATA_W        = 512;
localparam integer LK_USER_W        = 18;
localparam integer LK_USER_PROF_LSB = 0;
localparam integer LK_USER_LEN_LSB  = 4;

localparam integer LK_DMAC_LSB      = 0;
localparam integer LK_SMAC_LSB      = 48;
localparam integer LK_ETYPE_LSB     = 96;
localparam integer LK_VLAN_LSB      = 112;
localparam integer LK_DIP_LSB       = 128;
localparam integer LK_SIP_LSB       = 256;
localparam integer LK_PROTO_LSB     = 384;
localparam integer LK_DSCP_LSB      = 392;
localparam integer LK_ECN_LSB       = 398;
localparam integer LK_SPORT_LSB     = 400;
localparam integer LK_DPORT_LSB     = 416;
localparam integer LK_TCPF_LSB      = 432;
localparam integer LK_INPORT_LSB    = 440;
localparam integer LK_HVALID_LSB    = 448;

// VLAN tag control information
localparam integer VLAN_VID_LSB     = 0;
localparam integer VLAN_VID_W       = 12;
localparam integer VLAN_PCP_LSB     = 13;
localparam integer VLAN_PCP_W       = 3;

// header-valid flags
localparam integer HV_VLAN          = 0;
localparam integer HV_IPV4          = 1;
localparam integer HV_IPV6          = 2;
localparam integer HV_L4            = 3;
localparam integer HV_TCP           = 4;

// ----------------------------------------------------------------------------
// Key layouts
// ----------------------------------------------------------------------------

localparam integer KEY_NARROW_W     = 192;
localparam integer KEY_WIDE_W       = 384;
localparam integer KEY_RANGE_W      = 32;

// IPv4 5-tuple, narrow
localparam integer K4_SIP_LSB       = 0;
localparam integer K4_DIP_LSB       = 32;
localparam integer K4_PROTO_LSB     = 64;
localparam integer K4_SPORT_LSB     = 72;
localparam integer K4_DPORT_LSB     = 88;
localparam integer K4_DSCP_LSB      = 104;
localparam integer K4_TCPF_LSB      = 110;
localparam integer K4_VID_LSB       = 118;
localparam integer K4_PCP_LSB       = 130;
localparam integer K4_INPORT_LSB    = 133;
localparam integer K4_RANGE_LSB     = 160;

// L2, narrow
localparam integer KL2_DMAC_LSB     = 0;
localparam integer KL2_SMAC_LSB     = 48;
localparam integer KL2_ETYPE_LSB    = 96;
localparam integer KL2_VID_LSB      = 112;
localparam integer KL2_PCP_LSB      = 124;
localparam integer KL2_INPORT_LSB   = 127;
localparam integer KL2_DSCP_LSB     = 135;
localparam integer KL2_TCPF_LSB     = 141;
localparam integer KL2_RANGE_LSB    = 160;

// IPv6 5-tuple, wide (odd row of the pair takes bits 383:192)
localparam integer K6_SIP_LSB       = 0;
localparam integer K6_DIP_LSB       = 128;
localparam integer K6_NH_LSB        = 256;
localparam integer K6_SPORT_LSB     = 264;
localparam integer K6_DPORT_LSB     = 280;
localparam integer K6_DSCP_LSB      = 296;
localparam integer K6_TCPF_LSB      = 302;
localparam integer K6_VID_LSB       = 310;
localparam integer K6_PCP_LSB       = 322;
localparam integer K6_INPORT_LSB    = 325;
localparam integer K6_RANGE_LSB     = 352;

// range hits: checkers 0..15 on the source port, 16..31 on the destination
localparam integer RG_SPORT_FIRST   = 0;
localparam integer RG_DPORT_FIRST   = 16;
localparam integer RANGE_LOW_LSB    = 0;
localparam integer RANGE_HIGH_LSB   = 16;

// ----------------------------------------------------------------------------
// Result beat (128 bits)
// ----------------------------------------------------------------------------

localparam integer RS_DATA_W        = 128;
localparam integer RS_ACT_LSB       = 0;
localparam integer RS_RID_LSB       = 64;
localparam integer RS_RID_W         = 12;
localparam integer RS_PROF_LSB      = 76;
localparam integer RS_HIT           = 80;
localparam integer RS_MISS          = 81;
localparam integer RS_FAILSAFE      = 82;
localparam integer RS_ERROR         = 83;
localparam integer RS_LEN_LSB       = 84;

// ----------------------------------------------------------------------------
// Command and completion beats (256 bits)
// ----------------------------------------------------------------------------

localparam integer CMD_DATA_W       = 256;
localparam integer CMD_OP_LSB       = 0;
localparam integer CMD_OP_W         = 8;
localparam integer CMD_TAG_LSB      = 16;
localparam integer CMD_TAG_W        = 16;
localparam integer CMD_RID_LSB      = 32;
localparam integer CMD_RID_W        = 12;
localparam integer CMD_PROF_LSB     = 44;
localparam integer CMD_WIDE         = 48;
localparam integer CMD_ACTONLY      = 49;
localparam integer CMD_UNBIND       = 50;
localparam integer CMD_PAIR_LSB     = 56;
localparam integer CMD_PAIR_W       = 4;
localparam integer CMD_PRIO_LSB     = 64;
localparam integer CMD_ACT_LSB      = 128;

localparam [7:0] OP_INSERT          = 8'h01;
localparam [7:0] OP_DELETE          = 8'h02;
localparam [7:0] OP_MODIFY          = 8'h03;
localparam [7:0] OP_READ            = 8'h04;
localparam [7:0] OP_BIND            = 8'h05;
localparam [7:0] OP_FENCE           = 8'h06;

localparam integer CPL_OP_LSB       = 0;
localparam integer CPL_STATUS_LSB   = 8;
localparam integer CPL_TAG_LSB      = 16;
localparam integer CPL_RID_LSB      = 32;
localparam integer CPL_MOVES_LSB    = 48;
localparam integer CPL_MOVES_W      = 8;
localparam integer CPL_POS_LSB      = 64;
localparam integer CPL_POS_W        = 16;
localparam integer CPL_PRIO_LSB     = 80;
localparam integer CPL_PROF_LSB     = 96;
localparam integer CPL_WIDE         = 100;
localparam integer CPL_PRED_LSB     = 112;
localparam integer CPL_PRED_W       = 12;
localparam integer CPL_PRED_VALID   = 127;
localparam integer CPL_ACT_LSB      = 128;

localparam [7:0] ST_OK              = 8'h00;
localparam [7:0] ST_RID_IN_USE      = 8'h01;
localparam [7:0] ST_RID_UNKNOWN     = 8'h02;
localparam [7:0] ST_WRONG_WIDTH     = 8'h03;
localparam [7:0] ST_TABLE_FULL      = 8'h04;
localparam [7:0] ST_PAIR_NOT_EMPTY  = 8'h05;
localparam [7:0] ST_MALFORMED       = 8'h06;
localparam [7:0] ST_LOST_RECORD     = 8'h07;

// ----------------------------------------------------------------------------
// Slot-stream tokens
// ----------------------------------------------------------------------------

localparam integer TOK_KIND_W       = 4;

localparam [3:0] TK_NONE            = 4'd0;
localparam [3:0] TK_COL             = 4'd1;
localparam [3:0] TK_VALID           = 4'd2;
localparam [3:0] TK_ACT             = 4'd3;
localparam [3:0] TK_BIND            = 4'd4;
localparam [3:0] TK_FLAG            = 4'd5;
localparam [3:0] TK_REPAIR          = 4'd6;
localparam [3:0] TK_VREPAIR         = 4'd7;
localparam [3:0] TK_SECWB           = 4'd8;
localparam [3:0] TK_COLRV           = 4'd9;
localparam [3:0] TK_SCRUB           = 4'd10;
localparam [3:0] TK_ASCRUB          = 4'd11;
localparam [3:0] TK_INJ             = 4'd12;

// Column write of one slot in all words of every stage of the pair's rows.
// Each stage of each row gets the slot's new and old stride; the old-live
// bit of a row forces the old bits to zero (empty record). A mask bit of 1
// compares the key bit. The read-verified column write uses the word and the
// new bit of each stage instead, one word per token.
localparam integer TC_STR_W         = 4 * STRIDE;
localparam integer TC_STR_NV        = 0;
localparam integer TC_STR_NM        = STRIDE;
localparam integer TC_STR_OV        = 2 * STRIDE;
localparam integer TC_STR_OM        = 3 * STRIDE;
localparam integer TC_PAIR          = TOK_KIND_W;
localparam integer TC_ROWEN         = TC_PAIR + PAIR_W;
localparam integer TC_SLOT          = TC_ROWEN + 2;
localparam integer TC_WORD          = TC_SLOT + SLOT_W;
localparam integer TC_NEW0          = TC_WORD + WORD_W;
localparam integer TC_NEW1          = TC_NEW0 + STAGES;
localparam integer TC_OLIVE         = TC_NEW1 + STAGES;
localparam integer TC_STR           = TC_OLIVE + 2;
localparam integer TC_END           = TC_STR + 2 * STAGES * TC_STR_W;

// valid set, clear or swap, with counter clear
localparam integer TV_SET_EN        = TOK_KIND_W;
localparam integer TV_SET_ROW       = TV_SET_EN + 1;
localparam integer TV_SET_SLOT      = TV_SET_ROW + ROW_W;
localparam integer TV_SET_WIDE      = TV_SET_SLOT + SLOT_W;
localparam integer TV_CLR_EN        = TV_SET_WIDE + 1;
localparam integer TV_CLR_ROW       = TV_CLR_EN + 1;
localparam integer TV_CLR_SLOT      = TV_CLR_ROW + ROW_W;
localparam integer TV_CLR_WIDE      = TV_CLR_SLOT + SLOT_W;
localparam integer TV_CTR_CLR       = TV_CLR_WIDE + 1;
localparam integer TV_RID           = TV_CTR_CLR + 1;
localparam integer TV_END           = TV_RID + RID_W;

// action write
localparam integer TA_POS           = TOK_KIND_W;
localparam integer TA_ACT           = TA_POS + POS_W;
localparam integer TA_RID           = TA_ACT + ACT_W;
localparam integer TA_END           = TA_RID + RID_W;

// pair bind
localparam integer TB_PAIR          = TOK_KIND_W;
localparam integer TB_BOUND         = TB_PAIR + PAIR_W;
localparam integer TB_PROF          = TB_BOUND + 1;
localparam integer TB_WIDE          = TB_PROF + PROF_W;
localparam integer TB_END           = TB_WIDE + 1;

// row repair flag set or clear, one reason per open rebuild
localparam integer FLAG_REASON_W    = 3;
localparam integer TF_ROW           = TOK_KIND_W;
localparam integer TF_SET           = TF_ROW + ROW_W;
localparam integer TF_REASON        = TF_SET + 1;
localparam integer TF_END           = TF_REASON + FLAG_REASON_W;

// array repair write; the word itself is on a held bus beside the stream
localparam integer TR_ROW           = TOK_KIND_W;
localparam integer TR_STAGE         = TR_ROW + ROW_W;
localparam integer TR_WORD          = TR_STAGE + STAGE_W;
localparam integer TR_END           = TR_WORD + WORD_W;

// valid row repair write
localparam integer TVR_ROW          = TOK_KIND_W;
localparam integer TVR_VWORD        = TVR_ROW + ROW_W;
localparam integer TVR_DATA         = TVR_VWORD + VWORD_W;
localparam integer TVR_CHK          = TVR_DATA + VAL_DATA_W;
localparam integer TVR_END          = TVR_CHK + VAL_CHK_W;

// SEC write-back: one bit with its corrected value
localparam integer ERR_TABLE_W      = 3;
localparam integer WB_BIT_W         = (ARR_BIT_W > 7) ? ARR_BIT_W : 7;
localparam integer TW_TABLE         = TOK_KIND_W;
localparam integer TW_ROW           = TW_TABLE + ERR_TABLE_W;
localparam integer TW_STAGE         = TW_ROW + ROW_W;
localparam integer TW_WORD          = TW_STAGE + STAGE_W;
localparam integer TW_POS           = TW_WORD + WORD_W;
localparam integer TW_BIT           = TW_POS + POS_W;
localparam integer TW_VALUE         = TW_BIT + WB_BIT_W;
localparam integer TW_END           = TW_VALUE + 1;

// array scrub read and action scrub read
localparam integer TS_WORD          = TOK_KIND_W;
localparam integer TS_END           = TS_WORD + WORD_W;
localparam integer TAS_POS          = TOK_KIND_W;
localparam integer TAS_END          = TAS_POS + POS_W;

// error injection: flip one or two bits without touching check bits
localparam integer TI_TABLE         = TOK_KIND_W;
localparam integer TI_ROW           = TI_TABLE + ERR_TABLE_W;
localparam integer TI_STAGE         = TI_ROW + ROW_W;
localparam integer TI_WORD          = TI_STAGE + STAGE_W;
localparam integer TI_POS           = TI_WORD + WORD_W;
localparam integer TI_BIT0          = TI_POS + POS_W;
localparam integer TI_BIT1          = TI_BIT0 + WB_BIT_W;
localparam integer TI_TWO           = TI_BIT1 + WB_BIT_W;
localparam integer TI_END           = TI_TWO + 1;

localparam integer TOK_W_A          = (TC_END > TA_END) ? TC_END : TA_END;
localparam integer TOK_W_B          = (TVR_END > TI_END) ? TVR_END : TI_END;
localparam integer TOK_W            = (TOK_W_A > TOK_W_B) ? TOK_W_A : TOK_W_B;

// Tokens applied past the array ride in the sideband, cut to the action
// write's length; every kind listed in the specification as late fits in it.
localparam integer LTOK_W           = TA_END;

// ----------------------------------------------------------------------------
// Lookup sideband carried beside the slot from array entry to result
// ----------------------------------------------------------------------------

localparam integer SD_LK            = 0;
localparam integer SD_PROF          = SD_LK + 1;
localparam integer SD_LEN           = SD_PROF + PROF_W;
localparam integer SD_ROWMASK       = SD_LEN + LEN_W;
localparam integer SD_WIDE          = SD_ROWMASK + ROWS;
localparam integer SD_LTOK          = SD_WIDE + PAIRS;
localparam integer SIDE_W           = SD_LTOK + LTOK_W;

// ----------------------------------------------------------------------------
// Rule shadow, rule ID map and priority index
// ----------------------------------------------------------------------------

// Key word of a record: the value and mask strides of up to 8 consecutive
// stages. Stage i of word k holds its value at [2*STRIDE*i +: STRIDE] and its
// mask at [2*STRIDE*i+STRIDE +: STRIDE].
localparam integer SH_KW_STAGES     = (STAGES < 8) ? STAGES : 8;
localparam integer SH_KWORDS        = STAGES / SH_KW_STAGES;
localparam integer SH_KW_DATA_W     = 2 * STRIDE * SH_KW_STAGES;
localparam integer SH_KW_CHK_W      = dw_chk_w(SH_KW_DATA_W);
localparam integer SH_KW_W          = SH_KW_DATA_W + SH_KW_CHK_W;
localparam integer SH_KEY_W         = SH_KWORDS * SH_KW_W;

// meta word of a record
localparam integer SH_STATE_LSB     = 0;
localparam integer SH_STATE_W       = 2;
localparam integer SH_WIDE          = 2;
localparam integer SH_PROF_LSB      = 3;
localparam integer SH_PRIO_LSB      = SH_PROF_LSB + PROF_W;
localparam integer SH_RID_LSB       = SH_PRIO_LSB + PRIO_W;
localparam integer SH_ACT_LSB       = SH_RID_LSB + RID_W;
localparam integer SH_META_W        = SH_ACT_LSB + ACT_W;
localparam integer SH_META_CHK_W    = dw_chk_w(SH_META_W);

localparam [1:0] SH_EMPTY           = 2'd0;
localparam [1:0] SH_VALID           = 2'd1;
localparam [1:0] SH_STALE           = 2'd2;
localparam [1:0] SH_UNKNOWN         = 2'd3;

// one logical bank per row parity, addressed by pair * SLOTS + slot
localparam integer SH_BANK_DEPTH    = PAIRS * SLOTS;
localparam integer SH_ADDR_W        = $clog2(SH_BANK_DEPTH);

// physical record banks: row r sits in bank r mod SH_PBANKS, so that no bank
// holds more than two rows; bank k serves row parity k mod 2
localparam integer SH_PBANKS        = (ROWS < 8) ? ROWS : 8;
localparam integer SH_PBANK_W       = $clog2(SH_PBANKS);
localparam integer SH_PSEL_W        = SH_PBANK_W - 1;
localparam integer SH_PDEPTH        = (ROWS / SH_PBANKS) * SLOTS;
localparam integer SH_PADDR_W       = $clog2(SH_PDEPTH);

localparam integer SH_PSEL_MAX      = SH_PBANKS / 2 - 1;
localparam integer SH_SLOT_MAX      = SLOTS - 1;
localparam [SH_ADDR_W-1:0] SH_PSEL_MASK = SH_PSEL_MAX[SH_ADDR_W-1:0];
localparam [SH_ADDR_W-1:0] SH_SLOT_MASK = SH_SLOT_MAX[SH_ADDR_W-1:0];

// The bank and the address are formed wide and cut
/* verilator lint_save */
/* verilator lint_off UNUSEDSIGNAL */

// physical bank of a record from its address and row parity
function automatic [SH_PBANK_W-1:0] sh_pbank;
  input [SH_ADDR_W-1:0] addr;
  input parity;
  reg [SH_ADDR_W+SLOT_W:0] wide;
  begin
    wide = ({{(SLOT_W + 1) {1'b0}}, addr} >> SLOT_W) & {{(SLOT_W + 1) {1'b0}}, SH_PSEL_MASK};
    wide = (wide << 1) | {{(SH_ADDR_W + SLOT_W) {1'b0}}, parity};
    sh_pbank = wide[SH_PBANK_W-1:0];
  end
endfunction

// address of a record within its physical bank
function automatic [SH_PADDR_W-1:0] sh_paddr;
  input [SH_ADDR_W-1:0] addr;
  reg [SH_ADDR_W+SLOT_W+SH_PSEL_W:0] wide;
  begin
    wide = {{(SLOT_W + SH_PSEL_W + 1) {1'b0}}, addr} >> (SLOT_W + SH_PSEL_W);
    wide = (wide << SLOT_W) | {{(SLOT_W + SH_PSEL_W + 1) {1'b0}}, addr & SH_SLOT_MASK};
    sh_paddr = wide[SH_PADDR_W-1:0];
  end
endfunction

/* verilator lint_restore */

// rule ID map entry
localparam integer RM_POS_LSB       = 0;
localparam integer RM_INUSE         = POS_W;
localparam integer RM_DATA_W        = POS_W + 1;
localparam integer RM_CHK_W         = dw_chk_w(RM_DATA_W);

// priority index entry
localparam integer PI_CHK_W         = dw_chk_w(PRIO_W);

// ----------------------------------------------------------------------------
// Error tables
// ----------------------------------------------------------------------------

localparam [2:0] ET_ARRAY           = 3'd0;
localparam [2:0] ET_VALID           = 3'd1;
localparam [2:0] ET_ACTION          = 3'd2;
localparam [2:0] ET_SHADOW          = 3'd3;
localparam [2:0] ET_RIDMAP          = 3'd4;
localparam [2:0] ET_PRIO            = 3'd5;
localparam [2:0] ET_COUNTER         = 3'd6;
localparam [2:0] ET_CONFIG          = 3'd7;

// syndrome log entry: table, kind, syndrome, address
localparam integer ERR_TABLES       = 8;
localparam integer LOG_SYN_W        = 12;
localparam integer LOG_ADDR_W       = 24;

// ----------------------------------------------------------------------------
// Timing limits
// ----------------------------------------------------------------------------

localparam integer LK_ENTRY_MAX     = 16;
localparam integer INIT_CYCLES_MAX  = 16384;
localparam integer LATENCY_MAX      = 128;

// front-end depths: lookup accept to slot entry, token handshake to entry
localparam integer KB_CYCLES        = 2;
localparam integer RE_CYCLES        = 2;
localparam integer SS_CYCLES        = 2;
localparam integer LK_ENTRY_CYCLES  = KB_CYCLES + RE_CYCLES + SS_CYCLES;
localparam integer TOK_ENTRY_CYCLES = SS_CYCLES;

// ----------------------------------------------------------------------------
// Register map (byte offsets)
// ----------------------------------------------------------------------------

localparam integer AXIL_ADDR_W      = 16;
localparam integer AXIL_DATA_W      = 32;

localparam [15:0] REG_ID            = 16'h0000;
localparam [15:0] REG_VERSION       = 16'h0004;
localparam [15:0] REG_CONFIG        = 16'h0008;
localparam [15:0] REG_FEATURES      = 16'h000C;
localparam [15:0] REG_CTRL          = 16'h0010;
localparam [15:0] REG_STATUS        = 16'h0014;
localparam [15:0] REG_IRQ_RAW       = 16'h0020;
localparam [15:0] REG_IRQ_ENABLE    = 16'h0024;
localparam [15:0] REG_IRQ_PENDING   = 16'h0028;
localparam [15:0] REG_RANGE_BASE    = 16'h0100;
localparam [15:0] REG_BIND_BASE     = 16'h0200;
localparam [15:0] REG_PROF_BASE     = 16'h0400;
localparam [15:0] REG_PROF_STRIDE   = 16'h0020;
localparam [15:0] REG_PROF_CTRL     = 16'h0000;
localparam [15:0] REG_PROF_MISS_LO  = 16'h0008;
localparam [15:0] REG_PROF_MISS_HI  = 16'h000C;
localparam [15:0] REG_PROF_FAIL_LO  = 16'h0010;
localparam [15:0] REG_PROF_FAIL_HI  = 16'h0014;
localparam [15:0] REG_ERR_BASE      = 16'h0800;
localparam [15:0] REG_LOG_STATUS    = 16'h0880;
localparam [15:0] REG_LOG_HEAD0     = 16'h0884;
localparam [15:0] REG_LOG_HEAD1     = 16'h0888;
localparam [15:0] REG_LOG_POP       = 16'h088C;
localparam [15:0] REG_INJ_CTRL      = 16'h0900;
localparam [15:0] REG_INJ_ADDR      = 16'h0904;
localparam [15:0] REG_INJ_BITS      = 16'h0908;
localparam [15:0] REG_SCRUB_IVL     = 16'h0920;
localparam [15:0] REG_SCRUB_PASSES  = 16'h0924;
localparam [15:0] REG_STAT_CMDS     = 16'h0940;
localparam [15:0] REG_STAT_REFUSED  = 16'h0944;
localparam [15:0] REG_STAT_MOVES    = 16'h0948;
localparam [15:0] REG_STAT_UPD_MAX  = 16'h094C;
localparam [15:0] REG_STAT_REBUILDS = 16'h0950;
localparam [15:0] REG_STAT_RBD_MAX  = 16'h0954;
localparam [15:0] REG_STAT_BUBBLES  = 16'h0958;
localparam [15:0] REG_STAT_LOOKUPS  = 16'h095C;
localparam [15:0] REG_SNAP_CTRL     = 16'h0A00;
localparam [15:0] REG_SNAP_STATUS   = 16'h0A04;
localparam [15:0] REG_SNAP_PKT_LO   = 16'h0A08;
localparam [15:0] REG_SNAP_PKT_HI   = 16'h0A0C;
localparam [15:0] REG_SNAP_BYTE_LO  = 16'h0A10;
localparam [15:0] REG_SNAP_BYTE_HI  = 16'h0A14;

localparam [31:0] ACL_ID_VALUE      = 32'h4457_4143;
localparam [31:0] ACL_VERSION_VALUE = 32'h0001_0000;

// feature bits of REG_FEATURES
localparam integer FT_MOVES         = 0;
localparam integer FT_SCRUB         = 1;
localparam integer FT_COUNTERS      = 2;
localparam integer FT_INJECT        = 3;
localparam integer FT_ERRLOG        = 4;

// interrupt bits
localparam integer IRQ_SEC          = 0;
localparam integer IRQ_DED          = 1;
localparam integer IRQ_SHADOW_LOST  = 2;
localparam integer IRQ_LOG_OVERFLOW = 3;
localparam integer IRQ_CMD_REFUSED  = 4;
localparam integer IRQ_COUNTER_ERR  = 5;
localparam integer IRQ_W            = 6;
// verilog_format: on

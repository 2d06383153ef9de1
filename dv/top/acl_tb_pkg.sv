// ============================================================================
// acl_tb_pkg.sv: testbench copies of the block's formats and codes
// ============================================================================

package acl_tb_pkg;

  // ==========================================================================
  // Build geometry
  // ==========================================================================

`ifdef DW_ACL_CFG_PROOF
  `include "dw_acl_cfg_proof.vh"
`elsif DW_ACL_CFG_SMALL
  `include "dw_acl_cfg_small.vh"
`else
  `include "dw_acl_cfg_full.vh"
`endif

  localparam int ROWS = CFG_ROWS;
  localparam int PAIRS = CFG_ROWS / 2;
  localparam int SLOTS = CFG_SLOTS;
  localparam int STRIDE = CFG_STRIDE;
  localparam int KEY_BITS = CFG_KEY_BITS;
  localparam int STAGES = CFG_KEY_BITS / CFG_STRIDE;
  localparam int WORDS = 1 << CFG_STRIDE;
  localparam int RULE_IDS = CFG_RULE_IDS;
  localparam int RES_DEPTH = CFG_RES_DEPTH;
  localparam int POSITIONS = CFG_ROWS * CFG_SLOTS;

  // ==========================================================================
  // Clock and limits
  // ==========================================================================

  localparam real CLK_MHZ = 425.0;
  localparam real LINE_MPPS = 297.6;
  localparam int LATENCY_LIMIT = 128;
  localparam int INIT_LIMIT = 16384;
  localparam int UPDATE_LIMIT = 850;
  // 1 M updates per second at 425 MHz
  localparam int UPDATE_PERIOD = 425;
  localparam int RESET_SYNC_CYCLES = 2;

  // change windows: a lookup this far ahead of a change sees the old state
  localparam int CMD_OLD_WINDOW = 16;
  localparam int CFG_OLD_WINDOW = 128;

  // ==========================================================================
  // Interface widths
  // ==========================================================================

  localparam int LK_DATA_W = 512;
  localparam int LK_USER_W = 18;
  localparam int RS_DATA_W = 128;
  localparam int CMD_DATA_W = 256;
  localparam int AXIL_ADDR_W = 16;
  localparam int AXIL_DATA_W = 32;

  // ==========================================================================
  // Lookup beat and tuser
  // ==========================================================================

  localparam int LK_USER_PROF_LSB = 0;
  localparam int LK_USER_PROF_W = 4;
  localparam int LK_USER_LEN_LSB = 4;
  localparam int LK_USER_LEN_W = 14;

  localparam int LK_DMAC_LSB = 0;
  localparam int LK_SMAC_LSB = 48;
  localparam int LK_ETYPE_LSB = 96;
  localparam int LK_VLAN_LSB = 112;
  localparam int LK_DIP_LSB = 128;
  localparam int LK_SIP_LSB = 256;
  localparam int LK_PROTO_LSB = 384;
  localparam int LK_DSCP_LSB = 392;
  localparam int LK_ECN_LSB = 398;
  localparam int LK_SPORT_LSB = 400;
  localparam int LK_DPORT_LSB = 416;
  localparam int LK_TCPF_LSB = 432;
  localparam int LK_INPORT_LSB = 440;
  localparam int LK_HVALID_LSB = 448;

  localparam int VLAN_VID_LSB = 0;
  localparam int VLAN_PCP_LSB = 13;

  localparam int HV_VLAN = 0;
  localparam int HV_IPV4 = 1;
  localparam int HV_IPV6 = 2;
  localparam int HV_L4 = 3;
  localparam int HV_TCP = 4;

  // ==========================================================================
  // Key layouts
  // ==========================================================================

  localparam int KEY_NARROW_W = 192;
  localparam int KEY_WIDE_W = 384;

  // IPv4 5-tuple, narrow
  localparam int K4_SIP_LSB = 0;
  localparam int K4_DIP_LSB = 32;
  localparam int K4_PROTO_LSB = 64;
  localparam int K4_SPORT_LSB = 72;
  localparam int K4_DPORT_LSB = 88;
  localparam int K4_DSCP_LSB = 104;
  localparam int K4_TCPF_LSB = 110;
  localparam int K4_VID_LSB = 118;
  localparam int K4_PCP_LSB = 130;
  localparam int K4_INPORT_LSB = 133;
  localparam int K4_RANGE_LSB = 160;

  // L2, narrow
  localparam int KL2_DMAC_LSB = 0;
  localparam int KL2_SMAC_LSB = 48;
  localparam int KL2_ETYPE_LSB = 96;
  localparam int KL2_VID_LSB = 112;
  localparam int KL2_PCP_LSB = 124;
  localparam int KL2_INPORT_LSB = 127;
  localparam int KL2_DSCP_LSB = 135;
  localparam int KL2_TCPF_LSB = 141;
  localparam int KL2_RANGE_LSB = 160;

  // IPv6 5-tuple, wide
  localparam int K6_SIP_LSB = 0;
  localparam int K6_DIP_LSB = 128;
  localparam int K6_NH_LSB = 256;
  localparam int K6_SPORT_LSB = 264;
  localparam int K6_DPORT_LSB = 280;
  localparam int K6_DSCP_LSB = 296;
  localparam int K6_TCPF_LSB = 302;
  localparam int K6_VID_LSB = 310;
  localparam int K6_PCP_LSB = 322;
  localparam int K6_INPORT_LSB = 325;
  localparam int K6_RANGE_LSB = 352;

  // range checkers
  localparam int RANGES = 32;
  localparam int RG_SPORT_FIRST = 0;
  localparam int RG_DPORT_FIRST = 16;
  localparam int RANGE_LOW_LSB = 0;
  localparam int RANGE_HIGH_LSB = 16;
  localparam bit [31:0] RANGE_RESET = 32'h0000_FFFF;

  // ==========================================================================
  // Profiles and actions
  // ==========================================================================

  localparam int PROFILES = 16;
  localparam int PRIO_W = 16;
  localparam int ACT_W = 64;

  localparam int PC_KTYPE_LSB = 0;
  localparam int PC_OPT_VLAN = 4;
  localparam int PC_OPT_DSCP = 5;
  localparam int PC_OPT_TCPF = 6;
  localparam int PC_OPT_INPORT = 7;

  localparam bit [1:0] KTYPE_IPV4 = 2'd0;
  localparam bit [1:0] KTYPE_IPV6 = 2'd1;
  localparam bit [1:0] KTYPE_L2 = 2'd2;

  localparam int ACT_PERMIT = 0;
  localparam int ACT_REDIRECT = 1;
  localparam int ACT_MIRROR = 2;
  localparam int ACT_TRAP = 3;
  localparam int ACT_COUNT = 4;
  localparam int ACT_QUEUE_LSB = 8;
  localparam int ACT_SESSION_LSB = 16;
  localparam int ACT_USER_LSB = 32;

  // pair binding register
  localparam int BD_PROF_LSB = 0;
  localparam int BD_BOUND = 8;
  localparam int BD_WIDE = 9;

  // ==========================================================================
  // Result beat
  // ==========================================================================

  localparam int RS_ACT_LSB = 0;
  localparam int RS_RID_LSB = 64;
  localparam int RS_RID_W = 12;
  localparam int RS_PROF_LSB = 76;
  localparam int RS_HIT = 80;
  localparam int RS_MISS = 81;
  localparam int RS_FAILSAFE = 82;
  localparam int RS_ERROR = 83;
  localparam int RS_LEN_LSB = 84;
  localparam int RS_USED_W = 98;

  // ==========================================================================
  // Command and completion beats
  // ==========================================================================

  localparam int CMD_OP_LSB = 0;
  localparam int CMD_TAG_LSB = 16;
  localparam int CMD_RID_LSB = 32;
  localparam int CMD_RID_W = 12;
  localparam int CMD_PROF_LSB = 44;
  localparam int CMD_WIDE = 48;
  localparam int CMD_ACTONLY = 49;
  localparam int CMD_UNBIND = 50;
  localparam int CMD_PAIR_LSB = 56;
  localparam int CMD_PAIR_W = 4;
  localparam int CMD_PRIO_LSB = 64;
  localparam int CMD_ACT_LSB = 128;

  localparam bit [7:0] OP_INSERT = 8'h01;
  localparam bit [7:0] OP_DELETE = 8'h02;
  localparam bit [7:0] OP_MODIFY = 8'h03;
  localparam bit [7:0] OP_READ = 8'h04;
  localparam bit [7:0] OP_BIND = 8'h05;
  localparam bit [7:0] OP_FENCE = 8'h06;

  localparam int CPL_OP_LSB = 0;
  localparam int CPL_STATUS_LSB = 8;
  localparam int CPL_TAG_LSB = 16;
  localparam int CPL_RID_LSB = 32;
  localparam int CPL_MOVES_LSB = 48;
  localparam int CPL_POS_LSB = 64;
  localparam int CPL_PRIO_LSB = 80;
  localparam int CPL_PROF_LSB = 96;
  localparam int CPL_WIDE = 100;
  localparam int CPL_ACT_LSB = 128;
  localparam int CPL_PRED_LSB = 112;
  localparam int CPL_PRED_W = 12;
  localparam int CPL_PRED_VALID = 127;

  localparam bit [7:0] ST_OK = 8'h00;
  localparam bit [7:0] ST_RID_IN_USE = 8'h01;
  localparam bit [7:0] ST_RID_UNKNOWN = 8'h02;
  localparam bit [7:0] ST_WRONG_WIDTH = 8'h03;
  localparam bit [7:0] ST_TABLE_FULL = 8'h04;
  localparam bit [7:0] ST_PAIR_NOT_EMPTY = 8'h05;
  localparam bit [7:0] ST_MALFORMED = 8'h06;
  localparam bit [7:0] ST_LOST_RECORD = 8'h07;

  // ==========================================================================
  // Register map
  // ==========================================================================

  localparam bit [15:0] REG_ID = 16'h0000;
  localparam bit [15:0] REG_VERSION = 16'h0004;
  localparam bit [15:0] REG_CONFIG = 16'h0008;
  localparam bit [15:0] REG_FEATURES = 16'h000C;
  localparam bit [15:0] REG_CTRL = 16'h0010;
  localparam bit [15:0] REG_STATUS = 16'h0014;
  localparam bit [15:0] REG_IRQ_RAW = 16'h0020;
  localparam bit [15:0] REG_IRQ_ENABLE = 16'h0024;
  localparam bit [15:0] REG_IRQ_PENDING = 16'h0028;
  localparam bit [15:0] REG_RANGE_BASE = 16'h0100;
  localparam bit [15:0] REG_BIND_BASE = 16'h0200;
  localparam bit [15:0] REG_PROF_BASE = 16'h0400;
  localparam bit [15:0] REG_PROF_STRIDE = 16'h0020;
  localparam bit [15:0] REG_PROF_CTRL = 16'h0000;
  localparam bit [15:0] REG_PROF_MISS_LO = 16'h0008;
  localparam bit [15:0] REG_PROF_MISS_HI = 16'h000C;
  localparam bit [15:0] REG_PROF_FAIL_LO = 16'h0010;
  localparam bit [15:0] REG_PROF_FAIL_HI = 16'h0014;
  localparam bit [15:0] REG_ERR_BASE = 16'h0800;
  localparam bit [15:0] REG_LOG_STATUS = 16'h0880;
  localparam bit [15:0] REG_LOG_HEAD0 = 16'h0884;
  localparam bit [15:0] REG_LOG_HEAD1 = 16'h0888;
  localparam bit [15:0] REG_LOG_POP = 16'h088C;
  localparam bit [15:0] REG_INJ_CTRL = 16'h0900;
  localparam bit [15:0] REG_INJ_ADDR = 16'h0904;
  localparam bit [15:0] REG_INJ_BITS = 16'h0908;
  localparam bit [15:0] REG_SCRUB_IVL = 16'h0920;
  localparam bit [15:0] REG_SCRUB_PASSES = 16'h0924;
  localparam bit [15:0] REG_STAT_CMDS = 16'h0940;
  localparam bit [15:0] REG_STAT_REFUSED = 16'h0944;
  localparam bit [15:0] REG_STAT_MOVES = 16'h0948;
  localparam bit [15:0] REG_STAT_UPD_MAX = 16'h094C;
  localparam bit [15:0] REG_STAT_REBUILDS = 16'h0950;
  localparam bit [15:0] REG_STAT_RBD_MAX = 16'h0954;
  localparam bit [15:0] REG_STAT_BUBBLES = 16'h0958;
  localparam bit [15:0] REG_STAT_LOOKUPS = 16'h095C;
  localparam bit [15:0] REG_STAT_RESTORE = 16'h0960;
  localparam bit [15:0] REG_SNAP_CTRL = 16'h0A00;
  localparam bit [15:0] REG_SNAP_STATUS = 16'h0A04;
  localparam bit [15:0] REG_SNAP_PKT_LO = 16'h0A08;
  localparam bit [15:0] REG_SNAP_PKT_HI = 16'h0A0C;
  localparam bit [15:0] REG_SNAP_BYTE_LO = 16'h0A10;
  localparam bit [15:0] REG_SNAP_BYTE_HI = 16'h0A14;

  localparam bit [31:0] ID_VALUE = 32'h4457_4143;
  localparam bit [31:0] VERSION_VALUE = 32'h0001_0000;
  localparam bit [31:0] BUILD_FEATURES = 32'h0000_001F;
  localparam int FEAT_MOVES = 0;

  // identity and control fields
  localparam int CF_ROWS_LSB = 0;
  localparam int CF_SLOTS_LOG_LSB = 8;
  localparam int CF_STRIDE_LSB = 16;
  localparam int CF_KEY_BITS_LSB = 24;

  localparam int CTRL_SCRUB_EN = 0;
  localparam int CTRL_STATS_CLEAR = 1;
  localparam bit [31:0] CTRL_RESET = 32'h0000_0001;

  localparam int STATUS_INIT_DONE = 0;
  localparam int STATUS_ENGINE_BUSY = 1;
  localparam int STATUS_REPAIR = 2;
  localparam int STATUS_LOG_NONEMPTY = 3;

  localparam int FT_MOVES = 0;
  localparam int FT_SCRUB = 1;
  localparam int FT_COUNTERS = 2;
  localparam int FT_INJECT = 3;
  localparam int FT_ERRLOG = 4;

  localparam int IRQ_SEC = 0;
  localparam int IRQ_DED = 1;
  localparam int IRQ_SHADOW_LOST = 2;
  localparam int IRQ_LOG_OVERFLOW = 3;
  localparam int IRQ_CMD_REFUSED = 4;
  localparam int IRQ_COUNTER_ERR = 5;

  localparam bit [2:0] ET_ARRAY = 3'd0;
  localparam bit [2:0] ET_VALID = 3'd1;
  localparam bit [2:0] ET_ACTION = 3'd2;
  localparam bit [2:0] ET_SHADOW = 3'd3;
  localparam bit [2:0] ET_RIDMAP = 3'd4;
  localparam bit [2:0] ET_PRIO = 3'd5;
  localparam bit [2:0] ET_COUNTER = 3'd6;
  localparam bit [2:0] ET_CONFIG = 3'd7;

  // error counters, log and injection
  localparam int ERR_STRIDE = 8;
  localparam int ERR_SEC_OFFSET = 0;
  localparam int ERR_DED_OFFSET = 4;
  localparam int LOG_DEPTH = 16;
  localparam int LS_COUNT_LSB = 0;
  localparam int LS_DROPPED_LSB = 16;
  localparam int LH0_TABLE_LSB = 0;
  localparam int LH0_KIND = 3;
  localparam int LH0_SYNDROME_LSB = 4;
  localparam int LH1_ADDR_LSB = 0;
  localparam int INJ_TABLE_LSB = 0;
  localparam int INJ_TWO = 4;
  localparam int INJ_GO = 31;
  localparam int INJ_BIT0_LSB = 0;
  localparam int INJ_BIT1_LSB = 16;

  // configuration code words: data bits, then check bits
  localparam int CFG_RANGE_DATA_W = 32;
  localparam int CFG_RANGE_CHK_W = 7;
  localparam int CFG_CTRL_DATA_W = 8;
  localparam int CFG_CTRL_CHK_W = 5;
  localparam int CFG_ACT_DATA_W = 64;
  localparam int CFG_ACT_CHK_W = 8;

  localparam bit [1:0] RESP_OKAY = 2'b00;
  localparam bit [1:0] RESP_SLVERR = 2'b10;

  // ==========================================================================
  // Types
  // ==========================================================================

  typedef bit [LK_DATA_W-1:0] lk_beat_t;
  typedef bit [LK_USER_W-1:0] lk_user_t;
  typedef bit [RS_DATA_W-1:0] rs_beat_t;
  typedef bit [CMD_DATA_W-1:0] cmd_beat_t;
  typedef cmd_beat_t cmd_beats_t[$];

  // parsed header fields of one lookup beat
  typedef struct {
    bit [47:0]  dmac;
    bit [47:0]  smac;
    bit [15:0]  etype;
    bit [15:0]  vlan;
    bit [127:0] dip;
    bit [127:0] sip;
    bit [7:0]   proto;
    bit [5:0]   dscp;
    bit [1:0]   ecn;
    bit [15:0]  sport;
    bit [15:0]  dport;
    bit [7:0]   tcpf;
    bit [7:0]   inport;
    bit [7:0]   hvalid;
  } hdr_t;

  // one command, decoded or about to be encoded
  typedef struct {
    bit [7:0]   op;
    bit [15:0]  tag;
    bit [11:0]  rid;
    bit [3:0]   prof;
    bit         wide;
    bit         actonly;
    bit         unbind;
    bit [3:0]   pair;
    bit [15:0]  prio;
    bit [63:0]  act;
    bit [383:0] value;
    bit [383:0] mask;
  } cmd_t;

  // ==========================================================================
  // Lookup helpers
  // ==========================================================================

  function automatic lk_beat_t hdr_pack(hdr_t h);
    lk_beat_t b = '0;
    b[LK_DMAC_LSB+:48]  = h.dmac;
    b[LK_SMAC_LSB+:48]  = h.smac;
    b[LK_ETYPE_LSB+:16] = h.etype;
    b[LK_VLAN_LSB+:16]  = h.vlan;
    b[LK_DIP_LSB+:128]  = h.dip;
    b[LK_SIP_LSB+:128]  = h.sip;
    b[LK_PROTO_LSB+:8]  = h.proto;
    b[LK_DSCP_LSB+:6]   = h.dscp;
    b[LK_ECN_LSB+:2]    = h.ecn;
    b[LK_SPORT_LSB+:16] = h.sport;
    b[LK_DPORT_LSB+:16] = h.dport;
    b[LK_TCPF_LSB+:8]   = h.tcpf;
    b[LK_INPORT_LSB+:8] = h.inport;
    b[LK_HVALID_LSB+:8] = h.hvalid;
    return b;
  endfunction

  function automatic hdr_t hdr_unpack(lk_beat_t b);
    hdr_t h;
    h.dmac   = b[LK_DMAC_LSB+:48];
    h.smac   = b[LK_SMAC_LSB+:48];
    h.etype  = b[LK_ETYPE_LSB+:16];
    h.vlan   = b[LK_VLAN_LSB+:16];
    h.dip    = b[LK_DIP_LSB+:128];
    h.sip    = b[LK_SIP_LSB+:128];
    h.proto  = b[LK_PROTO_LSB+:8];
    h.dscp   = b[LK_DSCP_LSB+:6];
    h.ecn    = b[LK_ECN_LSB+:2];
    h.sport  = b[LK_SPORT_LSB+:16];
    h.dport  = b[LK_DPORT_LSB+:16];
    h.tcpf   = b[LK_TCPF_LSB+:8];
    h.inport = b[LK_INPORT_LSB+:8];
    h.hvalid = b[LK_HVALID_LSB+:8];
    return h;
  endfunction

  function automatic lk_user_t lk_user(int prof, int len);
    lk_user_t u = '0;
    u[LK_USER_PROF_LSB+:LK_USER_PROF_W] = prof[LK_USER_PROF_W-1:0];
    u[LK_USER_LEN_LSB+:LK_USER_LEN_W]   = len[LK_USER_LEN_W-1:0];
    return u;
  endfunction

  function automatic hdr_t hdr_random();
    hdr_t h;
    h.dmac   = {16'($urandom()), $urandom()};
    h.smac   = {16'($urandom()), $urandom()};
    h.etype  = 16'($urandom());
    h.vlan   = 16'($urandom());
    h.dip    = {$urandom(), $urandom(), $urandom(), $urandom()};
    h.sip    = {$urandom(), $urandom(), $urandom(), $urandom()};
    h.proto  = 8'($urandom());
    h.dscp   = 6'($urandom());
    h.ecn    = 2'($urandom());
    h.sport  = 16'($urandom());
    h.dport  = 16'($urandom());
    h.tcpf   = 8'($urandom());
    h.inport = 8'($urandom());
    h.hvalid = 8'($urandom());
    return h;
  endfunction

  function automatic hdr_t hdr_zero();
    hdr_t h;
    h = '{default: '0};
    return h;
  endfunction

  // ==========================================================================
  // Result helpers
  // ==========================================================================

  function automatic string rs_str(rs_beat_t r);
    return $sformatf(
        "act=%016h rid=%0d prof=%0d hit=%0b miss=%0b fs=%0b err=%0b len=%0d rsvd=%0h",
        r[RS_ACT_LSB+:64],
        r[RS_RID_LSB+:RS_RID_W],
        r[RS_PROF_LSB+:4],
        r[RS_HIT],
        r[RS_MISS],
        r[RS_FAILSAFE],
        r[RS_ERROR],
        r[RS_LEN_LSB+:14],
        r[RS_DATA_W-1:RS_USED_W]
    );
  endfunction

  // ==========================================================================
  // Command helpers
  // ==========================================================================

  function automatic cmd_t cmd_zero();
    cmd_t c;
    c = '{default: '0};
    return c;
  endfunction

  function automatic cmd_beat_t cmd_header(cmd_t c);
    cmd_beat_t b = '0;
    b[CMD_OP_LSB+:8]            = c.op;
    b[CMD_TAG_LSB+:16]          = c.tag;
    b[CMD_RID_LSB+:CMD_RID_W]   = c.rid;
    b[CMD_PROF_LSB+:4]          = c.prof;
    b[CMD_WIDE]                 = c.wide;
    b[CMD_ACTONLY]              = c.actonly;
    b[CMD_UNBIND]               = c.unbind;
    b[CMD_PAIR_LSB+:CMD_PAIR_W] = c.pair;
    b[CMD_PRIO_LSB+:16]         = c.prio;
    b[CMD_ACT_LSB+:64]          = c.act;
    return b;
  endfunction

  // key beats: value then mask, each as one (narrow) or two (wide) halves
  function automatic cmd_beats_t key_beats(bit wide, bit [383:0] value, bit [383:0] mask);
    cmd_beats_t q;
    q.push_back(cmd_beat_t'(value[191:0]));
    if (wide) q.push_back(cmd_beat_t'(value[383:192]));
    q.push_back(cmd_beat_t'(mask[191:0]));
    if (wide) q.push_back(cmd_beat_t'(mask[383:192]));
    return q;
  endfunction

  // well-formed packet for a command
  function automatic cmd_beats_t cmd_pack(cmd_t c);
    cmd_beats_t q;
    cmd_beats_t k;
    q.push_back(cmd_header(c));
    if (c.op == OP_INSERT || (c.op == OP_MODIFY && !c.actonly)) begin
      k = key_beats(c.wide, c.value, c.mask);
      foreach (k[i]) q.push_back(k[i]);
    end
    return q;
  endfunction

  function automatic string status_name(bit [7:0] s);
    case (s)
      ST_OK:             return "OK";
      ST_RID_IN_USE:     return "RID_IN_USE";
      ST_RID_UNKNOWN:    return "RID_UNKNOWN";
      ST_WRONG_WIDTH:    return "WRONG_WIDTH";
      ST_TABLE_FULL:     return "TABLE_FULL";
      ST_PAIR_NOT_EMPTY: return "PAIR_NOT_EMPTY";
      ST_MALFORMED:      return "MALFORMED";
      ST_LOST_RECORD:    return "LOST_RECORD";
      default:           return $sformatf("status_%02h", s);
    endcase
  endfunction

  function automatic string cmd_str(cmd_beat_t b);
    return $sformatf(
        "op=%02h tag=%04h rid=%0d prof=%0d wide=%0b actonly=%0b unbind=%0b pair=%0d prio=%0d act=%016h",
        b[CMD_OP_LSB+:8],
        b[CMD_TAG_LSB+:16],
        b[CMD_RID_LSB+:CMD_RID_W],
        b[CMD_PROF_LSB+:4],
        b[CMD_WIDE],
        b[CMD_ACTONLY],
        b[CMD_UNBIND],
        b[CMD_PAIR_LSB+:CMD_PAIR_W],
        b[CMD_PRIO_LSB+:16],
        b[CMD_ACT_LSB+:64]
    );
  endfunction

  function automatic string cpl_str(cmd_beat_t b);
    return $sformatf(
        "op=%02h status=%s tag=%04h rid=%0d moves=%0d pos=%0d prio=%0d prof=%0d wide=%0b pred=%0d%s act=%016h",
        b[CPL_OP_LSB+:8],
        status_name(
            b[CPL_STATUS_LSB+:8]
        ),
        b[CPL_TAG_LSB+:16],
        b[CPL_RID_LSB+:12],
        b[CPL_MOVES_LSB+:8],
        b[CPL_POS_LSB+:16],
        b[CPL_PRIO_LSB+:16],
        b[CPL_PROF_LSB+:4],
        b[CPL_WIDE],
        b[CPL_PRED_LSB+:CPL_PRED_W],
        b[CPL_PRED_VALID] ? "" : "(none)",
        b[CPL_ACT_LSB+:64]
    );
  endfunction

  // ==========================================================================
  // Register helpers
  // ==========================================================================

  function automatic bit [15:0] reg_prof(int prof, bit [15:0] offset);
    return REG_PROF_BASE + REG_PROF_STRIDE * 16'(prof) + offset;
  endfunction

  function automatic bit [15:0] reg_range(int index);
    return REG_RANGE_BASE + 16'(4 * index);
  endfunction

  function automatic bit [15:0] reg_bind(int pair);
    return REG_BIND_BASE + 16'(4 * pair);
  endfunction

  function automatic bit [15:0] reg_err_sec(int table_index);
    return REG_ERR_BASE + 16'(ERR_STRIDE * table_index + ERR_SEC_OFFSET);
  endfunction

  function automatic bit [15:0] reg_err_ded(int table_index);
    return REG_ERR_BASE + 16'(ERR_STRIDE * table_index + ERR_DED_OFFSET);
  endfunction

endpackage

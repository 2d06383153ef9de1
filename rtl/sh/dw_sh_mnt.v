// ============================================================================
// dw_sh_mnt.v: shadow-side scrub, rebuild and injection
// ============================================================================

module dw_sh_mnt (
    clk,
    rst_n,
    mt_active,
    sr_sh_scrub_go,
    sh_scrub_done,
    sr_sh_inj_go,
    sr_sh_inj_table,
    sr_sh_inj_addr,
    sr_sh_inj_bit0,
    sr_sh_inj_bit1,
    sr_sh_inj_two,
    sh_inj_done,
    mt_req,
    mt_raw_we,
    mt_addr,
    mt_raw_key,
    mt_raw_meta,
    pt_mt_gnt,
    pt_mt_rd_valid,
    pt_wr,
    pt_addr,
    rec_rd_addr,
    rec_rd_meta,
    rec_rd_ded,
    rec_rd_raw_key,
    rec_rd_raw_meta,
    mt_map_req,
    mt_map_we,
    mt_map_raw_we,
    mt_map_rid,
    mt_map_data,
    mt_map_raw,
    map_mt_gnt,
    map_mt_rd_valid,
    map_rd_raw,
    map_ev_valid,
    map_ev_ded,
    map_ev_rid,
    ue_sh_map_en,
    ue_sh_map_we,
    ue_sh_map_rid,
    pi_fx_en,
    pi_fx_pos,
    pi_fx_prio,
    pi_inj_en,
    pi_inj_pos,
    pi_inj_flip,
    pi_sc_pos,
    pi_sc_prio,
    pi_sc_sec,
    pi_sc_ded,
    pi_sc_syndrome,
    ue_sh_pi_ld_en,
    ue_sh_pi_ld_row,
    pi_row_prio,
    pi_row_sec,
    pi_row_ded,
    pi_row_syndrome,
    ue_sh_pi_wr_en,
    ue_sh_pi_wr_pos,
    pb_fx_en,
    pb_fx_row,
    pb_fx_high,
    pb_fx_low,
    pb_inj_en,
    pb_inj_row,
    pb_inj_flip,
    pb_ded,
    ue_sh_pb_wr_en,
    ue_sh_pb_wr_row,
    occ_fx_en,
    occ_fx_word,
    occ_fx_data,
    occ_inj_en,
    occ_inj_word,
    occ_inj_flip,
    occ_ded,
    ue_sh_occ_wr_en,
    ue_sh_occ_wr_pos,
    pb_new,
    occ_new,
    pi_ev_valid,
    pi_ev_ded,
    pi_ev_pos,
    pi_ev_syndrome
);

  `include "dw_acl_defs.vh"

  localparam integer BANKS = 2;
  localparam integer META_CW = SH_META_W + SH_META_CHK_W;
  localparam integer MAP_W = RM_DATA_W + RM_CHK_W;
  localparam integer PI_W = PRIO_W + PI_CHK_W;
  localparam integer PB_DATA_W = 2 * PRIO_W;
  localparam integer PB_CHK_W = dw_chk_w(PB_DATA_W);
  localparam integer PB_W = PB_DATA_W + PB_CHK_W;
  localparam integer OCC_WORDS = POSITIONS / VAL_DATA_W;
  localparam integer OCC_WORD_W = (OCC_WORDS > 1) ? $clog2(OCC_WORDS) : 1;
  localparam integer OCC_W = VAL_DATA_W + VAL_CHK_W;
  localparam integer OCC_BIT_W = $clog2(VAL_DATA_W);
  localparam integer INJ_BIT_W = 16;
  localparam integer FLIP_W = SH_KEY_W + META_CW;
  localparam integer DEPTH_W = SH_ADDR_W + 1;
  localparam [DEPTH_W-1:0] DEPTH_END = SH_BANK_DEPTH[DEPTH_W-1:0];
  localparam [RID_W:0] RID_END = RULE_IDS[RID_W:0];
  localparam [POS_W:0] POS_END = POSITIONS[POS_W:0];
  localparam [SLOT_W:0] ROW_END = SLOTS[SLOT_W:0];
  localparam [SLOT_W:0] OCC_END = VAL_DATA_W[SLOT_W:0];

  // Rebuild jobs for the placement tables
  localparam integer FQ_DEPTH = 4;
  localparam integer FQ_IDX_W = (POS_W > RID_W) ? POS_W : RID_W;
  localparam integer FQ_W = 2 + FQ_IDX_W;
  localparam [1:0] FX_PI = 2'd0;
  localparam [1:0] FX_PB = 2'd1;
  localparam [1:0] FX_OCC = 2'd2;
  localparam [1:0] FX_MAP = 2'd3;

  // Injection steps
  localparam [2:0] IJ_IDLE = 3'd0;
  localparam [2:0] IJ_REC_RD = 3'd1;
  localparam [2:0] IJ_REC_WAIT = 3'd2;
  localparam [2:0] IJ_REC_WR = 3'd3;
  localparam [2:0] IJ_MAP_RD = 3'd4;
  localparam [2:0] IJ_MAP_WAIT = 3'd5;
  localparam [2:0] IJ_MAP_WR = 3'd6;
  localparam [2:0] IJ_DONE = 3'd7;

  localparam [2:0] META_INDEX = 3'd7;

  // Log address fields of the placement tables
  localparam integer LA_BOUNDS_BIT = 16;
  localparam integer LA_FREE_BIT = 17;
  localparam integer LA_ROW_BIT = 18;

  // Owner of a maintenance read in flight
  localparam [1:0] MO_NONE = 2'd0;
  localparam [1:0] MO_FIX = 2'd1;
  localparam [1:0] MO_SCRUB = 2'd2;
  localparam [1:0] MO_INJ = 2'd3;

  // ==========================================================================
  // Ports
  // ==========================================================================

  input wire clk;
  input wire rst_n;
  input wire mt_active;

  input wire sr_sh_scrub_go;
  output reg sh_scrub_done;
  input wire sr_sh_inj_go;
  input wire [ERR_TABLE_W-1:0] sr_sh_inj_table;
  input wire [LOG_ADDR_W-1:0] sr_sh_inj_addr;
  input wire [INJ_BIT_W-1:0] sr_sh_inj_bit0;
  input wire [INJ_BIT_W-1:0] sr_sh_inj_bit1;
  input wire sr_sh_inj_two;
  output reg sh_inj_done;

  output reg [BANKS-1:0] mt_req;
  output reg [BANKS-1:0] mt_raw_we;
  output reg [BANKS*SH_ADDR_W-1:0] mt_addr;
  output reg [BANKS*SH_KEY_W-1:0] mt_raw_key;
  output reg [BANKS*META_CW-1:0] mt_raw_meta;
  input wire [BANKS-1:0] pt_mt_gnt;
  input wire [BANKS-1:0] pt_mt_rd_valid;
  input wire [BANKS-1:0] pt_wr;
  input wire [BANKS*SH_ADDR_W-1:0] pt_addr;
  input wire [BANKS*SH_ADDR_W-1:0] rec_rd_addr;
  input wire [BANKS*SH_META_W-1:0] rec_rd_meta;
  input wire [BANKS-1:0] rec_rd_ded;
  input wire [BANKS*SH_KEY_W-1:0] rec_rd_raw_key;
  input wire [BANKS*META_CW-1:0] rec_rd_raw_meta;

  output reg mt_map_req;
  output reg mt_map_we;
  output reg mt_map_raw_we;
  output reg [RID_W-1:0] mt_map_rid;
  output reg [RM_DATA_W-1:0] mt_map_data;
  output reg [MAP_W-1:0] mt_map_raw;
  input wire map_mt_gnt;
  input wire map_mt_rd_valid;
  input wire [MAP_W-1:0] map_rd_raw;
  input wire map_ev_valid;
  input wire map_ev_ded;
  input wire [RID_W-1:0] map_ev_rid;
  input wire ue_sh_map_en;
  input wire ue_sh_map_we;
  input wire [RID_W-1:0] ue_sh_map_rid;

  output reg pi_fx_en;
  output reg [POS_W-1:0] pi_fx_pos;
  output reg [PRIO_W-1:0] pi_fx_prio;
  output reg pi_inj_en;
  output reg [POS_W-1:0] pi_inj_pos;
  output reg [PI_W-1:0] pi_inj_flip;
  output wire [POS_W-1:0] pi_sc_pos;
  input wire [PRIO_W-1:0] pi_sc_prio;
  input wire pi_sc_sec;
  input wire pi_sc_ded;
  input wire [PI_CHK_W-1:0] pi_sc_syndrome;
  input wire ue_sh_pi_ld_en;
  input wire [ROW_W-1:0] ue_sh_pi_ld_row;
  input wire [SLOTS*PRIO_W-1:0] pi_row_prio;
  input wire [SLOTS-1:0] pi_row_sec;
  input wire [SLOTS-1:0] pi_row_ded;
  input wire [SLOTS*PI_CHK_W-1:0] pi_row_syndrome;
  input wire ue_sh_pi_wr_en;
  input wire [POS_W-1:0] ue_sh_pi_wr_pos;

  output reg pb_fx_en;
  output reg [ROW_W-1:0] pb_fx_row;
  output reg [PRIO_W-1:0] pb_fx_high;
  output reg [PRIO_W-1:0] pb_fx_low;
  output reg pb_inj_en;
  output reg [ROW_W-1:0] pb_inj_row;
  output reg [PB_W-1:0] pb_inj_flip;
  input wire [ROWS-1:0] pb_ded;
  input wire ue_sh_pb_wr_en;
  input wire [ROW_W-1:0] ue_sh_pb_wr_row;

  output reg occ_fx_en;
  output reg [OCC_WORD_W-1:0] occ_fx_word;
  output reg [VAL_DATA_W-1:0] occ_fx_data;
  output reg occ_inj_en;
  output reg [OCC_WORD_W-1:0] occ_inj_word;
  output reg [OCC_W-1:0] occ_inj_flip;
  input wire [OCC_WORDS-1:0] occ_ded;
  input wire ue_sh_occ_wr_en;
  // Only the word index of an occupancy write is needed
  /* verilator lint_save */
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [POS_W-1:0] ue_sh_occ_wr_pos;
  /* verilator lint_restore */


  reg [2*BANKS-1:0] mo_s0;
  reg [BANKS-1:0] fs_gnt;
  reg [BANKS-1:0] sc_gnt;
  reg ij_rec_gnt;
  reg fs_map_gnt;
  reg sc_map_gnt;
  reg ij_map_gnt;
  reg [BANKS-1:0] sel_fs;
  reg [BANKS-1:0] sel_sc;
  reg [BANKS-1:0] sel_ij;
  reg sel_fs_map;
  reg sel_sc_map;
  reg sel_ij_map;
  reg [2*BANKS-1:0] mo_s1_q;
  reg [2*BANKS-1:0] mo_s2_q;

  output reg [ROWS-1:0] pb_new;
  output reg [OCC_WORDS-1:0] occ_new;
  output reg pi_ev_valid;
  output reg pi_ev_ded;
  output reg [POS_W-1:0] pi_ev_pos;
  output reg [PI_CHK_W-1:0] pi_ev_syndrome;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  // Positions and addresses are formed wide and cut to size
  /* verilator lint_save */
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic [SH_ADDR_W-1:0] rec_addr_of;
    input [ROW_W-1:0] row;
    input [SLOT_W-1:0] slot;
    reg [SH_ADDR_W+ROW_W-1:0] base;
    begin
      base = ({{SH_ADDR_W{1'b0}}, row} >> 1) << SLOT_W;
      rec_addr_of = base[SH_ADDR_W-1:0] | {{(SH_ADDR_W - SLOT_W) {1'b0}}, slot};
    end
  endfunction

  function automatic [OCC_WORD_W-1:0] occ_word_of;
    input [ROW_W-1:0] row;
    input [VWORD_W-1:0] vword;
    reg [ROW_W+VWORD_W-1:0] index;
    begin
      index = (VWORDS > 1) ? {row, vword} : {{VWORD_W{1'b0}}, row};
      occ_word_of = index[OCC_WORD_W-1:0];
    end
  endfunction

  // Position of a record address in one bank
  function automatic [POS_W-1:0] pos_of;
    input bank;
    input [SH_ADDR_W-1:0] addr;
    reg [POS_W+SH_ADDR_W-1:0] wide_pos;
    begin
      wide_pos = ((({{POS_W{1'b0}}, addr} >> SLOT_W) << 1) |
                  {{(POS_W + SH_ADDR_W - 1) {1'b0}}, bank}) << SLOT_W;
      pos_of = wide_pos[POS_W-1:0] | {{(POS_W - SLOT_W) {1'b0}}, addr[SLOT_W-1:0]};
    end
  endfunction

  /* verilator lint_restore */

  // A position's occupancy bit, as the engine keeps it: set for a valid rule,
  // except in the odd row of a wide pair, whose rules sit at the even row
  function automatic occ_of;
    input [SH_META_W-1:0] meta;
    input odd_row;
    begin
      occ_of = (meta[SH_STATE_LSB+:SH_STATE_W] == SH_VALID) & ~(meta[SH_WIDE] & odd_row);
    end
  endfunction

  // ==========================================================================
  // Rebuild job queue
  // ==========================================================================

  reg [FQ_W-1:0] fq_q[0:FQ_DEPTH-1];
  reg [FQ_DEPTH-1:0] fq_v_q;
  reg [ROWS-1:0] pb_pend_q;
  reg [OCC_WORDS-1:0] occ_pend_q;
  reg fq_push;
  reg [FQ_W-1:0] fq_push_data;
  reg fq_pop;
  reg fq_dup;
  reg fq_free_any;
  reg [$clog2(FQ_DEPTH)-1:0] fq_free;
  reg fq_head_any;
  reg [$clog2(FQ_DEPTH)-1:0] fq_head;

  // Engine writes seen, for stale corrected copies
  reg pi_wr_d1_q;
  reg [POS_W-1:0] pi_wr_pos_d1_q;

  // Row-load and scrub results of the priority index
  reg pi_ld_q;
  reg [ROW_W-1:0] pi_ld_row_q;
  reg ld_sec_any;
  reg ld_ded_any;
  reg [SLOT_W-1:0] ld_sec_slot;
  reg [SLOT_W-1:0] ld_ded_slot;
  reg sc_pi_v_q;
  reg [POS_W-1:0] sc_pi_pos_q;
  reg [PRIO_W-1:0] sc_pi_prio_q;
  reg sc_pi_sec_q;
  reg sc_pi_ded_q;
  reg [PI_CHK_W-1:0] sc_pi_syn_q;

  integer i;
  integer s;

  always @(*) begin
    ld_sec_any  = 1'b0;
    ld_ded_any  = 1'b0;
    ld_sec_slot = {SLOT_W{1'b0}};
    ld_ded_slot = {SLOT_W{1'b0}};
    for (s = SLOTS - 1; s >= 0; s = s - 1) begin
      if (pi_row_sec[s]) begin
        ld_sec_any  = 1'b1;
        ld_sec_slot = s[SLOT_W-1:0];
      end
      if (pi_row_ded[s]) begin
        ld_ded_any  = 1'b1;
        ld_ded_slot = s[SLOT_W-1:0];
      end
    end
    ld_sec_any = ld_sec_any & pi_ld_q;
    ld_ded_any = ld_ded_any & pi_ld_q;
  end

  // One new job per cycle: a newly found word of the row bounds or the
  // occupancy first, then the index and the map
  reg [FQ_IDX_W-1:0] pb_new_idx;
  reg [FQ_IDX_W-1:0] occ_new_idx;
  reg pb_new_any;
  reg occ_new_any;
  reg [FQ_W-1:0] cur_job;
  reg cur_busy;

  always @(*) begin
    pb_new = pb_ded & ~pb_pend_q;
    occ_new = occ_ded & ~occ_pend_q;
    pb_new_any = 1'b0;
    occ_new_any = 1'b0;
    pb_new_idx = {FQ_IDX_W{1'b0}};
    occ_new_idx = {FQ_IDX_W{1'b0}};
    for (i = ROWS - 1; i >= 0; i = i - 1) begin
      if (pb_new[i]) begin
        pb_new_any = 1'b1;
        pb_new_idx = i[FQ_IDX_W-1:0];
      end
    end
    for (i = OCC_WORDS - 1; i >= 0; i = i - 1) begin
      if (occ_new[i]) begin
        occ_new_any = 1'b1;
        occ_new_idx = i[FQ_IDX_W-1:0];
      end
    end

    fq_push_data = {FQ_W{1'b0}};
    if (pb_new_any) fq_push_data = {FX_PB, pb_new_idx};
    else if (occ_new_any) fq_push_data = {FX_OCC, occ_new_idx};
    else if (ld_ded_any)
      fq_push_data = {FX_PI, {(FQ_IDX_W - POS_W) {1'b0}}, pi_ld_row_q, ld_ded_slot};
    else if (sc_pi_v_q && sc_pi_ded_q)
      fq_push_data = {FX_PI, {(FQ_IDX_W - POS_W) {1'b0}}, sc_pi_pos_q};
    else if (map_ev_valid && map_ev_ded)
      fq_push_data = {FX_MAP, {(FQ_IDX_W - RID_W) {1'b0}}, map_ev_rid};

    fq_free_any = 1'b0;
    fq_free = {$clog2(FQ_DEPTH) {1'b0}};
    fq_head_any = 1'b0;
    fq_head = {$clog2(FQ_DEPTH) {1'b0}};
    fq_dup = cur_busy && (cur_job == fq_push_data);
    for (i = FQ_DEPTH - 1; i >= 0; i = i - 1) begin
      if (!fq_v_q[i]) begin
        fq_free_any = 1'b1;
        fq_free = i[$clog2(FQ_DEPTH)-1:0];
      end else begin
        fq_head_any = 1'b1;
        fq_head = i[$clog2(FQ_DEPTH)-1:0];
      end
      if (fq_v_q[i] && (fq_q[i] == fq_push_data)) fq_dup = 1'b1;
    end
    fq_push = mt_active & fq_free_any & ~fq_dup &
        (pb_new_any | occ_new_any | ld_ded_any | (sc_pi_v_q & sc_pi_ded_q) |
         (map_ev_valid & map_ev_ded));
  end

  // ==========================================================================
  // Rebuild of one placement word from the records
  // ==========================================================================

  localparam [2:0] FS_IDLE = 3'd0;
  localparam [2:0] FS_READ = 3'd1;
  localparam [2:0] FS_WRITE = 3'd2;
  localparam [2:0] FS_MAP_WRITE = 3'd3;

  reg [2:0] fs_q;
  reg [1:0] fs_kind_q;
  reg [FQ_IDX_W-1:0] fs_idx_q;
  reg [BANKS-1:0] fs_banks_q;
  reg [DEPTH_W-1:0] fs_issue_q[0:BANKS-1];
  reg [DEPTH_W-1:0] fs_ret_q[0:BANKS-1];
  reg fs_lost_q;
  reg fs_drop_q;
  reg fs_redo_q;
  reg fs_found_q;
  reg [POS_W-1:0] fs_found_pos_q;
  reg fs_first_q;
  reg [PRIO_W-1:0] fs_high_q;
  reg [PRIO_W-1:0] fs_low_q;
  reg [VAL_DATA_W-1:0] fs_occ_q;
  reg [PRIO_W-1:0] fs_prio_q;

  wire [ROW_W-1:0] fs_row;
  wire [SLOT_W-1:0] fs_slot;
  wire [SLOT_W-1:0] fs_base;
  wire fs_restart;
  wire [ROW_W-1:0] fs_occ_row;
  /* verilator lint_save */
  /* verilator lint_off UNUSEDSIGNAL */
  wire [OCC_WORD_W-1:0] fs_occ_shift;
  /* verilator lint_restore */

  assign fs_occ_shift = fs_idx_q[OCC_WORD_W-1:0] >> (SLOT_W - OCC_BIT_W);
  assign fs_occ_row = fs_occ_shift[ROW_W-1:0];

  assign fs_row = (fs_kind_q == FX_PB) ? fs_idx_q[ROW_W-1:0] :
      ((fs_kind_q == FX_OCC) ? fs_occ_row :
                               fs_idx_q[POS_W-1:SLOT_W]);
  assign fs_slot = fs_idx_q[SLOT_W-1:0];
  generate
    if (SLOT_W > OCC_BIT_W) begin : g_occ_base
      wire [SLOT_W-OCC_BIT_W-1:0] word_in_row;
      assign word_in_row = fs_idx_q[SLOT_W-OCC_BIT_W-1:0];
      assign fs_base = (fs_kind_q == FX_OCC) ? {word_in_row, {OCC_BIT_W{1'b0}}} : {SLOT_W{1'b0}};
    end else begin : g_occ_row
      assign fs_base = {SLOT_W{1'b0}};
    end
  endgenerate

  // An engine write to the word under rebuild: the index, bounds and map
  // entries are then whole and correct, while an occupancy write keeps the
  // wrong bits of the word, so its sweep runs again once the reads in flight
  // have returned
  assign fs_restart = (fs_q == FS_READ) && (fs_kind_q == FX_OCC) && ue_sh_occ_wr_en &&
      (ue_sh_occ_wr_pos[POS_W-1:OCC_BIT_W] == fs_idx_q[OCC_WORD_W-1:0]);

  reg [BANKS-1:0] fs_req;
  reg [BANKS*SH_ADDR_W-1:0] fs_addr;
  reg [DEPTH_W-1:0] fs_need;
  reg [BANKS-1:0] fs_ret;
  reg fs_read_end;
  integer b;

  always @(*) begin
    case (fs_kind_q)
      FX_PI:   fs_need = {{(DEPTH_W - 1) {1'b0}}, 1'b1};
      FX_PB:   fs_need = {{(DEPTH_W - SLOT_W - 1) {1'b0}}, ROW_END};
      FX_OCC:  fs_need = {{(DEPTH_W - SLOT_W - 1) {1'b0}}, OCC_END};
      default: fs_need = DEPTH_END;
    endcase
    fs_req = {BANKS{1'b0}};
    fs_addr = {(BANKS * SH_ADDR_W) {1'b0}};
    fs_read_end = (fs_q == FS_READ);
    for (b = 0; b < BANKS; b = b + 1) begin
      fs_ret[b] = pt_mt_rd_valid[b] & (mo_s2_q[b*2+:2] == MO_FIX) & (fs_q == FS_READ);
      if (fs_kind_q == FX_MAP) begin
        fs_addr[b*SH_ADDR_W+:SH_ADDR_W] = fs_issue_q[b][SH_ADDR_W-1:0];
      end else if (fs_kind_q == FX_PI) begin
        fs_addr[b*SH_ADDR_W+:SH_ADDR_W] = rec_addr_of(fs_row, fs_slot);
      end else begin
        fs_addr[b*SH_ADDR_W+:SH_ADDR_W] = rec_addr_of(fs_row, fs_base + fs_issue_q[b][SLOT_W-1:0]);
      end
      fs_req[b] = (fs_q == FS_READ) & fs_banks_q[b] & (fs_issue_q[b] != fs_need);
      if (fs_banks_q[b] && (fs_ret_q[b] != fs_need)) fs_read_end = 1'b0;
    end
  end

  // ==========================================================================
  // Injection
  // ==========================================================================

  reg [2:0] ij_q;
  reg ij_bank_q;
  reg [SH_ADDR_W-1:0] ij_addr_q;
  reg [2:0] ij_word_q;
  reg [RID_W-1:0] ij_rid_q;
  reg [INJ_BIT_W-1:0] ij_bit0_q;
  reg [INJ_BIT_W-1:0] ij_bit1_q;
  reg ij_two_q;
  reg ij_race_q;
  reg [SH_KEY_W-1:0] ij_key_q;
  reg [META_CW-1:0] ij_meta_q;
  reg [MAP_W-1:0] ij_map_q;
  wire ij_owns_rec;
  wire ij_rec_race;

  assign ij_owns_rec = (ij_q == IJ_REC_RD) | (ij_q == IJ_REC_WAIT) | (ij_q == IJ_REC_WR);
  assign ij_rec_race = pt_wr[ij_bank_q] & ~ij_rec_gnt &
      (pt_addr[ij_bank_q*SH_ADDR_W+:SH_ADDR_W] == ij_addr_q);

  // Flip pattern over a code word of a given width
  function automatic [FLIP_W-1:0] flip_of;
    input [INJ_BIT_W-1:0] bit0;
    input [INJ_BIT_W-1:0] bit1;
    input two;
    input integer width;
    integer k;
    begin
      flip_of = {FLIP_W{1'b0}};
      for (k = 0; k < FLIP_W; k = k + 1) begin
        if (k < width) begin
          if (bit0 == k[INJ_BIT_W-1:0]) flip_of[k] = ~flip_of[k];
          if (two && (bit1 == k[INJ_BIT_W-1:0])) flip_of[k] = ~flip_of[k];
        end
      end
    end
  endfunction

  reg [SH_KEY_W-1:0] ij_key_flip;
  // Flip patterns are as wide as the widest code word and cut to each table
  /* verilator lint_save */
  /* verilator lint_off UNUSEDSIGNAL */
  reg [  FLIP_W-1:0] ij_word_flip;
  /* verilator lint_restore */

  always @(*) begin
    ij_word_flip = flip_of(ij_bit0_q, ij_bit1_q, ij_two_q, SH_KW_W);
    ij_key_flip  = {SH_KEY_W{1'b0}};
    for (i = 0; i < SH_KWORDS; i = i + 1) begin
      if (ij_word_q == i[2:0]) ij_key_flip[i*SH_KW_W+:SH_KW_W] = ij_word_flip[SH_KW_W-1:0];
    end
  end

  // ==========================================================================
  // Scrub
  // ==========================================================================

  reg sc_on_q;
  reg [DEPTH_W-1:0] sc_rec_q[0:BANKS-1];
  reg [RID_W:0] sc_map_q;
  reg [POS_W:0] sc_pi_q;
  reg [BANKS-1:0] sc_req;
  wire sc_map_req;
  wire sc_pi_go;
  wire sc_end;

  assign sc_map_req = sc_on_q & (sc_map_q != RID_END);
  assign sc_pi_go = sc_on_q & (sc_pi_q != POS_END);
  assign pi_sc_pos = sc_pi_q[POS_W-1:0];
  assign sc_end = sc_on_q & (sc_rec_q[0] == DEPTH_END) & (sc_rec_q[1] == DEPTH_END) &
      (sc_map_q == RID_END) & (sc_pi_q == POS_END);

  // ==========================================================================
  // Record and map port requests
  // ==========================================================================

  /* verilator lint_save */
  /* verilator lint_off UNUSEDSIGNAL */
  reg [FLIP_W-1:0] flip_map;
  reg [FLIP_W-1:0] flip_pb;
  reg [FLIP_W-1:0] flip_occ;
  reg [FLIP_W-1:0] flip_pi;
  /* verilator lint_restore */

  always @(*) begin
    mt_req = {BANKS{1'b0}};
    mt_raw_we = {BANKS{1'b0}};
    mt_addr = fs_addr;
    mt_raw_key = {BANKS{ij_key_q ^ ij_key_flip}};
    mt_raw_meta = {BANKS{ij_meta_q ^ ij_word_flip[META_CW-1:0] & {META_CW{ij_word_q == META_INDEX}}}};
    flip_pb = flip_of(sr_sh_inj_bit0, sr_sh_inj_bit1, sr_sh_inj_two, PB_W);
    flip_occ = flip_of(sr_sh_inj_bit0, sr_sh_inj_bit1, sr_sh_inj_two, OCC_W);
    flip_pi = flip_of(sr_sh_inj_bit0, sr_sh_inj_bit1, sr_sh_inj_two, PI_W);
    sel_fs = {BANKS{1'b0}};
    sel_sc = {BANKS{1'b0}};
    sel_ij = {BANKS{1'b0}};
    for (b = 0; b < BANKS; b = b + 1) begin
      sc_req[b] = sc_on_q & (sc_rec_q[b] != DEPTH_END);
      if (ij_owns_rec && (ij_bank_q == b[0])) begin
        mt_req[b] = (ij_q == IJ_REC_RD) | (ij_q == IJ_REC_WR);
        mt_raw_we[b] = (ij_q == IJ_REC_WR);
        mt_addr[b*SH_ADDR_W+:SH_ADDR_W] = ij_addr_q;
        sel_ij[b] = 1'b1;
      end else if (fs_req[b]) begin
        mt_req[b] = 1'b1;
        sel_fs[b] = 1'b1;
      end else if (sc_req[b] && !(fs_q == FS_READ && fs_banks_q[b])) begin
        mt_req[b] = 1'b1;
        mt_addr[b*SH_ADDR_W+:SH_ADDR_W] = sc_rec_q[b][SH_ADDR_W-1:0];
        sel_sc[b] = 1'b1;
      end
    end

    mt_map_req = 1'b0;
    mt_map_we = 1'b0;
    mt_map_raw_we = 1'b0;
    mt_map_rid = sc_map_q[RID_W-1:0];
    mt_map_data = {fs_found_q, fs_found_pos_q};
    flip_map = flip_of(ij_bit0_q, ij_bit1_q, ij_two_q, MAP_W);
    mt_map_raw = ij_map_q ^ flip_map[MAP_W-1:0];
    sel_fs_map = 1'b0;
    sel_sc_map = 1'b0;
    sel_ij_map = 1'b0;
    if ((ij_q == IJ_MAP_RD) || (ij_q == IJ_MAP_WR)) begin
      mt_map_req = 1'b1;
      mt_map_raw_we = (ij_q == IJ_MAP_WR);
      mt_map_rid = ij_rid_q;
      sel_ij_map = 1'b1;
    end else if ((fs_q == FS_MAP_WRITE) && !fs_lost_q && !fs_drop_q) begin
      mt_map_req = 1'b1;
      mt_map_we  = 1'b1;
      mt_map_rid = fs_idx_q[RID_W-1:0];
      sel_fs_map = 1'b1;
    end else if (sc_map_req && (ij_q != IJ_MAP_WAIT)) begin
      mt_map_req = 1'b1;
      sel_sc_map = 1'b1;
    end
  end

  // Grants of the requests above
  always @(*) begin
    fs_gnt = pt_mt_gnt & sel_fs;
    sc_gnt = pt_mt_gnt & sel_sc;
    ij_rec_gnt = |(pt_mt_gnt & sel_ij);
    fs_map_gnt = map_mt_gnt & sel_fs_map;
    sc_map_gnt = map_mt_gnt & sel_sc_map;
    ij_map_gnt = map_mt_gnt & sel_ij_map;
  end

  // ==========================================================================
  // Sequencers
  // ==========================================================================

  reg [SH_META_W-1:0] ret_meta_b[0:BANKS-1];
  reg [POS_W-1:0] ret_pos_b[0:BANKS-1];
  reg [OCC_BIT_W-1:0] ret_slot_b[0:BANKS-1];

  always @(*) begin
    for (b = 0; b < BANKS; b = b + 1) begin
      ret_meta_b[b] = rec_rd_meta[b*SH_META_W+:SH_META_W];
      ret_pos_b[b]  = pos_of(b[0], rec_rd_addr[b*SH_ADDR_W+:SH_ADDR_W]);
      ret_slot_b[b] = fs_ret_q[b][OCC_BIT_W-1:0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fs_found_pos_q <= {POS_W{1'b0}};
      fs_high_q <= {PRIO_W{1'b0}};
      fs_low_q <= {PRIO_W{1'b0}};
      fs_occ_q <= {VAL_DATA_W{1'b0}};
      fs_prio_q <= {PRIO_W{1'b0}};
      ij_addr_q <= {SH_ADDR_W{1'b0}};
      ij_bank_q <= 1'b0;
      ij_bit0_q <= {INJ_BIT_W{1'b0}};
      ij_bit1_q <= {INJ_BIT_W{1'b0}};
      ij_key_q <= {SH_KEY_W{1'b0}};
      ij_map_q <= {MAP_W{1'b0}};
      ij_meta_q <= {META_CW{1'b0}};
      ij_rid_q <= {RID_W{1'b0}};
      ij_two_q <= 1'b0;
      ij_word_q <= 3'b000;
      occ_fx_data <= {VAL_DATA_W{1'b0}};
      occ_fx_word <= {OCC_WORD_W{1'b0}};
      occ_inj_flip <= {OCC_W{1'b0}};
      occ_inj_word <= {OCC_WORD_W{1'b0}};
      pb_fx_high <= {PRIO_W{1'b0}};
      pb_fx_low <= {PRIO_W{1'b0}};
      pb_fx_row <= {ROW_W{1'b0}};
      pb_inj_flip <= {PB_W{1'b0}};
      pb_inj_row <= {ROW_W{1'b0}};
      pi_fx_pos <= {POS_W{1'b0}};
      pi_fx_prio <= {PRIO_W{1'b0}};
      pi_inj_flip <= {PI_W{1'b0}};
      pi_inj_pos <= {POS_W{1'b0}};
      fq_v_q <= {FQ_DEPTH{1'b0}};
      pb_pend_q <= {ROWS{1'b0}};
      occ_pend_q <= {OCC_WORDS{1'b0}};
      fs_q <= FS_IDLE;
      fs_kind_q <= FX_PI;
      fs_idx_q <= {FQ_IDX_W{1'b0}};
      fs_banks_q <= {BANKS{1'b0}};
      fs_lost_q <= 1'b0;
      fs_drop_q <= 1'b0;
      fs_redo_q <= 1'b0;

      fs_found_q <= 1'b0;
      fs_first_q <= 1'b0;
      for (b = 0; b < BANKS; b = b + 1) begin
        fs_issue_q[b] <= {DEPTH_W{1'b0}};
        fs_ret_q[b]   <= {DEPTH_W{1'b0}};
        sc_rec_q[b]   <= DEPTH_END;
      end
      sc_on_q <= 1'b0;
      sc_map_q <= RID_END;
      sc_pi_q <= POS_END;
      sh_scrub_done <= 1'b0;
      ij_q <= IJ_IDLE;
      ij_race_q <= 1'b0;
      sh_inj_done <= 1'b0;
      pi_fx_en <= 1'b0;
      pb_fx_en <= 1'b0;
      occ_fx_en <= 1'b0;
      pi_inj_en <= 1'b0;
      pb_inj_en <= 1'b0;
      occ_inj_en <= 1'b0;
      pi_ld_q <= 1'b0;
      pi_wr_d1_q <= 1'b0;
      sc_pi_v_q <= 1'b0;
    end else begin
      pi_fx_en <= 1'b0;
      pb_fx_en <= 1'b0;
      occ_fx_en <= 1'b0;
      pi_inj_en <= 1'b0;
      pb_inj_en <= 1'b0;
      occ_inj_en <= 1'b0;
      sh_inj_done <= 1'b0;
      sh_scrub_done <= 1'b0;
      pi_ld_q <= ue_sh_pi_ld_en;
      pi_wr_d1_q <= ue_sh_pi_wr_en;
      sc_pi_v_q <= sc_pi_go;

      // Queue
      if (fq_push) begin
        fq_v_q[fq_free] <= 1'b1;
        if (fq_push_data[FQ_W-1-:2] == FX_PB) pb_pend_q[fq_push_data[ROW_W-1:0]] <= 1'b1;
        if (fq_push_data[FQ_W-1-:2] == FX_OCC) occ_pend_q[fq_push_data[OCC_WORD_W-1:0]] <= 1'b1;
      end
      if (fq_pop) fq_v_q[fq_head] <= 1'b0;

      // Scrub pass
      if (sr_sh_scrub_go && mt_active) begin
        sc_on_q  <= 1'b1;
        sc_map_q <= {(RID_W + 1) {1'b0}};
        sc_pi_q  <= {(POS_W + 1) {1'b0}};
        for (b = 0; b < BANKS; b = b + 1) sc_rec_q[b] <= {DEPTH_W{1'b0}};
      end else begin
        for (b = 0; b < BANKS; b = b + 1) if (sc_gnt[b]) sc_rec_q[b] <= sc_rec_q[b] + 1'b1;
        if (sc_map_gnt) sc_map_q <= sc_map_q + 1'b1;
        if (sc_pi_go) sc_pi_q <= sc_pi_q + 1'b1;
        if (sc_end) begin
          sc_on_q <= 1'b0;
          sh_scrub_done <= 1'b1;
        end
      end

      // Corrected index entries go back unless the engine wrote them since
      if (sc_pi_v_q && sc_pi_sec_q && !sc_pi_ded_q &&
          !(ue_sh_pi_wr_en && (ue_sh_pi_wr_pos == sc_pi_pos_q))) begin
        pi_fx_en   <= 1'b1;
        pi_fx_pos  <= sc_pi_pos_q;
        pi_fx_prio <= sc_pi_prio_q;
      end else if (ld_sec_any &&
                   !(ue_sh_pi_wr_en && (ue_sh_pi_wr_pos == {pi_ld_row_q, ld_sec_slot})) &&
                   !(pi_wr_d1_q && (pi_wr_pos_d1_q == {pi_ld_row_q, ld_sec_slot}))) begin
        pi_fx_en   <= 1'b1;
        pi_fx_pos  <= {pi_ld_row_q, ld_sec_slot};
        pi_fx_prio <= pi_row_prio[ld_sec_slot*PRIO_W+:PRIO_W];
      end

      // Rebuild jobs
      case (fs_q)
        FS_IDLE: begin
          if (fq_head_any && mt_active) begin
            fs_kind_q  <= fq_q[fq_head][FQ_W-1-:2];
            fs_idx_q   <= fq_q[fq_head][FQ_IDX_W-1:0];
            fs_lost_q  <= 1'b0;
            fs_drop_q  <= 1'b0;
            fs_redo_q  <= 1'b0;
            fs_found_q <= 1'b0;
            fs_first_q <= 1'b1;
            fs_high_q  <= {PRIO_W{1'b0}};
            fs_low_q   <= {PRIO_W{1'b0}};
            fs_occ_q   <= {VAL_DATA_W{1'b0}};
            for (b = 0; b < BANKS; b = b + 1) begin
              fs_issue_q[b] <= {DEPTH_W{1'b0}};
              fs_ret_q[b]   <= {DEPTH_W{1'b0}};
            end
            case (fq_q[fq_head][FQ_W-1-:2])
              FX_MAP: fs_banks_q <= 2'b11;
              FX_PB: fs_banks_q <= {fq_q[fq_head][0], ~fq_q[fq_head][0]};
              FX_OCC:
              fs_banks_q <= {fq_q[fq_head][SLOT_W-OCC_BIT_W], ~fq_q[fq_head][SLOT_W-OCC_BIT_W]};
              default: fs_banks_q <= {fq_q[fq_head][SLOT_W], ~fq_q[fq_head][SLOT_W]};
            endcase
            fs_q <= FS_READ;
          end
        end
        FS_READ: begin
          for (b = 0; b < BANKS; b = b + 1) begin
            if (fs_gnt[b]) fs_issue_q[b] <= fs_issue_q[b] + 1'b1;
            if (fs_ret[b]) fs_ret_q[b] <= fs_ret_q[b] + 1'b1;
          end
          if (fs_restart) fs_redo_q <= 1'b1;
          if (fs_read_end && (fs_redo_q || fs_restart)) begin
            for (b = 0; b < BANKS; b = b + 1) begin
              fs_issue_q[b] <= {DEPTH_W{1'b0}};
              fs_ret_q[b]   <= {DEPTH_W{1'b0}};
            end
            fs_redo_q  <= 1'b0;
            fs_lost_q  <= 1'b0;
            fs_first_q <= 1'b1;
            fs_occ_q   <= {VAL_DATA_W{1'b0}};
          end else if (fs_read_end) begin
            fs_q <= (fs_kind_q == FX_MAP) ? FS_MAP_WRITE : FS_WRITE;
          end
          for (b = 0; b < BANKS; b = b + 1) begin
            if (fs_ret[b]) begin
              if (rec_rd_ded[b]) fs_lost_q <= 1'b1;
              case (fs_kind_q)
                FX_PI: fs_prio_q <= ret_meta_b[b][SH_PRIO_LSB+:PRIO_W];
                FX_PB: begin
                  if (occ_of(ret_meta_b[b], fs_row[0])) begin
                    if (fs_first_q) fs_high_q <= ret_meta_b[b][SH_PRIO_LSB+:PRIO_W];
                    fs_first_q <= 1'b0;
                    fs_low_q   <= ret_meta_b[b][SH_PRIO_LSB+:PRIO_W];
                  end
                end
                FX_OCC: begin
                  fs_occ_q[ret_slot_b[b]] <= occ_of(ret_meta_b[b], fs_row[0]);
                end
                default: begin
                  if ((ret_meta_b[b][SH_RID_LSB+:RID_W] == fs_idx_q[RID_W-1:0]) &&
                      (ret_meta_b[b][SH_STATE_LSB+:SH_STATE_W] == SH_VALID) &&
                      ((b == 0) || !ret_meta_b[b][SH_WIDE])) begin
                    fs_found_q <= 1'b1;
                    fs_found_pos_q <= ret_pos_b[b];
                  end
                end
              endcase
            end
          end
        end
        FS_WRITE: begin
          // A lost record leaves the word as it is, still flagged
          if (!fs_lost_q && !fs_drop_q) begin
            case (fs_kind_q)
              FX_PI: begin
                pi_fx_en   <= 1'b1;
                pi_fx_pos  <= fs_idx_q[POS_W-1:0];
                pi_fx_prio <= fs_prio_q;
              end
              FX_PB: begin
                pb_fx_en   <= 1'b1;
                pb_fx_row  <= fs_idx_q[ROW_W-1:0];
                pb_fx_high <= fs_high_q;
                pb_fx_low  <= fs_low_q;
              end
              default: begin
                occ_fx_en   <= 1'b1;
                occ_fx_word <= fs_idx_q[OCC_WORD_W-1:0];
                occ_fx_data <= fs_occ_q;
              end
            endcase
          end
          if (fs_kind_q == FX_PB) pb_pend_q[fs_idx_q[ROW_W-1:0]] <= 1'b0;
          if (fs_kind_q == FX_OCC) occ_pend_q[fs_idx_q[OCC_WORD_W-1:0]] <= 1'b0;
          fs_q <= FS_IDLE;
        end
        default: begin
          if (fs_lost_q || fs_drop_q || fs_map_gnt) fs_q <= FS_IDLE;
        end
      endcase

      // Engine writes that make a rebuild unnecessary
      if (fs_q != FS_IDLE) begin
        if ((fs_kind_q == FX_PI) && ue_sh_pi_wr_en && (ue_sh_pi_wr_pos == fs_idx_q[POS_W-1:0]))
          fs_drop_q <= 1'b1;
        if ((fs_kind_q == FX_PB) && ue_sh_pb_wr_en && (ue_sh_pb_wr_row == fs_idx_q[ROW_W-1:0]))
          fs_drop_q <= 1'b1;
        if ((fs_kind_q == FX_MAP) && ue_sh_map_en && ue_sh_map_we &&
            (ue_sh_map_rid == fs_idx_q[RID_W-1:0]))
          fs_drop_q <= 1'b1;
      end

      // Injection
      case (ij_q)
        IJ_IDLE: begin
          if (sr_sh_inj_go) begin
            ij_bit0_q <= sr_sh_inj_bit0;
            ij_bit1_q <= sr_sh_inj_bit1;
            ij_two_q  <= sr_sh_inj_two;
            ij_bank_q <= sr_sh_inj_addr[23];
            ij_addr_q <= sr_sh_inj_addr[3+:SH_ADDR_W];
            ij_word_q <= sr_sh_inj_addr[2:0];
            ij_rid_q  <= sr_sh_inj_addr[RID_W-1:0];
            if (sr_sh_inj_table == ET_SHADOW) ij_q <= IJ_REC_RD;
            else if (sr_sh_inj_table == ET_RIDMAP) ij_q <= IJ_MAP_RD;
            else begin
              if (sr_sh_inj_addr[LA_BOUNDS_BIT]) begin
                pb_inj_en   <= 1'b1;
                pb_inj_row  <= sr_sh_inj_addr[LA_ROW_BIT+:ROW_W];
                pb_inj_flip <= flip_pb[PB_W-1:0];
              end else if (sr_sh_inj_addr[LA_FREE_BIT]) begin
                occ_inj_en <= 1'b1;
                occ_inj_word <= occ_word_of(
                    sr_sh_inj_addr[LA_ROW_BIT+:ROW_W], sr_sh_inj_addr[VWORD_W-1:0]
                );
                occ_inj_flip <= flip_occ[OCC_W-1:0];
              end else begin
                pi_inj_en   <= 1'b1;
                pi_inj_pos  <= sr_sh_inj_addr[POS_W-1:0];
                pi_inj_flip <= flip_pi[PI_W-1:0];
              end
              ij_q <= IJ_DONE;
            end
          end
        end
        IJ_REC_RD: begin
          ij_race_q <= 1'b0;
          if (ij_rec_gnt) ij_q <= IJ_REC_WAIT;
        end
        IJ_REC_WAIT: begin
          if (ij_rec_race) ij_race_q <= 1'b1;
          if (pt_mt_rd_valid[ij_bank_q] && (mo_s2_q[ij_bank_q*2+:2] == MO_INJ)) begin
            ij_key_q <= rec_rd_raw_key[ij_bank_q*SH_KEY_W+:SH_KEY_W];
            ij_meta_q <= rec_rd_raw_meta[ij_bank_q*META_CW+:META_CW];
            ij_q <= IJ_REC_WR;
          end
        end
        IJ_REC_WR: begin
          // A write to the record after the raw read makes the copy stale
          if (ij_race_q || ij_rec_race) ij_q <= IJ_REC_RD;
          else if (ij_rec_gnt) ij_q <= IJ_DONE;
        end
        IJ_MAP_RD: begin
          ij_race_q <= 1'b0;
          if (ij_map_gnt) ij_q <= IJ_MAP_WAIT;
        end
        IJ_MAP_WAIT: begin
          if (ue_sh_map_en && ue_sh_map_we && (ue_sh_map_rid == ij_rid_q)) ij_race_q <= 1'b1;
          if (map_mt_rd_valid) begin
            ij_map_q <= map_rd_raw;
            ij_q <= IJ_MAP_WR;
          end
        end
        IJ_MAP_WR: begin
          if (ij_race_q || (ue_sh_map_en && ue_sh_map_we && (ue_sh_map_rid == ij_rid_q)))
            ij_q <= IJ_MAP_RD;
          else if (ij_map_gnt) ij_q <= IJ_DONE;
        end
        default: begin
          sh_inj_done <= 1'b1;
          ij_q <= IJ_IDLE;
        end
      endcase
    end
  end

  always @(*) begin
    for (b = 0; b < BANKS; b = b + 1) begin
      mo_s0[b*2+:2] = MO_NONE;
      if (fs_gnt[b]) mo_s0[b*2+:2] = MO_FIX;
      else if (sc_gnt[b]) mo_s0[b*2+:2] = MO_SCRUB;
      else if (ij_rec_gnt && (ij_bank_q == b[0]) && (ij_q == IJ_REC_RD)) mo_s0[b*2+:2] = MO_INJ;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mo_s1_q <= {(2 * BANKS) {1'b0}};
      mo_s2_q <= {(2 * BANKS) {1'b0}};
    end else begin
      mo_s1_q <= mo_s0;
      mo_s2_q <= mo_s1_q;
    end
  end

  always @(*) begin
    fq_pop   = (fs_q == FS_IDLE) & fq_head_any & mt_active;
    cur_busy = (fs_q != FS_IDLE);
    cur_job  = {fs_kind_q, fs_idx_q};
  end

  always @(posedge clk) begin
    if (fq_push) fq_q[fq_free] <= fq_push_data;
    pi_ld_row_q <= ue_sh_pi_ld_row;
    pi_wr_pos_d1_q <= ue_sh_pi_wr_pos;
    sc_pi_pos_q <= sc_pi_q[POS_W-1:0];
    sc_pi_prio_q <= pi_sc_prio;
    sc_pi_sec_q <= pi_sc_sec;
    sc_pi_ded_q <= pi_sc_ded;
    sc_pi_syn_q <= pi_sc_syndrome;
  end


  // ==========================================================================
  // Priority index errors for the event log
  // ==========================================================================

  // A scrub read first, else the first error of a loaded row
  always @(*) begin
    pi_ev_valid = (sc_pi_v_q & (sc_pi_sec_q | sc_pi_ded_q)) | ld_sec_any | ld_ded_any;
    if (sc_pi_v_q && (sc_pi_sec_q || sc_pi_ded_q)) begin
      pi_ev_ded = sc_pi_ded_q;
      pi_ev_pos = sc_pi_pos_q;
      pi_ev_syndrome = sc_pi_syn_q;
    end else if (ld_ded_any) begin
      pi_ev_ded = 1'b1;
      pi_ev_pos = {pi_ld_row_q, ld_ded_slot};
      pi_ev_syndrome = pi_row_syndrome[ld_ded_slot*PI_CHK_W+:PI_CHK_W];
    end else begin
      pi_ev_ded = 1'b0;
      pi_ev_pos = {pi_ld_row_q, ld_sec_slot};
      pi_ev_syndrome = pi_row_syndrome[ld_sec_slot*PI_CHK_W+:PI_CHK_W];
    end
  end

endmodule

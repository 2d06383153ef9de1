// ============================================================================
// dw_ue_exec.v: command checks, placement and shadow update sequence
// ============================================================================

module dw_ue_exec (
    clk,
    rst_n,
    rg_prof_ctrl,
    cm_valid,
    cm_take,
    cm_header,
    cm_beats,
    cm_data,
    cm_age,
    ue_sh_rec_en,
    ue_sh_rec_key_we,
    ue_sh_rec_meta_we,
    ue_sh_rec_addr,
    ue_sh_rec_value,
    ue_sh_rec_mask,
    ue_sh_rec_meta,
    sh_rec_rd_valid,
    sh_rec_rd_value,
    sh_rec_rd_mask,
    sh_rec_rd_meta,
    sh_rec_rd_ded,
    ue_sh_map_en,
    ue_sh_map_we,
    ue_sh_map_rid,
    ue_sh_map_data,
    sh_map_rd_valid,
    sh_map_rd_data,
    sh_map_rd_ded,
    ue_sh_pi_wr_en,
    ue_sh_pi_wr_pos,
    ue_sh_pi_wr_prio,
    ue_sh_occ_wr_en,
    ue_sh_occ_wr_pos,
    ue_sh_occ_wr_value,
    sh_occ_bits,
    pl_start,
    pl_bounds,
    pl_prio,
    pl_rows,
    pl_excl_en,
    pl_excl_row,
    pl_excl_slot,
    pl_bnd_row,
    pl_done,
    pl_status,
    pl_row,
    pl_slot,
    pl_down_ok,
    pl_down_row,
    pl_down_slot,
    pl_down_moves,
    pl_up_ok,
    pl_up_row,
    pl_up_slot,
    pl_up_moves,
    tk_start,
    tk_prog,
    tk_row,
    tk_slot,
    tk_wide,
    tk_old_row,
    tk_old_slot,
    tk_act,
    tk_rid,
    tk_rowen,
    tk_new_value,
    tk_new_mask,
    tk_old_state,
    tk_old_value,
    tk_old_mask,
    tk_bind_pair,
    tk_bind_bound,
    tk_bind_prof,
    tk_bind_wide,
    tk_free,
    cp_load,
    cp_ntok,
    cp_move,
    cp_moves,
    cp_op,
    cp_status,
    cp_tag,
    cp_rid,
    cp_pos,
    cp_prio,
    cp_prof,
    cp_wide,
    cp_act,
    cp_beats,
    cp_data,
    cp_age,
    cp_free,
    ue_bind_state,
    ue_prof_bound,
    ex_busy
);

  `include "dw_acl_defs.vh"
  `include "dw_ue_defs.vh"

  localparam integer BEAT_W = 192;
  localparam integer DATA_BEATS = 4;
  localparam integer NTOK_W = 5;
  localparam integer NTOK_RULE_COUNT = WORDS + 2;
  localparam [NTOK_W-1:0] NTOK_RULE = NTOK_RULE_COUNT[NTOK_W-1:0];
  localparam [NTOK_W-1:0] NTOK_ONE = 1;
  localparam [CMD_RID_W:0] RID_LIMIT = RULE_IDS[CMD_RID_W:0];
  localparam [CMD_PAIR_W:0] PAIR_LIMIT = PAIRS[CMD_PAIR_W:0];

  localparam [3:0] EX_IDLE = 4'd0;
  localparam [3:0] EX_DECODE = 4'd1;
  localparam [3:0] EX_MAP = 4'd2;
  localparam [3:0] EX_REC = 4'd3;
  localparam [3:0] EX_PLACE = 4'd4;
  localparam [3:0] EX_TARGET = 4'd5;
  localparam [3:0] EX_BIND = 4'd6;
  localparam [3:0] EX_ISSUE = 4'd7;
  localparam [3:0] EX_WRITE = 4'd8;
  localparam [3:0] EX_RETIRE = 4'd9;
  localparam [3:0] EX_BOUND = 4'd10;
  localparam [3:0] EX_SCAN = 4'd11;
  localparam [3:0] EX_MV_SRC = 4'd12;
  localparam [3:0] EX_MV_ISSUE = 4'd13;
  localparam [3:0] EX_MV_DST = 4'd14;
  localparam [3:0] EX_MV_OLD = 4'd15;

  localparam integer LAST_SLOT_INDEX = SLOTS - 1;
  localparam [SLOT_W-1:0] LAST_SLOT = LAST_SLOT_INDEX[SLOT_W-1:0];
  localparam [POS_W-1:0] POS_ONE = 1;
  localparam [CPL_MOVES_W-1:0] MOVES_MAX = {CPL_MOVES_W{1'b1}};

  // ==========================================================================
  // Ports
  // ==========================================================================

  input wire clk;
  input wire rst_n;
  input wire [PROFILES*PROF_CTRL_W-1:0] rg_prof_ctrl;

  input wire cm_valid;
  output wire cm_take;
  input wire [CMD_DATA_W-1:0] cm_header;
  input wire [2:0] cm_beats;
  input wire [DATA_BEATS*BEAT_W-1:0] cm_data;
  input wire [15:0] cm_age;

  output reg [1:0] ue_sh_rec_en;
  output reg [1:0] ue_sh_rec_key_we;
  output reg [1:0] ue_sh_rec_meta_we;
  output reg [SH_ADDR_W-1:0] ue_sh_rec_addr;
  output reg [2*KEY_BITS-1:0] ue_sh_rec_value;
  output reg [2*KEY_BITS-1:0] ue_sh_rec_mask;
  output reg [2*SH_META_W-1:0] ue_sh_rec_meta;
  input wire sh_rec_rd_valid;
  input wire [2*KEY_BITS-1:0] sh_rec_rd_value;
  input wire [2*KEY_BITS-1:0] sh_rec_rd_mask;
  input wire [2*SH_META_W-1:0] sh_rec_rd_meta;
  input wire [1:0] sh_rec_rd_ded;

  output reg ue_sh_map_en;
  output reg ue_sh_map_we;
  output reg [RID_W-1:0] ue_sh_map_rid;
  output reg [RM_DATA_W-1:0] ue_sh_map_data;
  input wire sh_map_rd_valid;
  input wire [RM_DATA_W-1:0] sh_map_rd_data;
  input wire sh_map_rd_ded;

  output reg ue_sh_pi_wr_en;
  output reg [POS_W-1:0] ue_sh_pi_wr_pos;
  output reg [PRIO_W-1:0] ue_sh_pi_wr_prio;

  output reg ue_sh_occ_wr_en;
  output reg [POS_W-1:0] ue_sh_occ_wr_pos;
  output reg ue_sh_occ_wr_value;
  input wire [POSITIONS-1:0] sh_occ_bits;

  output wire pl_start;
  output wire pl_bounds;
  output wire [PRIO_W-1:0] pl_prio;
  output reg [ROWS-1:0] pl_rows;
  output wire pl_excl_en;
  output wire [ROW_W-1:0] pl_excl_row;
  output wire [SLOT_W-1:0] pl_excl_slot;
  output reg [ROW_W-1:0] pl_bnd_row;
  input wire pl_done;
  input wire [1:0] pl_status;
  input wire [ROW_W-1:0] pl_row;
  input wire [SLOT_W-1:0] pl_slot;
  input wire pl_down_ok;
  input wire [ROW_W-1:0] pl_down_row;
  input wire [SLOT_W-1:0] pl_down_slot;
  input wire [POS_W-1:0] pl_down_moves;
  input wire pl_up_ok;
  input wire [ROW_W-1:0] pl_up_row;
  input wire [SLOT_W-1:0] pl_up_slot;
  input wire [POS_W-1:0] pl_up_moves;

  output wire tk_start;
  output wire [2:0] tk_prog;
  output wire [ROW_W-1:0] tk_row;
  output wire [SLOT_W-1:0] tk_slot;
  output wire tk_wide;
  output wire [ROW_W-1:0] tk_old_row;
  output wire [SLOT_W-1:0] tk_old_slot;
  output wire [ACT_W-1:0] tk_act;
  output wire [RID_W-1:0] tk_rid;
  output wire [1:0] tk_rowen;
  output wire [2*KEY_BITS-1:0] tk_new_value;
  output wire [2*KEY_BITS-1:0] tk_new_mask;
  output wire [3:0] tk_old_state;
  output wire [2*KEY_BITS-1:0] tk_old_value;
  output wire [2*KEY_BITS-1:0] tk_old_mask;
  output wire [PAIR_W-1:0] tk_bind_pair;
  output wire tk_bind_bound;
  output wire [PROF_W-1:0] tk_bind_prof;
  output wire tk_bind_wide;
  input wire tk_free;

  output wire cp_load;
  output reg [NTOK_W-1:0] cp_ntok;
  output wire cp_move;
  output wire [CPL_MOVES_W-1:0] cp_moves;
  output wire [CMD_OP_W-1:0] cp_op;
  output wire [7:0] cp_status;
  output wire [CMD_TAG_W-1:0] cp_tag;
  output wire [CMD_RID_W-1:0] cp_rid;
  output reg [CPL_POS_W-1:0] cp_pos;
  output wire [PRIO_W-1:0] cp_prio;
  output wire [PROF_W-1:0] cp_prof;
  output wire cp_wide;
  output wire [ACT_W-1:0] cp_act;
  output wire [2:0] cp_beats;
  output reg [DATA_BEATS*BEAT_W-1:0] cp_data;
  output wire [15:0] cp_age;
  input wire cp_free;

  output reg [PAIRS*BIND_W-1:0] ue_bind_state;
  output reg [PROFILES-1:0] ue_prof_bound;
  output wire ex_busy;

  // ==========================================================================
  // Command fields
  // ==========================================================================

  reg [3:0] ex_state_q;
  reg ex_first_q;
  reg [CMD_OP_W-1:0] ex_op_q;
  reg [CMD_TAG_W-1:0] ex_tag_q;
  reg [CMD_RID_W-1:0] ex_rid_q;
  reg [PROF_W-1:0] ex_prof_q;
  reg ex_wide_q;
  reg ex_actonly_q;
  reg ex_unbind_q;
  reg [CMD_PAIR_W-1:0] ex_pair_q;
  reg [PRIO_W-1:0] ex_prio_q;
  reg [ACT_W-1:0] ex_act_q;
  reg [2:0] ex_beats_q;
  // Rows store the low KEY_BITS of each beat
  /* verilator lint_save */
  /* verilator lint_off UNUSEDSIGNAL */
  reg [DATA_BEATS*BEAT_W-1:0] ex_data_q;
  /* verilator lint_restore */
  reg [15:0] ex_age_q;

  wire ex_is_insert;
  wire ex_is_delete;
  wire ex_is_modify;
  wire ex_is_read;
  wire ex_is_bind;
  wire ex_is_fence;
  wire ex_full_modify;
  reg [2:0] ex_beats_expected;
  wire ex_malformed;
  wire [RID_W-1:0] ex_rid;
  wire [PAIR_W-1:0] ex_pair;
  wire [PC_KTYPE_W-1:0] ex_ktype;
  wire ex_prof_wide;

  assign ex_is_insert = (ex_op_q == OP_INSERT);
  assign ex_is_delete = (ex_op_q == OP_DELETE);
  assign ex_is_modify = (ex_op_q == OP_MODIFY);
  assign ex_is_read = (ex_op_q == OP_READ);
  assign ex_is_bind = (ex_op_q == OP_BIND);
  assign ex_is_fence = (ex_op_q == OP_FENCE);
  assign ex_full_modify = ex_is_modify & ~ex_actonly_q;

  always @(*) begin
    if (ex_is_insert || ex_full_modify) ex_beats_expected = ex_wide_q ? 3'd5 : 3'd3;
    else ex_beats_expected = 3'd1;
  end

  assign ex_malformed = ~(ex_is_insert | ex_is_delete | ex_is_modify | ex_is_read | ex_is_bind |
                          ex_is_fence) | (ex_beats_q != ex_beats_expected) |
      (~ex_is_bind & ~ex_is_fence & ({1'b0, ex_rid_q} >= RID_LIMIT)) |
      (ex_is_bind & ({1'b0, ex_pair_q} >= PAIR_LIMIT));

  assign ex_rid = ex_rid_q[RID_W-1:0];
  assign ex_pair = ex_pair_q[PAIR_W-1:0];
  assign ex_ktype = rg_prof_ctrl[ex_prof_q*PROF_CTRL_W+PC_KTYPE_LSB+:PC_KTYPE_W];
  assign ex_prof_wide = (ex_ktype == KTYPE_IPV6);

  // Rule key per row bank: narrow value and mask beats, or the two halves
  wire [KEY_BITS-1:0] ex_beat0;
  wire [KEY_BITS-1:0] ex_beat1;
  wire [KEY_BITS-1:0] ex_beat2;
  wire [KEY_BITS-1:0] ex_beat3;

  assign ex_beat0 = ex_data_q[0*BEAT_W+:KEY_BITS];
  assign ex_beat1 = ex_data_q[1*BEAT_W+:KEY_BITS];
  assign ex_beat2 = ex_data_q[2*BEAT_W+:KEY_BITS];
  assign ex_beat3 = ex_data_q[3*BEAT_W+:KEY_BITS];

  // ==========================================================================
  // Pair bindings
  // ==========================================================================

  reg [ROWS-1:0] ex_rows;
  integer bind_pair;
  integer bind_prof;

  always @(*) begin
    ex_rows = {ROWS{1'b0}};
    ue_prof_bound = {PROFILES{1'b0}};
    for (bind_pair = 0; bind_pair < PAIRS; bind_pair = bind_pair + 1) begin
      if (ue_bind_state[bind_pair*BIND_W+BD_BOUND] &&
          (ue_bind_state[bind_pair*BIND_W+BD_PROF_LSB+:PROF_W] == ex_prof_q)) begin
        ex_rows[2*bind_pair]   = 1'b1;
        ex_rows[2*bind_pair+1] = ~ue_bind_state[bind_pair*BIND_W+BD_WIDE];
      end
      for (bind_prof = 0; bind_prof < PROFILES; bind_prof = bind_prof + 1) begin
        if (ue_bind_state[bind_pair*BIND_W+BD_BOUND] &&
            (ue_bind_state[bind_pair*BIND_W+BD_PROF_LSB+:PROF_W] == bind_prof[PROF_W-1:0]))
          ue_prof_bound[bind_prof] = 1'b1;
      end
    end
    pl_rows = ex_rows;
  end

  // ==========================================================================
  // Existing rule: position, record and pair
  // ==========================================================================

  reg [POS_W-1:0] ex_pos_q;
  reg [2*SH_META_W-1:0] ex_meta_q;
  reg [2*KEY_BITS-1:0] ex_value_q;
  reg [2*KEY_BITS-1:0] ex_mask_q;
  reg ex_live_q;

  wire [ROW_W-1:0] ex_pos_row;
  wire [SLOT_W-1:0] ex_pos_slot;
  wire [PAIR_W-1:0] ex_pos_pair;
  wire ex_pos_wide;
  wire [PROF_W-1:0] ex_pos_prof;
  wire [1:0] ex_pos_banks;
  wire [PRIO_W-1:0] ex_pos_prio;
  wire [ACT_W-1:0] ex_pos_act;

  // The low row bit selects the row within its pair
  /* verilator lint_save */
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic [PAIR_W-1:0] pair_of;
    input [ROW_W-1:0] row;
    integer row_index;
    begin
      row_index = {{(32 - ROW_W) {1'b0}}, row};
      pair_of   = row_index[PAIR_W:1];
    end
  endfunction
  /* verilator lint_restore */

  // With a single pair the pair field is a constant zero and drops out
  /* verilator lint_save */
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic [SH_ADDR_W-1:0] addr_of;
    input [ROW_W-1:0] row;
    input [SLOT_W-1:0] slot;
    reg [PAIR_W+SLOT_W-1:0] full;
    begin
      full = {pair_of(row), slot};
      addr_of = full[SH_ADDR_W-1:0];
    end
  endfunction
  /* verilator lint_restore */

  assign ex_pos_row   = ex_pos_q[POS_W-1:SLOT_W];
  assign ex_pos_slot  = ex_pos_q[SLOT_W-1:0];
  assign ex_pos_pair  = pair_of(ex_pos_row);
  assign ex_pos_wide  = ue_bind_state[ex_pos_pair*BIND_W+BD_WIDE];
  assign ex_pos_prof  = ue_bind_state[ex_pos_pair*BIND_W+BD_PROF_LSB+:PROF_W];
  assign ex_pos_banks = ex_pos_wide ? 2'b11 : (ex_pos_row[0] ? 2'b10 : 2'b01);
  assign ex_pos_prio  = ex_meta_q[ex_pos_row[0]*SH_META_W+SH_PRIO_LSB+:PRIO_W];
  assign ex_pos_act   = ex_meta_q[ex_pos_row[0]*SH_META_W+SH_ACT_LSB+:ACT_W];

  // Record checks on the read data
  wire ex_rd_lost;
  wire ex_rd_valid_state;

  assign ex_rd_lost = |(sh_rec_rd_ded & ex_pos_banks);
  assign ex_rd_valid_state =
      (sh_rec_rd_meta[ex_pos_row[0]*SH_META_W+SH_STATE_LSB+:SH_STATE_W] == SH_VALID);

  // ==========================================================================
  // Target of an insert or full modify
  // ==========================================================================

  reg [ROW_W-1:0] ex_tgt_row_q;
  reg [SLOT_W-1:0] ex_tgt_slot_q;
  reg [2*KEY_BITS-1:0] ex_tgt_value_q;
  reg [2*KEY_BITS-1:0] ex_tgt_mask_q;
  reg [3:0] ex_tgt_state_q;

  wire [1:0] ex_tgt_banks;
  wire [3:0] ex_rd_state;
  wire ex_tgt_bad;
  reg [2*KEY_BITS-1:0] ex_new_value;
  reg [2*KEY_BITS-1:0] ex_new_mask;
  reg [SH_META_W-1:0] ex_new_meta;

  assign ex_tgt_banks = ex_wide_q ? 2'b11 : (ex_tgt_row_q[0] ? 2'b10 : 2'b01);
  assign ex_rd_state = {
    sh_rec_rd_meta[SH_META_W+SH_STATE_LSB+:SH_STATE_W], sh_rec_rd_meta[SH_STATE_LSB+:SH_STATE_W]
  };

  // A target whose record is valid or unreadable is never written, because
  // its old column bits would be unknown or in use
  assign ex_tgt_bad = |(ex_tgt_banks & (sh_rec_rd_ded |
                                        {ex_rd_state[3:2] == SH_VALID, ex_rd_state[1:0] == SH_VALID}));

  always @(*) begin
    ex_new_value = {(2 * KEY_BITS) {1'b0}};
    ex_new_mask  = {(2 * KEY_BITS) {1'b0}};
    if (ex_wide_q) begin
      ex_new_value = {ex_beat1, ex_beat0};
      ex_new_mask  = {ex_beat3, ex_beat2};
    end else if (ex_tgt_row_q[0]) begin
      ex_new_value[KEY_BITS+:KEY_BITS] = ex_beat0;
      ex_new_mask[KEY_BITS+:KEY_BITS]  = ex_beat1;
    end else begin
      ex_new_value[0+:KEY_BITS] = ex_beat0;
      ex_new_mask[0+:KEY_BITS]  = ex_beat1;
    end

    ex_new_meta = {SH_META_W{1'b0}};
    ex_new_meta[SH_STATE_LSB+:SH_STATE_W] = SH_VALID;
    ex_new_meta[SH_WIDE] = ex_wide_q;
    ex_new_meta[SH_PROF_LSB+:PROF_W] = ex_prof_q;
    ex_new_meta[SH_PRIO_LSB+:PRIO_W] = ex_prio_q;
    ex_new_meta[SH_RID_LSB+:RID_W] = ex_rid;
    ex_new_meta[SH_ACT_LSB+:ACT_W] = ex_act_q;
  end

  // ==========================================================================
  // Result of the checks
  // ==========================================================================

  reg [7:0] ex_status_q;
  reg [2:0] ex_prog_q;
  wire ex_pair_busy;

  assign ex_pair_busy = |sh_occ_bits[ex_pair*2*SLOTS+:2*SLOTS];

  // ==========================================================================
  // Rule moves
  // ==========================================================================

  // Side 0 has its vacancy before the boundary in position order and walks
  // its chain toward higher positions. Side 1 walks the other way.
  reg mv_side_q;
  reg mv_alt_ok_q;
  reg [ROW_W-1:0] mv_vac_row_q;
  reg [SLOT_W-1:0] mv_vac_slot_q;
  reg [POS_W-1:0] mv_moves_q;
  reg [ROW_W-1:0] mv_alt_row_q;
  reg [SLOT_W-1:0] mv_alt_slot_q;
  reg [POS_W-1:0] mv_alt_moves_q;
  reg mv_at_vac_q;
  reg [ROW_W-1:0] mv_cur_row_q;
  reg [SLOT_W-1:0] mv_cur_slot_q;
  reg [POS_W-1:0] mv_left_q;
  reg [CPL_MOVES_W-1:0] mv_done_q;
  reg [2*KEY_BITS-1:0] mv_value_q;
  reg [2*KEY_BITS-1:0] mv_mask_q;
  reg [2*SH_META_W-1:0] mv_meta_q;
  reg [ROWS-1:0] ex_bnd_rows_q;

  // Next profile position along the chain
  function automatic [ROW_W+SLOT_W-1:0] step_of;
    input down;
    input [ROW_W-1:0] row;
    input [SLOT_W-1:0] slot;
    reg [ROW_W-1:0] step_row;
    reg found;
    integer step_index;
    begin
      step_row = row;
      found = 1'b0;
      if (!down) begin
        for (step_index = 0; step_index < ROWS; step_index = step_index + 1) begin
          if (ex_rows[step_index] && (step_index[ROW_W-1:0] > row) && !found) begin
            step_row = step_index[ROW_W-1:0];
            found = 1'b1;
          end
        end
        step_of = (slot == LAST_SLOT) ? {step_row, {SLOT_W{1'b0}}} : {row, slot + 1'b1};
      end else begin
        for (step_index = 0; step_index < ROWS; step_index = step_index + 1) begin
          if (ex_rows[step_index] && (step_index[ROW_W-1:0] < row))
            step_row = step_index[ROW_W-1:0];
        end
        step_of = (slot == {SLOT_W{1'b0}}) ? {step_row, LAST_SLOT} : {row, slot - 1'b1};
      end
    end
  endfunction

  function automatic [1:0] banks_of;
    input odd_row;
    begin
      banks_of = ex_wide_q ? 2'b11 : (odd_row ? 2'b10 : 2'b01);
    end
  endfunction

  wire [ROW_W-1:0] mv_src_row;
  wire [SLOT_W-1:0] mv_src_slot;
  wire [1:0] mv_cur_banks;
  wire [1:0] mv_src_banks;
  wire mv_src_bank;
  wire [1:0] mv_rd_valid_banks;
  wire mv_rd_live;
  wire mv_rd_free;
  wire [SH_META_W-1:0] mv_meta;
  wire [KEY_BITS-1:0] mv_key_value;
  wire [KEY_BITS-1:0] mv_key_mask;
  reg [2*KEY_BITS-1:0] mv_new_value;
  reg [2*KEY_BITS-1:0] mv_new_mask;
  wire mv_issue;
  wire mv_pick_down;

  assign {mv_src_row, mv_src_slot} = step_of(mv_side_q, mv_cur_row_q, mv_cur_slot_q);
  assign mv_cur_banks = banks_of(mv_cur_row_q[0]);
  assign mv_src_banks = banks_of(mv_src_row[0]);
  assign mv_src_bank = ~ex_wide_q & mv_src_row[0];

  // A chain record must read as a valid rule and a vacancy as a non-valid
  // slot, both without a double-bit error, or the chain is not used
  assign mv_rd_valid_banks = {ex_rd_state[3:2] == SH_VALID, ex_rd_state[1:0] == SH_VALID};
  assign mv_rd_live = ((mv_rd_valid_banks & ~sh_rec_rd_ded & mv_cur_banks) == mv_cur_banks);
  assign mv_rd_free = ((~mv_rd_valid_banks & ~sh_rec_rd_ded & mv_cur_banks) == mv_cur_banks);

  // The moved rule, taken from its own row of the pair
  assign mv_meta = mv_meta_q[mv_src_bank*SH_META_W+:SH_META_W];
  assign mv_key_value = mv_value_q[mv_src_bank*KEY_BITS+:KEY_BITS];
  assign mv_key_mask = mv_mask_q[mv_src_bank*KEY_BITS+:KEY_BITS];

  always @(*) begin
    mv_new_value = {(2 * KEY_BITS) {1'b0}};
    mv_new_mask  = {(2 * KEY_BITS) {1'b0}};
    if (ex_wide_q) begin
      mv_new_value = mv_value_q;
      mv_new_mask  = mv_mask_q;
    end else if (mv_cur_row_q[0]) begin
      mv_new_value[KEY_BITS+:KEY_BITS] = mv_key_value;
      mv_new_mask[KEY_BITS+:KEY_BITS]  = mv_key_mask;
    end else begin
      mv_new_value[0+:KEY_BITS] = mv_key_value;
      mv_new_mask[0+:KEY_BITS]  = mv_key_mask;
    end
  end

  // Nearer vacancy first, the one before the boundary on a tie
  assign mv_pick_down = pl_down_ok & (~pl_up_ok | (pl_down_moves <= pl_up_moves));
  assign mv_issue = (ex_state_q == EX_MV_ISSUE) & tk_free;

  // Lowest row whose bounds are still to refresh
  integer bnd_index;

  always @(*) begin
    pl_bnd_row = {ROW_W{1'b0}};
    for (bnd_index = ROWS - 1; bnd_index >= 0; bnd_index = bnd_index - 1)
    if (ex_bnd_rows_q[bnd_index]) pl_bnd_row = bnd_index[ROW_W-1:0];
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================

  wire ex_issue;

  assign cm_take  = (ex_state_q == EX_IDLE) & cm_valid;
  assign ex_issue = (ex_state_q == EX_ISSUE) & cp_free & tk_free;
  assign ex_busy  = (ex_state_q != EX_IDLE);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ex_state_q <= EX_IDLE;
      ex_first_q <= 1'b0;
      ex_op_q <= {CMD_OP_W{1'b0}};
      ex_tag_q <= {CMD_TAG_W{1'b0}};
      ex_rid_q <= {CMD_RID_W{1'b0}};
      ex_prof_q <= {PROF_W{1'b0}};
      ex_wide_q <= 1'b0;
      ex_actonly_q <= 1'b0;
      ex_unbind_q <= 1'b0;
      ex_pair_q <= {CMD_PAIR_W{1'b0}};
      ex_prio_q <= {PRIO_W{1'b0}};
      ex_act_q <= {ACT_W{1'b0}};
      ex_beats_q <= 3'd0;
      ex_data_q <= {(DATA_BEATS * BEAT_W) {1'b0}};
      ex_age_q <= 16'd0;
      ex_status_q <= ST_OK;
      ex_prog_q <= PRG_NONE;
      ex_pos_q <= {POS_W{1'b0}};
      ex_meta_q <= {(2 * SH_META_W) {1'b0}};
      ex_value_q <= {(2 * KEY_BITS) {1'b0}};
      ex_mask_q <= {(2 * KEY_BITS) {1'b0}};
      ex_live_q <= 1'b0;
      ex_tgt_row_q <= {ROW_W{1'b0}};
      ex_tgt_slot_q <= {SLOT_W{1'b0}};
      ex_tgt_value_q <= {(2 * KEY_BITS) {1'b0}};
      ex_tgt_mask_q <= {(2 * KEY_BITS) {1'b0}};
      ex_tgt_state_q <= 4'd0;
      ue_bind_state <= {(PAIRS * BIND_W) {1'b0}};
      mv_side_q <= 1'b0;
      mv_alt_ok_q <= 1'b0;
      mv_vac_row_q <= {ROW_W{1'b0}};
      mv_vac_slot_q <= {SLOT_W{1'b0}};
      mv_moves_q <= {POS_W{1'b0}};
      mv_alt_row_q <= {ROW_W{1'b0}};
      mv_alt_slot_q <= {SLOT_W{1'b0}};
      mv_alt_moves_q <= {POS_W{1'b0}};
      mv_at_vac_q <= 1'b0;
      mv_cur_row_q <= {ROW_W{1'b0}};
      mv_cur_slot_q <= {SLOT_W{1'b0}};
      mv_left_q <= {POS_W{1'b0}};
      mv_done_q <= {CPL_MOVES_W{1'b0}};
      mv_value_q <= {(2 * KEY_BITS) {1'b0}};
      mv_mask_q <= {(2 * KEY_BITS) {1'b0}};
      mv_meta_q <= {(2 * SH_META_W) {1'b0}};
      ex_bnd_rows_q <= {ROWS{1'b0}};
    end else begin
      ex_first_q <= 1'b0;
      if ((ex_state_q != EX_IDLE) && (ex_age_q != 16'hFFFF)) ex_age_q <= ex_age_q + 16'd1;

      case (ex_state_q)
        EX_IDLE: begin
          if (cm_valid) begin
            ex_op_q <= cm_header[CMD_OP_LSB+:CMD_OP_W];
            ex_tag_q <= cm_header[CMD_TAG_LSB+:CMD_TAG_W];
            ex_rid_q <= cm_header[CMD_RID_LSB+:CMD_RID_W];
            ex_prof_q <= cm_header[CMD_PROF_LSB+:PROF_W];
            ex_wide_q <= cm_header[CMD_WIDE];
            ex_actonly_q <= cm_header[CMD_ACTONLY];
            ex_unbind_q <= cm_header[CMD_UNBIND];
            ex_pair_q <= cm_header[CMD_PAIR_LSB+:CMD_PAIR_W];
            ex_prio_q <= cm_header[CMD_PRIO_LSB+:PRIO_W];
            ex_act_q <= cm_header[CMD_ACT_LSB+:ACT_W];
            ex_beats_q <= cm_beats;
            ex_data_q <= cm_data;
            ex_age_q <= (cm_age == 16'hFFFF) ? cm_age : cm_age + 16'd1;
            ex_status_q <= ST_OK;
            ex_prog_q <= PRG_NONE;
            mv_done_q <= {CPL_MOVES_W{1'b0}};
            ex_bnd_rows_q <= {ROWS{1'b0}};
            ex_state_q <= EX_DECODE;
            ex_first_q <= 1'b1;
          end
        end

        EX_DECODE: begin
          ex_first_q <= 1'b1;
          if (ex_malformed) begin
            ex_status_q <= ST_MALFORMED;
            ex_state_q  <= EX_ISSUE;
          end else if (ex_is_fence) begin
            ex_state_q <= EX_ISSUE;
          end else if (ex_is_bind) begin
            ex_state_q <= EX_BIND;
          end else begin
            ex_state_q <= EX_MAP;
          end
        end

        // Rule ID map
        EX_MAP: begin
          if (sh_map_rd_valid) begin
            ex_first_q <= 1'b1;
            ex_pos_q   <= sh_map_rd_data[RM_POS_LSB+:POS_W];
            if (sh_map_rd_ded) begin
              ex_status_q <= ST_LOST_RECORD;
              ex_state_q  <= EX_ISSUE;
            end else if (ex_is_insert) begin
              if (sh_map_rd_data[RM_INUSE]) begin
                ex_status_q <= ST_RID_IN_USE;
                ex_state_q  <= EX_ISSUE;
              end else if (ex_wide_q != ex_prof_wide) begin
                ex_status_q <= ST_WRONG_WIDTH;
                ex_state_q  <= EX_ISSUE;
              end else begin
                ex_state_q <= EX_PLACE;
              end
            end else if (!sh_map_rd_data[RM_INUSE]) begin
              ex_status_q <= ST_RID_UNKNOWN;
              ex_state_q  <= EX_ISSUE;
            end else begin
              ex_state_q <= EX_REC;
            end
          end
        end

        // Record of an existing rule
        EX_REC: begin
          if (sh_rec_rd_valid) begin
            ex_first_q <= 1'b1;
            ex_meta_q  <= sh_rec_rd_meta;
            ex_value_q <= sh_rec_rd_value;
            ex_mask_q  <= sh_rec_rd_mask;
            ex_live_q  <= ~ex_rd_lost & ex_rd_valid_state;
            if (ex_is_modify && (ex_prof_q != ex_pos_prof)) begin
              ex_status_q <= ST_MALFORMED;
              ex_state_q  <= EX_ISSUE;
            end else if ((ex_is_read || ex_is_modify && ex_actonly_q) &&
                         (ex_rd_lost || !ex_rd_valid_state)) begin
              ex_status_q <= ST_LOST_RECORD;
              ex_state_q  <= EX_ISSUE;
            end else if (ex_is_read) begin
              ex_state_q <= EX_ISSUE;
            end else if (ex_is_delete) begin
              ex_prog_q  <= PRG_DELETE;
              ex_state_q <= EX_ISSUE;
            end else if (ex_actonly_q) begin
              ex_prog_q  <= PRG_ACTION;
              ex_state_q <= EX_ISSUE;
            end else if (ex_wide_q != ex_prof_wide) begin
              ex_status_q <= ST_WRONG_WIDTH;
              ex_state_q  <= EX_ISSUE;
            end else begin
              ex_state_q <= EX_PLACE;
            end
          end
        end

        EX_PLACE: begin
          if (pl_done) begin
            ex_first_q <= 1'b1;
            ex_tgt_row_q <= pl_row;
            ex_tgt_slot_q <= pl_slot;
            if (pl_status == PL_FULL) begin
              ex_status_q <= ST_TABLE_FULL;
              ex_state_q  <= EX_ISSUE;
            end else if ((pl_status == PL_MOVE) && !pl_down_ok && !pl_up_ok) begin
              ex_status_q <= ST_MOVE_NEEDED;
              ex_state_q  <= EX_ISSUE;
            end else if (pl_status == PL_MOVE) begin
              mv_side_q <= ~mv_pick_down;
              mv_alt_ok_q <= mv_pick_down ? pl_up_ok : pl_down_ok;
              mv_vac_row_q <= mv_pick_down ? pl_down_row : pl_up_row;
              mv_vac_slot_q <= mv_pick_down ? pl_down_slot : pl_up_slot;
              mv_moves_q <= mv_pick_down ? pl_down_moves : pl_up_moves;
              mv_alt_row_q <= mv_pick_down ? pl_up_row : pl_down_row;
              mv_alt_slot_q <= mv_pick_down ? pl_up_slot : pl_down_slot;
              mv_alt_moves_q <= mv_pick_down ? pl_up_moves : pl_down_moves;
              mv_cur_row_q <= mv_pick_down ? pl_down_row : pl_up_row;
              mv_cur_slot_q <= mv_pick_down ? pl_down_slot : pl_up_slot;
              mv_left_q <= mv_pick_down ? pl_down_moves : pl_up_moves;
              mv_at_vac_q <= 1'b1;
              ex_state_q <= EX_SCAN;
            end else begin
              ex_state_q <= EX_TARGET;
            end
          end
        end

        EX_TARGET: begin
          if (sh_rec_rd_valid) begin
            ex_first_q <= 1'b1;
            ex_tgt_value_q <= sh_rec_rd_value;
            ex_tgt_mask_q <= sh_rec_rd_mask;
            ex_tgt_state_q <= ex_rd_state;
            if (ex_tgt_bad) ex_status_q <= ST_LOST_RECORD;
            else ex_prog_q <= ex_is_insert ? PRG_INSERT : PRG_MODIFY;
            ex_state_q <= EX_ISSUE;
          end
        end

        // Every record of the chain is read before anything moves, so a lost
        // record refuses the command with nothing changed
        EX_SCAN: begin
          if (sh_rec_rd_valid) begin
            ex_first_q <= 1'b1;
            if (mv_at_vac_q) begin
              ex_tgt_value_q <= sh_rec_rd_value;
              ex_tgt_mask_q  <= sh_rec_rd_mask;
              ex_tgt_state_q <= ex_rd_state;
            end
            if (mv_at_vac_q ? !mv_rd_free : !mv_rd_live) begin
              if (mv_alt_ok_q) begin
                mv_side_q <= ~mv_side_q;
                mv_alt_ok_q <= 1'b0;
                mv_vac_row_q <= mv_alt_row_q;
                mv_vac_slot_q <= mv_alt_slot_q;
                mv_moves_q <= mv_alt_moves_q;
                mv_cur_row_q <= mv_alt_row_q;
                mv_cur_slot_q <= mv_alt_slot_q;
                mv_left_q <= mv_alt_moves_q;
                mv_at_vac_q <= 1'b1;
              end else begin
                ex_status_q <= ST_LOST_RECORD;
                ex_state_q  <= EX_ISSUE;
              end
            end else if (mv_left_q == {POS_W{1'b0}}) begin
              mv_cur_row_q <= mv_vac_row_q;
              mv_cur_slot_q <= mv_vac_slot_q;
              mv_left_q <= mv_moves_q;
              ex_state_q <= EX_MV_SRC;
            end else begin
              mv_cur_row_q <= mv_src_row;
              mv_cur_slot_q <= mv_src_slot;
              mv_left_q <= mv_left_q - POS_ONE;
              mv_at_vac_q <= 1'b0;
            end
          end
        end

        // One move: read the rule, send its program, then write its new
        // record, map entry, index entry and occupancy, and retire the old slot
        EX_MV_SRC: begin
          if (sh_rec_rd_valid) begin
            ex_first_q <= 1'b1;
            mv_value_q <= sh_rec_rd_value;
            mv_mask_q  <= sh_rec_rd_mask;
            mv_meta_q  <= sh_rec_rd_meta;
            ex_state_q <= EX_MV_ISSUE;
          end
        end

        EX_MV_ISSUE: begin
          if (mv_issue) begin
            ex_first_q <= 1'b1;
            ex_state_q <= EX_MV_DST;
          end
        end

        EX_MV_DST: begin
          ex_first_q <= 1'b1;
          ex_bnd_rows_q[mv_cur_row_q] <= 1'b1;
          ex_bnd_rows_q[mv_src_row] <= 1'b1;
          if (ex_is_modify && (ex_pos_q == {mv_src_row, mv_src_slot}))
            ex_pos_q <= {mv_cur_row_q, mv_cur_slot_q};
          ex_state_q <= EX_MV_OLD;
        end

        // The emptied slot keeps the moved rule's bits, which are the old
        // bits for the next write into it
        EX_MV_OLD: begin
          ex_first_q <= 1'b1;
          ex_tgt_value_q <= mv_value_q;
          ex_tgt_mask_q <= mv_mask_q;
          ex_tgt_state_q <= {SH_STALE, SH_STALE};
          if (mv_done_q != MOVES_MAX) mv_done_q <= mv_done_q + 1'b1;
          mv_cur_row_q <= mv_src_row;
          mv_cur_slot_q <= mv_src_slot;
          mv_left_q <= mv_left_q - POS_ONE;
          if (mv_left_q == POS_ONE) begin
            ex_tgt_row_q <= mv_src_row;
            ex_tgt_slot_q <= mv_src_slot;
            ex_prog_q <= ex_is_insert ? PRG_INSERT : PRG_MODIFY;
            ex_state_q <= EX_ISSUE;
          end else begin
            ex_state_q <= EX_MV_SRC;
          end
        end

        EX_BIND: begin
          ex_first_q <= 1'b1;
          if (ex_pair_busy) ex_status_q <= ST_PAIR_NOT_EMPTY;
          else ex_prog_q <= PRG_BIND;
          ex_state_q <= EX_ISSUE;
        end

        EX_ISSUE: begin
          if (ex_issue) begin
            ex_first_q <= 1'b1;
            if (ex_prog_q == PRG_NONE) ex_state_q <= EX_IDLE;
            else ex_state_q <= EX_WRITE;
          end
        end

        // New record, map entry, index entry and occupancy, or the changed
        // record of the old rule
        EX_WRITE: begin
          ex_first_q <= 1'b1;
          if (ex_prog_q == PRG_BIND) begin
            ue_bind_state[ex_pair*BIND_W+:BIND_W] <= ex_unbind_q ? {BIND_W{1'b0}} :
                {ex_prof_wide, 1'b1, ex_prof_q};
            ex_state_q <= EX_IDLE;
          end else if (ex_prog_q == PRG_MODIFY) begin
            ex_bnd_rows_q[ex_tgt_row_q] <= 1'b1;
            ex_state_q <= EX_RETIRE;
          end else if (ex_prog_q == PRG_ACTION) begin
            ex_state_q <= EX_IDLE;
          end else if (ex_prog_q == PRG_DELETE) begin
            ex_bnd_rows_q[ex_pos_row] <= 1'b1;
            ex_state_q <= EX_BOUND;
          end else begin
            ex_bnd_rows_q[ex_tgt_row_q] <= 1'b1;
            ex_state_q <= EX_BOUND;
          end
        end

        // Old copy of a fully modified rule
        EX_RETIRE: begin
          ex_first_q <= 1'b1;
          ex_bnd_rows_q[ex_pos_row] <= 1'b1;
          ex_state_q <= EX_BOUND;
        end

        // Bounds of every row written, one row at a time
        EX_BOUND: begin
          if (ex_first_q) begin
            if (ex_bnd_rows_q == {ROWS{1'b0}}) ex_state_q <= EX_IDLE;
            else ex_bnd_rows_q[pl_bnd_row] <= 1'b0;
          end else if (pl_done) begin
            ex_first_q <= 1'b1;
          end
        end

        default: ex_state_q <= EX_IDLE;
      endcase
    end
  end

  // ==========================================================================
  // Shadow accesses
  // ==========================================================================

  wire ex_write_rule;

  assign ex_write_rule = (ex_prog_q == PRG_INSERT) | (ex_prog_q == PRG_MODIFY);

  always @(*) begin
    ue_sh_map_rid = ex_rid;
    ue_sh_pi_wr_pos = {ex_tgt_row_q, ex_tgt_slot_q};
    ue_sh_pi_wr_prio = ex_prio_q;
    ue_sh_map_en = 1'b0;
    ue_sh_map_we = 1'b0;
    ue_sh_map_data = {RM_DATA_W{1'b0}};
    ue_sh_rec_en = 2'b00;
    ue_sh_rec_key_we = 2'b00;
    ue_sh_rec_meta_we = 2'b00;
    ue_sh_rec_addr = addr_of(ex_pos_row, ex_pos_slot);
    ue_sh_rec_value = ex_new_value;
    ue_sh_rec_mask = ex_new_mask;
    ue_sh_rec_meta = {ex_new_meta, ex_new_meta};
    ue_sh_pi_wr_en = 1'b0;
    ue_sh_occ_wr_en = 1'b0;
    ue_sh_occ_wr_pos = ex_pos_q;
    ue_sh_occ_wr_value = 1'b0;

    case (ex_state_q)
      EX_MAP: ue_sh_map_en = ex_first_q;

      EX_REC: ue_sh_rec_en = {2{ex_first_q}};

      EX_TARGET: begin
        ue_sh_rec_en   = {2{ex_first_q}};
        ue_sh_rec_addr = addr_of(ex_tgt_row_q, ex_tgt_slot_q);
      end

      EX_SCAN: begin
        ue_sh_rec_en   = {2{ex_first_q}};
        ue_sh_rec_addr = addr_of(mv_cur_row_q, mv_cur_slot_q);
      end

      EX_MV_SRC: begin
        ue_sh_rec_en   = {2{ex_first_q}};
        ue_sh_rec_addr = addr_of(mv_src_row, mv_src_slot);
      end

      EX_MV_DST: begin
        ue_sh_map_en = 1'b1;
        ue_sh_map_we = 1'b1;
        ue_sh_map_rid = mv_meta[SH_RID_LSB+:RID_W];
        ue_sh_map_data[RM_INUSE] = 1'b1;
        ue_sh_map_data[RM_POS_LSB+:POS_W] = {mv_cur_row_q, mv_cur_slot_q};
        ue_sh_rec_en = mv_cur_banks;
        ue_sh_rec_key_we = mv_cur_banks;
        ue_sh_rec_meta_we = mv_cur_banks;
        ue_sh_rec_addr = addr_of(mv_cur_row_q, mv_cur_slot_q);
        ue_sh_rec_value = mv_new_value;
        ue_sh_rec_mask = mv_new_mask;
        ue_sh_rec_meta = {mv_meta, mv_meta};
        ue_sh_pi_wr_en = 1'b1;
        ue_sh_pi_wr_pos = {mv_cur_row_q, mv_cur_slot_q};
        ue_sh_pi_wr_prio = mv_meta[SH_PRIO_LSB+:PRIO_W];
        ue_sh_occ_wr_en = 1'b1;
        ue_sh_occ_wr_pos = {mv_cur_row_q, mv_cur_slot_q};
        ue_sh_occ_wr_value = 1'b1;
      end

      EX_MV_OLD: begin
        ue_sh_rec_en = mv_src_banks;
        ue_sh_rec_meta_we = mv_src_banks;
        ue_sh_rec_addr = addr_of(mv_src_row, mv_src_slot);
        ue_sh_rec_meta = stale_meta(mv_meta_q);
        ue_sh_occ_wr_en = 1'b1;
        ue_sh_occ_wr_pos = {mv_src_row, mv_src_slot};
      end

      EX_WRITE: begin
        if (ex_write_rule) begin
          ue_sh_map_en = 1'b1;
          ue_sh_map_we = 1'b1;
          ue_sh_map_data[RM_INUSE] = 1'b1;
          ue_sh_map_data[RM_POS_LSB+:POS_W] = {ex_tgt_row_q, ex_tgt_slot_q};
          ue_sh_rec_en = ex_tgt_banks;
          ue_sh_rec_key_we = ex_tgt_banks;
          ue_sh_rec_meta_we = ex_tgt_banks;
          ue_sh_rec_addr = addr_of(ex_tgt_row_q, ex_tgt_slot_q);
          ue_sh_pi_wr_en = 1'b1;
          ue_sh_occ_wr_en = 1'b1;
          ue_sh_occ_wr_pos = {ex_tgt_row_q, ex_tgt_slot_q};
          ue_sh_occ_wr_value = 1'b1;
        end else if (ex_prog_q == PRG_DELETE) begin
          ue_sh_map_en = 1'b1;
          ue_sh_map_we = 1'b1;
          ue_sh_rec_en = ex_pos_banks & {2{ex_live_q}};
          ue_sh_rec_meta_we = ex_pos_banks & {2{ex_live_q}};
          ue_sh_rec_meta = stale_meta(ex_meta_q);
          ue_sh_occ_wr_en = 1'b1;
        end else if (ex_prog_q == PRG_ACTION) begin
          ue_sh_rec_en = ex_pos_banks;
          ue_sh_rec_meta_we = ex_pos_banks;
          ue_sh_rec_meta = action_meta(ex_meta_q);
        end
      end

      EX_RETIRE: begin
        ue_sh_rec_en = ex_pos_banks & {2{ex_live_q}};
        ue_sh_rec_meta_we = ex_pos_banks & {2{ex_live_q}};
        ue_sh_rec_meta = stale_meta(ex_meta_q);
        ue_sh_occ_wr_en = 1'b1;
      end

      default: ;
    endcase
  end

  // Old record meta with the state set to stale, or with the new action
  function automatic [2*SH_META_W-1:0] stale_meta;
    input [2*SH_META_W-1:0] meta;
    begin
      stale_meta = meta;
      stale_meta[SH_STATE_LSB+:SH_STATE_W] = SH_STALE;
      stale_meta[SH_META_W+SH_STATE_LSB+:SH_STATE_W] = SH_STALE;
    end
  endfunction

  function automatic [2*SH_META_W-1:0] action_meta;
    input [2*SH_META_W-1:0] meta;
    begin
      action_meta = meta;
      action_meta[SH_ACT_LSB+:ACT_W] = ex_act_q;
      action_meta[SH_META_W+SH_ACT_LSB+:ACT_W] = ex_act_q;
    end
  endfunction

  // ==========================================================================
  // Placement and bounds requests
  // ==========================================================================

  assign pl_start = ex_first_q & ((ex_state_q == EX_PLACE) |
                                  ((ex_state_q == EX_BOUND) & (|ex_bnd_rows_q)));
  assign pl_bounds = (ex_state_q != EX_PLACE);
  assign pl_prio = ex_prio_q;
  assign pl_excl_en = ex_is_modify;
  assign pl_excl_row = ex_pos_row;
  assign pl_excl_slot = ex_pos_slot;

  // ==========================================================================
  // Token program
  // ==========================================================================

  // A move writes the rule at the current chain position and clears it at
  // the next one
  assign tk_start = ex_issue | mv_issue;
  assign tk_prog = mv_issue ? PRG_MOVE : ex_prog_q;
  assign tk_row = mv_issue ? mv_cur_row_q : ((ex_prog_q == PRG_ACTION) ? ex_pos_row : ex_tgt_row_q);
  assign tk_slot = mv_issue ? mv_cur_slot_q :
      ((ex_prog_q == PRG_ACTION) ? ex_pos_slot : ex_tgt_slot_q);
  assign tk_wide = (ex_write_rule | mv_issue) ? ex_wide_q : ex_pos_wide;
  assign tk_old_row = mv_issue ? mv_src_row : ex_pos_row;
  assign tk_old_slot = mv_issue ? mv_src_slot : ex_pos_slot;
  assign tk_act = mv_issue ? mv_meta[SH_ACT_LSB+:ACT_W] : ex_act_q;
  assign tk_rid = mv_issue ? mv_meta[SH_RID_LSB+:RID_W] : ex_rid;
  assign tk_rowen = mv_issue ? mv_cur_banks : ex_tgt_banks;
  assign tk_new_value = mv_issue ? mv_new_value : ex_new_value;
  assign tk_new_mask = mv_issue ? mv_new_mask : ex_new_mask;
  assign tk_old_state = ex_tgt_state_q;
  assign tk_old_value = ex_tgt_value_q;
  assign tk_old_mask = ex_tgt_mask_q;
  assign tk_bind_pair = ex_pair;
  assign tk_bind_bound = ~ex_unbind_q;
  assign tk_bind_prof = ex_unbind_q ? {PROF_W{1'b0}} : ex_prof_q;
  assign tk_bind_wide = ~ex_unbind_q & ex_prof_wide;

  // ==========================================================================
  // Completion
  // ==========================================================================

  wire ex_read_ok;

  assign ex_read_ok = ex_is_read & (ex_status_q == ST_OK);
  assign cp_load = ex_issue;
  assign cp_move = mv_issue;
  assign cp_moves = mv_done_q;
  assign cp_op = ex_op_q;
  assign cp_status = ex_status_q;
  assign cp_tag = ex_tag_q;
  assign cp_rid = ex_rid_q;
  assign cp_prio = ex_read_ok ? ex_pos_prio : {PRIO_W{1'b0}};
  assign cp_prof = ex_read_ok ? ex_pos_prof : {PROF_W{1'b0}};
  assign cp_wide = ex_read_ok & ex_pos_wide;
  assign cp_act = ex_read_ok ? ex_pos_act : {ACT_W{1'b0}};
  assign cp_beats = ex_read_ok ? (ex_pos_wide ? 3'd5 : 3'd3) : 3'd1;
  assign cp_age = ex_age_q;

  always @(*) begin
    case (ex_prog_q)
      PRG_INSERT, PRG_MODIFY: cp_ntok = NTOK_RULE;
      PRG_NONE: cp_ntok = {NTOK_W{1'b0}};
      default: cp_ntok = NTOK_ONE;
    endcase

    cp_pos = {CPL_POS_W{1'b0}};
    if (ex_write_rule) cp_pos[POS_W-1:0] = {ex_tgt_row_q, ex_tgt_slot_q};
    else if (ex_read_ok || (ex_prog_q == PRG_ACTION)) cp_pos[POS_W-1:0] = ex_pos_q;

    // Read data: the value with its wildcard bits cleared, then the mask
    cp_data = {(DATA_BEATS * BEAT_W) {1'b0}};
    if (ex_read_ok) begin
      if (ex_pos_wide) begin
        cp_data[0*BEAT_W+:KEY_BITS] = ex_value_q[0+:KEY_BITS] & ex_mask_q[0+:KEY_BITS];
        cp_data[1*BEAT_W+:KEY_BITS] = ex_value_q[KEY_BITS+:KEY_BITS] &
            ex_mask_q[KEY_BITS+:KEY_BITS];
        cp_data[2*BEAT_W+:KEY_BITS] = ex_mask_q[0+:KEY_BITS];
        cp_data[3*BEAT_W+:KEY_BITS] = ex_mask_q[KEY_BITS+:KEY_BITS];
      end else begin
        cp_data[0*BEAT_W+:KEY_BITS] = ex_value_q[ex_pos_row[0]*KEY_BITS+:KEY_BITS] &
            ex_mask_q[ex_pos_row[0]*KEY_BITS+:KEY_BITS];
        cp_data[1*BEAT_W+:KEY_BITS] = ex_mask_q[ex_pos_row[0]*KEY_BITS+:KEY_BITS];
      end
    end
  end

endmodule

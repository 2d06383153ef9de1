// ============================================================================
// dw_ue_shio.v: update engine shadow requests by sequence state
// ============================================================================

module dw_ue_shio (
    ex_state_q,
    ex_first_q,
    ex_prog_q,
    ex_rid,
    ex_prio_q,
    ex_act_q,
    ex_new_value,
    ex_new_mask,
    ex_new_meta,
    ex_pos_q,
    ex_pos_banks,
    ex_meta_q,
    ex_live_q,
    ex_tgt_row_q,
    ex_tgt_slot_q,
    ex_tgt_banks,
    ex_pred_row_q,
    ex_pred_slot_q,
    sc_issue,
    sc_row_q,
    sc_slot_q,
    mv_cur_row_q,
    mv_cur_slot_q,
    mv_cur_banks,
    mv_src_row,
    mv_src_slot,
    mv_src_banks,
    mv_prefetch,
    mv_next_row,
    mv_next_slot,
    mv_meta,
    mv_meta_q,
    mv_new_value,
    mv_new_mask,
    ue_sh_rec_en,
    ue_sh_rec_key_we,
    ue_sh_rec_meta_we,
    ue_sh_rec_addr,
    ue_sh_rec_value,
    ue_sh_rec_mask,
    ue_sh_rec_meta,
    ue_sh_map_en,
    ue_sh_map_we,
    ue_sh_map_rid,
    ue_sh_map_data,
    ue_sh_pi_wr_en,
    ue_sh_pi_wr_pos,
    ue_sh_pi_wr_prio,
    ue_sh_occ_wr_en,
    ue_sh_occ_wr_pos,
    ue_sh_occ_wr_value
);

  `include "dw_acl_defs.vh"
  `include "dw_ue_defs.vh"

  // ==========================================================================
  // Ports
  // ==========================================================================

  input wire [4:0] ex_state_q;
  input wire ex_first_q;
  input wire [2:0] ex_prog_q;
  input wire [RID_W-1:0] ex_rid;
  input wire [PRIO_W-1:0] ex_prio_q;
  input wire [ACT_W-1:0] ex_act_q;
  input wire [2*KEY_BITS-1:0] ex_new_value;
  input wire [2*KEY_BITS-1:0] ex_new_mask;
  input wire [SH_META_W-1:0] ex_new_meta;
  input wire [POS_W-1:0] ex_pos_q;
  input wire [1:0] ex_pos_banks;
  input wire [2*SH_META_W-1:0] ex_meta_q;
  input wire ex_live_q;
  input wire [ROW_W-1:0] ex_tgt_row_q;
  input wire [SLOT_W-1:0] ex_tgt_slot_q;
  input wire [1:0] ex_tgt_banks;
  input wire [ROW_W-1:0] ex_pred_row_q;
  input wire [SLOT_W-1:0] ex_pred_slot_q;
  input wire sc_issue;
  input wire [ROW_W-1:0] sc_row_q;
  input wire [SLOT_W-1:0] sc_slot_q;
  input wire [ROW_W-1:0] mv_cur_row_q;
  input wire [SLOT_W-1:0] mv_cur_slot_q;
  input wire [1:0] mv_cur_banks;
  input wire [ROW_W-1:0] mv_src_row;
  input wire [SLOT_W-1:0] mv_src_slot;
  input wire [1:0] mv_src_banks;
  input wire mv_prefetch;
  input wire [ROW_W-1:0] mv_next_row;
  input wire [SLOT_W-1:0] mv_next_slot;
  input wire [SH_META_W-1:0] mv_meta;
  input wire [2*SH_META_W-1:0] mv_meta_q;
  input wire [2*KEY_BITS-1:0] mv_new_value;
  input wire [2*KEY_BITS-1:0] mv_new_mask;

  output reg [1:0] ue_sh_rec_en;
  output reg [1:0] ue_sh_rec_key_we;
  output reg [1:0] ue_sh_rec_meta_we;
  output reg [SH_ADDR_W-1:0] ue_sh_rec_addr;
  output reg [2*KEY_BITS-1:0] ue_sh_rec_value;
  output reg [2*KEY_BITS-1:0] ue_sh_rec_mask;
  output reg [2*SH_META_W-1:0] ue_sh_rec_meta;
  output reg ue_sh_map_en;
  output reg ue_sh_map_we;
  output reg [RID_W-1:0] ue_sh_map_rid;
  output reg [RM_DATA_W-1:0] ue_sh_map_data;
  output reg ue_sh_pi_wr_en;
  output reg [POS_W-1:0] ue_sh_pi_wr_pos;
  output reg [PRIO_W-1:0] ue_sh_pi_wr_prio;
  output reg ue_sh_occ_wr_en;
  output reg [POS_W-1:0] ue_sh_occ_wr_pos;
  output reg ue_sh_occ_wr_value;

  // ==========================================================================
  // Addresses
  // ==========================================================================

  wire [ROW_W-1:0] ex_pos_row;
  wire [SLOT_W-1:0] ex_pos_slot;
  wire ex_write_rule;

  assign ex_pos_row = ex_pos_q[POS_W-1:SLOT_W];
  assign ex_pos_slot = ex_pos_q[SLOT_W-1:0];
  assign ex_write_rule = (ex_prog_q == PRG_INSERT) | (ex_prog_q == PRG_MODIFY);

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

  // ==========================================================================
  // Requests
  // ==========================================================================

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
        ue_sh_rec_en   = {2{sc_issue}};
        ue_sh_rec_addr = addr_of(sc_row_q, sc_slot_q);
      end

      EX_RS_VAC: begin
        ue_sh_rec_en   = {2{ex_first_q}};
        ue_sh_rec_addr = addr_of(mv_cur_row_q, mv_cur_slot_q);
      end

      EX_PRED_REC: begin
        ue_sh_rec_en   = {2{ex_first_q}};
        ue_sh_rec_addr = addr_of(ex_pred_row_q, ex_pred_slot_q);
      end

      EX_MV_SRC: begin
        ue_sh_rec_en   = {2{ex_first_q}};
        ue_sh_rec_addr = addr_of(mv_src_row, mv_src_slot);
      end

      EX_MV_ISSUE: begin
        ue_sh_rec_en   = {2{mv_prefetch}};
        ue_sh_rec_addr = addr_of(mv_next_row, mv_next_slot);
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

      // Rewritten lost record: empty, with the zero bits its slot now holds
      EX_ERASE_WR: begin
        ue_sh_rec_en = ex_pos_banks;
        ue_sh_rec_key_we = ex_pos_banks;
        ue_sh_rec_meta_we = ex_pos_banks;
        ue_sh_rec_value = {(2 * KEY_BITS) {1'b0}};
        ue_sh_rec_mask = {(2 * KEY_BITS) {1'b0}};
        ue_sh_rec_meta = {(2 * SH_META_W) {1'b0}};
        ue_sh_rec_meta[SH_STATE_LSB+:SH_STATE_W] = SH_EMPTY;
        ue_sh_rec_meta[SH_META_W+SH_STATE_LSB+:SH_STATE_W] = SH_EMPTY;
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

endmodule

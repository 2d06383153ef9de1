// ============================================================================
// dw_ue_move.v: move chain step, record checks and moved rule
// ============================================================================

module dw_ue_move (
    ex_wide_q,
    ex_restore_q,
    ex_step_rows,
    mv_side_q,
    mv_cur_row_q,
    mv_cur_slot_q,
    mv_rs_row_q,
    mv_rs_slot_q,
    mv_step_row_q,
    mv_step_slot_q,
    mv_vac_row_q,
    mv_vac_slot_q,
    sc_row_q,
    sc_slot_q,
    mv_value_q,
    mv_mask_q,
    mv_meta_q,
    ex_pred_odd,
    sh_rec_rd_meta,
    sh_rec_rd_ded,
    mv_src_row,
    mv_src_slot,
    mv_cur_step,
    mv_src_step,
    mv_vac_step,
    sc_next_row,
    sc_next_slot,
    mv_cur_banks,
    mv_src_banks,
    mv_rd_live,
    mv_rd_free,
    mv_src_live,
    ex_pred_live,
    ex_rd_rid,
    ex_pred_rid,
    mv_meta,
    mv_new_value,
    mv_new_mask
);

  `include "dw_acl_defs.vh"

  localparam integer LAST_SLOT_INDEX = SLOTS - 1;
  localparam [SLOT_W-1:0] LAST_SLOT = LAST_SLOT_INDEX[SLOT_W-1:0];

  // ==========================================================================
  // Ports
  // ==========================================================================

  input wire ex_wide_q;
  input wire ex_restore_q;
  input wire [ROWS-1:0] ex_step_rows;
  input wire mv_side_q;
  input wire [ROW_W-1:0] mv_cur_row_q;
  input wire [SLOT_W-1:0] mv_cur_slot_q;
  input wire [ROW_W-1:0] mv_rs_row_q;
  input wire [SLOT_W-1:0] mv_rs_slot_q;
  input wire [ROW_W-1:0] mv_step_row_q;
  input wire [SLOT_W-1:0] mv_step_slot_q;
  input wire [ROW_W-1:0] mv_vac_row_q;
  input wire [SLOT_W-1:0] mv_vac_slot_q;
  input wire [ROW_W-1:0] sc_row_q;
  input wire [SLOT_W-1:0] sc_slot_q;
  input wire [2*KEY_BITS-1:0] mv_value_q;
  input wire [2*KEY_BITS-1:0] mv_mask_q;
  input wire [2*SH_META_W-1:0] mv_meta_q;
  input wire ex_pred_odd;
  input wire [2*SH_META_W-1:0] sh_rec_rd_meta;
  input wire [1:0] sh_rec_rd_ded;

  output wire [ROW_W-1:0] mv_src_row;
  output wire [SLOT_W-1:0] mv_src_slot;
  output wire [ROW_W+SLOT_W-1:0] mv_cur_step;
  output wire [ROW_W+SLOT_W-1:0] mv_src_step;
  output wire [ROW_W+SLOT_W-1:0] mv_vac_step;
  output wire [ROW_W-1:0] sc_next_row;
  output wire [SLOT_W-1:0] sc_next_slot;
  output wire [1:0] mv_cur_banks;
  output wire [1:0] mv_src_banks;
  output wire mv_rd_live;
  output wire mv_rd_free;
  output wire mv_src_live;
  output wire ex_pred_live;
  output wire [RID_W-1:0] ex_rd_rid;
  output wire [RID_W-1:0] ex_pred_rid;
  output wire [SH_META_W-1:0] mv_meta;
  output reg [2*KEY_BITS-1:0] mv_new_value;
  output reg [2*KEY_BITS-1:0] mv_new_mask;

  // ==========================================================================
  // Chain step
  // ==========================================================================

  // Next profile position along the chain. Side 0 has its vacancy before the
  // boundary and walks toward higher positions.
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
          if (ex_step_rows[step_index] && (step_index[ROW_W-1:0] > row) && !found) begin
            step_row = step_index[ROW_W-1:0];
            found = 1'b1;
          end
        end
        step_of = (slot == LAST_SLOT) ? {step_row, {SLOT_W{1'b0}}} : {row, slot + 1'b1};
      end else begin
        for (step_index = 0; step_index < ROWS; step_index = step_index + 1) begin
          if (ex_step_rows[step_index] && (step_index[ROW_W-1:0] < row))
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

  // The source is registered with the position it steps from, so it never
  // waits on the chain step. A restoration move names its own source.
  assign mv_cur_step = step_of(mv_side_q, mv_cur_row_q, mv_cur_slot_q);
  assign mv_src_step = step_of(mv_side_q, mv_step_row_q, mv_step_slot_q);
  assign mv_vac_step = step_of(mv_side_q, mv_vac_row_q, mv_vac_slot_q);
  assign mv_src_row = ex_restore_q ? mv_rs_row_q : mv_step_row_q;
  assign mv_src_slot = ex_restore_q ? mv_rs_slot_q : mv_step_slot_q;

  // The scan reads run ahead of the checks on the same walk
  assign {sc_next_row, sc_next_slot} = step_of(mv_side_q, sc_row_q, sc_slot_q);
  assign mv_cur_banks = banks_of(mv_cur_row_q[0]);
  assign mv_src_banks = banks_of(mv_src_row[0]);

  // ==========================================================================
  // Record checks
  // ==========================================================================

  wire [1:0] mv_rd_valid_banks;
  wire [1:0] ex_pred_banks;
  wire mv_cur_bank;
  wire ex_pred_bank;

  // A chain record must read as a valid rule and a vacancy as a non-valid
  // slot, both without a double-bit error, or the chain is not used
  assign mv_rd_valid_banks = {
    sh_rec_rd_meta[SH_META_W+SH_STATE_LSB+:SH_STATE_W] == SH_VALID,
    sh_rec_rd_meta[SH_STATE_LSB+:SH_STATE_W] == SH_VALID
  };
  assign mv_rd_live = ((mv_rd_valid_banks & ~sh_rec_rd_ded & mv_cur_banks) == mv_cur_banks);
  assign mv_rd_free = ((~mv_rd_valid_banks & ~sh_rec_rd_ded & mv_cur_banks) == mv_cur_banks);
  assign mv_src_live = ((mv_rd_valid_banks & ~sh_rec_rd_ded & mv_src_banks) == mv_src_banks);

  assign ex_pred_banks = banks_of(ex_pred_odd);
  assign ex_pred_live = ((mv_rd_valid_banks & ~sh_rec_rd_ded & ex_pred_banks) == ex_pred_banks);

  // Rule IDs of the record read at the chain position and at the predecessor
  assign mv_cur_bank = ~ex_wide_q & mv_cur_row_q[0];
  assign ex_pred_bank = ~ex_wide_q & ex_pred_odd;
  assign ex_rd_rid = sh_rec_rd_meta[mv_cur_bank*SH_META_W+SH_RID_LSB+:RID_W];
  assign ex_pred_rid = sh_rec_rd_meta[ex_pred_bank*SH_META_W+SH_RID_LSB+:RID_W];

  // ==========================================================================
  // Moved rule
  // ==========================================================================

  wire mv_src_bank;
  wire [KEY_BITS-1:0] mv_key_value;
  wire [KEY_BITS-1:0] mv_key_mask;

  // Taken from its own row of the pair
  assign mv_src_bank = ~ex_wide_q & mv_src_row[0];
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

endmodule

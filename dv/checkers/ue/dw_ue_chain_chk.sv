// ============================================================================
// dw_ue_chain_chk.sv: chain scan reads and moved records
// ============================================================================

module dw_ue_chain_chk #(
    parameter logic [4:0] ScanState      = 5'd11,
    parameter logic [4:0] MoveSrcState   = 5'd12,
    parameter logic [4:0] MoveIssueState = 5'd13,
    parameter logic [4:0] MoveDstState   = 5'd14,
    parameter logic [4:0] MoveOldState   = 5'd15,
    parameter logic [4:0] BoundState     = 5'd10,
    parameter int         Rows           = 16,
    parameter int         RowW           = 4,
    parameter int         SlotW          = 8,
    parameter int         MovesW         = 8
) (
    input logic              clk,
    input logic              rst_n,
    input logic [       4:0] ex_state_q,
    input logic              sh_rec_rd_valid,
    input logic [       1:0] sh_rec_rd_ded,
    input logic [       1:0] sc_out_q,
    input logic              rs_take,
    input logic              rs_fast,
    input logic [       1:0] mv_src_banks,
    input logic              ex_restore_q,
    input logic [  Rows-1:0] ex_step_rows,
    input logic              mv_side_q,
    input logic [  RowW-1:0] mv_cur_row_q,
    input logic [ SlotW-1:0] mv_cur_slot_q,
    input logic [  RowW-1:0] mv_src_row,
    input logic [ SlotW-1:0] mv_src_slot,
    input logic [MovesW-1:0] mv_done_q
);

  // Two reads at most, so the shadow port's engine queue never fills
  a_scan_depth :
  assert property (@(posedge clk) disable iff (!rst_n) sc_out_q <= 2'd2);

  // Every return during the scan belongs to a scan read
  a_scan_return :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ex_state_q == ScanState) && sh_rec_rd_valid |-> sc_out_q != 2'd0);

  // The scan ends with no read in flight
  a_scan_drained :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ex_state_q == ScanState) ##1 (ex_state_q != ScanState) |-> sc_out_q == 2'd0);

  // --------------------------------------------------------------------------
  // Moved record
  // --------------------------------------------------------------------------

  // Double-bit flags of the read that the moved rule is taken from: the
  // move's own read, or for a restoration move without one the read made
  // during the move before it
  logic [1:0] prefetch_ded_q;
  logic [1:0] move_ded_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefetch_ded_q <= 2'b00;
      move_ded_q <= 2'b00;
    end else begin
      if (sh_rec_rd_valid && (ex_state_q == MoveDstState || ex_state_q == MoveOldState ||
                              ex_state_q == BoundState))
        prefetch_ded_q <= sh_rec_rd_ded;
      if (ex_state_q == MoveSrcState && sh_rec_rd_valid) move_ded_q <= sh_rec_rd_ded;
      else if (rs_take && rs_fast) move_ded_q <= prefetch_ded_q;
    end
  end

  a_move_whole_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      ex_state_q == MoveIssueState |-> (move_ded_q & mv_src_banks) == 2'b00)
  else $error("move issued from a record read with a double-bit error");

  // --------------------------------------------------------------------------
  // Rows of a command's chain
  // --------------------------------------------------------------------------

  // Every move of a command takes its rule from the position next to its
  // destination over the live rows seen when the first move was issued, from
  // its issue until its old slot is retired. The free bitmap is checked only
  // until the first move is issued, so a later double-bit error must not
  // change the walk.
  logic [Rows-1:0] first_rows_q;
  logic [Rows-1:0] issue_rows_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_rows_q <= '0;
      issue_rows_q <= '0;
    end else begin
      issue_rows_q <= ex_step_rows;
      if (ex_state_q == MoveDstState && mv_done_q == '0) first_rows_q <= issue_rows_q;
    end
  end

  function automatic logic [RowW+SlotW-1:0] chain_step(
      logic [Rows-1:0] rows, logic down, logic [RowW-1:0] row, logic [SlotW-1:0] slot);
    logic [RowW-1:0] step_row = row;
    if (!down) begin
      for (int r = Rows - 1; r >= 0; r--) if (rows[r] && RowW'(r) > row) step_row = RowW'(r);
      return (slot == '1) ? {step_row, SlotW'(0)} : {row, slot + 1'b1};
    end
    for (int r = 0; r < Rows; r++) if (rows[r] && RowW'(r) < row) step_row = RowW'(r);
    return (slot == '0) ? {step_row, {SlotW{1'b1}}} : {row, slot - 1'b1};
  endfunction

  a_chain_rows :
  assert property (@(posedge clk) disable iff (!rst_n)
      !ex_restore_q && ((ex_state_q == MoveOldState) ||
      ((mv_done_q != '0) && (ex_state_q == MoveIssueState || ex_state_q == MoveDstState))) |->
      {mv_src_row, mv_src_slot} == chain_step(
      first_rows_q, mv_side_q, mv_cur_row_q, mv_cur_slot_q
  ))
  else $error("chain move source off the rows of its first move");

endmodule

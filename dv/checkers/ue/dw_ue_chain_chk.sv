// ============================================================================
// dw_ue_chain_chk.sv: chain scan reads and moved records
// ============================================================================

module dw_ue_chain_chk #(
    parameter logic [4:0] ScanState      = 5'd11,
    parameter logic [4:0] MoveSrcState   = 5'd12,
    parameter logic [4:0] MoveIssueState = 5'd13,
    parameter logic [4:0] MoveDstState   = 5'd14,
    parameter logic [4:0] MoveOldState   = 5'd15,
    parameter logic [4:0] BoundState     = 5'd10
) (
    input logic       clk,
    input logic       rst_n,
    input logic [4:0] ex_state_q,
    input logic       sh_rec_rd_valid,
    input logic [1:0] sh_rec_rd_ded,
    input logic [1:0] sc_out_q,
    input logic       rs_take,
    input logic       rs_fast,
    input logic [1:0] mv_src_banks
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

endmodule

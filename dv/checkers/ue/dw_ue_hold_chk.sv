// ============================================================================
// dw_ue_hold_chk.sv: placement holds and refusals
// ============================================================================

module dw_ue_hold_chk #(
    parameter int         Rows       = 4,
    parameter int         Slots      = 32,
    parameter int         OccWords   = 4,
    parameter logic [4:0] PlaceState = 5'd4,
    parameter logic [4:0] IssueState = 5'd7,
    parameter logic [4:0] HoldState  = 5'd23,
    parameter logic [7:0] LostRecord = 8'h07
) (
    input logic                clk,
    input logic                rst_n,
    input logic                cm_take,
    input logic [         4:0] ex_state_q,
    input logic [         7:0] ex_status_q,
    input logic                ex_place_err,
    input logic                pl_done,
    input logic                pl_lost,
    input logic                sh_hold_done,
    input logic [    Rows-1:0] sh_pb_err,
    input logic [   Slots-1:0] sh_pi_row_err,
    input logic [OccWords-1:0] sh_occ_err,
    input logic [OccWords-1:0] sh_occ_ded
);

  // A placement that read a word over a lost record and met no error that
  // a rebuild clears is refused
  a_place_lost_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
      ex_state_q == PlaceState && pl_done && pl_lost && !ex_place_err |=>
      ex_state_q == IssueState && ex_status_q == LostRecord)
  else $error("placement read a word over a lost record and went on");

  // Holds of the command, and since the last hold ended, rebuildable errors
  // and free bitmap words newly damaged over a lost record, which hold
  // once before they refuse
  logic [OccWords-1:0] occ_ded_q;
  logic [4:0] state_prev_q;
  logic held_q;
  logic err_since_q;
  logic hold_entry;
  logic err_now;

  assign hold_entry = (ex_state_q == HoldState) && (state_prev_q != HoldState);
  assign err_now = (|sh_pb_err) || (|sh_pi_row_err) || (|sh_occ_err) || (|(sh_occ_ded & ~occ_ded_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occ_ded_q <= '0;
      state_prev_q <= '0;
      held_q <= 1'b0;
      err_since_q <= 1'b0;
    end else begin
      occ_ded_q <= sh_occ_ded;
      state_prev_q <= ex_state_q;
      if (cm_take) held_q <= 1'b0;
      else if (hold_entry) held_q <= 1'b1;
      if (cm_take || (ex_state_q == HoldState && sh_hold_done)) err_since_q <= 1'b0;
      else if (err_now) err_since_q <= 1'b1;
    end
  end

  // A hold ends with every rebuildable word whole, so a command holds again
  // only after a new error. Words still over a lost record refuse instead.
  a_hold_no_spin :
  assert property (@(posedge clk) disable iff (!rst_n) hold_entry && held_q |-> err_since_q)
  else $error("command held again with no new rebuildable error since its last hold");

  c_place_lost_refused :
  cover property (@(posedge clk) disable iff (!rst_n)
      ex_state_q == PlaceState && pl_done && pl_lost && !ex_place_err);

  c_hold_again :
  cover property (@(posedge clk) disable iff (!rst_n) hold_entry && held_q);

endmodule

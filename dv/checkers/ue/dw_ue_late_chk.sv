// ============================================================================
// dw_ue_late_chk.sv: writes after placement errors, chain record reads
// ============================================================================

module dw_ue_late_chk #(
    parameter int Rows = 8,
    parameter int Slots = 16,
    parameter int OccWords = 2,
    parameter int MovesW = 8,
    parameter logic [4:0] IdleState = 5'd0,
    parameter logic [4:0] PlaceState = 5'd4,
    parameter logic [4:0] TargetState = 5'd5,
    parameter logic [4:0] ScanState = 5'd11,
    parameter logic [4:0] MoveSrcState = 5'd12,
    parameter logic [4:0] MoveIssueState = 5'd13,
    parameter logic [4:0] MoveOldState = 5'd15,
    parameter logic [4:0] PredState = 5'd16,
    parameter logic [4:0] PredRecState = 5'd17,
    parameter logic [2:0] RsPickState = 3'd0,
    parameter logic [2:0] RsWaitState = 3'd7,
    parameter logic [2:0] NoProgram = 3'd0
) (
    input logic                clk,
    input logic                rst_n,
    // Requests and results of placement and the predecessor search
    input logic                pl_start,
    input logic                pl_bounds,
    input logic                pl_done,
    input logic [    Rows-1:0] pl_rows,
    input logic                pd_start,
    input logic                pd_done,
    input logic                ue_sh_pi_ld_en,
    // Check status of the placement words
    input logic [   Slots-1:0] sh_pi_row_err,
    input logic [    Rows-1:0] sh_pb_err,
    input logic [OccWords-1:0] sh_occ_err,
    input logic [OccWords-1:0] sh_occ_ded,
    input logic [    Rows-1:0] occ_row_err,
    // Sequencer and restoration planner
    input logic [         4:0] ex_state_q,
    input logic                ex_restore_q,
    input logic [  MovesW-1:0] mv_done_q,
    input logic [         2:0] rs_state_q,
    input logic                rs_take,
    // Writes of the command
    input logic                tk_start,
    input logic [         2:0] tk_prog,
    input logic [         1:0] ue_sh_rec_en,
    input logic [         1:0] ue_sh_rec_key_we,
    input logic [         1:0] ue_sh_rec_meta_we,
    input logic                ue_sh_map_en,
    input logic                ue_sh_map_we,
    input logic                ue_sh_pi_wr_en,
    input logic                ue_sh_occ_wr_en
);

  // Rows of the command's profile, and their pair partners
  logic [Rows-1:0] rows_q;
  logic [Rows-1:0] pair_rows;
  logic pl_run_q;
  logic pd_run_q;
  logic ld_q;

  always_comb begin
    for (int row = 0; row < Rows; row++) pair_rows[row] = rows_q[row] | rows_q[row^1];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rows_q <= '0;
      pl_run_q <= 1'b0;
      pd_run_q <= 1'b0;
      ld_q <= 1'b0;
    end else begin
      ld_q <= ue_sh_pi_ld_en;
      if (pl_start && !pl_bounds) begin
        rows_q   <= pl_rows;
        pl_run_q <= 1'b1;
      end else if (pl_done) begin
        pl_run_q <= 1'b0;
      end
      if (pd_start) pd_run_q <= 1'b1;
      else if (pd_done) pd_run_q <= 1'b0;
    end
  end

  // Reads of this cycle that found an uncorrected error: the bounds and free
  // bitmap words of the profile during the gap search, an index row in the
  // cycle after its load, the free bitmap during the predecessor search, and
  // the free bitmap words the move chain steps over until the first move
  logic search;
  logic chain_window;
  logic err_now;

  assign search = pl_run_q & ~pl_done;
  assign chain_window = ~ex_restore_q & ((ex_state_q == PlaceState) |
      (ex_state_q == TargetState) | (ex_state_q == PredState) | (ex_state_q == PredRecState) |
      (ex_state_q == ScanState) |
      (((ex_state_q == MoveSrcState) | (ex_state_q == MoveIssueState)) & (mv_done_q == '0)));
  assign err_now = (search & ((|(sh_pb_err & rows_q)) | (|(occ_row_err & pair_rows)) |
                              (ld_q & (|sh_pi_row_err)))) |
      (pd_run_q & ~pd_done & (|(occ_row_err & rows_q))) |
      (chain_window & (|(occ_row_err & pair_rows)));

  // Set from the first such read until placement starts again or the
  // command ends. A command refused after the wait, because a word of its
  // pairs waits on a lost record, ends with a completion that starts no
  // token program, so that completion is not a write.
  logic err_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) err_q <= 1'b0;
    else if (pl_start && !pl_bounds) err_q <= 1'b0;
    else if (err_now) err_q <= 1'b1;
    else if (ex_state_q == IdleState) err_q <= 1'b0;
  end

  logic write;

  assign write = (tk_start & (tk_prog != NoProgram)) |
      (|(ue_sh_rec_en & (ue_sh_rec_key_we | ue_sh_rec_meta_we))) |
      (ue_sh_map_en & ue_sh_map_we) | ue_sh_pi_wr_en | ue_sh_occ_wr_en;

  a_no_write_after_error :
  assert property (@(posedge clk) disable iff (!rst_n) (err_q || err_now) |-> !write)
  else $error("token or shadow write after a placement read met a double-bit error");

  // A restoration move is taken only when every read of its plan, since the
  // plan last started, found the free bitmap whole, including words whose
  // rebuild waits on a lost record
  logic plan_err_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) plan_err_q <= 1'b0;
    else if (rs_state_q == RsPickState) plan_err_q <= 1'b0;
    else if ((rs_state_q != RsWaitState) && (|sh_occ_ded)) plan_err_q <= 1'b1;
  end

  a_no_restore_after_error :
  assert property (@(posedge clk) disable iff (!rst_n) rs_take |-> !plan_err_q && !(|sh_occ_ded))
  else $error("restoration move taken after its plan met a double-bit error");

  // A chain move after the first takes its rule from the read sent with the
  // move before it, so it sends no record read of its own
  logic [4:0] ex_state_prev_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ex_state_prev_q <= '0;
    else ex_state_prev_q <= ex_state_q;
  end

  a_one_read_per_move :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ex_state_prev_q == MoveOldState && ex_state_q == MoveSrcState |->
                   !(|(ue_sh_rec_en & ~ue_sh_rec_key_we & ~ue_sh_rec_meta_we)))
  else $error("chain move read its source record again");

  c_restarted :
  cover property (@(posedge clk) disable iff (!rst_n) err_q && pl_start && !pl_bounds);

endmodule

// ============================================================================
// dw_ue_place_chk.sv: placement reads of words over lost records
// ============================================================================

module dw_ue_place_chk #(
    parameter int         Rows         = 4,
    parameter int         Slots        = 32,
    parameter logic [4:0] IdleState    = 5'd0,
    parameter logic [4:0] ExclCmpState = 5'd2,
    parameter logic [4:0] ACmpState    = 5'd6,
    parameter logic [4:0] BCmpState    = 5'd21
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic [              4:0] pl_state_q,
    input logic                     pl_bnd_mode_q,
    input logic [         Rows-1:0] pl_rows_q,
    input logic                     pl_excl_en_q,
    input logic [ $clog2(Rows)-1:0] pl_excl_row_q,
    input logic [$clog2(Slots)-1:0] pl_excl_slot_q,
    input logic                     pl_has_a_q,
    input logic                     pl_done,
    input logic                     pl_lost,
    input logic [   Rows*Slots-1:0] sh_occ_bits,
    input logic [         Rows-1:0] sh_pb_err,
    input logic [         Rows-1:0] sh_pb_ded,
    input logic [        Slots-1:0] sh_pi_row_err,
    input logic [        Slots-1:0] sh_pi_row_ded,
    input logic                     ue_sh_pi_ld_en,
    input logic [ $clog2(Rows)-1:0] ue_sh_pi_ld_row
);

  // Row of the index load seen in this cycle
  logic [$clog2(Rows)-1:0] ld_row_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ld_row_q <= '0;
    else if (ue_sh_pi_ld_en) ld_row_q <= ue_sh_pi_ld_row;
  end

  // Valid rules of the loaded row and of each row, the old copy of a
  // modified rule taken out
  logic [Slots-1:0] ld_valid;
  logic [ Rows-1:0] row_used;

  always_comb begin
    ld_valid = sh_occ_bits[int'(ld_row_q)*Slots+:Slots];
    if (pl_excl_en_q && ld_row_q == pl_excl_row_q) ld_valid[pl_excl_slot_q] = 1'b0;
    for (int row = 0; row < Rows; row++) begin
      row_used[row] = pl_rows_q[row] && (|sh_occ_bits[row*Slots+:Slots]) &&
          !(pl_excl_en_q && row == int'(pl_excl_row_q));
    end
  end

  // Words over a lost record that this cycle of the gap search reads: a
  // bound of a profile row with a valid rule, or an entry of a valid rule in
  // a compared row
  logic search;
  logic compare;
  logic lost_now;
  logic lost_q;

  assign search = (pl_state_q != IdleState) && !pl_bnd_mode_q;
  assign compare = (pl_state_q == ExclCmpState) || (pl_state_q == BCmpState) ||
      ((pl_state_q == ACmpState) && pl_has_a_q);
  assign lost_now = search && ((|(sh_pb_ded & ~sh_pb_err & row_used)) ||
                               (compare && (|(sh_pi_row_ded & ~sh_pi_row_err & ld_valid))));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) lost_q <= 1'b0;
    else if (pl_state_q == IdleState) lost_q <= 1'b0;
    else if (lost_now) lost_q <= 1'b1;
  end

  // The result flags exactly the searches that read such a word
  a_place_lost_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
      pl_done && !pl_bnd_mode_q |-> pl_lost == lost_q)
  else
    $error(
        "gap search %0s a word over a lost record but %0s it",
        lost_q ? "read" : "read no",
        pl_lost ? "flags" : "does not flag"
    );

  c_place_lost :
  cover property (@(posedge clk) disable iff (!rst_n) pl_done && !pl_bnd_mode_q && lost_q);

endmodule

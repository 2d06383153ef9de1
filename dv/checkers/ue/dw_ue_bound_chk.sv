// ============================================================================
// dw_ue_bound_chk.sv: row bound refresh reads
// ============================================================================

module dw_ue_bound_chk #(
    parameter int         Rows       = 4,
    parameter int         Slots      = 32,
    parameter logic [4:0] LoadState  = 5'd10,
    parameter logic [4:0] WriteState = 5'd13,
    parameter logic [4:0] WaitState  = 5'd24
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic [              4:0] pl_state_q,
    input logic [ $clog2(Rows)-1:0] pl_bnd_row_q,
    input logic [         Rows-1:0] pl_occ_row_err,
    input logic [        Slots-1:0] sh_pi_row_err,
    input logic                     pl_has_a_q,
    input logic [$clog2(Slots)-1:0] pl_a_slot_q,
    input logic [$clog2(Slots)-1:0] pl_b_slot_q,
    input logic                     ue_sh_pb_wr_en
);

  // Check result of the last free bitmap read of a refresh
  logic bitmap_bad_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) bitmap_bad_q <= 1'b0;
    else if (pl_state_q == LoadState) bitmap_bad_q <= pl_occ_row_err[pl_bnd_row_q];
  end

  // A write step that found the entry of the row's first or last rule
  // damaged
  logic index_bad;

  assign index_bad = (pl_state_q == WriteState) && pl_has_a_q &&
      (sh_pi_row_err[pl_a_slot_q] || sh_pi_row_err[pl_b_slot_q]);

  // Bound writes
  a_bound_bitmap_whole :
  assert property (@(posedge clk) disable iff (!rst_n) ue_sh_pb_wr_en |-> !bitmap_bad_q)
  else $error("row bound written from a free bitmap word with a double-bit error");

  a_bound_index_whole :
  assert property (@(posedge clk) disable iff (!rst_n) ue_sh_pb_wr_en |-> !$past(index_bad))
  else $error("row bound written from an index entry with a double-bit error");

  c_bound_wait :
  cover property (@(posedge clk) disable iff (!rst_n) pl_state_q == WaitState);

endmodule

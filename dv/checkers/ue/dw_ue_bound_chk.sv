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
    input logic                    clk,
    input logic                    rst_n,
    input logic [             4:0] pl_state_q,
    input logic [$clog2(Rows)-1:0] pl_bnd_row_q,
    input logic [  Rows*Slots-1:0] sh_occ_bits,
    input logic [        Rows-1:0] pl_occ_row_err,
    input logic [        Rows-1:0] pl_occ_row_ded,
    input logic [       Slots-1:0] sh_pi_row_err,
    input logic [       Slots-1:0] sh_pi_row_ded,
    input logic                    ue_sh_pb_wr_en,
    input logic                    ue_sh_pb_wr_unk
);

  // Check result of the last free bitmap read of a refresh, and the row's
  // first and last valid rule as that read found them
  logic bitmap_bad_q;
  logic bitmap_lost_q;
  logic any_q;
  int   first_q;
  int   last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bitmap_bad_q <= 1'b0;
      bitmap_lost_q <= 1'b0;
      any_q <= 1'b0;
      first_q <= 0;
      last_q <= 0;
    end else if (pl_state_q == LoadState) begin
      bitmap_bad_q <= pl_occ_row_err[pl_bnd_row_q];
      bitmap_lost_q <= pl_occ_row_ded[pl_bnd_row_q] && !pl_occ_row_err[pl_bnd_row_q];
      any_q <= 1'b0;
      for (int slot = Slots - 1; slot >= 0; slot--) begin
        if (sh_occ_bits[int'(pl_bnd_row_q)*Slots+slot]) begin
          any_q   <= 1'b1;
          first_q <= slot;
        end
      end
      for (int slot = 0; slot < Slots; slot++) begin
        if (sh_occ_bits[int'(pl_bnd_row_q)*Slots+slot]) last_q <= slot;
      end
    end
  end

  // Index entries of the first and last rule in the write step: damaged and
  // rebuildable, or damaged over a lost record
  logic index_bad;
  logic index_lost;

  assign index_bad = (pl_state_q == WriteState) && any_q &&
      (sh_pi_row_err[first_q] || sh_pi_row_err[last_q]);
  assign index_lost = (pl_state_q == WriteState) && any_q && !index_bad &&
      (sh_pi_row_ded[first_q] || sh_pi_row_ded[last_q]);

  // Bound writes
  a_bound_bitmap_whole :
  assert property (@(posedge clk) disable iff (!rst_n) ue_sh_pb_wr_en |-> !bitmap_bad_q)
  else $error("row bound written from a free bitmap word with a double-bit error");

  a_bound_index_whole :
  assert property (@(posedge clk) disable iff (!rst_n) ue_sh_pb_wr_en && !bitmap_lost_q |-> !$past(
      index_bad
  ))
  else $error("row bound written from an index entry with a double-bit error");

  a_bound_unknown :
  assert property (@(posedge clk) disable iff (!rst_n)
      ue_sh_pb_wr_en |-> ue_sh_pb_wr_unk == (bitmap_lost_q || $past(
      index_lost
  )))
  else
    $error(
        "row bound written %0s unknown flag after reads that %0s a lost record",
        ue_sh_pb_wr_unk ? "with the" : "without the",
        ue_sh_pb_wr_unk ? "met no word over" : "met a word over"
    );

  c_bound_wait :
  cover property (@(posedge clk) disable iff (!rst_n) pl_state_q == WaitState);

  c_bound_unknown_bitmap :
  cover property (@(posedge clk) disable iff (!rst_n) ue_sh_pb_wr_en && bitmap_lost_q);

  c_bound_unknown_index :
  cover property (@(posedge clk) disable iff (!rst_n) ue_sh_pb_wr_en && !bitmap_lost_q && $past(
      index_lost
  ));

endmodule

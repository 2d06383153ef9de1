// ============================================================================
// dw_sh_bound_chk.sv: engine bound writes marked for rebuild
// ============================================================================

module dw_sh_bound_chk #(
    parameter int Rows     = 4,
    parameter int OccWords = 4
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic [    OccWords-1:0] occ_ded,
    input logic                    ue_sh_pb_wr_en,
    input logic [$clog2(Rows)-1:0] ue_sh_pb_wr_row,
    input logic [        Rows-1:0] pb_redo_q
);

  localparam int RowWords = OccWords / Rows;

  function automatic bit row_damaged(logic [OccWords-1:0] ded, int row);
    for (int word = row * RowWords; word < (row + 1) * RowWords; word++) if (ded[word]) return 1'b1;
    return 1'b0;
  endfunction

  // A bound written while a free bitmap word of its row is damaged may hold
  // the damaged bits, so it must be rebuilt from the records
  a_bound_redo :
  assert property (@(posedge clk) disable iff (!rst_n) ue_sh_pb_wr_en && row_damaged(
      occ_ded, int'(ue_sh_pb_wr_row)
  ) |=> pb_redo_q[$past(
      ue_sh_pb_wr_row
  )])
  else $error("row bound written beside a damaged free bitmap word not marked for rebuild");

  c_bound_redo :
  cover property (@(posedge clk) disable iff (!rst_n) ue_sh_pb_wr_en && row_damaged(
      occ_ded, int'(ue_sh_pb_wr_row)
  ));

endmodule

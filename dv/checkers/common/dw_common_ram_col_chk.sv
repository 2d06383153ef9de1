// ============================================================================
// dw_common_ram_col_chk.sv: column-write register array port checks
// ============================================================================

module dw_common_ram_col_chk #(
    parameter int DEPTH  = 16,
    parameter int ADDR_W = 4
) (
    input logic              clk,
    input logic              rd_en,
    input logic [ADDR_W-1:0] rd_addr,
    input logic              col_en,
    input logic              word_en,
    input logic [ADDR_W-1:0] word_addr
);

  // The wrapper has no reset, so the checks run from the first clock

  a_rd_addr_range :
  assert property (@(posedge clk) rd_en |-> int'(rd_addr) < DEPTH)
  else $error("column RAM read address %0d past depth %0d", rd_addr, DEPTH);

  a_word_addr_range :
  assert property (@(posedge clk) word_en |-> int'(word_addr) < DEPTH)
  else $error("column RAM word address %0d past depth %0d", word_addr, DEPTH);

  a_ports_apart :
  assert property (@(posedge clk) !(col_en && word_en))
  else $error("column RAM column and word writes in one cycle");

  // Read-first collisions and writes of both ports back to back
  c_read_beside_column :
  cover property (@(posedge clk) rd_en && col_en);

  c_read_beside_word :
  cover property (@(posedge clk) rd_en && word_en && rd_addr == word_addr);

  c_column_after_word :
  cover property (@(posedge clk) $past(word_en) && col_en);

  c_word_after_column :
  cover property (@(posedge clk) $past(col_en) && word_en);

endmodule

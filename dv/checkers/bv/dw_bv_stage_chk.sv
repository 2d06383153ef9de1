// ============================================================================
// dw_bv_stage_chk.sv: storage port use of one stage
// ============================================================================

module dw_bv_stage_chk (
    input logic clk,
    input logic rst_n,
    input logic bv_lk_s0,
    input logic bv_col_op_s0,
    input logic bv_word_en_s0,
    input logic bv_inj_op_s0,
    input logic bv_pend_en_s1
);

  // One token per slot, so the two write ports never meet
  a_write_ports_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(bv_col_op_s0 && bv_word_en_s0))
  else $error("column and word writes in one cycle");

  // A lookup beside a column write reads the old word
  c_lookup_beside_column :
  cover property (@(posedge clk) disable iff (!rst_n) bv_lk_s0 && bv_col_op_s0);

  // A read-verified write's late check-bit change meets a column write
  c_pending_then_column :
  cover property (@(posedge clk) disable iff (!rst_n) bv_pend_en_s1 && bv_col_op_s0);

  c_inj_then_write :
  cover property (@(posedge clk) disable iff (!rst_n) $past(
      bv_inj_op_s0
  ) && (bv_col_op_s0 || bv_word_en_s0));

endmodule

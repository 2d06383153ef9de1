// ============================================================================
// dw_bv_stage_chk.sv: deferred injection write of one stage
// ============================================================================

module dw_bv_stage_chk (
    input logic clk,
    input logic rst_n,
    input logic bv_inj_data_s1,
    input logic bv_inj_defer,
    input logic bv_def_valid_q,
    input logic bv_def_go
);

  // One deferred write per stage. A second injection into the stage while
  // the first one's flips still wait for the port would lose its flips.
  a_inj_deferred_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      bv_inj_data_s1 && bv_def_valid_q |-> bv_def_go)
  else $error("array injection met a deferred injection still waiting for the write port");

  c_inj_deferred :
  cover property (@(posedge clk) disable iff (!rst_n) bv_inj_defer);

  c_deferred_written :
  cover property (@(posedge clk) disable iff (!rst_n) bv_def_go);

endmodule

// ============================================================================
// dw_sh_map_chk.sv: rule ID map port sharing and write-back checks
// ============================================================================

module dw_sh_map_chk #(
    parameter int RID_W = 12
) (
    input logic               clk,
    input logic               rst_n,
    input logic               init_en,
    input logic               engine_go,
    input logic               write_back_go,
    input logic               maint_go,
    input logic [        1:0] wb_pend,
    input logic [        1:0] wb_new,
    input logic [2*RID_W-1:0] wb_rids,
    input logic               sec_new,
    input logic               ev_valid,
    input logic               ev_ded
);

  a_one_user :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {init_en, engine_go, write_back_go, maint_go}
  ))
  else $error("two users of the rule ID map port in one cycle");

  // A single-bit error of an entry with no write-back waiting is reported
  // only with a write-back register of its own, so a reported error is
  // written back unless the entry is written first
  a_sec_held :
  assert property (@(posedge clk) disable iff (!rst_n) ev_valid && !ev_ded && $past(
      sec_new
  ) |-> (wb_new & wb_pend) != 2'b00)
  else $error("map single-bit error reported with no write-back");

  a_wb_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
      wb_pend == 2'b11 |-> wb_rids[0+:RID_W] != wb_rids[RID_W+:RID_W])
  else $error("two map write-backs of one entry");

endmodule

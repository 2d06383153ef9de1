// ============================================================================
// dw_sh_map_chk.sv: rule ID map port sharing checks
// ============================================================================

module dw_sh_map_chk (
    input logic clk,
    input logic rst_n,
    input logic init_en,
    input logic engine_go,
    input logic write_back_go,
    input logic maint_go
);

  a_one_user :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {init_en, engine_go, write_back_go, maint_go}
  ))
  else $error("two users of the rule ID map port in one cycle");

endmodule

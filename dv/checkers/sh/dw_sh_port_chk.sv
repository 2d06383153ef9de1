// ============================================================================
// dw_sh_port_chk.sv: shadow RAM port sharing checks
// ============================================================================

module dw_sh_port_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       init_en,
    input logic [1:0] engine_en,
    input logic [1:0] write_back
);

  // The write-back of a corrected word takes the port in the cycle the read
  // data returns, so the engine must leave that cycle free
  a_wb_alone :
  assert property (@(posedge clk) disable iff (!rst_n) (engine_en & write_back) == 2'b00)
  else $error("engine access collides with a shadow write-back");

  a_init_alone :
  assert property (@(posedge clk) disable iff (!rst_n) init_en |-> engine_en == 2'b00)
  else $error("engine access during shadow init");

endmodule

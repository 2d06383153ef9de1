// ============================================================================
// dw_common_ram_chk.sv: RAM wrapper address range checks
// ============================================================================

module dw_common_ram_chk #(
    parameter int DEPTH  = 16,
    parameter int ADDR_W = 4
) (
    input logic              clk,
    input logic              rst_n,
    input logic              rd_en,
    input logic [ADDR_W-1:0] rd_addr,
    input logic              wr_en,
    input logic [ADDR_W-1:0] wr_addr
);

  a_rd_addr_range :
  assert property (@(posedge clk) disable iff (!rst_n) rd_en |-> int'(rd_addr) < DEPTH)
  else $error("RAM read address %0d past depth %0d", rd_addr, DEPTH);

  a_wr_addr_range :
  assert property (@(posedge clk) disable iff (!rst_n) wr_en |-> int'(wr_addr) < DEPTH)
  else $error("RAM write address %0d past depth %0d", wr_addr, DEPTH);

endmodule

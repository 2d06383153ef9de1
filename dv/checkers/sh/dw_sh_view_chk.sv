// ============================================================================
// dw_sh_view_chk.sv: one returning bank per row parity
// ============================================================================

module dw_sh_view_chk #(
    parameter int BANKS = 2
) (
    input logic             clk,
    input logic             rst_n,
    input logic [BANKS-1:0] returned,
    input logic [BANKS-1:0] selected
);

  for (genvar side = 0; side < 2; side++) begin : g_side
    logic [BANKS/2-1:0] side_returned;
    logic [BANKS/2-1:0] side_selected;

    for (genvar half = 0; half < BANKS / 2; half++) begin : g_half
      assign side_returned[half] = returned[2*half+side];
      assign side_selected[half] = selected[2*half+side];
    end

    a_one_return :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(side_returned))
    else $error("two banks of row parity %0d returned one requester's reads at once", side);

    a_one_shown :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot(side_selected))
    else $error("row parity %0d shows %0d banks", side, $countones(side_selected));
  end

endmodule

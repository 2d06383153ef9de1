// ============================================================================
// dw_ue_chain_chk.sv: chain scan reads in flight
// ============================================================================

module dw_ue_chain_chk #(
    parameter logic [4:0] ScanState = 5'd11
) (
    input logic       clk,
    input logic       rst_n,
    input logic [4:0] ex_state_q,
    input logic       sh_rec_rd_valid,
    input logic [1:0] sc_out_q
);

  // Two reads at most, so the shadow port's engine queue never fills
  a_scan_depth :
  assert property (@(posedge clk) disable iff (!rst_n) sc_out_q <= 2'd2);

  // Every return during the scan belongs to a scan read
  a_scan_return :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ex_state_q == ScanState) && sh_rec_rd_valid |-> sc_out_q != 2'd0);

  // The scan ends with no read in flight
  a_scan_drained :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ex_state_q == ScanState) ##1 (ex_state_q != ScanState) |-> sc_out_q == 2'd0);

endmodule

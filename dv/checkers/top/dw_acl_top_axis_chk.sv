// ============================================================================
// dw_acl_top_axis_chk.sv: AXI4-Stream handshake rules on one port
// ============================================================================

module dw_acl_top_axis_chk #(
    parameter int DATA_W = 8
) (
    input logic              clk,
    input logic              rst_n,
    input logic              tvalid,
    input logic              tready,
    input logic [DATA_W-1:0] tdata,
    input logic              tlast
);

  // valid held until ready
  valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> tvalid)
  else acl_chk_pkg::fail($sformatf("%m"), "tvalid dropped before tready");

  // payload stable while held
  data_stable :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> $stable(
      tdata
  ) && $stable(
      tlast
  ))
  else acl_chk_pkg::fail($sformatf("%m"), "tdata or tlast changed while waiting for tready");

  // known handshake out of reset
  valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(tvalid) && !$isunknown(tready))
  else acl_chk_pkg::fail($sformatf("%m"), "tvalid or tready unknown");

  payload_known :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid |-> !$isunknown({tdata, tlast}))
  else acl_chk_pkg::fail($sformatf("%m"), "payload unknown while tvalid");

endmodule

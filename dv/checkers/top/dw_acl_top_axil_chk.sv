// ============================================================================
// dw_acl_top_axil_chk.sv: AXI4-Lite channel rules and response counts
// ============================================================================

module dw_acl_top_axil_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        awvalid,
    input logic        awready,
    input logic [15:0] awaddr,
    input logic [ 2:0] awprot,
    input logic        wvalid,
    input logic        wready,
    input logic [31:0] wdata,
    input logic [ 3:0] wstrb,
    input logic        bvalid,
    input logic        bready,
    input logic [ 1:0] bresp,
    input logic        arvalid,
    input logic        arready,
    input logic [15:0] araddr,
    input logic [ 2:0] arprot,
    input logic        rvalid,
    input logic        rready,
    input logic [31:0] rdata,
    input logic [ 1:0] rresp
);

  // ==========================================================================
  // Requests without a response
  // ==========================================================================

  int aw_open;
  int w_open;
  int ar_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_open <= 0;
      w_open  <= 0;
      ar_open <= 0;
    end else begin
      aw_open <= aw_open + int'(awvalid && awready) - int'(bvalid && bready);
      w_open  <= w_open + int'(wvalid && wready) - int'(bvalid && bready);
      ar_open <= ar_open + int'(arvalid && arready) - int'(rvalid && rready);
    end
  end

  b_after_request :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid |-> aw_open > 0 && w_open > 0)
  else acl_chk_pkg::fail($sformatf("%m"), "write response with no accepted address and data");

  r_after_request :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid |-> ar_open > 0)
  else acl_chk_pkg::fail($sformatf("%m"), "read data with no accepted address");

  // ==========================================================================
  // Valid held, payload stable, no unknowns
  // ==========================================================================

  aw_held :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(
      awaddr
  ) && $stable(
      awprot
  ))
  else acl_chk_pkg::fail($sformatf("%m"), "AW channel changed while waiting");

  w_held :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(
      wdata
  ) && $stable(
      wstrb
  ))
  else acl_chk_pkg::fail($sformatf("%m"), "W channel changed while waiting");

  b_held :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> bvalid && $stable(
      bresp
  ))
  else acl_chk_pkg::fail($sformatf("%m"), "B channel changed while waiting");

  ar_held :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid && $stable(
      araddr
  ) && $stable(
      arprot
  ))
  else acl_chk_pkg::fail($sformatf("%m"), "AR channel changed while waiting");

  r_held :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && !rready |=> rvalid && $stable(
      rdata
  ) && $stable(
      rresp
  ))
  else acl_chk_pkg::fail($sformatf("%m"), "R channel changed while waiting");

  handshake_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {awvalid, awready, wvalid, wready, bvalid, bready, arvalid, arready, rvalid, rready}
  ))
  else acl_chk_pkg::fail($sformatf("%m"), "AXI4-Lite valid or ready unknown");

  response_known :
  assert property (@(posedge clk) disable iff (!rst_n) (bvalid |-> !$isunknown(
      bresp
  )) and(rvalid |-> !$isunknown(
      {rdata, rresp}
  )))
  else acl_chk_pkg::fail($sformatf("%m"), "response payload unknown while valid");

endmodule

// ============================================================================
// dw_acl_top_reset_chk.sv: port levels in reset and just after
// ============================================================================

module dw_acl_top_reset_chk (
    input logic clk,
    input logic rst_n,
    input logic s_lk_tready,
    input logic s_cmd_tready,
    input logic m_rs_tvalid,
    input logic m_cpl_tvalid,
    input logic s_axil_awready,
    input logic s_axil_wready,
    input logic s_axil_bvalid,
    input logic s_axil_arready,
    input logic s_axil_rvalid,
    input logic irq
);

  // The logic leaves reset on the second edge after rst_n rises, so the
  // outputs are checked at that edge and the one before it as well.
  logic [1:0] rst_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rst_seen <= 2'b00;
    else rst_seen <= {rst_seen[0], 1'b1};
  end

  // A two-state simulator gives no falling edge to a reset net that starts
  // low, so flops take their reset at the first clock edge. The check starts
  // one edge later, at power-up only.
  int unsigned edges = 0;
  always @(posedge clk) if (edges < 2) edges <= edges + 1;

  outputs_quiet :
  assert property (@(posedge clk) edges >= 1 && !(rst_n && rst_seen == 2'b11) |->
      !s_lk_tready && !s_cmd_tready && !m_rs_tvalid && !m_cpl_tvalid && !s_axil_awready &&
      !s_axil_wready && !s_axil_bvalid && !s_axil_arready && !s_axil_rvalid && !irq)
  else acl_chk_pkg::fail($sformatf("%m"), "ready, valid or irq high in reset");

endmodule

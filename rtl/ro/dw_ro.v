// ============================================================================
// dw_ro.v: result FIFO, lookup credit and result stream
// ============================================================================

module dw_ro (
    clk,
    rst_n,
    kb_accept,
    at_res_valid,
    at_res_data,
    ro_credit_ok,
    m_rs_tvalid,
    m_rs_tready,
    m_rs_tdata
);

  `include "dw_acl_defs.vh"

  localparam integer RO_CREDIT_W = $clog2(RES_DEPTH + 1);
  localparam [RO_CREDIT_W-1:0] RO_CREDIT_FULL = RES_DEPTH[RO_CREDIT_W-1:0];
  localparam [RO_CREDIT_W-1:0] RO_CREDIT_ONE = 1;

  // ==========================================================================
  // Ports
  // ==========================================================================

  input wire clk;
  input wire rst_n;

  input wire kb_accept;
  input wire at_res_valid;
  input wire [RS_DATA_W-1:0] at_res_data;
  output reg ro_credit_ok;

  output wire m_rs_tvalid;
  input wire m_rs_tready;
  output wire [RS_DATA_W-1:0] m_rs_tdata;

  // ==========================================================================
  // Result FIFO
  // ==========================================================================

  // The credit keeps a result from ever meeting a full FIFO, so the ready and
  // the count are read only by the bound checker.
  /* verilator lint_save */
  /* verilator lint_off UNUSEDSIGNAL */
  wire ro_fifo_ready;
  wire [RO_CREDIT_W-1:0] ro_fifo_count;
  /* verilator lint_restore */

  dw_fifo_sync #(
      .DEPTH  (RES_DEPTH),
      .WIDTH  (RS_DATA_W),
      .USE_RAM(1)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (at_res_valid),
      .in_ready (ro_fifo_ready),
      .in_data  (at_res_data),
      .out_valid(m_rs_tvalid),
      .out_ready(m_rs_tready),
      .out_data (m_rs_tdata),
      .count    (ro_fifo_count)
  );

  // ==========================================================================
  // Credit
  // ==========================================================================

  reg [RO_CREDIT_W-1:0] ro_credit_q;
  wire ro_pop;
  wire ro_take;
  wire ro_give;

  assign ro_pop  = m_rs_tvalid & m_rs_tready;
  assign ro_take = kb_accept & ~ro_pop;
  assign ro_give = ro_pop & ~kb_accept;

  // The flag is built from the next count, so an accept in one cycle is seen
  // by the ready of the next.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ro_credit_q  <= RO_CREDIT_FULL;
      ro_credit_ok <= 1'b1;
    end else begin
      if (ro_take) ro_credit_q <= ro_credit_q - RO_CREDIT_ONE;
      else if (ro_give) ro_credit_q <= ro_credit_q + RO_CREDIT_ONE;

      if (ro_take) ro_credit_ok <= (ro_credit_q != RO_CREDIT_ONE);
      else if (ro_give) ro_credit_ok <= 1'b1;
      else ro_credit_ok <= (ro_credit_q != {RO_CREDIT_W{1'b0}});
    end
  end

endmodule

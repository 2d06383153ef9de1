// ============================================================================
// dw_axil_slave_chk.sv: AXI4-Lite slave protocol checks
// ============================================================================

module dw_axil_slave_chk #(
    parameter int ADDR_W          = 16,
    parameter int DATA_W          = 32,
    parameter int MAX_OUTSTANDING = 1
) (
    input logic                clk,
    input logic                rst_n,
    input logic                awvalid,
    input logic                awready,
    input logic [  ADDR_W-1:0] awaddr,
    input logic                wvalid,
    input logic                wready,
    input logic [  DATA_W-1:0] wdata,
    input logic [DATA_W/8-1:0] wstrb,
    input logic                bvalid,
    input logic                bready,
    input logic [         1:0] bresp,
    input logic                arvalid,
    input logic                arready,
    input logic [  ADDR_W-1:0] araddr,
    input logic                rvalid,
    input logic                rready,
    input logic [  DATA_W-1:0] rdata,
    input logic [         1:0] rresp
);

  localparam logic [1:0] RESP_EXOKAY = 2'b01;

  logic aw_take;
  logic w_take;
  logic b_take;
  logic ar_take;
  logic r_take;
  int   aw_open_q;
  int   w_open_q;
  int   ar_open_q;

  assign aw_take = awvalid && awready;
  assign w_take  = wvalid && wready;
  assign b_take  = bvalid && bready;
  assign ar_take = arvalid && arready;
  assign r_take  = rvalid && rready;

  // --------------------------------------------------------------------------
  // Outstanding transfers
  // --------------------------------------------------------------------------

  // Addresses and data taken but not yet answered
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_open_q <= 0;
      w_open_q  <= 0;
      ar_open_q <= 0;
    end else begin
      aw_open_q <= aw_open_q + int'(aw_take) - int'(b_take);
      w_open_q  <= w_open_q + int'(w_take) - int'(b_take);
      ar_open_q <= ar_open_q + int'(ar_take) - int'(r_take);
    end
  end

  // --------------------------------------------------------------------------
  // Reset levels
  // --------------------------------------------------------------------------

  // A two-state simulator gives no falling edge to a reset net that starts
  // low, so flops take their reset at the first clock edge, which is not
  // checked
  bit chk_edge_seen = 1'b0;
  always @(posedge clk) chk_edge_seen <= 1'b1;

  a_reset_quiet :
  assert property (@(posedge clk) chk_edge_seen && !rst_n |-> !awready && !wready && !arready && !bvalid && !rvalid)
  else $error("AXI4-Lite slave ready or valid high in reset");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {awready, wready, arready, bvalid, rvalid}
  ))
  else $error("AXI4-Lite slave handshake output unknown");

  a_master_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {awvalid, wvalid, arvalid, bready, rready}
  ))
  else $error("AXI4-Lite master handshake input unknown");

  // --------------------------------------------------------------------------
  // Master side: valid held with a stable payload until taken
  // --------------------------------------------------------------------------

  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(
      awaddr
  ))
  else $error("AWVALID dropped or AWADDR changed before AWREADY");

  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(
      wdata
  ) && $stable(
      wstrb
  ))
  else $error("WVALID dropped or W payload changed before WREADY");

  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid && $stable(
      araddr
  ))
  else $error("ARVALID dropped or ARADDR changed before ARREADY");

  // --------------------------------------------------------------------------
  // Slave side: responses held, answered only when asked, legal codes
  // --------------------------------------------------------------------------

  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> bvalid && $stable(
      bresp
  ))
  else $error("BVALID dropped or BRESP changed before BREADY");

  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && !rready |=> rvalid && $stable(
      rdata
  ) && $stable(
      rresp
  ))
  else $error("RVALID dropped or R payload changed before RREADY");

  a_b_after_aw_w :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid |-> aw_open_q > 0 && w_open_q > 0)
  else $error("BVALID without a write address and data taken");

  a_r_after_ar :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid |-> ar_open_q > 0)
  else $error("RVALID without a read address taken");

  a_bresp_legal :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid |-> bresp != RESP_EXOKAY)
  else $error("EXOKAY on an AXI4-Lite write response");

  a_rresp_legal :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid |-> rresp != RESP_EXOKAY)
  else $error("EXOKAY on an AXI4-Lite read response");

  a_aw_limit :
  assert property (@(posedge clk) disable iff (!rst_n) aw_open_q <= MAX_OUTSTANDING)
  else $error("%0d write addresses outstanding", aw_open_q);

  a_w_limit :
  assert property (@(posedge clk) disable iff (!rst_n) w_open_q <= MAX_OUTSTANDING)
  else $error("%0d write data beats outstanding", w_open_q);

  a_ar_limit :
  assert property (@(posedge clk) disable iff (!rst_n) ar_open_q <= MAX_OUTSTANDING)
  else $error("%0d read addresses outstanding", ar_open_q);

  // --------------------------------------------------------------------------
  // Coverage
  // --------------------------------------------------------------------------

  c_aw_before_w :
  cover property (@(posedge clk) disable iff (!rst_n) aw_take && !w_take && w_open_q == 0);

  c_w_before_aw :
  cover property (@(posedge clk) disable iff (!rst_n) w_take && !aw_take && aw_open_q == 0);

  c_aw_with_w :
  cover property (@(posedge clk) disable iff (!rst_n) aw_take && w_take);

  c_b_stalled :
  cover property (@(posedge clk) disable iff (!rst_n) bvalid && !bready);

  c_r_stalled :
  cover property (@(posedge clk) disable iff (!rst_n) rvalid && !rready);

  c_slverr :
  cover property (@(posedge clk) disable iff (!rst_n) b_take && bresp == 2'b10);

endmodule

// ============================================================================
// dw_rg_axil.v: AXI4-Lite slave channel handling for the registers
// ============================================================================

module dw_rg_axil (
    clk,
    rst_n,
    s_axil_awvalid,
    s_axil_awready,
    s_axil_awaddr,
    s_axil_wvalid,
    s_axil_wready,
    s_axil_wdata,
    s_axil_wstrb,
    s_axil_bvalid,
    s_axil_bready,
    s_axil_bresp,
    s_axil_arvalid,
    s_axil_arready,
    s_axil_araddr,
    s_axil_rvalid,
    s_axil_rready,
    s_axil_rdata,
    s_axil_rresp,
    ax_wr_en,
    ax_wr_addr,
    ax_wr_data,
    ax_wr_strb,
    ax_wr_error,
    ax_wr_hold,
    ax_rd_addr,
    ax_rd_data
);

  // Each module uses a part of the shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "dw_acl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer STRB_W = AXIL_DATA_W / 8;
  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_SLVERR = 2'b10;

  input wire clk;
  input wire rst_n;

  input wire s_axil_awvalid;
  output wire s_axil_awready;
  input wire [AXIL_ADDR_W-1:0] s_axil_awaddr;
  input wire s_axil_wvalid;
  output wire s_axil_wready;
  input wire [AXIL_DATA_W-1:0] s_axil_wdata;
  input wire [STRB_W-1:0] s_axil_wstrb;
  output wire s_axil_bvalid;
  input wire s_axil_bready;
  output wire [1:0] s_axil_bresp;
  input wire s_axil_arvalid;
  output wire s_axil_arready;
  input wire [AXIL_ADDR_W-1:0] s_axil_araddr;
  output wire s_axil_rvalid;
  input wire s_axil_rready;
  output wire [AXIL_DATA_W-1:0] s_axil_rdata;
  output wire [1:0] s_axil_rresp;

  output wire ax_wr_en;
  output wire [AXIL_ADDR_W-1:0] ax_wr_addr;
  output wire [AXIL_DATA_W-1:0] ax_wr_data;
  output wire [STRB_W-1:0] ax_wr_strb;
  input wire ax_wr_error;
  input wire ax_wr_hold;
  output wire [AXIL_ADDR_W-1:0] ax_rd_addr;
  input wire [AXIL_DATA_W-1:0] ax_rd_data;

  reg ax_live_q;
  reg ax_aw_full_q;
  reg [AXIL_ADDR_W-1:0] ax_aw_addr_q;
  reg ax_w_full_q;
  reg [AXIL_DATA_W-1:0] ax_w_data_q;
  reg [STRB_W-1:0] ax_w_strb_q;
  reg ax_b_pend_q;
  reg [1:0] ax_b_resp_q;
  reg ax_ar_full_q;
  reg [AXIL_ADDR_W-1:0] ax_ar_addr_q;
  reg ax_r_valid_q;
  wire ax_rd_en;
  reg [AXIL_DATA_W-1:0] ax_r_data_q;

  wire ax_aw_take;
  wire ax_w_take;
  wire ax_b_done;
  wire ax_ar_take;
  wire ax_r_done;

  // ==========================================================================
  // Handshakes
  // ==========================================================================

  // Every ready is low until the first edge after reset, so nothing is taken
  // while the block is in reset.
  assign s_axil_awready = ax_live_q & ~ax_aw_full_q & ~ax_b_pend_q;
  assign s_axil_wready = ax_live_q & ~ax_w_full_q & ~ax_b_pend_q;
  assign s_axil_arready = ax_live_q & ~ax_ar_full_q & ~ax_r_valid_q;

  assign ax_aw_take = s_axil_awvalid & s_axil_awready;
  assign ax_w_take = s_axil_wvalid & s_axil_wready;
  assign ax_ar_take = s_axil_arvalid & s_axil_arready;
  assign ax_b_done = s_axil_bvalid & s_axil_bready;
  assign ax_r_done = s_axil_rvalid & s_axil_rready;

  // A response waits while the register file holds it back
  assign s_axil_bvalid = ax_b_pend_q & ~ax_wr_hold;
  assign s_axil_bresp = ax_b_resp_q;
  assign s_axil_rvalid = ax_r_valid_q;
  assign s_axil_rdata = ax_r_data_q;
  assign s_axil_rresp = RESP_OKAY;

  // ==========================================================================
  // Register file side
  // ==========================================================================

  assign ax_wr_en = ax_aw_full_q & ax_w_full_q;
  assign ax_wr_addr = ax_aw_addr_q;
  assign ax_wr_data = ax_w_data_q;
  assign ax_wr_strb = ax_w_strb_q;
  assign ax_rd_en = ax_ar_full_q;
  assign ax_rd_addr = ax_ar_addr_q;

  // ==========================================================================
  // Write channel
  // ==========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ax_live_q <= 1'b0;
      ax_aw_full_q <= 1'b0;
      ax_aw_addr_q <= {AXIL_ADDR_W{1'b0}};
      ax_w_full_q <= 1'b0;
      ax_w_data_q <= {AXIL_DATA_W{1'b0}};
      ax_w_strb_q <= {STRB_W{1'b0}};
      ax_b_pend_q <= 1'b0;
      ax_b_resp_q <= RESP_OKAY;
    end else begin
      ax_live_q <= 1'b1;

      if (ax_aw_take) begin
        ax_aw_full_q <= 1'b1;
        ax_aw_addr_q <= s_axil_awaddr;
      end else if (ax_wr_en) begin
        ax_aw_full_q <= 1'b0;
      end

      if (ax_w_take) begin
        ax_w_full_q <= 1'b1;
        ax_w_data_q <= s_axil_wdata;
        ax_w_strb_q <= s_axil_wstrb;
      end else if (ax_wr_en) begin
        ax_w_full_q <= 1'b0;
      end

      if (ax_wr_en) begin
        ax_b_pend_q <= 1'b1;
        ax_b_resp_q <= ax_wr_error ? RESP_SLVERR : RESP_OKAY;
      end else if (ax_b_done) begin
        ax_b_pend_q <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Read channel
  // ==========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ax_ar_full_q <= 1'b0;
      ax_ar_addr_q <= {AXIL_ADDR_W{1'b0}};
      ax_r_valid_q <= 1'b0;
      ax_r_data_q  <= {AXIL_DATA_W{1'b0}};
    end else begin
      if (ax_ar_take) begin
        ax_ar_full_q <= 1'b1;
        ax_ar_addr_q <= s_axil_araddr;
      end else if (ax_rd_en) begin
        ax_ar_full_q <= 1'b0;
      end

      if (ax_rd_en) begin
        ax_r_valid_q <= 1'b1;
        ax_r_data_q  <= ax_rd_data;
      end else if (ax_r_done) begin
        ax_r_valid_q <= 1'b0;
      end
    end
  end

endmodule

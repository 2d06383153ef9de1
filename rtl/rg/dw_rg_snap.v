// ============================================================================
// dw_rg_snap.v: counter snapshot request and result registers
// ============================================================================

module dw_rg_snap (
    clk,
    rst_n,
    snap_wr_en,
    snap_wr_word,
    snap_wr_data,
    snap_wr_strb,
    snap_rd_word,
    snap_rd_data,
    rg_snap_go,
    rg_snap_rid,
    rg_snap_clear,
    ct_snap_done,
    ct_snap_pkt,
    ct_snap_byte,
    ct_snap_err
);

  // Each module uses a part of the shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "dw_acl_defs.vh"
  `include "dw_rg_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer STRB_W = AXIL_DATA_W / 8;
  localparam integer CT_WORD_W = 64;
  localparam HAS_COUNTERS = RG_FEATURES[FT_COUNTERS];

  input wire clk;
  input wire rst_n;
  input wire snap_wr_en;
  input wire [AXIL_ADDR_W-3:0] snap_wr_word;
  input wire [AXIL_DATA_W-1:0] snap_wr_data;
  input wire [STRB_W-1:0] snap_wr_strb;
  input wire [AXIL_ADDR_W-3:0] snap_rd_word;
  output reg [AXIL_DATA_W-1:0] snap_rd_data;

  output wire rg_snap_go;
  output wire [RID_W-1:0] rg_snap_rid;
  output wire rg_snap_clear;
  input wire ct_snap_done;
  input wire [CT_WORD_W-1:0] ct_snap_pkt;
  input wire [CT_WORD_W-1:0] ct_snap_byte;
  input wire ct_snap_err;

  reg [SNAP_RID_W-1:0] snap_rid_q;
  reg snap_clear_q;
  reg snap_go_q;
  reg snap_busy_q;
  reg snap_done_q;
  reg snap_err_q;
  reg [CT_WORD_W-1:0] snap_pkt_q;
  reg [CT_WORD_W-1:0] snap_byte_q;

  wire snap_wr_ctrl;
  wire snap_start;

  // ==========================================================================
  // Request
  // ==========================================================================

  // SNAP_CTRL is held while GO reads 1, so a write then is dropped
  assign snap_wr_ctrl = snap_wr_en & HAS_COUNTERS & ~snap_busy_q &
      (snap_wr_word == REG_SNAP_CTRL[AXIL_ADDR_W-1:2]);
  assign snap_start = snap_wr_ctrl & snap_wr_strb[SNAP_GO/8] & snap_wr_data[SNAP_GO];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_rid_q   <= {SNAP_RID_W{1'b0}};
      snap_clear_q <= 1'b0;
      snap_go_q    <= 1'b0;
      snap_busy_q  <= 1'b0;
      snap_done_q  <= 1'b0;
      snap_err_q   <= 1'b0;
      snap_pkt_q   <= {CT_WORD_W{1'b0}};
      snap_byte_q  <= {CT_WORD_W{1'b0}};
    end else begin
      if (snap_wr_ctrl) begin
        if (snap_wr_strb[0]) snap_rid_q[7:0] <= snap_wr_data[7:0];
        if (snap_wr_strb[1]) snap_rid_q[SNAP_RID_W-1:8] <= snap_wr_data[SNAP_RID_W-1:8];
        if (snap_wr_strb[SNAP_CLEAR/8]) snap_clear_q <= snap_wr_data[SNAP_CLEAR];
      end
      snap_go_q <= snap_start;

      if (snap_start) begin
        snap_busy_q <= 1'b1;
        snap_done_q <= 1'b0;
      end else if (ct_snap_done && snap_busy_q) begin
        snap_busy_q <= 1'b0;
        snap_done_q <= 1'b1;
        snap_err_q  <= ct_snap_err;
        snap_pkt_q  <= ct_snap_pkt;
        snap_byte_q <= ct_snap_byte;
      end
    end
  end

  assign rg_snap_go = snap_go_q;
  assign rg_snap_rid = snap_rid_q[RID_W-1:0];
  assign rg_snap_clear = snap_clear_q;

  // ==========================================================================
  // Read data
  // ==========================================================================

  always @(*) begin
    snap_rd_data = {AXIL_DATA_W{1'b0}};
    if (HAS_COUNTERS) begin
      case (snap_rd_word)
        REG_SNAP_CTRL[AXIL_ADDR_W-1:2]: begin
          snap_rd_data[SNAP_RID_LSB+:SNAP_RID_W] = snap_rid_q;
          snap_rd_data[SNAP_CLEAR] = snap_clear_q;
          snap_rd_data[SNAP_GO] = snap_busy_q;
        end
        REG_SNAP_STATUS[AXIL_ADDR_W-1:2]: begin
          snap_rd_data[SNAP_DONE] = snap_done_q;
          snap_rd_data[SNAP_ERR]  = snap_err_q;
        end
        REG_SNAP_PKT_LO[AXIL_ADDR_W-1:2]:  snap_rd_data = snap_pkt_q[31:0];
        REG_SNAP_PKT_HI[AXIL_ADDR_W-1:2]:  snap_rd_data = snap_pkt_q[63:32];
        REG_SNAP_BYTE_LO[AXIL_ADDR_W-1:2]: snap_rd_data = snap_byte_q[31:0];
        REG_SNAP_BYTE_HI[AXIL_ADDR_W-1:2]: snap_rd_data = snap_byte_q[63:32];
        default:                           snap_rd_data = {AXIL_DATA_W{1'b0}};
      endcase
    end
  end

endmodule

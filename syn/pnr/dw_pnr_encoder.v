// ============================================================================
// dw_pnr_encoder.v: one full-width row encoder for layout
// ============================================================================

module dw_pnr_encoder (
    clk,
    rst_n,
    pnr_vec,
    pnr_ded,
    pnr_hit_q,
    pnr_slot_q,
    pnr_ded_q
);

  `include "dw_acl_defs.vh"

  // ==========================================================================
  // Ports
  // ==========================================================================

  input wire clk;
  input wire rst_n;

  input wire [SLOTS-1:0] pnr_vec;
  input wire pnr_ded;

  output wire pnr_hit_q;
  output wire [SLOT_W-1:0] pnr_slot_q;
  output wire pnr_ded_q;

  // ==========================================================================
  // Input registers
  // ==========================================================================

  // These stand in for the last stage registers of row 0
  reg [SLOTS-1:0] pnr_vec_q;
  reg pnr_ded_in_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pnr_ded_in_q <= 1'b0;
    end else begin
      pnr_ded_in_q <= pnr_ded;
    end
  end

  always @(posedge clk) begin
    pnr_vec_q <= pnr_vec;
  end

  // ==========================================================================
  // Resolver
  // ==========================================================================

  // The other rows are tied to zero and row 0 is enabled as a narrow row, so
  // synthesis keeps only the row 0 encoder and folds the pair and cross-row
  // merges into wires.
  localparam [SIDE_W-1:0] PNR_SIDE_ONE = 1;
  localparam [SIDE_W-1:0] PNR_SIDE = PNR_SIDE_ONE << SD_ROWMASK;

  // The row field of the position is always 0 and the sideband is constant
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ POS_W-1:0] pr_pos;
  wire [SIDE_W-1:0] pr_side;
  /* verilator lint_on UNUSEDSIGNAL */

  dw_pr u_pr (
      .clk        (clk),
      .rst_n      (rst_n),
      .bv_out_vec ({{((ROWS - 1) * SLOTS) {1'b0}}, pnr_vec_q}),
      .bv_out_ded ({{(ROWS - 1) {1'b0}}, pnr_ded_in_q}),
      .bv_out_side(PNR_SIDE),
      .pr_out_hit (pnr_hit_q),
      .pr_out_pos (pr_pos),
      .pr_out_ded (pnr_ded_q),
      .pr_out_side(pr_side)
  );

  assign pnr_slot_q = pr_pos[SLOT_W-1:0];

endmodule

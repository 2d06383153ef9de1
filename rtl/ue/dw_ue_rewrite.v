// ============================================================================
// dw_ue_rewrite.v: lost record rewrite issue and report
// ============================================================================

module dw_ue_rewrite (
    clk,
    rst_n,
    ex_state_q,
    ex_lost_even,
    ex_pos_row,
    tk_free,
    tk_idle,
    lk_hold,
    er_issue,
    er_bank,
    ue_lost_fixed_valid,
    ue_lost_fixed_row
);

  `include "dw_acl_defs.vh"
  `include "dw_ue_defs.vh"

  localparam [ROW_W-1:0] ROW_ONE = 1;

  // ==========================================================================
  // Ports
  // ==========================================================================

  input wire clk;
  input wire rst_n;
  input wire [4:0] ex_state_q;
  input wire ex_lost_even;
  input wire [ROW_W-1:0] ex_pos_row;
  input wire tk_free;
  input wire tk_idle;
  input wire lk_hold;
  output wire er_issue;
  output wire er_bank;
  output reg ue_lost_fixed_valid;
  output reg [ROW_W-1:0] ue_lost_fixed_row;

  // ==========================================================================
  // Rewrite
  // ==========================================================================

  wire [ROW_W-1:0] er_row;
  wire er_report;

  assign er_issue = (ex_state_q == EX_ERASE) & tk_free & ~lk_hold;
  assign er_bank = ~ex_lost_even;
  assign er_row = (ex_pos_row & ~ROW_ONE) | (er_bank ? ROW_ONE : {ROW_W{1'b0}});
  assign er_report = (ex_state_q == EX_FIXED) & tk_idle;

  // One report per lost row, after the shadow write and once every token of
  // the rewrite has been taken by the scheduler
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ue_lost_fixed_valid <= 1'b0;
      ue_lost_fixed_row   <= {ROW_W{1'b0}};
    end else begin
      ue_lost_fixed_valid <= er_report;
      if (er_report) ue_lost_fixed_row <= er_row;
    end
  end

endmodule

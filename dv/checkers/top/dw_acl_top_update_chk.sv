// ============================================================================
// dw_acl_top_update_chk.sv: update atomicity and update time limit
// ============================================================================

module dw_acl_top_update_chk #(
    parameter int ROWS        = 16,
    parameter int SLOTS       = 256,
    parameter int PAIR_W      = 3,
    parameter int ROW_W       = 4,
    parameter int SLOT_W      = 8,
    parameter int RID_W       = 12,
    parameter int TOK_W       = 64,
    parameter int TOK_KIND_W  = 4,
    parameter int TC_PAIR     = 4,
    parameter int TC_ROWEN    = 7,
    parameter int TC_SLOT     = 9,
    parameter int TV_SET_EN   = 4,
    parameter int TV_SET_ROW  = 5,
    parameter int TV_SET_SLOT = 9,
    parameter int TV_SET_WIDE = 17,
    parameter int TV_CLR_EN   = 18,
    parameter int TV_CLR_ROW  = 19,
    parameter int TV_CLR_SLOT = 23,
    parameter int TV_CLR_WIDE = 31,
    parameter int TA_POS      = 4,
    parameter int TA_RID      = 80,
    parameter int LIMIT       = 850
) (
    input logic             clk,
    input logic             rst_n,
    input logic [TOK_W-1:0] slot_tok,
    input logic             cmd_tvalid,
    input logic             cmd_tready,
    input logic             cmd_tlast,
    input logic             cpl_tvalid,
    input logic             cpl_tready,
    input logic             cpl_tlast,
    input logic             repair_open
);

  localparam logic [3:0] KIND_COL = 4'd1;
  localparam logic [3:0] KIND_VALID = 4'd2;
  localparam logic [3:0] KIND_ACT = 4'd3;
  localparam logic [3:0] KIND_COLRV = 4'd9;
  localparam int POSITIONS = ROWS * SLOTS;
  localparam int POS_W = ROW_W + SLOT_W;
  localparam int COUNT_W = 16;

  // ==========================================================================
  // Valid bits and rule IDs as the slot stream sets them
  // ==========================================================================

  logic [POSITIONS-1:0] valid_q;
  logic [RID_W-1:0] rid_q[POSITIONS];
  logic [POSITIONS-1:0] valid_next;
  logic [POSITIONS-1:0] col_target;
  logic [TOK_KIND_W-1:0] kind;
  logic [POS_W-1:0] act_pos;
  logic [RID_W-1:0] act_rid;

  assign kind = slot_tok[0+:TOK_KIND_W];
  assign act_pos = slot_tok[TA_POS+:POS_W];
  assign act_rid = slot_tok[TA_RID+:RID_W];

  // A set and a clear of one bit in one slot leave it set
  always_comb begin
    logic [ ROW_W-1:0] set_row;
    logic [ ROW_W-1:0] clr_row;
    logic [SLOT_W-1:0] set_slot;
    logic [SLOT_W-1:0] clr_slot;
    set_row = slot_tok[TV_SET_ROW+:ROW_W];
    clr_row = slot_tok[TV_CLR_ROW+:ROW_W];
    set_slot = slot_tok[TV_SET_SLOT+:SLOT_W];
    clr_slot = slot_tok[TV_CLR_SLOT+:SLOT_W];
    valid_next = valid_q;
    if (kind == KIND_VALID) begin
      for (int row = 0; row < ROWS; row++) begin
        if (slot_tok[TV_CLR_EN] && ((clr_row == ROW_W'(row)) ||
                                    (slot_tok[TV_CLR_WIDE] && ((clr_row >> 1) == ROW_W'(row >> 1))))) begin
          valid_next[row*SLOTS+int'(clr_slot)] = 1'b0;
        end
      end
      for (int row = 0; row < ROWS; row++) begin
        if (slot_tok[TV_SET_EN] && ((set_row == ROW_W'(row)) ||
                                    (slot_tok[TV_SET_WIDE] && ((set_row >> 1) == ROW_W'(row >> 1))))) begin
          valid_next[row*SLOTS+int'(set_slot)] = 1'b1;
        end
      end
    end
  end

  // slots written by a column token
  always_comb begin
    logic [SLOT_W-1:0] col_slot;
    col_slot   = slot_tok[TC_SLOT+:SLOT_W];
    col_target = '0;
    if (kind == KIND_COL || kind == KIND_COLRV) begin
      for (int row = 0; row < ROWS; row++) begin
        if ((slot_tok[TC_PAIR+:PAIR_W] == PAIR_W'(row >> 1)) && slot_tok[TC_ROWEN+(row%2)]) begin
          col_target[row*SLOTS+int'(col_slot)] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= valid_next;
    end
  end

  always_ff @(posedge clk) begin
    if (kind == KIND_ACT) rid_q[act_pos] <= act_rid;
  end

  // A lookup sees each slot either invalid or holding a complete rule, so
  // key bits are written only into invalid slots, and an action word of a
  // valid slot is rewritten only for the same rule.
  column_write_invalid :
  assert property (@(posedge clk) disable iff (!rst_n) (col_target & valid_q) == '0)
  else acl_chk_pkg::fail($sformatf("%m"), "column write into a valid slot");

  // The rule ID check is registered, because the same edge writes the
  // rule ID it compares against.
  logic act_other_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) act_other_q <= 1'b0;
    else act_other_q <= (kind == KIND_ACT) && valid_q[act_pos] && (act_rid != rid_q[act_pos]);
  end

  action_write_same_rule :
  assert property (@(posedge clk) disable iff (!rst_n) !act_other_q)
  else acl_chk_pkg::fail($sformatf("%m"), "action write changes the rule of a valid slot");

  // ==========================================================================
  // Update time
  // ==========================================================================

  // A command is timed when no earlier command is outstanding at its first
  // beat. A rebuild that opens meanwhile may delay it by a rebuild time, so
  // such a command is not timed.
  logic cmd_mid_q;
  logic cpl_mid_q;
  logic [COUNT_W-1:0] outstanding_q;
  logic timed_q;
  logic [COUNT_W-1:0] elapsed_q;
  logic cmd_first;
  logic cpl_first;

  assign cmd_first = cmd_tvalid && cmd_tready && !cmd_mid_q;
  assign cpl_first = cpl_tvalid && !cpl_mid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_mid_q     <= 1'b0;
      cpl_mid_q     <= 1'b0;
      outstanding_q <= '0;
      timed_q       <= 1'b0;
      elapsed_q     <= '0;
    end else begin
      if (cmd_tvalid && cmd_tready) cmd_mid_q <= !cmd_tlast;
      if (cpl_tvalid && cpl_tready) cpl_mid_q <= !cpl_tlast;
      outstanding_q <= outstanding_q + COUNT_W'(cmd_first) - COUNT_W'(cpl_first);

      if (cpl_first || repair_open) begin
        timed_q <= 1'b0;
      end else if (cmd_first && (outstanding_q == '0)) begin
        timed_q <= 1'b1;
      end
      if (cmd_first && (outstanding_q == '0)) begin
        elapsed_q <= COUNT_W'(1);
      end else if (elapsed_q != '1) begin
        elapsed_q <= elapsed_q + 1'b1;
      end
    end
  end

  // The limit holds under the load that the datasheet states, so only the
  // tests that offer that load turn the check on.
  bit limit_on;

  initial limit_on = $test$plusargs("update_limit");

  update_in_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !limit_on || !timed_q || (elapsed_q <= COUNT_W'(LIMIT)))
  else acl_chk_pkg::fail($sformatf("%m"), $sformatf("update not complete after %0d cycles", LIMIT));

endmodule

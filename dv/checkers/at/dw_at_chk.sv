// ============================================================================
// dw_at_chk.sv: action table slot rules and result format checks
// ============================================================================

module dw_at_chk (
    clk,
    rst_n,
    pr_out_hit,
    pr_out_side,
    at_init_done,
    at_res_valid,
    at_res_data,
    at_err_valid,
    at_err_ded,
    at_err_bit
);

  `include "dw_acl_defs.vh"

  localparam int AT_LATENCY = 3;
  localparam int RES_USED_W = RS_LEN_LSB + LEN_W;

  input logic clk;
  input logic rst_n;
  input logic pr_out_hit;
  input logic [SIDE_W-1:0] pr_out_side;
  input logic at_init_done;
  input logic at_res_valid;
  input logic [RS_DATA_W-1:0] at_res_data;
  input logic at_err_valid;
  input logic at_err_ded;
  input logic [WB_BIT_W-1:0] at_err_bit;

  logic [TOK_KIND_W-1:0] chk_kind;
  logic chk_needs_bubble;
  logic [1:0] chk_age_q;
  logic chk_primed;

  assign chk_kind = pr_out_side[SD_LTOK+:TOK_KIND_W];
  assign chk_needs_bubble = (chk_kind == TK_ASCRUB) ||
      (chk_kind == TK_INJ && pr_out_side[SD_LTOK+TI_TABLE+:ERR_TABLE_W] == ET_ACTION);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) chk_age_q <= '0;
    else if (chk_age_q != 2'd3) chk_age_q <= chk_age_q + 2'd1;
  end

  assign chk_primed = (chk_age_q == 2'd3);

  // Slot rules at the input
  a_bubble_tokens :
  assert property (@(posedge clk) disable iff (!rst_n) chk_needs_bubble |-> !pr_out_side[SD_LK])
  else $error("action scrub or injection beside a lookup");

  a_quiet_in_init :
  assert property (@(posedge clk) disable iff (!rst_n)
      !at_init_done |-> !pr_out_side[SD_LK] && chk_kind == TK_NONE)
  else $error("lookup or late token before action table init");

  a_init_stays_done :
  assert property (@(posedge clk) disable iff (!rst_n) at_init_done |=> at_init_done)
  else $error("action table init done dropped");

  // Fixed latency
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) chk_primed |-> at_res_valid == $past(
      pr_out_side[SD_LK], AT_LATENCY
  ))
  else $error("result valid is not the lookup flag delayed by %0d cycles", AT_LATENCY);

  // Result format
  a_one_kind :
  assert property (@(posedge clk) disable iff (!rst_n) at_res_valid |-> $onehot(
      {at_res_data[RS_HIT], at_res_data[RS_MISS], at_res_data[RS_FAILSAFE]}
  ))
  else $error("result is not exactly one of hit, miss and fail-safe");

  a_error_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
      at_res_valid |-> at_res_data[RS_ERROR] == at_res_data[RS_FAILSAFE])
  else $error("result error flag differs from fail-safe");

  a_rid_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      at_res_valid && !at_res_data[RS_HIT] |-> at_res_data[RS_RID_LSB+:RS_RID_W] == '0)
  else $error("rule ID set on a result that is not a hit");

  a_reserved_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      at_res_valid |-> at_res_data[RS_DATA_W-1:RES_USED_W] == '0)
  else $error("reserved result bits set");

  // Error events come from hit and scrub reads only, beside the result
  a_err_read :
  assert property (@(posedge clk) disable iff (!rst_n) chk_primed && at_err_valid |-> $past(
      (pr_out_side[SD_LK] && pr_out_hit) || chk_kind == TK_ASCRUB, AT_LATENCY
  ))
  else $error("action table error event with no read %0d cycles before", AT_LATENCY);

  a_err_bit :
  assert property (@(posedge clk) disable iff (!rst_n)
      at_err_valid && !at_err_ded |-> at_err_bit < AT_CW_W)
  else $error("corrected bit %0d past the code word", at_err_bit);

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {at_init_done, at_res_valid, at_err_valid}
  ) && (at_res_valid -> !$isunknown(
      at_res_data
  )))
  else $error("action table outputs unknown");

endmodule

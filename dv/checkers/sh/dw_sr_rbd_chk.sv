// ============================================================================
// dw_sr_rbd_chk.sv: rebuild lock, flag and token checks
// ============================================================================

module dw_sr_rbd_chk (
    clk,
    rst_n,
    rb_tok_valid,
    rb_tok_ready,
    rb_tok_data,
    rb_rep_data,
    sr_lock_req,
    ue_lock_ack,
    rb_sh_rd_req,
    sh_rb_rd_gnt
);

  `include "dw_acl_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic rb_tok_valid;
  input logic rb_tok_ready;
  input logic [TOK_W-1:0] rb_tok_data;
  input logic [ARR_CW_W-1:0] rb_rep_data;
  input logic [ROWS-1:0] sr_lock_req;
  input logic [ROWS-1:0] ue_lock_ack;
  input logic [SH_PBANKS-1:0] rb_sh_rd_req;
  input logic [SH_PBANKS-1:0] sh_rb_rd_gnt;

  localparam int REASONS = 1 << FLAG_REASON_W;

  // A repair token reaches stage j of the array this many cycles plus j
  // after it is taken, and the stage reads the word one cycle later
  localparam int REP_REACH = TOK_ENTRY_CYCLES + 2;

  logic [TOK_KIND_W-1:0] kind;
  logic [ROW_W-1:0] tok_row;
  logic handshake;
  logic row_locked;
  logic [ROWS*REASONS-1:0] flags_q;
  logic [FLAG_REASON_W-1:0] reason;
  int hold_q;

  assign kind = rb_tok_data[TOK_KIND_W-1:0];
  assign handshake = rb_tok_valid & rb_tok_ready;
  assign reason = rb_tok_data[TF_REASON+:FLAG_REASON_W];

  always_comb begin
    case (kind)
      TK_REPAIR: tok_row = rb_tok_data[TR_ROW+:ROW_W];
      TK_VREPAIR: tok_row = rb_tok_data[TVR_ROW+:ROW_W];
      TK_ACT: tok_row = rb_tok_data[TA_POS+SLOT_W+:ROW_W];
      default: tok_row = rb_tok_data[TF_ROW+:ROW_W];
    endcase
    row_locked = sr_lock_req[tok_row] & ue_lock_ack[tok_row];
  end

  // Reasons as the flag tokens leave
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) flags_q <= '0;
    else if (handshake && kind == TK_FLAG) flags_q[{tok_row, reason}] <= rb_tok_data[TF_SET];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) hold_q <= 0;
    else if (handshake && kind == TK_REPAIR)
      hold_q <= REP_REACH + int'(rb_tok_data[TR_STAGE+:STAGE_W]);
    else if (hold_q > 0) hold_q <= hold_q - 1;
  end

  a_tok_locked :
  assert property (@(posedge clk) disable iff (!rst_n)
      rb_tok_valid && (kind == TK_REPAIR || kind == TK_VREPAIR || kind == TK_ACT) |-> row_locked)
  else $error("rebuild token for a row the engine has not released");

  a_repair_flagged :
  assert property (@(posedge clk) disable iff (!rst_n)
      handshake && (kind == TK_REPAIR || kind == TK_VREPAIR) |->
      flags_q[tok_row*REASONS+:REASONS] != '0)
  else $error("repair of a row whose flag is not set");

  a_reason_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      handshake && kind == TK_FLAG |-> flags_q[{tok_row, reason}] != rb_tok_data[TF_SET])
  else $error("row flag reason set or cleared twice");

  // Reasons 0 to 3 belong to the rebuild places, 4 to a waiting error and 5
  // to a lost record
  a_reason_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      rb_tok_valid && kind == TK_FLAG |-> reason <= 3'd5)
  else $error("row flag token with an unknown reason");

  a_tok_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rb_tok_valid && !rb_tok_ready |=> rb_tok_valid && $stable(
      rb_tok_data
  ))
  else $error("rebuild token changed before it was taken");

  a_rep_stable :
  assert property (@(posedge clk) disable iff (!rst_n) hold_q > 0 |-> $stable(rb_rep_data))
  else $error("repair word changed while its token is in the array");

  a_grant_asked :
  assert property (@(posedge clk) disable iff (!rst_n) (sh_rb_rd_gnt & ~rb_sh_rd_req) == '0)
  else $error("shadow read granted without a request");

  for (genvar row = 0; row < ROWS; row++) begin : g_row
    a_req_fresh :
    assert property (@(posedge clk) disable iff (!rst_n) $rose(
        sr_lock_req[row]
    ) |-> !ue_lock_ack[row])
    else $error("lock requested again before the old acknowledge fell");
  end

endmodule

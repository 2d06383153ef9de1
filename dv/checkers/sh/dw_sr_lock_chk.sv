// ============================================================================
// dw_sr_lock_chk.sv: engine tokens stay out of rows under rebuild
// ============================================================================

module dw_sr_lock_chk (
    clk,
    rst_n,
    ue_tok_valid,
    ue_tok_ready,
    ue_tok_data,
    sr_lock_req,
    ue_lock_ack
);

  `include "dw_acl_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic ue_tok_valid;
  input logic ue_tok_ready;
  input logic [TOK_W-1:0] ue_tok_data;
  input logic [ROWS-1:0] sr_lock_req;
  input logic [ROWS-1:0] ue_lock_ack;

  logic [TOK_KIND_W-1:0] kind;
  logic [ROWS-1:0] rows_hit;
  logic [ROWS-1:0] locked;

  assign kind   = ue_tok_data[TOK_KIND_W-1:0];
  assign locked = sr_lock_req & ue_lock_ack;

  // Rows written by an engine token
  always_comb begin
    rows_hit = '0;
    case (kind)
      TK_COL, TK_COLRV: begin
        for (int odd = 0; odd < 2; odd++) begin
          if (ue_tok_data[TC_ROWEN+odd]) rows_hit[2*ue_tok_data[TC_PAIR+:PAIR_W]+odd] = 1'b1;
        end
      end
      TK_VALID: begin
        if (ue_tok_data[TV_SET_EN]) begin
          rows_hit[ue_tok_data[TV_SET_ROW+:ROW_W]] = 1'b1;
          if (ue_tok_data[TV_SET_WIDE]) rows_hit[ue_tok_data[TV_SET_ROW+:ROW_W]^1] = 1'b1;
        end
        if (ue_tok_data[TV_CLR_EN]) begin
          rows_hit[ue_tok_data[TV_CLR_ROW+:ROW_W]] = 1'b1;
          if (ue_tok_data[TV_CLR_WIDE]) rows_hit[ue_tok_data[TV_CLR_ROW+:ROW_W]^1] = 1'b1;
        end
      end
      TK_ACT:  rows_hit[ue_tok_data[TA_POS+SLOT_W+:ROW_W]] = 1'b1;
      default: rows_hit = '0;
    endcase
  end

  a_no_token_in_locked_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      ue_tok_valid && ue_tok_ready |-> (rows_hit & locked) == '0)
  else $error("update engine token for a row the rebuild engine holds");

endmodule

// ============================================================================
// dw_ue_move_chk.sv: copy before validate on every slot
// ============================================================================

module dw_ue_move_chk #(
    parameter int TokW = 64
) (
    input logic            clk,
    input logic            rst_n,
    input logic            ue_tok_valid,
    input logic            ue_tok_ready,
    input logic [TokW-1:0] ue_tok_data
);

  `include "dw_acl_defs.vh"

  // A slot may be set valid only after an action write to its position and a
  // write of every word in each of its rows since it was last cleared. A
  // column write covers every word of its rows, and a read-verified write
  // covers one. An insert, the new copy of a modify and the target of a move
  // all follow this rule, so a valid set never exposes half-written contents.
  logic [POSITIONS-1:0] act_done_q;
  logic [POSITIONS-1:0][WORDS-1:0] words_done_q;

  wire tok_hs = ue_tok_valid && ue_tok_ready;
  wire [TOK_KIND_W-1:0] tok_kind = ue_tok_data[TOK_KIND_W-1:0];

  function automatic logic slot_ready(input logic [POSITIONS-1:0] act,
                                      input logic [POSITIONS-1:0][WORDS-1:0] words,
                                      input logic [TOK_W-1:0] tok);
    int   row = int'(tok[TV_SET_ROW+:ROW_W]);
    int   slot = int'(tok[TV_SET_SLOT+:SLOT_W]);
    logic ready = act[row*SLOTS+slot] && (&words[row*SLOTS+slot]);
    if (tok[TV_SET_WIDE]) ready = ready && (&words[(row+1)*SLOTS+slot]);
    return ready;
  endfunction

  // --------------------------------------------------------------------------
  // Writes since the last clear
  // --------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_done_q   <= '0;
      words_done_q <= '0;
    end else if (tok_hs) begin
      case (tok_kind)
        TK_ACT: act_done_q[int'(ue_tok_data[TA_POS+:POS_W])] <= 1'b1;

        TK_COL: begin
          for (int q = 0; q < 2; q++) begin
            if (ue_tok_data[TC_ROWEN+q])
              words_done_q[(2*int'(ue_tok_data[TC_PAIR+:PAIR_W])+q)*SLOTS+
                           int'(ue_tok_data[TC_SLOT+:SLOT_W])] <= '1;
          end
        end

        TK_COLRV: begin
          for (int q = 0; q < 2; q++) begin
            if (ue_tok_data[TC_ROWEN+q])
              words_done_q[(2*int'(ue_tok_data[TC_PAIR+:PAIR_W])+q)*SLOTS+
                           int'(ue_tok_data[TC_SLOT+:SLOT_W])][int'(ue_tok_data[TC_WORD+:WORD_W])]
                  <= 1'b1;
          end
        end

        TK_VALID: begin
          if (ue_tok_data[TV_CLR_EN]) begin
            act_done_q[int'(ue_tok_data[TV_CLR_ROW+:ROW_W])*SLOTS+
                       int'(ue_tok_data[TV_CLR_SLOT+:SLOT_W])] <= 1'b0;
            words_done_q[int'(ue_tok_data[TV_CLR_ROW+:ROW_W])*SLOTS+
                         int'(ue_tok_data[TV_CLR_SLOT+:SLOT_W])] <= '0;
            if (ue_tok_data[TV_CLR_WIDE])
              words_done_q[(int'(ue_tok_data[TV_CLR_ROW+:ROW_W])+1)*SLOTS+
                           int'(ue_tok_data[TV_CLR_SLOT+:SLOT_W])] <= '0;
          end
        end

        default: ;
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Valid set after the copy
  // --------------------------------------------------------------------------

  a_set_after_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
      tok_hs && tok_kind == TK_VALID && ue_tok_data[TV_SET_EN] |-> slot_ready(
      act_done_q, words_done_q, ue_tok_data
  ))
  else $error("valid set of a slot whose action or columns were not written");

endmodule

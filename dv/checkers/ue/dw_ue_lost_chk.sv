// ============================================================================
// dw_ue_lost_chk.sv: lost record rewrite checks
// ============================================================================

module dw_ue_lost_chk #(
    parameter int Rows  = 16,
    parameter int TokW  = 64,
    parameter int AddrW = 8,
    parameter int SlotW = 8,
    parameter int RowW  = 4,
    parameter int MetaW = 64
) (
    input logic               clk,
    input logic               rst_n,
    input logic               ue_tok_valid,
    input logic               ue_tok_ready,
    input logic [   TokW-1:0] ue_tok_data,
    input logic [   Rows-1:0] ue_lock_ack,
    input logic [        1:0] ue_sh_rec_en,
    input logic [        1:0] ue_sh_rec_key_we,
    input logic [        1:0] ue_sh_rec_meta_we,
    input logic [  AddrW-1:0] ue_sh_rec_addr,
    input logic [2*MetaW-1:0] ue_sh_rec_meta,
    input logic               ue_lost_fixed_valid,
    input logic [   RowW-1:0] ue_lost_fixed_row
);

  `include "dw_acl_defs.vh"

  wire tok_hs = ue_tok_valid && ue_tok_ready;
  wire colrv = ue_tok_data[TOK_KIND_W-1:0] == TK_COLRV;
  wire [1:0] rowen = ue_tok_data[TC_ROWEN+:2];
  wire [Rows-1:0] fixed_row = ue_lost_fixed_valid ? Rows'(1) << ue_lost_fixed_row : '0;

  function automatic logic [Rows-1:0] colrv_rows(input logic [TOK_W-1:0] tok);
    logic [Rows-1:0] rows = '0;
    int pair = int'(tok[TC_PAIR+:PAIR_W]);
    for (int b = 0; b < 2; b++) if (tok[TC_ROWEN+b]) rows[2*pair+b] = 1'b1;
    return rows;
  endfunction

  // A read-verified write that follows an action write to its own position
  // fills a slot of unknown contents, and any other one clears a lost slot
  logic fill_q;
  logic [POS_W-1:0] fill_pos_q;
  wire [POS_W-1:0] colrv_pos = {
    ue_tok_data[TC_PAIR+:PAIR_W], rowen == 2'b10, ue_tok_data[TC_SLOT+:SLOT_W]
  };
  wire fill = fill_q && colrv_pos == fill_pos_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q <= 1'b0;
      fill_pos_q <= '0;
    end else if (tok_hs && ue_tok_data[TOK_KIND_W-1:0] == TK_ACT) begin
      fill_q <= 1'b1;
      fill_pos_q <= ue_tok_data[TA_POS+:POS_W];
    end else if (tok_hs && ue_tok_data[TOK_KIND_W-1:0] == TK_VALID) begin
      fill_q <= 1'b0;
    end
  end

  wire [Rows-1:0] colrv_hits = (tok_hs && colrv && !fill) ? colrv_rows(ue_tok_data) : '0;

  // ==========================================================================
  // Rewrite progress per row
  // ==========================================================================

  // Words cleared and empty records written since the row's last report
  logic [WORDS-1:0] words_q[Rows];
  logic [Rows-1:0] empty_q;
  logic [Rows-1:0] empty_rows;

  always_comb begin
    empty_rows = '0;
    for (int b = 0; b < 2; b++) begin
      if (ue_sh_rec_en[b] && ue_sh_rec_key_we[b] && ue_sh_rec_meta_we[b] &&
          ue_sh_rec_meta[b*SH_META_W+SH_STATE_LSB+:SH_STATE_W] == SH_EMPTY)
        empty_rows[2*(int'(ue_sh_rec_addr)>>SlotW)+b] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      empty_q <= '0;
      for (int r = 0; r < Rows; r++) words_q[r] <= '0;
    end else begin
      empty_q <= (empty_q | empty_rows) & ~fixed_row;
      for (int r = 0; r < Rows; r++) begin
        if (fixed_row[r]) words_q[r] <= '0;
        else if (colrv_hits[r]) words_q[r][int'(ue_tok_data[TC_WORD+:WORD_W])] <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  a_fixed_words :
  assert property (@(posedge clk) disable iff (!rst_n)
      ue_lost_fixed_valid |-> words_q[ue_lost_fixed_row] == '1)
  else $error("row %0d reported rewritten before every word was cleared", ue_lost_fixed_row);

  a_fixed_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      ue_lost_fixed_valid |-> empty_q[ue_lost_fixed_row])
  else $error("row %0d reported rewritten before its record was written", ue_lost_fixed_row);

  a_fixed_drained :
  assert property (@(posedge clk) disable iff (!rst_n) ue_lost_fixed_valid |-> !ue_tok_valid)
  else $error("rewrite reported with an engine token still waiting");

  a_colrv_clears :
  assert property (@(posedge clk) disable iff (!rst_n)
      tok_hs && colrv && !fill |-> ue_tok_data[TC_NEW0+:STAGES] == '0 &&
      ue_tok_data[TC_NEW1+:STAGES] == '0 && rowen != 2'b00)
  else $error("read-verified column write that does not clear its slot");

  a_fill_rows :
  assert property (@(posedge clk) disable iff (!rst_n)
      tok_hs && colrv && fill |-> (rowen[0] || ue_tok_data[TC_NEW0+:STAGES] == '0) &&
      (rowen[1] || ue_tok_data[TC_NEW1+:STAGES] == '0))
  else $error("read-verified fill that writes a row it does not enable");

  c_fill :
  cover property (@(posedge clk) disable iff (!rst_n) tok_hs && colrv && fill);

  a_colrv_unlocked :
  assert property (@(posedge clk) disable iff (!rst_n) (colrv_hits & ue_lock_ack) == '0)
  else $error("read-verified column write to a row whose lock is granted");

  c_fixed :
  cover property (@(posedge clk) disable iff (!rst_n) ue_lost_fixed_valid);

endmodule

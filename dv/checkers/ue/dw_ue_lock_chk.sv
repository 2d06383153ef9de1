// ============================================================================
// dw_ue_lock_chk.sv: rebuild lock, restoration and predecessor checks
// ============================================================================

module dw_ue_lock_chk #(
    parameter int Rows  = 16,
    parameter int TokW  = 64,
    parameter int CmdW  = 256,
    parameter int AddrW = 8,
    parameter int SlotW = 8
) (
    input logic             clk,
    input logic             rst_n,
    input logic [ Rows-1:0] sr_lock_req,
    input logic [ Rows-1:0] ue_lock_ack,
    input logic             ue_cpl_restore,
    input logic             ue_tok_valid,
    input logic             ue_tok_ready,
    input logic [ TokW-1:0] ue_tok_data,
    input logic [      1:0] ue_sh_rec_en,
    input logic [      1:0] ue_sh_rec_key_we,
    input logic [      1:0] ue_sh_rec_meta_we,
    input logic [AddrW-1:0] ue_sh_rec_addr,
    input logic             m_cpl_tvalid,
    input logic             m_cpl_tready,
    input logic [ CmdW-1:0] m_cpl_tdata,
    input logic             m_cpl_tlast
);

  `include "dw_acl_defs.vh"

  wire tok_hs = ue_tok_valid && ue_tok_ready;
  wire [TOK_KIND_W-1:0] tok_kind = ue_tok_data[TOK_KIND_W-1:0];

  // Rows a token writes
  function automatic logic [Rows-1:0] tok_rows(input logic [TOK_W-1:0] tok);
    logic [Rows-1:0] rows = '0;
    int pair;
    case (tok[TOK_KIND_W-1:0])
      TK_ACT:  rows[int'(tok[TA_POS+:POS_W])/SLOTS] = 1'b1;
      TK_COL, TK_COLRV: begin
        pair = int'(tok[TC_PAIR+:PAIR_W]);
        if (tok[TC_ROWEN]) rows[2*pair] = 1'b1;
        if (tok[TC_ROWEN+1]) rows[2*pair+1] = 1'b1;
      end
      TK_VALID: begin
        if (tok[TV_SET_EN]) begin
          rows[int'(tok[TV_SET_ROW+:ROW_W])] = 1'b1;
          if (tok[TV_SET_WIDE]) rows[int'(tok[TV_SET_ROW+:ROW_W])+1] = 1'b1;
        end
        if (tok[TV_CLR_EN]) begin
          rows[int'(tok[TV_CLR_ROW+:ROW_W])] = 1'b1;
          if (tok[TV_CLR_WIDE]) rows[int'(tok[TV_CLR_ROW+:ROW_W])+1] = 1'b1;
        end
      end
      default: ;
    endcase
    return rows;
  endfunction

  // Rows a shadow record write touches, one per written bank
  function automatic logic [Rows-1:0] rec_rows(input logic [1:0] banks,
                                               input logic [AddrW-1:0] addr);
    logic [Rows-1:0] rows = '0;
    int pair = int'(addr) >> SlotW;
    for (int b = 0; b < 2; b++) if (banks[b]) rows[2*pair+b] = 1'b1;
    return rows;
  endfunction

  // --------------------------------------------------------------------------
  // Rebuild lock
  // --------------------------------------------------------------------------

  a_ack_after_req :
  assert property (@(posedge clk) disable iff (!rst_n) (ue_lock_ack & ~$past(sr_lock_req)) == '0)
  else $error("lock granted to a row that did not request it");

  a_ack_held :
  assert property (@(posedge clk) disable iff (!rst_n) ($past(
      ue_lock_ack
  ) & $past(
      sr_lock_req
  ) & ~ue_lock_ack) == '0)
  else $error("lock dropped while its request was still raised");

  a_no_token_locked :
  assert property (@(posedge clk) disable iff (!rst_n) tok_hs |-> (tok_rows(
      ue_tok_data
  ) & ue_lock_ack) == '0)
  else $error("token to a row whose lock is granted");

  a_no_shadow_write_locked :
  assert property (@(posedge clk) disable iff (!rst_n) (rec_rows(
      ue_sh_rec_en & (ue_sh_rec_key_we | ue_sh_rec_meta_we), ue_sh_rec_addr
  ) & ue_lock_ack) == '0)
  else $error("shadow record write to a row whose lock is granted");

  // --------------------------------------------------------------------------
  // Restoration moves
  // --------------------------------------------------------------------------

  a_restore_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) ue_cpl_restore |=> !ue_cpl_restore)
  else $error("restoration event longer than one cycle");

  // --------------------------------------------------------------------------
  // Predecessor field
  // --------------------------------------------------------------------------

  logic cpl_first_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cpl_first_q <= 1'b1;
    else if (m_cpl_tvalid && m_cpl_tready) cpl_first_q <= m_cpl_tlast;
  end

  a_pred_only_placed :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_cpl_tvalid && cpl_first_q && m_cpl_tdata[CPL_PRED_VALID] |->
      m_cpl_tdata[CPL_STATUS_LSB+:8] == ST_OK &&
      (m_cpl_tdata[CPL_OP_LSB+:8] == OP_INSERT ||
       m_cpl_tdata[CPL_OP_LSB+:8] == OP_MODIFY))
  else $error("PREDV set on a completion that placed no rule");

  a_pred_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_cpl_tvalid && cpl_first_q && !m_cpl_tdata[CPL_PRED_VALID] |->
      m_cpl_tdata[CPL_PRED_LSB+:CPL_PRED_W] == '0)
  else $error("PRED not zero with PREDV clear");

  a_pred_not_self :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_cpl_tvalid && cpl_first_q && m_cpl_tdata[CPL_PRED_VALID] |->
      m_cpl_tdata[CPL_PRED_LSB+:CPL_PRED_W] != m_cpl_tdata[CPL_RID_LSB+:CPL_PRED_W])
  else $error("PRED names the placed rule itself");

endmodule

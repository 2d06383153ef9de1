// ============================================================================
// dw_ue_stream_chk.sv: update engine stream and token checks
// ============================================================================

module dw_ue_stream_chk #(
    parameter int CmdW = 256,
    parameter int TokW = 64
) (
    input logic            clk,
    input logic            rst_n,
    input logic            acl_init_done,
    input logic            s_cmd_tvalid,
    input logic            s_cmd_tready,
    input logic [CmdW-1:0] s_cmd_tdata,
    input logic            s_cmd_tlast,
    input logic            m_cpl_tvalid,
    input logic            m_cpl_tready,
    input logic [CmdW-1:0] m_cpl_tdata,
    input logic            m_cpl_tlast,
    input logic            ue_tok_valid,
    input logic            ue_tok_ready,
    input logic [TokW-1:0] ue_tok_data
);

  `include "dw_acl_defs.vh"

  localparam int CountW = 32;

  logic cmd_stall_q;
  logic cpl_stall_q;
  logic tok_stall_q;
  logic [CMD_DATA_W-1:0] cmd_data_q;
  logic cmd_last_q;
  logic [CMD_DATA_W-1:0] cpl_data_q;
  logic cpl_last_q;
  logic [TOK_W-1:0] tok_data_q;
  logic [CountW-1:0] cmd_count_q;
  logic [CountW-1:0] cpl_count_q;
  logic [POSITIONS-1:0] valid_q;

  wire cmd_done = s_cmd_tvalid && s_cmd_tready && s_cmd_tlast;
  wire cpl_done = m_cpl_tvalid && m_cpl_tready && m_cpl_tlast;
  wire tok_hs = ue_tok_valid && ue_tok_ready;
  wire [TOK_KIND_W-1:0] tok_kind = ue_tok_data[TOK_KIND_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_stall_q <= 1'b0;
      cpl_stall_q <= 1'b0;
      tok_stall_q <= 1'b0;
      cmd_count_q <= '0;
      cpl_count_q <= '0;
    end else begin
      cmd_stall_q <= s_cmd_tvalid && !s_cmd_tready;
      cpl_stall_q <= m_cpl_tvalid && !m_cpl_tready;
      tok_stall_q <= ue_tok_valid && !ue_tok_ready;
      cmd_count_q <= cmd_count_q + CountW'(cmd_done);
      cpl_count_q <= cpl_count_q + CountW'(cpl_done);
    end
  end

  always_ff @(posedge clk) begin
    cmd_data_q <= s_cmd_tdata;
    cmd_last_q <= s_cmd_tlast;
    cpl_data_q <= m_cpl_tdata;
    cpl_last_q <= m_cpl_tlast;
    tok_data_q <= ue_tok_data;
  end

  // --------------------------------------------------------------------------
  // AXI4-Stream stability
  // --------------------------------------------------------------------------

  // A two-state simulator gives no falling edge to a reset net that starts
  // low, so flops take their reset at the first clock edge, which is not
  // checked
  bit chk_edge_seen = 1'b0;
  always @(posedge clk) chk_edge_seen <= 1'b1;

  a_cmd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_stall_q |-> s_cmd_tvalid && s_cmd_tdata == cmd_data_q && s_cmd_tlast == cmd_last_q)
  else $error("command beat dropped or changed while stalled");

  a_cpl_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_stall_q |-> m_cpl_tvalid && m_cpl_tdata == cpl_data_q && m_cpl_tlast == cpl_last_q)
  else $error("completion beat dropped or changed while stalled");

  a_tok_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      tok_stall_q |-> ue_tok_valid && ue_tok_data == tok_data_q)
  else $error("token dropped or changed while stalled");

  a_cmd_init :
  assert property (@(posedge clk) disable iff (!rst_n) !acl_init_done |-> !s_cmd_tready)
  else $error("command accepted before init done");

  a_reset_quiet :
  assert property (@(posedge clk) chk_edge_seen && !rst_n |-> !s_cmd_tready && !m_cpl_tvalid && !ue_tok_valid)
  else $error("update engine handshake active in reset");

  // --------------------------------------------------------------------------
  // One completion per command
  // --------------------------------------------------------------------------

  a_cpl_per_cmd :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_done |-> cpl_count_q < cmd_count_q)
  else $error("completion without a command");

  // --------------------------------------------------------------------------
  // Writes never touch a valid slot
  // --------------------------------------------------------------------------

  // Valid bits as the tokens leave them; a column write or valid set aimed at a
  // slot that is still valid would change a live rule.
  function automatic logic [POSITIONS-1:0] valid_after(input logic [POSITIONS-1:0] bits,
                                                       input logic [TOK_W-1:0] tok);
    logic [POSITIONS-1:0] next = bits;
    int row;
    int slot;
    if (tok[TOK_KIND_W-1:0] == TK_VALID) begin
      if (tok[TV_CLR_EN]) begin
        row = int'(tok[TV_CLR_ROW+:ROW_W]);
        slot = int'(tok[TV_CLR_SLOT+:SLOT_W]);
        next[row*SLOTS+slot] = 1'b0;
        if (tok[TV_CLR_WIDE]) next[(row+1)*SLOTS+slot] = 1'b0;
      end
      if (tok[TV_SET_EN]) begin
        row = int'(tok[TV_SET_ROW+:ROW_W]);
        slot = int'(tok[TV_SET_SLOT+:SLOT_W]);
        next[row*SLOTS+slot] = 1'b1;
        if (tok[TV_SET_WIDE]) next[(row+1)*SLOTS+slot] = 1'b1;
      end
    end
    return next;
  endfunction

  function automatic logic col_hits_valid(input logic [POSITIONS-1:0] bits,
                                          input logic [TOK_W-1:0] tok);
    int   pair = int'(tok[TC_PAIR+:PAIR_W]);
    int   slot = int'(tok[TC_SLOT+:SLOT_W]);
    logic hit = 1'b0;
    if (tok[TC_ROWEN] && bits[(2*pair)*SLOTS+slot]) hit = 1'b1;
    if (tok[TC_ROWEN+1] && bits[(2*pair+1)*SLOTS+slot]) hit = 1'b1;
    return hit;
  endfunction

  function automatic logic set_hits_valid(input logic [POSITIONS-1:0] bits,
                                          input logic [TOK_W-1:0] tok);
    int   row = int'(tok[TV_SET_ROW+:ROW_W]);
    int   slot = int'(tok[TV_SET_SLOT+:SLOT_W]);
    logic hit = 1'b0;
    if (tok[TV_SET_EN] && bits[row*SLOTS+slot]) hit = 1'b1;
    if (tok[TV_SET_EN] && tok[TV_SET_WIDE] && bits[(row+1)*SLOTS+slot]) hit = 1'b1;
    return hit;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_q <= '0;
    else if (tok_hs) valid_q <= valid_after(valid_q, ue_tok_data);
  end

  a_col_not_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      tok_hs && tok_kind == TK_COL |-> !col_hits_valid(
      valid_q, ue_tok_data
  ))
  else $error("column write to a valid slot");

  a_set_not_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      tok_hs && tok_kind == TK_VALID |-> !set_hits_valid(
      valid_q, ue_tok_data
  ))
  else $error("valid set of a slot that is already valid");

  // --------------------------------------------------------------------------
  // Old strides of a column write
  // --------------------------------------------------------------------------

  // Words of each slot that hold a set bit in some stage, as the tokens
  // leave them. A column write must give the old stride that set exactly
  // these words, or an old-live bit of zero when none is set, because the
  // stage flips the check bits of every word the two strides differ in.
  logic [POSITIONS-1:0][WORDS-1:0] words_set_q;

  function automatic logic [WORDS-1:0] stride_words(input logic [TOK_W-1:0] tok, input int row,
                                                    input int offset, input int mask_offset);
    logic [WORDS-1:0] words = '0;
    for (int j = 0; j < STAGES; j++) begin
      int field = TC_STR + (row * STAGES + j) * TC_STR_W;
      for (int w = 0; w < WORDS; w++)
      if (((STRIDE'(w) ^ tok[field+offset+:STRIDE]) & tok[field+mask_offset+:STRIDE]) == '0)
        words[w] = 1'b1;
    end
    return words;
  endfunction

  function automatic logic old_matches(input logic [TOK_W-1:0] tok);
    int   pair = int'(tok[TC_PAIR+:PAIR_W]);
    int   slot = int'(tok[TC_SLOT+:SLOT_W]);
    logic ok = 1'b1;
    for (int q = 0; q < 2; q++) begin
      if (tok[TC_ROWEN+q]) begin
        logic [WORDS-1:0] want = words_set_q[(2*pair+q)*SLOTS+slot];
        if (!tok[TC_OLIVE+q] && want != '0) ok = 1'b0;
        if (tok[TC_OLIVE+q] && stride_words(tok, q, TC_STR_OV, TC_STR_OM) != want) ok = 1'b0;
      end
    end
    return ok;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) words_set_q <= '0;
    else if (tok_hs && (tok_kind == TK_COL || tok_kind == TK_COLRV)) begin
      for (int q = 0; q < 2; q++) begin
        if (ue_tok_data[TC_ROWEN+q]) begin
          int pos;
          pos = (2 * int'(ue_tok_data[TC_PAIR+:PAIR_W]) + q) * SLOTS +
              int'(ue_tok_data[TC_SLOT+:SLOT_W]);
          if (tok_kind == TK_COL)
            words_set_q[pos] <= stride_words(ue_tok_data, q, TC_STR_NV, TC_STR_NM);
          else
            words_set_q[pos][int'(ue_tok_data[TC_WORD+:WORD_W])] <=
                |ue_tok_data[(q ? TC_NEW1 : TC_NEW0)+:STAGES];
        end
      end
    end
  end

  // Evaluated only for a column write, because the check walks every stage
  logic col_old_ok;

  always_comb col_old_ok = (tok_hs && tok_kind == TK_COL) ? old_matches(ue_tok_data) : 1'b1;

  a_col_old_stride :
  assert property (@(posedge clk) disable iff (!rst_n) col_old_ok)
  else $error("column write whose old strides do not match the slot's contents");

endmodule

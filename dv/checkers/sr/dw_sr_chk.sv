// ============================================================================
// dw_sr_chk.sv: pending-table invariants and token port rules
// ============================================================================

module dw_sr_chk (
    clk,
    rst_n,
    acl_init_done,
    pd_entry_state,
    pd_entry_key,
    pd_wb_valid,
    pd_ded_valid,
    pd_ded_ready,
    pd_ded_table,
    pd_ded_row,
    pd_ded_stage,
    pd_ded_word,
    pd_ded_pos,
    sr_err_valid,
    sr_err_table,
    sr_err_addr,
    sr_scrub_pass,
    sr_tok_pri_valid,
    sr_tok_pri_ready,
    sr_tok_pri_data,
    sr_tok_bub_valid,
    sr_tok_bub_ready,
    sr_tok_bub_data,
    in_tok_valid,
    in_tok_ready,
    in_tok_data,
    in_busy_q
);

  `include "dw_acl_defs.vh"
  `include "dw_sr_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic acl_init_done;
  input logic [PEND_ENTRIES*PS_W-1:0] pd_entry_state;
  input logic [PEND_ENTRIES*PEND_KEY_W-1:0] pd_entry_key;
  input logic pd_wb_valid;
  input logic pd_ded_valid;
  input logic pd_ded_ready;
  input logic [ERR_TABLE_W-1:0] pd_ded_table;
  input logic [ROW_W-1:0] pd_ded_row;
  input logic [STAGE_W-1:0] pd_ded_stage;
  input logic [WORD_W-1:0] pd_ded_word;
  input logic [POS_W-1:0] pd_ded_pos;
  input logic sr_err_valid;
  input logic [ERR_TABLE_W-1:0] sr_err_table;
  input logic [LOG_ADDR_W-1:0] sr_err_addr;
  input logic sr_scrub_pass;
  input logic sr_tok_pri_valid;
  input logic sr_tok_pri_ready;
  input logic [TOK_W-1:0] sr_tok_pri_data;
  input logic sr_tok_bub_valid;
  input logic sr_tok_bub_ready;
  input logic [TOK_W-1:0] sr_tok_bub_data;
  input logic in_tok_valid;
  input logic in_tok_ready;
  input logic [TOK_W-1:0] in_tok_data;
  input logic in_busy_q;

  // ==========================================================================
  // Entry summaries
  // ==========================================================================

  logic [PS_W-1:0] state[PEND_ENTRIES];
  logic [PEND_KEY_W-1:0] key[PEND_ENTRIES];
  int wb_out_count;
  int ded_out_count;
  logic report_found;
  logic keys_unique;
  logic [TOK_KIND_W-1:0] pri_kind;
  logic [TOK_KIND_W-1:0] bub_kind;
  logic in_tok_gap;

  always_comb begin
    wb_out_count  = 0;
    ded_out_count = 0;
    report_found  = 1'b0;
    keys_unique   = 1'b1;
    for (int e = 0; e < PEND_ENTRIES; e++) begin
      state[e] = pd_entry_state[e*PS_W+:PS_W];
      key[e]   = pd_entry_key[e*PEND_KEY_W+:PEND_KEY_W];
    end
    for (int e = 0; e < PEND_ENTRIES; e++) begin
      if (state[e] == PS_WB_OUT) wb_out_count++;
      if (state[e] == PS_DED_OUT) ded_out_count++;
      if (state[e] != PS_FREE && key[e] == {sr_err_table, sr_err_addr}) report_found = 1'b1;
      for (int f = e + 1; f < PEND_ENTRIES; f++)
      if (state[e] != PS_FREE && state[f] != PS_FREE && key[e] == key[f]) keys_unique = 1'b0;
    end
  end

  assign pri_kind = sr_tok_pri_data[TOK_KIND_W-1:0];
  assign bub_kind = sr_tok_bub_data[TOK_KIND_W-1:0];

  assign in_tok_gap = (in_tok_data[TOK_KIND_W-1:0] == TK_INJ) &&
      (in_tok_data[TI_TABLE+:ERR_TABLE_W] == ET_ARRAY);

  // ==========================================================================
  // Pending table
  // ==========================================================================

  a_keys_unique :
  assert property (@(posedge clk) disable iff (!rst_n) keys_unique)
  else $error("two pending entries hold one key");

  // Per-entry checks are gathered into vectors here and asserted whole
  logic [PS_W-1:0] state_q[PEND_ENTRIES];
  int hold_age_q[PEND_ENTRIES];
  int hold_age[PEND_ENTRIES];
  logic [PEND_ENTRIES-1:0] reported;
  logic [PEND_ENTRIES-1:0] illegal;
  logic [PEND_ENTRIES-1:0] freed_open;
  logic [PEND_ENTRIES-1:0] held_long;

  // Hold cycles, the current one included, since the entry entered its hold
  // or since its last report. A shadow-side entry is reported again in its
  // hold when a double-bit error of its word follows a single-bit one, and
  // its window starts again.
  always_comb begin
    for (int e = 0; e < PEND_ENTRIES; e++) begin
      reported[e] = sr_err_valid && key[e] == {sr_err_table, sr_err_addr};
      if (state[e] != PS_HOLD) hold_age[e] = 0;
      else if (reported[e] || state_q[e] != PS_HOLD) hold_age[e] = 1;
      else hold_age[e] = hold_age_q[e] + 1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int e = 0; e < PEND_ENTRIES; e++) begin
        state_q[e] <= PS_FREE;
        hold_age_q[e] <= 0;
      end
    end else begin
      for (int e = 0; e < PEND_ENTRIES; e++) begin
        state_q[e] <= state[e];
        hold_age_q[e] <= hold_age[e];
      end
    end
  end

  always_comb begin
    for (int e = 0; e < PEND_ENTRIES; e++) begin
      illegal[e] = state[e] > PS_HOLD;
      freed_open[e] = state[e] == PS_FREE && state_q[e] != PS_FREE && state_q[e] != PS_HOLD;
      held_long[e] = hold_age[e] > PEND_HOLD;
    end
  end

  a_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n) illegal == '0)
  else $error("pending entry in an unknown state (%b)", illegal);

  // Work is never dropped: an entry frees only after its hold window
  a_free_from_hold :
  assert property (@(posedge clk) disable iff (!rst_n) freed_open == '0)
  else $error("pending entry freed with its work open (%b)", freed_open);

  // An entry frees PEND_HOLD cycles after it entered its hold or after its
  // last report, whichever is later
  a_hold_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) held_long == '0)
  else $error("pending entry held past its window (%b)", held_long);

  a_wb_out :
  assert property (@(posedge clk) disable iff (!rst_n)
      wb_out_count <= 1 && pd_wb_valid == (wb_out_count == 1))
  else $error("offered write-back and entries out of step");

  a_ded_out :
  assert property (@(posedge clk) disable iff (!rst_n)
      ded_out_count <= 1 && pd_ded_valid == (ded_out_count == 1))
  else $error("offered rebuild and entries out of step");

  // Every report has its entry
  a_report_entry :
  assert property (@(posedge clk) disable iff (!rst_n) sr_err_valid |-> report_found)
  else $error("error reported with no pending entry");

  a_ded_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      pd_ded_valid && !pd_ded_ready |=> pd_ded_valid && $stable(
      {pd_ded_table, pd_ded_row, pd_ded_stage, pd_ded_word, pd_ded_pos}
  ))
  else $error("rebuild hand-off changed before it was taken");

  // ==========================================================================
  // Token ports
  // ==========================================================================

  a_pri_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      sr_tok_pri_valid |-> pri_kind inside {TK_SECWB, TK_REPAIR, TK_VREPAIR, TK_ACT, TK_FLAG})
  else $error("token kind %0d on the priority port", pri_kind);

  a_bub_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      sr_tok_bub_valid |-> bub_kind inside {TK_SCRUB, TK_ASCRUB, TK_INJ})
  else $error("token kind %0d on the bubble port", bub_kind);

  a_bub_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) !acl_init_done |-> !sr_tok_bub_valid)
  else $error("scrub read or injection before initialization");

  // The scheduler holds its ready low in the slot after an array injection,
  // and a shown token waits through it
  a_gap_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_tok_valid && in_tok_ready && in_tok_gap |=>
      !(sr_tok_pri_valid && sr_tok_pri_ready) && !(sr_tok_bub_valid && sr_tok_bub_ready))
  else $error("token taken in the slot after an array injection");

  // A made injection is shown to the scheduler at once after
  // initialization, so only the scheduler's own wait applies to it
  a_inj_shown :
  assert property (@(posedge clk) disable iff (!rst_n) in_busy_q && acl_init_done |-> in_tok_valid)
  else $error("injection held back from the scheduler");

  // A token shown on a port to the slot scheduler stays, unchanged, until
  // the scheduler takes it
  a_pri_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      sr_tok_pri_valid && !sr_tok_pri_ready |=> sr_tok_pri_valid && $stable(
      sr_tok_pri_data
  ))
  else $error("priority token dropped or changed before it was taken");

  a_bub_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      sr_tok_bub_valid && !sr_tok_bub_ready |=> sr_tok_bub_valid && $stable(
      sr_tok_bub_data
  ))
  else $error("bubble token dropped or changed before it was taken");

  a_inj_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_tok_valid && !in_tok_ready |=> in_tok_valid && $stable(
      in_tok_data
  ))
  else $error("injection token dropped or changed before it was taken");

  a_pass_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) sr_scrub_pass |=> !sr_scrub_pass)
  else $error("scrub pass held for two cycles");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {sr_err_valid, sr_tok_pri_valid, sr_tok_bub_valid, pd_ded_valid, sr_scrub_pass}
  ))
  else $error("scrubber outputs unknown");

endmodule

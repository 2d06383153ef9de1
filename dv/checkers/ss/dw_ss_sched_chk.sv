// ============================================================================
// dw_ss_sched_chk.sv: slot scheduler merge and bubble checks
// ============================================================================

module dw_ss_sched_chk (
    clk,
    rst_n,
    acl_init_done,
    ro_credit_ok,
    ss_lk_ready,
    kb_accept,
    re_valid,
    re_prof,
    re_len,
    ue_tok_valid,
    ue_tok_ready,
    ue_tok_data,
    sr_tok_pri_valid,
    sr_tok_pri_ready,
    sr_tok_pri_data,
    sr_tok_bub_valid,
    sr_tok_bub_ready,
    sr_tok_bub_data,
    ss_slot_tok,
    ss_slot_side,
    ss_forced_bubble
);

  `include "dw_acl_defs.vh"

  localparam int UE_WAIT_MAX = 4;
  localparam int UE_WAIT_BOUND = 6;
  localparam int BUB_WAIT_MAX = 8;
  localparam int FORCE_GAP = 8;
  localparam int FORCE_PAIR_GAP = 16;
  localparam int ACCEPT_TO_MERGE = 4;

  input logic clk;
  input logic rst_n;
  input logic acl_init_done;
  input logic ro_credit_ok;
  input logic ss_lk_ready;
  input logic kb_accept;
  input logic re_valid;
  input logic [PROF_W-1:0] re_prof;
  input logic [LEN_W-1:0] re_len;
  input logic ue_tok_valid;
  input logic ue_tok_ready;
  input logic [TOK_W-1:0] ue_tok_data;
  input logic sr_tok_pri_valid;
  input logic sr_tok_pri_ready;
  input logic [TOK_W-1:0] sr_tok_pri_data;
  input logic sr_tok_bub_valid;
  input logic sr_tok_bub_ready;
  input logic [TOK_W-1:0] sr_tok_bub_data;
  input logic [TOK_W-1:0] ss_slot_tok;
  input logic [SIDE_W-1:0] ss_slot_side;
  input logic ss_forced_bubble;

  // ==========================================================================
  // Handshakes and wait counts
  // ==========================================================================

  logic pri_go;
  logic ue_go;
  logic bub_go;
  logic pair_tok;
  logic lk_next;
  logic hold;
  logic bub_fit;
  logic verify;
  logic ue_fit;
  logic ue_due;
  logic bub_over;
  logic contest;
  logic turn_q;
  logic bub_due;
  logic bub_wants;
  logic verify_wants;
  logic pair_force;
  logic [ACCEPT_TO_MERGE-1:0] accept_q;
  int unsigned run_cycles_q;
  int unsigned ue_wait_q;
  int unsigned bub_wait_q;
  int unsigned start_age_q;
  logic last_pair_q;
  logic [FORCE_PAIR_GAP-2:0] force_hist_q;
  int unsigned force_count;
  logic run_q;

  // An array injection needs its next slot empty, which the accept three
  // cycles back tells
  assign pri_go = sr_tok_pri_valid && sr_tok_pri_ready;
  assign ue_go = ue_tok_valid && ue_tok_ready;
  assign bub_go = sr_tok_bub_valid && sr_tok_bub_ready;
  assign pair_tok = sr_tok_bub_data[TOK_KIND_W-1:0] == TK_INJ &&
      sr_tok_bub_data[TI_TABLE+:ERR_TABLE_W] == ET_ARRAY;
  assign lk_next = accept_q[ACCEPT_TO_MERGE-2];
  assign bub_fit = !re_valid && !(pair_tok && lk_next);
  assign verify = ue_tok_data[TOK_KIND_W-1:0] == TK_COLRV;
  assign ue_fit = !verify || !re_valid;
  assign ue_due = ue_tok_valid && ue_fit && ue_wait_q >= UE_WAIT_MAX;
  assign bub_over = sr_tok_bub_valid && bub_fit && bub_wait_q >= BUB_WAIT_MAX;
  assign contest = bub_over && !pair_tok && ue_due && verify;
  assign bub_due = bub_over && (pair_tok || !ue_due || (contest && turn_q));
  assign bub_wants = sr_tok_bub_valid && !bub_go && bub_wait_q + 1 >= BUB_WAIT_MAX;
  assign verify_wants = ue_tok_valid && verify && !ue_go && ue_wait_q + 1 >= BUB_WAIT_MAX;
  assign pair_force = bub_wants && pair_tok && start_age_q + 1 >= FORCE_PAIR_GAP;
  assign force_count = $countones(force_hist_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ue_wait_q    <= 0;
      bub_wait_q   <= 0;
      start_age_q  <= FORCE_PAIR_GAP;
      last_pair_q  <= 1'b0;
      force_hist_q <= '0;
      accept_q     <= '0;
      run_cycles_q <= 0;
      hold         <= 1'b0;
      run_q        <= 1'b0;
      turn_q       <= 1'b0;
    end else begin
      run_q <= 1'b1;
      if (run_q && !hold && contest) turn_q <= !turn_q;
      run_cycles_q <= run_cycles_q + 1;
      accept_q <= {accept_q[ACCEPT_TO_MERGE-2:0], kb_accept};
      hold <= bub_go && pair_tok;
      ue_wait_q <= (ue_tok_valid && !ue_go) ? ue_wait_q + 1 : 0;
      bub_wait_q <= (sr_tok_bub_valid && !bub_go) ? bub_wait_q + 1 : 0;
      force_hist_q <= {force_hist_q[FORCE_PAIR_GAP-3:0], ss_forced_bubble};
      if (ss_forced_bubble && !force_hist_q[0]) begin
        start_age_q <= 1;
        last_pair_q <= 1'b0;
      end else begin
        start_age_q <= (start_age_q < FORCE_PAIR_GAP) ? start_age_q + 1 : FORCE_PAIR_GAP;
        if (ss_forced_bubble) last_pair_q <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Slot contents two cycles on
  // ==========================================================================

  logic [TOK_W-1:0] tok_s1_q;
  logic [TOK_W-1:0] tok_s2_q;
  logic lk_s1_q;
  logic lk_s2_q;
  logic [PROF_W-1:0] prof_s1_q;
  logic [PROF_W-1:0] prof_s2_q;
  logic [LEN_W-1:0] len_s1_q;
  logic [LEN_W-1:0] len_s2_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tok_s1_q <= '0;
      tok_s2_q <= '0;
      lk_s1_q  <= 1'b0;
      lk_s2_q  <= 1'b0;
    end else begin
      tok_s1_q <= pri_go ? sr_tok_pri_data : ue_go ? ue_tok_data : bub_go ? sr_tok_bub_data : '0;
      tok_s2_q <= tok_s1_q;
      lk_s1_q  <= re_valid;
      lk_s2_q  <= lk_s1_q;
    end
  end

  always_ff @(posedge clk) begin
    prof_s1_q <= re_prof;
    prof_s2_q <= prof_s1_q;
    len_s1_q  <= re_len;
    len_s2_q  <= len_s1_q;
  end

  // ==========================================================================
  // Merge rules
  // ==========================================================================

  a_one_token :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({pri_go, ue_go, bub_go}))
  else $error("more than one token taken in one slot");

  a_ue_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      run_q && ue_due && !bub_due && !hold |-> ue_tok_ready)
  else $error("update token waited past %0d slots", UE_WAIT_MAX);

  a_ue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) ue_tok_valid && !verify |->
      ue_wait_q <= UE_WAIT_BOUND)
  else $error("update token waited %0d slots", ue_wait_q);

  a_verify_empty_slot :
  assert property (@(posedge clk) disable iff (!rst_n) ue_go && verify |-> !re_valid)
  else $error("read-verified column write taken beside a lookup");

  a_contest_turn :
  assert property (@(posedge clk) disable iff (!rst_n)
      run_q && contest && !hold |-> (turn_q ? sr_tok_bub_ready : ue_tok_ready))
  else $error("contested empty slot not given in turn");

  a_bub_empty_slot :
  assert property (@(posedge clk) disable iff (!rst_n) bub_go |-> !re_valid)
  else $error("bubble token taken beside a lookup");

  a_bub_due :
  assert property (@(posedge clk) disable iff (!rst_n) run_q && bub_due && !hold |-> sr_tok_bub_ready)
  else $error("overdue bubble token passed over in a fitting slot");

  a_pri_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      run_q && sr_tok_pri_valid && !ue_due && !bub_due && !hold |-> sr_tok_pri_ready)
  else $error("repair token held without an overdue token ahead of it");

  a_ue_second :
  assert property (@(posedge clk) disable iff (!rst_n)
      run_q && ue_tok_valid && ue_fit && !sr_tok_pri_valid && !bub_due && !hold |-> ue_tok_ready)
  else $error("update token held in a free slot");

  a_bub_natural :
  assert property (@(posedge clk) disable iff (!rst_n)
      run_q && sr_tok_bub_valid && bub_fit && !sr_tok_pri_valid && !ue_tok_valid && !hold
      |-> sr_tok_bub_ready)
  else $error("bubble token held in a natural bubble");

  // ==========================================================================
  // Array injection pair
  // ==========================================================================

  a_lookahead :
  assert property (@(posedge clk) disable iff (!rst_n)
      run_cycles_q >= ACCEPT_TO_MERGE |-> re_valid == accept_q[ACCEPT_TO_MERGE-1])
  else $error("lookup on re_valid differs from the accept %0d cycles before", ACCEPT_TO_MERGE);

  a_pair_next_empty :
  assert property (@(posedge clk) disable iff (!rst_n) bub_go && pair_tok |=> !re_valid)
  else $error("array injection taken with a lookup in the next slot");

  a_pair_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      hold |-> !sr_tok_pri_ready && !ue_tok_ready && !sr_tok_bub_ready)
  else $error("token taken in the slot after an array injection");

  // ==========================================================================
  // Forced bubbles
  // ==========================================================================

  a_ready_terms :
  assert property (@(posedge clk) disable iff (!rst_n)
      ss_lk_ready |-> acl_init_done && ro_credit_ok && !ss_forced_bubble)
  else $error("lookup ready without init, credit, or during a forced bubble");

  a_ready_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      run_q && acl_init_done && ro_credit_ok && !ss_forced_bubble |-> ss_lk_ready)
  else $error("lookup ready low with init, credit and no forced bubble");

  // A single forced cycle has none in the 7 before it. The second cycle of
  // an array injection's pair has no other in the 14 before its first.
  a_force_single :
  assert property (@(posedge clk) disable iff (!rst_n)
      ss_forced_bubble && !force_hist_q[0] |-> force_hist_q[FORCE_GAP-2:0] == '0 &&
      force_count <= 1)
  else $error("two forced bubbles within %0d cycles", FORCE_GAP);

  a_force_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
      ss_forced_bubble && force_hist_q[0] |-> force_hist_q[FORCE_PAIR_GAP-2:1] == '0)
  else $error("more than two forced bubbles within %0d cycles", FORCE_PAIR_GAP);

  a_force_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      ss_forced_bubble && !force_hist_q[0] |-> $past(
      bub_wants || verify_wants
  ))
  else $error("forced bubble without a token waiting %0d slots for one", BUB_WAIT_MAX);

  a_force_pair_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      ss_forced_bubble && force_hist_q[0] |-> $past(
      pair_tok, 2
  ))
  else $error("second forced bubble without an array injection");

  a_force_made :
  assert property (@(posedge clk) disable iff (!rst_n)
      sr_tok_bub_valid && !bub_go && bub_wait_q + 1 >= BUB_WAIT_MAX && !ss_forced_bubble &&
      (start_age_q + 1 >= FORCE_PAIR_GAP ||
       (!pair_tok && !last_pair_q && start_age_q + 1 >= FORCE_GAP)) |=> ss_forced_bubble)
  else $error("bubble token waited %0d slots and no bubble was forced", BUB_WAIT_MAX);

  a_force_verify_made :
  assert property (@(posedge clk) disable iff (!rst_n)
      verify_wants && !ss_forced_bubble &&
      (start_age_q + 1 >= FORCE_PAIR_GAP || (!last_pair_q && start_age_q + 1 >= FORCE_GAP))
      |=> ss_forced_bubble)
  else $error("read-verified column write waited %0d slots and no bubble was forced", BUB_WAIT_MAX);

  a_force_pair_made :
  assert property (@(posedge clk) disable iff (!rst_n)
      ss_forced_bubble && !force_hist_q[0] && $past(
      pair_force
  ) |=> ss_forced_bubble)
  else $error("array injection forced one bubble instead of two");

  a_force_single_made :
  assert property (@(posedge clk) disable iff (!rst_n)
      ss_forced_bubble && !force_hist_q[0] && !$past(
      pair_force
  ) |=> !ss_forced_bubble)
  else $error("a single forced bubble was made two");

  // ==========================================================================
  // Slot stream
  // ==========================================================================

  a_tok_entry :
  assert property (@(posedge clk) disable iff (!rst_n) ss_slot_tok == tok_s2_q)
  else $error("slot token differs from the token taken %0d cycles before", TOK_ENTRY_CYCLES);

  a_lk_entry :
  assert property (@(posedge clk) disable iff (!rst_n) ss_slot_side[SD_LK] == lk_s2_q)
  else $error("lookup lost or invented between re_valid and slot entry");

  a_lk_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      lk_s2_q |-> ss_slot_side[SD_PROF+:PROF_W] == prof_s2_q && ss_slot_side[SD_LEN+:LEN_W] == len_s2_q)
  else $error("lookup profile or length changed on the way to slot entry");

  a_empty_side :
  assert property (@(posedge clk) disable iff (!rst_n)
      !ss_slot_side[SD_LK] |-> ss_slot_side[SD_PROF+:PROF_W] == '0
      && ss_slot_side[SD_LEN+:LEN_W] == '0 && ss_slot_side[SD_ROWMASK+:ROWS] == '0)
  else $error("sideband fields set in a slot with no lookup");

  a_late_token :
  assert property (@(posedge clk) disable iff (!rst_n)
      ss_slot_side[SD_LTOK+:LTOK_W] == '0 || ss_slot_side[SD_LTOK+:LTOK_W] == ss_slot_tok[LTOK_W-1:0])
  else $error("late token is not a copy of the slot token");

  for (genvar p = 0; p < PAIRS; p++) begin : g_pair
    a_row_pair :
    assert property (@(posedge clk) disable iff (!rst_n)
        ss_slot_side[SD_ROWMASK+2*p] == ss_slot_side[SD_ROWMASK+2*p+1])
    else $error("row mask splits pair %0d", p);
  end

  // ==========================================================================
  // Token ports
  // ==========================================================================

  a_pri_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      sr_tok_pri_valid && !sr_tok_pri_ready |=> sr_tok_pri_valid && $stable(
      sr_tok_pri_data
  ))
  else $error("repair token dropped or changed before it was taken");

  a_ue_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ue_tok_valid && !ue_tok_ready |=> ue_tok_valid && $stable(
      ue_tok_data
  ))
  else $error("update token dropped or changed before it was taken");

  a_bub_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      sr_tok_bub_valid && !sr_tok_bub_ready |=> sr_tok_bub_valid && $stable(
      sr_tok_bub_data
  ))
  else $error("bubble token dropped or changed before it was taken");

  // A two-state simulator gives no falling edge to a reset net that starts
  // low, so flops take their reset at the first clock edge, which is not
  // checked
  bit chk_edge_seen = 1'b0;
  always @(posedge clk) chk_edge_seen <= 1'b1;

  a_reset_quiet :
  assert property (@(posedge clk) chk_edge_seen && !rst_n |-> !ss_lk_ready && !ue_tok_ready
      && !sr_tok_pri_ready && !sr_tok_bub_ready)
  else $error("scheduler ready while in reset");

  // ==========================================================================
  // Cover points
  // ==========================================================================

  c_force :
  cover property (@(posedge clk) disable iff (!rst_n) ss_forced_bubble);
  c_ue_due_over_pri :
  cover property (@(posedge clk) disable iff (!rst_n) ue_due && sr_tok_pri_valid);
  c_bub_due_over_pri :
  cover property (@(posedge clk) disable iff (!rst_n) bub_due && sr_tok_pri_valid);
  c_bub_natural :
  cover property (@(posedge clk) disable iff (!rst_n) bub_go && bub_wait_q == 0);
  c_tok_beside_lookup :
  cover property (@(posedge clk) disable iff (!rst_n) re_valid && (pri_go || ue_go));
  c_pair_natural :
  cover property (@(posedge clk) disable iff (!rst_n) bub_go && pair_tok && bub_wait_q == 0);
  c_pair_forced :
  cover property (@(posedge clk) disable iff (!rst_n) ss_forced_bubble && force_hist_q[0]);
  c_pair_over_ue :
  cover property (@(posedge clk) disable iff (!rst_n) bub_due && pair_tok && ue_due);
  c_verify_natural :
  cover property (@(posedge clk) disable iff (!rst_n) ue_go && verify && ue_wait_q < UE_WAIT_MAX);
  c_verify_forced :
  cover property (@(posedge clk) disable iff (!rst_n) ue_go && verify && ue_wait_q >= BUB_WAIT_MAX);
  c_verify_held :
  cover property (@(posedge clk) disable iff (!rst_n) ue_tok_valid && verify && re_valid &&
      !sr_tok_pri_valid);
  c_contest_bub :
  cover property (@(posedge clk) disable iff (!rst_n) contest && turn_q && bub_go);
  c_contest_verify :
  cover property (@(posedge clk) disable iff (!rst_n) contest && !turn_q && ue_go);

endmodule

// ============================================================================
// tests_lostfree.sv: placement words over lost records of free positions
// ============================================================================

// ============================================================================
// Limits and common steps
// ============================================================================

// Rebuild bound of a free bitmap word, row bound or index entry whose rebuild
// reads lost records of positions that hold no valid rule
localparam int LF_BOUND = (SLOTS <= 8) ? 20_000 : 60_000;
localparam int LF_LONG_WAIT = 100_000;
localparam int LF_PASS_LIMIT = 200_000;
localparam int LF_CMD_LIMIT = LF_BOUND + 4_000;
localparam int LF_PROF_A = 3;
localparam int LF_PROF_B = 9;
localparam int LF_RID = 5;
localparam int LF_RID_HELD = 6;
localparam int LF_RID_NEW = 7;
localparam int LF_RID_FILL = 8;
localparam int LF_META = 7;
localparam int LF_RESTORE_SETTLE = 2_000;

typedef enum int {
  LF_WORD_NONE,
  LF_WORD_BITMAP,
  LF_WORD_BOUND,
  LF_WORD_INDEX
} lf_word_e;

er_round_t lf_round;

function automatic string lf_word_name(lf_word_e kind);
  case (kind)
    LF_WORD_NONE:   return "no error";
    LF_WORD_BITMAP: return "free bitmap word";
    LF_WORD_BOUND:  return "row bound";
    default:        return "index entry";
  endcase
endfunction

function automatic string lf_record_name(int word);
  return (word == LF_META) ? "meta word" : $sformatf("key word %0d", word);
endfunction

task automatic lf_begin(string label, bit [31:0] scrub_ivl);
  er_begin(scrub_ivl);
  model.inject_present[ET_SHADOW] = 1'b1;
  axil.max_delay = 0;
  lf_round.tag = "lost_free";
  lf_round.label = label;
  lf_round.fails = 0;
  lf_round.first = "";
  er_profiles.delete();
  bl_profiles = '{LF_PROF_A, LF_PROF_B};
  foreach (bl_profiles[i]) er_profile_regs(bl_profiles[i]);
  bl_aim.delete();
  rv_command("BIND of pair 0 to profile A", bl_bind_cmd(LF_PROF_A), ST_OK);
endtask

task automatic lf_finish(string name);
  env_drain();
  er_check_counts({name, ", at the end"});
  er_expect_idle_repair(name);
  er_readback();
  er_finish(name, 1'b0);
  model.inject_present[ET_SHADOW] = 1'b0;
  foreach (model.placement_wait[q]) model.placement_wait[q] = 1'b0;
  $display("%s: %s", name, (lf_round.fails == 0) ? "round passed" : $sformatf
           ("round failed, %0d failures, first: %s", lf_round.fails, lf_round.first));
endtask

task automatic lf_idle_until(longint cycle);
  if (sys.cycle < cycle) env_idle(int'(cycle - sys.cycle));
endtask

task automatic lf_wait_passes(int passes);
  er_wait_passes(lf_round, passes, LF_PASS_LIMIT);
endtask

// Scrub passes read every record, so a lost record of a free position has
// been rewritten with the unknown state after them.
task automatic lf_scrub_records(int pos);
  reg_wr(REG_SCRUB_IVL, 1);
  lf_wait_passes(2);
  model.record_unknown(pos);
endtask

task automatic lf_command(string what, cmd_beats_t beats, output acl_cmd_item item);
  env_cmd_start(beats, item);
  env_cmd_done(item, LF_CMD_LIMIT);
  if (!item.cpl_seen) er_round_fail(lf_round, {what, ": no completion"});
endtask

function automatic bit [7:0] lf_status(acl_cmd_item item);
  return item.cpl_seen ? item.cpl_beats[0][CPL_STATUS_LSB+:8] : 8'hFF;
endfunction

// The status must be the expected one, or the waiting one while the bound
// has not passed since the later injection.
function automatic bit lf_check_status(string what, acl_cmd_item item, bit [7:0] expected,
                                       bit [7:0] waiting, longint later);
  bit    [7:0] status = lf_status(item);
  bit          early;
  string       allowed = status_name(expected);
  string       when = "";
  if (!item.cpl_seen) return 1'b0;
  early = (waiting != expected) && (item.first_beat - later < longint'(LF_BOUND));
  if (waiting != expected)
    when = $sformatf(", first beat %0d cycles after the later injection,", item.first_beat - later);
  if (early) allowed = {allowed, " or ", status_name(waiting)};
  checks++;
  if (status == expected || (early && status == waiting)) return 1'b1;
  er_round_fail(lf_round, $sformatf(
                "%s%s answered %s, expected %s", what, when, status_name(status), allowed));
  return 1'b0;
endfunction

function automatic cmd_beats_t lf_insert_cmd(int rid, int prof, int prio, bit [31:0] sip);
  bit [383:0] value;
  bit [383:0] mask;
  er_rule_key(sip, value, mask);
  return rnd_rule_cmd(
      OP_INSERT, rid, prof, 1'b0, 16'(prio), {32'h0000_0A00 | 32'(rid), 32'h0000_0011}, value, mask
  );
endfunction

task automatic lf_lose_record(int row, int slot, int word, output acl_err_event e);
  er_inject($sformatf("record of row %0d slot %0d, %s", row, slot, lf_record_name(word)), ET_SHADOW,
            er_shadow_addr(row, slot, word), 1, 3, 2, e);
endtask

function automatic bit [23:0] lf_word_addr(lf_word_e kind, int row, int slot);
  case (kind)
    LF_WORD_BITMAP: return er_bitmap_addr(row, slot);
    LF_WORD_BOUND:  return er_bounds_addr(row);
    default:        return 24'(row * SLOTS + slot);
  endcase
endfunction

// A free bitmap word takes the bits of slots 0 and 1.
task automatic lf_damage(lf_word_e kind, int row, int slot, output acl_err_event e);
  bit [23:0] addr = lf_word_addr(kind, row, slot);
  int        bit0 = 0;
  int        bit1 = 1;
  if (kind != LF_WORD_BITMAP) begin
    bit0 = er_random_bit(ET_PRIO, addr);
    bit1 = er_random_bit(ET_PRIO, addr, bit0);
  end
  er_inject($sformatf("%s of row %0d, bits %0d/%0d", lf_word_name(kind), row, bit0, bit1), ET_PRIO,
            addr, bit0, bit1, 2, e);
endtask

// An index entry that stays damaged past its pending entry is logged again
// by a later read, so it may add one entry for every 128 cycles.
function automatic void lf_allow_relogs(acl_err_event e);
  int      count = int'((sys.cycle - e.from) / 128) + 4;
  er_log_t entry;
  entry.table_id = e.table_id;
  entry.kind = 1'b1;
  entry.addr = e.addr;
  entry.optional = 1'b1;
  acl_err_model::syndrome_of(e.table_id, e.addr, 2, e.bit0, e.bit1, entry.syndrome,
                             entry.syndrome_care);
  er.ded_extra[e.table_id] += count;
  er.drop_max += count;
  repeat (count) er.log_q.push_back(entry);
endfunction

// Both injections in the order and gap of the round, the second GO written
// gap cycles after the first reads done. Returns the later GO handshake.
task automatic lf_inject_both(lf_word_e kind, int row, int slot, int word, bit record_first,
                              int gap, output acl_err_event lost, output acl_err_event damage,
                              output longint later);
  model.placement_wait[0] = 1'b1;
  if (record_first) begin
    lf_lose_record(row, slot, word, lost);
    env_idle(gap);
    lf_damage(kind, row, slot, damage);
  end else begin
    lf_damage(kind, row, slot, damage);
    env_idle(gap);
    lf_lose_record(row, slot, word, lost);
  end
  later = (lost.from > damage.from) ? lost.from : damage.from;
endtask

// the bound has passed since the later injection
task automatic lf_pass_bound(longint later);
  lf_idle_until(later + longint'(LF_BOUND));
  model.placement_wait[0] = 1'b0;
endtask

// R inserted and deleted, so pair 0 holds no rule; R's old position
task automatic lf_deleted_rule(output acl_rule target, output int pos);
  rv_command("INSERT of R", lf_insert_cmd(LF_RID, LF_PROF_A, 1000, 32'h0000_0C35), ST_OK);
  target = model.rid_rule[LF_RID];
  er_pos_of(LF_RID, pos);
  rv_command("DELETE of R", rnd_simple_cmd(OP_DELETE, LF_RID), ST_OK);
  bl_aim.push_back(target);
endtask

// BIND of the empty pair to profile B has been accepted: the new profile's
// rule answers and profile A misses
task automatic lf_new_profile(string what, acl_rule target);
  acl_cmd_item item;
  bl_expect_answers(what, target, LF_PROF_A, -1);
  bl_expect_answers(what, target, LF_PROF_B, -1);
  lf_command({what, ", INSERT into profile B"}, lf_insert_cmd(
             LF_RID_NEW, LF_PROF_B, 500, 32'h0000_0C35), item);
  void'(lf_check_status({what, ", INSERT into profile B"}, item, ST_OK, ST_OK, 0));
  if (lf_status(item) != ST_OK) return;
  bl_aim_all();
  bl_expect_answers(what, target, LF_PROF_B, LF_RID_NEW);
  bl_expect_answers(what, target, LF_PROF_A, -1);
endtask

// ============================================================================
// BIND over a lost record of a deleted rule
// ============================================================================

// a BIND past the bound, with BIND[0] shown when it is refused
task automatic lf_bound_bind(longint later, output bit accepted);
  acl_cmd_item item;
  bit [31:0] data;
  string what = $sformatf("BIND %0d cycles after the later injection", sys.cycle - later);
  lf_command(what, bl_bind_cmd(LF_PROF_B), item);
  accepted = lf_check_status(what, item, ST_OK, ST_OK, later);
  if (accepted) bl_expect_binding(what, LF_PROF_B);
  else begin
    er_read(reg_bind(0), data);
    $display("%s: BIND[0] reads %08h", what, data);
  end
endtask

// Pair 0 held R alone, and R has been deleted. R's record loses its meta
// word (or key word 0 while the meta word reads clean) and the free bitmap
// word of R's row takes the bits of slots 0 and 1. A BIND of the pair may be
// refused only until the bound has passed since the later injection, and
// every BIND after it is accepted. With gap < 0 the record goes first,
// SCRUB_IVL is set to 1, the word is damaged once the lost record is logged,
// and the first BIND comes after six scrub passes.
task automatic lf_bind_body(string name, int word, bit record_first, int gap, int bind_after,
                            bit long_wait, acl_rule target, int pos);
  acl_cmd_item  item;
  acl_err_event lost;
  acl_err_event damage;
  longint       later;
  int           row = pos / SLOTS;
  int           slot = pos % SLOTS;
  bit           accepted;

  model.placement_wait[0] = 1'b1;
  if (gap < 0) begin
    lf_lose_record(row, slot, word, lost);
    reg_wr(REG_SCRUB_IVL, 1);
    er_wait_counts("lost record", LF_PASS_LIMIT);
    er_check_counts({name, ", lost record"});
    lf_damage(LF_WORD_BITMAP, row, slot, damage);
    er_wait_counts("free bitmap word", LF_PASS_LIMIT);
    er_check_counts({name, ", free bitmap word"});
    later = damage.from;
  end else begin
    reg_wr(REG_SCRUB_IVL, 1);
    lf_inject_both(LF_WORD_BITMAP, row, slot, word, record_first, gap, lost, damage, later);
  end

  // first BIND, which may find the word not yet rebuilt
  if (bind_after < 0) lf_wait_passes(6);
  else lf_idle_until(later + longint'(bind_after));
  lf_command("first BIND", bl_bind_cmd(LF_PROF_B), item);
  $display("%s: first BIND %0d cycles after the later injection answered %s", name,
           item.first_beat - later, status_name(lf_status(item)));
  if (!lf_check_status("first BIND", item, ST_OK, ST_PAIR_NOT_EMPTY, later)) return;
  bl_expect_binding("after the first BIND", (lf_status(item) == ST_OK) ? LF_PROF_B : LF_PROF_A);

  // Past the bound every BIND is accepted. A refused one leaves the pair
  // empty, so the round goes on to the long wait before it stops.
  lf_pass_bound(later);
  lf_bound_bind(later, accepted);
  if (long_wait) begin
    bit again;
    env_idle(LF_LONG_WAIT);
    lf_bound_bind(later, again);
    accepted &= again;
  end
  if (!accepted) return;

  lf_scrub_records(pos);
  lf_new_profile(name, target);
  er_wait_counts("lost record and free bitmap word", LF_PASS_LIMIT);
endtask

task automatic lf_bind_round(string name, int word, bit record_first, int gap, int bind_after,
                             bit long_wait);
  acl_rule target;
  int      pos;
  int      first_error = env.total_errors();

  lf_begin(name, ER_SCRUB_IVL);
  lf_deleted_rule(target, pos);
  $display("%s: R was at row %0d slot %0d", name, pos / SLOTS, pos % SLOTS);
  env_set_lk_rate(50);
  bl_stop = 1'b0;
  fork
    bl_lookups();
    begin
      lf_bind_body(name, word, record_first, gap, bind_after, long_wait, target, pos);
      bl_stop = 1'b1;
    end
  join
  lf_finish(name);
  $display("%s: %0d errors", name, env.total_errors() - first_error);
endtask

// The logged sequence first, then both orders with gaps between the injections and
// BINDs at offsets from the later one
task automatic lf_bind_sweep(string name, int word);
  int gaps[$] = '{0, 30, 400};
  int offsets[$] = '{0, 60, 1500};
  lf_bind_round($sformatf("%s, logged sequence", name), word, 1'b1, -1, -1, 1'b1);
  for (int order = 0; order < 2; order++) begin
    foreach (gaps[g]) begin
      int offset = offsets[(order*3+g)%offsets.size()];
      lf_bind_round($sformatf(
                    "%s, %s first, gap %0d, BIND at +%0d",
                    name,
                    (order == 1) ? "word" : "record",
                    gaps[g],
                    offset
                    ), word, order == 0, gaps[g], offset, 1'b0);
    end
  end
endtask

// ============================================================================
// Word damaged first, then the record lost
// ============================================================================

// Pair 0 holds R's deleted slot in row 0 and, with held set, a valid rule V
// in row 1. The free bitmap word of row 0 is damaged and the meta word of
// R's record lost gap cycles apart, with no scrub pass due. A rebuild of the
// word that meets the lost meta word can only take the word from the rule ID
// map. Past the bound a BIND answers OK, or PAIR_NOT_EMPTY while V is held,
// and once a scrub pass has read the record an INSERT of the profile is
// placed in rule order.
task automatic lf_held_layout(output acl_rule target, output int pos, output int held_pos);
  int rids[$];
  rv_command("INSERT of R", lf_insert_cmd(LF_RID, LF_PROF_A, 60000, 32'h0000_0C35), ST_OK);
  for (int i = 0; i < SLOTS - 1; i++) begin
    rids.push_back(LF_RID_FILL + i);
    rnd_issue(lf_insert_cmd(LF_RID_FILL + i, LF_PROF_A, 50000 - 100 * i, 32'h0000_1000 + i));
  end
  rnd_wait_commands();
  rv_command("INSERT of V", lf_insert_cmd(LF_RID_HELD, LF_PROF_A, 100, 32'h0000_0D17), ST_OK);
  foreach (rids[i]) rnd_issue(rnd_simple_cmd(OP_DELETE, rids[i]));
  rnd_wait_commands();
  env_idle(LF_RESTORE_SETTLE);
  target = model.rid_rule[LF_RID];
  er_pos_of(LF_RID, pos);
  er_pos_of(LF_RID_HELD, held_pos);
  rv_command("DELETE of R", rnd_simple_cmd(OP_DELETE, LF_RID), ST_OK);
  bl_aim_all();
  bl_aim.push_back(target);
  checks++;
  if (pos / SLOTS == held_pos / SLOTS)
    er_round_fail(lf_round, $sformatf(
                  "R at POS %0d and V at POS %0d: the layout needs them in two rows", pos, held_pos
                  ));
  else if (pos % SLOTS == held_pos % SLOTS)
    $display("lost_free_order: R and V share slot %0d of their rows", pos % SLOTS);
endtask

task automatic lf_order_body(string name, bit held, bit record_first, int gap, int bind_after,
                             acl_rule target, int pos);
  acl_cmd_item        item;
  acl_err_event       lost;
  acl_err_event       damage;
  longint             later;
  bit           [7:0] settled = held ? ST_PAIR_NOT_EMPTY : ST_OK;
  string              what;

  lf_inject_both(LF_WORD_BITMAP, pos / SLOTS, pos % SLOTS, LF_META, record_first, gap, lost, damage,
                 later);
  $display("%s: GO of the record %0d cycles after GO of the word", name, lost.from - damage.from);

  if (bind_after >= 0) begin
    lf_idle_until(later + longint'(bind_after));
    lf_command("early BIND", bl_bind_cmd(LF_PROF_B), item);
    $display("%s: early BIND %0d cycles after the later injection answered %s", name,
             item.first_beat - later, status_name(lf_status(item)));
    if (!lf_check_status("early BIND", item, settled, ST_PAIR_NOT_EMPTY, later)) return;
  end

  lf_pass_bound(later);
  what = $sformatf("BIND %0d cycles after the later injection", sys.cycle - later);
  lf_command(what, bl_bind_cmd(LF_PROF_B), item);
  if (!lf_check_status(what, item, settled, settled, 0)) return;
  bl_expect_binding(what, held ? LF_PROF_A : LF_PROF_B);

  lf_scrub_records(pos);
  if (!held) begin
    lf_new_profile(name, target);
  end else begin
    what = "INSERT of profile A past the bound";
    lf_command(what, lf_insert_cmd(LF_RID_NEW, LF_PROF_A, 30000, 32'h0000_0E21), item);
    if (!lf_check_status(what, item, ST_OK, ST_OK, 0)) return;
    bl_aim_all();
    bl_expect_answers(what, target, LF_PROF_B, -1);
  end
  er_wait_counts("lost record and free bitmap word", LF_PASS_LIMIT);
endtask

task automatic lf_order_round(string name, bit held, bit record_first, int gap, int bind_after);
  acl_rule target;
  int      pos;
  int      held_pos = -1;
  int      first_error = env.total_errors();

  // no scrub pass comes due in the round until the records are scrubbed
  lf_begin(name, 32'd4_000_000);
  if (held) lf_held_layout(target, pos, held_pos);
  else lf_deleted_rule(target, pos);
  $display("%s: R was at POS %0d, V at POS %0d", name, pos, held_pos);
  env_set_lk_rate(50);
  bl_stop = 1'b0;
  fork
    bl_lookups();
    begin
      lf_order_body(name, held, record_first, gap, bind_after, target, pos);
      bl_stop = 1'b1;
    end
  join
  if (held) begin
    env_idle(LF_RESTORE_SETTLE);
    er_readback();
    checks++;
    if (model.position_order_fault(LF_PROF_A) != "")
      er_round_fail(lf_round, model.position_order_fault(LF_PROF_A));
  end
  lf_finish(name);
  $display("%s: %0d errors", name, env.total_errors() - first_error);
endtask

// The word first, whose rebuild usually reads the
// record before the loss lands, then the record first, whose loss the word's
// rebuild meets with no scrub read in between.
task automatic lf_order_sweep(string name);
  int gaps[$] = '{0, 2, 5, 10, 40};
  int offsets[$] = '{-1, 0, 200};
  for (int layout = 0; layout < 4; layout++) begin
    bit held = (layout % 2 == 1);
    bit record_first = (layout >= 2);
    foreach (gaps[g])
    lf_order_round($sformatf(
                   "%s, %s, %s first, gap %0d",
                   name,
                   held ? "V held" : "pair empty",
                   record_first ? "record" : "word",
                   gaps[g]
                   ), held, record_first, gaps[g], offsets[g%offsets.size()]);
  end
endtask

// ============================================================================
// INSERT and restoration over a lost record of a deleted rule
// ============================================================================

// Profile A holds five rules, and R's slot between them has been freed by a
// DELETE. R's record is lost and the free bitmap word, the row bound of its
// row or the index entry of its position is damaged. Past the bound, INSERTs
// of the profile are answered OK in rule order and fill row after row, and
// restoration moves rules once a block is full.
task automatic lf_insert_body(string name, lf_word_e kind, int word, bit record_first, int gap,
                              int cmd_offset, int pos);
  acl_cmd_item         item;
  acl_err_event        lost;
  acl_err_event        damage;
  longint              later;
  bit           [31:0] restore_first;
  bit           [31:0] restore;
  int                  inserted = 0;
  string               what;

  // the round without errors shows that the INSERTs make restoration move
  if (kind == LF_WORD_NONE) later = sys.cycle - longint'(LF_BOUND);
  else lf_inject_both(kind, pos / SLOTS, pos % SLOTS, word, record_first, gap, lost, damage, later);

  if (cmd_offset >= 0) begin
    lf_idle_until(later + cmd_offset);
    lf_command("early INSERT", lf_insert_cmd(LF_RID_NEW, LF_PROF_A, 35000, 32'h0000_0F01), item);
    $display("%s: early INSERT %0d cycles after the later injection answered %s", name,
             item.first_beat - later, status_name(lf_status(item)));
    if (!lf_check_status("early INSERT", item, ST_OK, ST_LOST_RECORD, later)) return;
  end

  lf_pass_bound(later);
  lf_scrub_records(pos);

  // top-priority INSERTs until restoration moves a rule
  er_read(REG_STAT_RESTORE, restore_first);
  restore = restore_first;
  // rule IDs from LF_RID_FILL up to the last of the proof build
  while (restore == restore_first && inserted < 8 && model.rule_count(
      LF_PROF_A
  ) < POSITIONS - 2) begin
    what = $sformatf("INSERT %0d past the bound", inserted);
    lf_command(what, lf_insert_cmd(
               LF_RID_FILL + inserted, LF_PROF_A, 65000 - inserted, 32'h0000_2000 + inserted),
               item);
    if (!lf_check_status(what, item, ST_OK, ST_OK, 0)) return;
    inserted++;
    bl_aim_all();
    env_idle(LF_RESTORE_SETTLE);
    er_read(REG_STAT_RESTORE, restore);
  end
  $display("%s: %0d INSERTs past the bound, STAT_RESTORE %0d to %0d", name, inserted,
           restore_first, restore);
  checks++;
  if (restore == restore_first)
    er_round_fail(lf_round, $sformatf(
                  "STAT_RESTORE stayed %0d over %0d INSERTs that filled a block", restore, inserted
                  ));
  er_wait_counts("lost record and damaged word", LF_PASS_LIMIT);
  if (kind == LF_WORD_INDEX) lf_allow_relogs(damage);
endtask

task automatic lf_insert_round(string name, lf_word_e kind, int word, bit record_first, int gap,
                               int cmd_offset);
  int pos;
  int prios[5] = '{50000, 40000, 30000, 20000, 10000};
  int first_error = env.total_errors();

  lf_begin(name, ER_SCRUB_IVL);
  foreach (prios[i]) rnd_issue(lf_insert_cmd(1 + i, LF_PROF_A, prios[i], 32'h0000_3000 + i));
  rnd_wait_commands();
  rv_command("INSERT of R", lf_insert_cmd(LF_RID + 10, LF_PROF_A, 25000, 32'h0000_0C35), ST_OK);
  env_idle(LF_RESTORE_SETTLE);
  er_pos_of(LF_RID + 10, pos);
  rv_command("DELETE of R", rnd_simple_cmd(OP_DELETE, LF_RID + 10), ST_OK);
  bl_aim_all();
  $display("%s: R was at row %0d slot %0d", name, pos / SLOTS, pos % SLOTS);
  env_set_lk_rate(50);
  bl_stop = 1'b0;
  fork
    bl_lookups();
    begin
      lf_insert_body(name, kind, word, record_first, gap, cmd_offset, pos);
      bl_stop = 1'b1;
    end
  join
  env_idle(LF_RESTORE_SETTLE);
  er_readback();
  checks++;
  if (model.position_order_fault(LF_PROF_A) != "")
    er_round_fail(lf_round, model.position_order_fault(LF_PROF_A));
  lf_finish(name);
  $display("%s: %0d errors", name, env.total_errors() - first_error);
endtask

task automatic lf_insert_sweep(string name);
  lf_word_e kinds[3] = '{LF_WORD_BITMAP, LF_WORD_BOUND, LF_WORD_INDEX};
  int       words[2] = '{LF_META, 0};
  lf_insert_round({name, ", no error"}, LF_WORD_NONE, LF_META, 1'b1, 0, -1);
  foreach (words[w]) begin
    foreach (kinds[k]) begin
      bit record_first = ((w + k) % 2 == 0);
      int gap = (k == 1) ? 300 : 5 * w;
      int offset = (k == 2) ? -1 : 100 * k + 20 * w;
      lf_insert_round($sformatf(
                      "%s, %s, %s, %s first, gap %0d, INSERT at %0d",
                      name,
                      lf_record_name(
                          words[w]
                      ),
                      lf_word_name(
                          kinds[k]
                      ),
                      record_first ? "record" : "word",
                      gap,
                      offset
                      ), kinds[k], words[w], record_first, gap, offset);
    end
  end
endtask

// ============================================================================
// Dispatcher
// ============================================================================

task automatic lost_free_test(input string name, output bit known);
  known = 1'b1;
  case (name)
    "lost_free_bind_meta": lf_bind_sweep(name, LF_META);
    "lost_free_bind_key": lf_bind_sweep(name, 0);
    "lost_free_order": lf_order_sweep(name);
    "lost_free_insert": lf_insert_sweep(name);
    default: known = 1'b0;
  endcase
endtask

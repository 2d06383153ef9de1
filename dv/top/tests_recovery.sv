// ============================================================================
// tests_recovery.sv: fresh slots, restoration meets, rebuild places
// ============================================================================

// ============================================================================
// Common steps
// ============================================================================

localparam int RC_BLOCK = 16;

// VID whose bits [5:2] give key nibble 5 at the stage that is zero in
// every lookup without a VLAN tag
localparam int RC_HIDDEN_WORD = 5;
localparam bit [11:0] RC_HIDDEN_VID = 12'(RC_HIDDEN_WORD << 2);

// holds the background lookups while finding lookups are timed
bit rc_hold;

task automatic rc_restores(output bit [31:0] count);
  er_read(REG_STAT_RESTORE, count);
endtask

// polls until restoration has counted a move past base
task automatic rc_wait_restore(bit [31:0] base, int limit, output bit moved);
  bit     [31:0] now;
  longint        start = sys.cycle;
  moved = 1'b0;
  do begin
    rc_restores(now);
    if (now != base) moved = 1'b1;
  end while (!moved && sys.cycle - start < limit);
endtask

// rule IDs of block b, nearest block x first
function automatic void rc_block_rules(ref int rid_at[$], input int b, input int x,
                                       ref int rids[$]);
  int first = b * RC_BLOCK;
  rids.delete();
  if (x < b) begin
    for (int p = first; p < first + RC_BLOCK; p++) if (rid_at[p] >= 0) rids.push_back(rid_at[p]);
  end else begin
    for (int p = first + RC_BLOCK - 1; p >= first; p--)
    if (rid_at[p] >= 0) rids.push_back(rid_at[p]);
  end
endfunction

function automatic int rc_end_block(int n, int positions);
  return (n % 2 == 0) ? 0 : positions / RC_BLOCK - 1;
endfunction

// an INSERT into the gap around a free position, null when the rules around
// it leave no priority between them
task automatic rc_insert_gap(int prof, ref int rid_at[$], input int pos, input int rid,
                             output acl_cmd_item item);
  int first;
  int last;
  int prio;
  item = null;
  er_gap_of(rid_at, pos, first, last, prio);
  if (prio < 0) return;
  env_cmd_start(er_insert_cmd(rid, prof, prio, $urandom()), item);
endtask

function automatic int rc_pos(acl_cmd_item item);
  return int'(item.cpl_beats[0][CPL_POS_LSB+:16]);
endfunction

function automatic int rc_moves(acl_cmd_item item);
  return int'(item.cpl_beats[0][CPL_MOVES_LSB+:8]);
endfunction

function automatic bit rc_ok(acl_cmd_item item);
  return item != null && item.cpl_seen && item.cpl_beats[0][CPL_STATUS_LSB+:8] == ST_OK;
endfunction

// ============================================================================
// Fresh slots after reset and after a rebuild
// ============================================================================

// Every insert into a slot that has never held a rule must leave its words
// clean. Lookups check the answers, and a scrub pass at the end must find no
// corrected or uncorrectable word beyond the one injected.
task automatic rc_fresh_slots();
  string               name = "dr16_fresh_slots";
  bit                  used                      [int];
  int                  rid_at                    [$];
  int                  positions;
  int                  fresh_reset = 0;
  int                  fresh_rebuilt = 0;
  int                  row = 1;
  acl_err_event        e;
  bit           [31:0] passes;
  bit           [31:0] start_passes;
  longint              start;

  er_begin(0);
  reg_wr(REG_CTRL, 32'd0);
  er_profile(ER_PROF_A, 0);
  er_profile(ER_PROF_B, 1);
  positions = model.position_count(ER_PROF_A);

  env_set_line_rate();
  fork
    er_lookups();
    begin
      // fresh slots after reset
      for (int n = 0; n < 32; n++) begin
        int          prof = (n % 3 == 2) ? ER_PROF_B : ER_PROF_A;
        int          rid = er_rid_next++;
        acl_cmd_item item;
        env_cmd_start(er_insert_cmd(rid, prof, $urandom_range(60000, 1000), $urandom()), item);
        rv_status($sformatf("insert %0d after reset", n), item, ST_OK);
        if (!rc_ok(item)) continue;
        if (rc_moves(item) == 0 && !used.exists(rc_pos(item))) fresh_reset++;
        used[rc_pos(item)] = 1'b1;
        er_targets.push_back(model.rid_rule[rid]);
      end
      env_idle(500);
      er_check_counts("inserts into fresh slots after reset");

      // rebuild of a row that still has fresh slots
      er_inject($sformatf("rebuild of row %0d", row), ET_ARRAY, er_array_addr(row, ER_STAGE_ALL, 0),
                er_check_bit(0), er_check_bit(3), 2, e);
      er.reach_word(e, row, ER_STAGE_ALL, 0);
      er_wait_flag(e);
      er_wait_clean(e);
      env_idle(300);
      er_check_counts("rebuild");

      // inserts into gaps that hold fresh slots of that row
      er_block_map(ER_PROF_A, positions, rid_at);
      for (int p = row * SLOTS; p < (row + 1) * SLOTS && fresh_rebuilt < 8; p++) begin
        acl_cmd_item item;
        int          rid = er_rid_next;
        if (rid_at[p] >= 0 || used.exists(p)) continue;
        rc_insert_gap(ER_PROF_A, rid_at, p, rid, item);
        if (item == null) continue;
        er_rid_next++;
        rv_status($sformatf("insert near position %0d after the rebuild", p), item, ST_OK);
        if (!rc_ok(item)) continue;
        if (rc_moves(item) == 0 && !used.exists(rc_pos(item)) && rc_pos(item) / SLOTS == row)
          fresh_rebuilt++;
        used[rc_pos(item)]   = 1'b1;
        rid_at[rc_pos(item)] = rid;
        er_targets.push_back(model.rid_rule[rid]);
      end
      env_idle(500);
      er_check_counts("inserts into fresh slots after the rebuild");

      // one whole scrub pass after the inserts
      er_read(REG_SCRUB_PASSES, start_passes);
      reg_wr(REG_SCRUB_IVL, 1);
      reg_wr(REG_CTRL, CTRL_RESET);
      start = sys.cycle;
      do begin
        env_idle(500);
        er_read(REG_SCRUB_PASSES, passes);
      end while (passes < start_passes + 2 && sys.cycle - start < 8 * ER_SCRUB_LIMIT);
      reg_wr(REG_CTRL, 32'd0);
      checks++;
      if (passes < start_passes + 2)
        env_fail($sformatf(
                 "scrub passes %0d to %0d in %0d cycles", start_passes, passes, sys.cycle - start));
      $display("%s: scrub passes %0d to %0d in %0d cycles", name, start_passes, passes,
               sys.cycle - start);
      env_idle(500);
      er_check_counts("scrub pass after fresh inserts");
      er_stop = 1'b1;
    end
  join
  env_drain();
  $display(
      "%s: %0d inserts into fresh slots after reset, %0d into fresh slots of row %0d after its rebuild",
      name, fresh_reset, fresh_rebuilt, row);
  checks++;
  if (fresh_reset < 16 || fresh_rebuilt < 4)
    env_fail($sformatf(
             "%s: only %0d and %0d inserts landed in fresh slots", name, fresh_reset, fresh_rebuilt
             ));
  er_expect_idle_repair(name);
  er_readback();
  er_finish(name);
endtask

// ============================================================================
// Commands between the moves of one restoration
// ============================================================================

// Each round fills the end block so that restoration moves every rule of
// the block next to it. Once the first move is counted, an action-only
// MODIFY goes to the rule of that block that moves last and a DELETE to the
// one before it. Lookups aim at both throughout, and a READ of both follows.
task automatic rc_restore_chain(int rounds);
  string name = "dr17_restore_chain";
  int    positions;
  int    met = 0;

  er_begin();
  er_profile(ER_PROF_A, 0);
  positions = model.position_count(ER_PROF_A);
  er_fill(ER_PROF_A, positions - 8);
  er_read_pct = 60;

  env_set_line_rate();
  fork
    er_lookups();
    begin
      for (int n = 0; n < rounds; n++) begin
        int                 rid_at                           [$];
        int                 chain                            [$];
        int                 target;
        int                 x = rc_end_block(n, positions);
        int                 b = (x == 0) ? 1 : x - 1;
        int                 modified;
        int                 deleted;
        bit          [63:0] action = {32'h0000_0D17, 32'(n)};
        bit          [31:0] before_insert;
        bit          [31:0] before_modify;
        bit          [31:0] after_delete;
        bit          [31:0] at_rest;
        bit                 moved;
        acl_cmd_item        item;

        er_restore_arrange(name, n, positions, rid_at, target);
        if (target < 0) break;
        rc_block_rules(rid_at, b, x, chain);
        if (chain.size() < 2) begin
          env_fail($sformatf("round %0d: block %0d holds %0d rules", n, b, chain.size()));
          break;
        end
        modified = chain[0];
        deleted  = chain[1];
        er_targets.delete();
        er_targets.push_back(model.rid_rule[modified]);
        er_targets.push_back(model.rid_rule[deleted]);

        rc_restores(before_insert);
        rc_insert_gap(ER_PROF_A, rid_at, target, er_rid_next++, item);
        if (item == null) begin
          env_fail($sformatf("round %0d: no priority left around position %0d", n, target));
          break;
        end
        rv_status($sformatf("round %0d: insert that fills block %0d", n, x), item, ST_OK);
        rc_wait_restore(before_insert, 2000, moved);
        rc_restores(before_modify);
        rv_command($sformatf("round %0d: action-only MODIFY of rule %0d", n, modified),
                   rv_action_only(modified, ER_PROF_A, action), ST_OK);
        rv_command($sformatf("round %0d: DELETE of rule %0d", n, deleted), rnd_simple_cmd(
                   OP_DELETE, deleted), ST_OK);
        rc_restores(after_delete);
        er_restore_rest(name);
        rc_restores(at_rest);
        $display("%s: round %0d, restoration moves %0d before the MODIFY, %0d after the DELETE",
                 name, n, before_modify - before_insert, at_rest - after_delete);
        if (before_modify != before_insert && at_rest != after_delete) met++;

        rv_command($sformatf("round %0d: READ of the modified rule", n), rnd_simple_cmd(
                   OP_READ, modified), ST_OK);
        rv_command($sformatf("round %0d: READ of the deleted rule", n), rnd_simple_cmd(
                   OP_READ, deleted), ST_RID_UNKNOWN);
        env_idle(UPD_AIM_AFTER);
        er_targets.delete();
      end
      er_stop = 1'b1;
    end
  join
  env_drain();
  $display("%s: %0d of %0d rounds sent both commands between restoration moves", name, met, rounds);
  checks++;
  if (met == 0) env_fail($sformatf("%s: no command arrived between restoration moves", name));
  er_readback();
  er_finish(name, 1'b0);
endtask

// ============================================================================
// Lost record of a deleted rule
// ============================================================================

// The record of a deleted rule takes a double-bit error and then its row a
// rebuild. No command can rewrite that record, so the rebuild must clear
// the slot by itself and the row flag must drop within the rebuild limit.
// An insert whose gap is exactly that slot must then be placed there.
task automatic rc_deleted_lost();
  string        name = "dr18_deleted_lost";
  int           rid_at                     [$];
  int           positions;
  int           slot_pos = -1;
  int           row;
  int           victim;
  int           rid;
  longint       span;
  acl_err_event lost;
  acl_err_event e;
  acl_cmd_item  item;

  er_begin();
  model.inject_present[ET_SHADOW] = 1'b1;
  er_profile(ER_PROF_A, 0);
  positions = model.position_count(ER_PROF_A);
  er_fill(ER_PROF_A, (positions * 3) / 4);
  er_keep = 1'b1;
  er_read_pct = 0;
  er_restore_rest(name);
  er_block_map(ER_PROF_A, positions, rid_at);
  for (int p = 1; p < positions - 1 && slot_pos < 0; p++) begin
    if (rid_at[p-1] >= 0 && rid_at[p] >= 0 && rid_at[p+1] >= 0 && (p - 1) / SLOTS == (p + 1) / SLOTS)
      slot_pos = p;
  end
  if (slot_pos < 0) begin
    env_fail($sformatf("%s: no rule with both neighbours in its row", name));
    return;
  end
  row    = slot_pos / SLOTS;
  victim = rid_at[slot_pos];
  $display("%s: rule %0d at position %0d, between rules %0d and %0d", name, victim, slot_pos,
           rid_at[slot_pos-1], rid_at[slot_pos+1]);

  env_set_line_rate();
  fork
    er_lookups();
    begin
      env_idle(200);
      rv_command($sformatf("DELETE of rule %0d", victim), rnd_simple_cmd(OP_DELETE, victim), ST_OK);
      rid_at[slot_pos] = -1;
      er_inject($sformatf("lost record of deleted rule %0d at position %0d", victim, slot_pos),
                ET_SHADOW, er_shadow_addr(row, slot_pos % SLOTS), 0, 5, 2, lost);
      env_idle(200);
      er_inject($sformatf("rebuild of row %0d", row), ET_ARRAY, er_array_addr(row, ER_STAGE_ALL, 0),
                er_check_bit(0), er_check_bit(3), 2, e);
      er.reach_word(e, row, ER_STAGE_ALL, 0);
      er_wait_flag(e);
      er_wait_clean(e, 4 * ER_RBD_LIMIT);
      span = (e.clean_read >= 0) ? e.clean_read - e.first_fail : sys.cycle - e.first_fail;
      measure_count({name, "_flag_time"}, span, "cycles", longint'(ER_RBD_LIMIT),
                    e.clean_read >= 0 && span <= longint'(ER_RBD_LIMIT));
      env_idle(500);
      model.shadow_read();
      er_check_counts("lost record of a deleted rule");

      rid = er_rid_next++;
      rc_insert_gap(ER_PROF_A, rid_at, slot_pos, rid, item);
      if (item == null) env_fail($sformatf("no priority left around position %0d", slot_pos));
      else begin
        rv_status($sformatf("insert into the slot of deleted rule %0d", victim), item, ST_OK);
        if (rc_ok(item)) begin
          checks++;
          if (rc_pos(item) != slot_pos || rc_moves(item) != 0)
            env_fail($sformatf(
                     "insert placed at position %0d with %0d moves, its gap is only %0d",
                     rc_pos(
                         item
                     ),
                     rc_moves(
                         item
                     ),
                     slot_pos
                     ));
          er_targets.push_back(model.rid_rule[rid]);
          er_read_pct = 50;
          env_idle(2000);
          rv_command("READ of the new rule", rnd_simple_cmd(OP_READ, rid), ST_OK);
        end
      end
      env_idle(300);
      er_stop = 1'b1;
    end
  join
  env_drain();
  er_expect_idle_repair(name);
  er_readback();
  er_finish(name);
  model.inject_present[ET_SHADOW] = 1'b0;
endtask

// ============================================================================
// Rule ID map scan under restoration
// ============================================================================

// The map entry of a rule that restoration is about to move takes a
// double-bit error, and a DELETE of the rule follows at once. The DELETE is
// held until the map is rebuilt and must then remove the rule wherever it
// has moved to. The rule ID must then take a new rule.
task automatic rc_map_scan(int rounds);
  string name = "dr19_map_scan";
  int    positions;
  int    met = 0;
  bit    refused = 1'b0;

  er_begin();
  er_profile(ER_PROF_A, 0);
  positions = model.position_count(ER_PROF_A);
  er_fill(ER_PROF_A, positions - 8);
  er_read_pct = 60;

  env_set_line_rate();
  fork
    er_lookups();
    begin
      for (int n = 0; n < rounds; n++) begin
        int                 rid_at                         [$];
        int                 chain                          [$];
        int                 target;
        int                 x = rc_end_block(n, positions);
        int                 b = (x == 0) ? 1 : x - 1;
        int                 victim;
        bit          [31:0] before_insert;
        bit          [31:0] at_delete;
        bit          [31:0] at_rest;
        bit                 moved;
        acl_cmd_item        item;

        er_restore_arrange(name, n, positions, rid_at, target);
        if (target < 0) break;
        rc_block_rules(rid_at, b, x, chain);
        if (chain.size() < 1) begin
          env_fail($sformatf("round %0d: block %0d holds no rule", n, b));
          break;
        end
        victim = chain[n%2];
        er_targets.delete();
        er_targets.push_back(model.rid_rule[victim]);

        rc_restores(before_insert);
        rc_insert_gap(ER_PROF_A, rid_at, target, er_rid_next++, item);
        if (item == null) begin
          env_fail($sformatf("round %0d: no priority left around position %0d", n, target));
          break;
        end
        rv_status($sformatf("round %0d: insert that fills block %0d", n, x), item, ST_OK);
        rc_wait_restore(before_insert, 2000, moved);
        rv_inject(ET_RIDMAP, 24'(victim), n % 5, 6 + n % 5, 1'b1);
        env_idle(16 * n);
        rc_restores(at_delete);
        env_cmd_start(rnd_simple_cmd(OP_DELETE, victim), item);
        rv_status($sformatf("round %0d: DELETE of rule %0d after its map entry was lost", n, victim
                  ), item, ST_OK);
        if (!rc_ok(item)) begin
          $display("%s: round %0d, DELETE answered %s %0d cycles after its first beat, rounds stop",
                   name, n, item.cpl_seen ? status_name(item.cpl_beats[0][CPL_STATUS_LSB+:8]
                   ) : "nothing", item.cpl_first_valid - item.first_beat);
          refused = 1'b1;
          break;
        end
        er_restore_rest(name);
        rc_restores(at_rest);
        $display("%s: round %0d, restoration moves %0d before the DELETE, %0d in all", name, n,
                 at_delete - before_insert, at_rest - before_insert);
        if (at_delete != before_insert && at_rest != at_delete) met++;

        rv_command($sformatf("round %0d: READ of the deleted rule", n), rnd_simple_cmd(
                   OP_READ, victim), ST_RID_UNKNOWN);
        env_idle(UPD_AIM_AFTER);
        rv_command($sformatf("round %0d: INSERT of rule ID %0d again", n, victim), er_insert_cmd(
                   victim, ER_PROF_A, $urandom_range(60000, 1000), $urandom()), ST_OK);
        er_targets.delete();
        if (model.rid_rule.exists(victim)) er_targets.push_back(model.rid_rule[victim]);
        env_idle(UPD_AIM_AFTER);
        rv_command($sformatf("round %0d: DELETE of the new rule %0d", n, victim), rnd_simple_cmd(
                   OP_DELETE, victim), ST_OK);
        er_targets.delete();
      end
      er_stop = 1'b1;
    end
  join
  env_drain();
  $display("%s: %0d rounds deleted the rule between restoration moves", name, met);
  checks++;
  if (met == 0 && !refused)
    env_fail($sformatf("%s: no DELETE arrived between restoration moves", name));
  er_readback();
  er_finish(name, 1'b0);
endtask

// ============================================================================
// Rebuild places: lost records and a fifth row
// ============================================================================

// profile of a row, one profile per pair from A
function automatic int rc_row_prof(int row);
  return ER_PROF_A + row / 2;
endfunction

// one profile per pair, each filled to half its positions
task automatic rc_places_setup(int pairs);
  er_begin();
  for (int q = 0; q < pairs; q++) er_profile(rc_row_prof(2 * q), q);
  for (int q = 0; q < pairs; q++)
    er_fill(rc_row_prof(2 * q), model.position_count(rc_row_prof(2 * q)) / 2);
  er_keep = 1'b1;
  er_read_pct = 0;
endtask

// Rows each lose the record of a live rule and then have array words fail,
// one rebuild per word, so four rebuilds meet lost records. A double-bit
// error in the next row must still be rebuilt within the limit. The rows
// with lost records stay flagged until their rules are deleted. At full
// size four rows take one rebuild each. The small build has four rows, so
// two rows take two each, the second word failing after the first rebuild
// of its row has read the row, which gives it a rebuild of its own.
task automatic rc_lost_fifth(string name, int lost_rows, int words);
  acl_rule      skip       [$];
  acl_rule      victims    [$];
  acl_err_event e          [$];
  acl_err_event fifth;
  acl_err_event lost;
  longint       release_at;
  longint       span;

  if (ROWS < lost_rows + 2) begin
    env_fail($sformatf("%s needs %0d rows, the build has %0d", name, lost_rows + 2, ROWS));
    return;
  end
  model.inject_present[ET_SHADOW] = 1'b1;
  rc_places_setup(lost_rows / 2 + 1);

  env_set_line_rate();
  fork
    er_lookups();
    begin
      env_idle(300);
      for (int row = 0; row < lost_rows; row++) begin
        acl_rule r;
        int      pos;
        er_rule_in_row(rc_row_prof(row), row, skip, r, pos);
        if (r == null) begin
          env_fail($sformatf("%s: no rule in row %0d", name, row));
          continue;
        end
        skip.push_back(r);
        victims.push_back(r);
        er_inject($sformatf("lost record of rule %0d in row %0d", r.rid, row), ET_SHADOW,
                  er_shadow_addr(row, pos % SLOTS), 0, 5, 2, lost);
        rv_command($sformatf("READ of lost rule %0d", r.rid), rnd_simple_cmd(OP_READ, r.rid),
                   ST_LOST_RECORD);
      end
      env_idle(400);

      for (int w = 0; w < words; w++) begin
        int stage = (w == 0) ? ER_STAGE_ALL : ER_STAGE_ALL2;
        for (int row = 0; row < lost_rows; row++) begin
          acl_err_event x;
          er_inject($sformatf("array error %0d in row %0d", w, row), ET_ARRAY, er_array_addr(
                    row, stage, 0), er_check_bit(row % 3), er_check_bit(3 + row % 3), 2, x);
          er.reach_word(x, row, stage, 0);
          e.push_back(x);
        end
        foreach (e[i]) er_wait_flag(e[i]);
        env_idle(ER_RBD_LIMIT);
      end
      env_idle(ER_RBD_LIMIT);

      er_inject($sformatf("array error in row %0d", lost_rows), ET_ARRAY, er_array_addr(
                lost_rows, ER_STAGE_ALL, 0), er_check_bit(1), er_check_bit(4), 2, fifth);
      er.reach_word(fifth, lost_rows, ER_STAGE_ALL, 0);
      er_wait_flag(fifth);
      er_wait_clean(fifth, 4 * ER_RBD_LIMIT);
      span = (fifth.clean_read >= 0) ? fifth.clean_read - fifth.first_fail :
          sys.cycle - fifth.first_fail;
      measure_count({name, "_rebuild"}, span, "cycles", longint'(ER_RBD_LIMIT),
                    fifth.clean_read >= 0 && span <= longint'(ER_RBD_LIMIT));

      release_at = sys.cycle;
      foreach (victims[i])
      rv_command($sformatf("DELETE of lost rule %0d", victims[i].rid), rnd_simple_cmd(
                 OP_DELETE, victims[i].rid), ST_OK);
      foreach (e[i]) er_wait_clean(e[i]);
      for (int q = 0; q < lost_rows / 2; q++)
      er_expect_flagged($sformatf("%s: pair %0d held by its lost records", name, q), rc_row_prof(
                        2 * q), e[2*q].first_fail + LATENCY_LIMIT, release_at);
      env_idle(500);
      model.shadow_read();
      er_check_counts("four lost records and a fifth row");
      er_stop = 1'b1;
    end
  join
  env_drain();
  er_expect_idle_repair(name);
  er_readback();
  er_finish(name, 1'b0);
  model.inject_present[ET_SHADOW] = 1'b0;
endtask

// Lookups as er_lookups, with the VLAN flag clear, so that every key
// holds nibble 0 at the zero stage
task automatic rc_lookups();
  while (!er_stop) begin
    acl_rule    r = null;
    int         prof = er_profiles[rnd_pick(er_profiles.size())];
    lk_beat_t   d;
    acl_lk_item item;
    while (lk.outstanding() > 16 || rc_hold) @(posedge clk);
    if ($urandom_range(99, 0) < 80) r = rnd_some_rule(prof);
    if (r != null) d = rnd_beat_for(r, model.prof_ctrl(prof), $urandom_range(99, 0) < 5);
    else d = hdr_pack(hdr_random());
    d[LK_HVALID_LSB+HV_VLAN] = 1'b0;
    item = lk.send(d, lk_user(prof, $urandom_range(1518, 60)));
    er_kept.push_back(item);
  end
endtask

// One lookup of each damaged profile with the VLAN flag set, which reads the
// hidden word of its own row
task automatic rc_trigger(int pairs, ref acl_lk_item items[$]);
  for (int q = 0; q < pairs; q++) begin
    hdr_t h = hdr_random();
    h.hvalid[HV_VLAN] = 1'b1;
    h.vlan[11:0] = RC_HIDDEN_VID;
    items.push_back(lk.send(hdr_pack(h), lk_user(rc_row_prof(2 * q), 64)));
  end
  foreach (items[i]) while (items[i].accept < 0) @(posedge clk);
endtask

// Flags of one profile between a finding result and the end of a round:
// flagged first, then clean, and never flagged again. Returns the first
// clean accept cycle, -1 when none.
function automatic longint rc_flag_window(string what, int prof, longint detect, longint upto);
  int     late = 0;
  int     seen = 0;
  bit     first_flagged = 1'b0;
  longint first_clean = -1;
  longint last_flag = -1;
  foreach (er_kept[i]) begin
    acl_lk_item l = er_kept[i];
    if (!l.done || int'(l.user[LK_USER_PROF_LSB+:4]) != prof) continue;
    if (l.accept <= detect || l.accept >= upto) continue;
    if (seen++ == 0) first_flagged = l.result[RS_FAILSAFE];
    if (l.result[RS_FAILSAFE]) begin
      last_flag = l.accept;
      if (first_clean >= 0) late++;
    end else if (first_clean < 0) first_clean = l.accept;
  end
  checks++;
  if (seen == 0)
    env_fail($sformatf("%s: no lookup of profile %0d after cycle %0d", what, prof, detect));
  else if (!first_flagged)
    env_fail($sformatf(
             "%s: profile %0d answered without the error flag at cycle %0d, after the finding result at %0d",
             what,
             prof,
             first_clean,
             detect
             ));
  else if (late > 0)
    env_fail($sformatf(
             "%s: profile %0d clean from cycle %0d, then %0d flagged lookups up to cycle %0d",
             what,
             prof,
             first_clean,
             late,
             last_flag
             ));
  return first_clean;
endfunction

// Flags of one profile after the result of the lookup that found its error:
// flagged from then on, then clean, and never flagged again. Returns the
// first clean accept cycle.
function automatic longint rc_flag_run(string what, int prof, longint detect);
  int     flagged = 0;
  longint first_clean = rc_flag_window(what, prof, detect, ER_NEVER);
  foreach (er_kept[i]) begin
    acl_lk_item l = er_kept[i];
    if (!l.done || int'(l.user[LK_USER_PROF_LSB+:4]) != prof) continue;
    if (l.accept > detect && l.result[RS_FAILSAFE]) flagged++;
  end
  $display("%s: profile %0d, %0d flagged lookups, first clean %0d cycles after the finding result",
           what, prof, flagged, (first_clean < 0) ? -1 : first_clean - detect);
  return first_clean;
endfunction

// One row in each of five pairs has the hidden word damaged, and a lookup
// of each of the five profiles with the VLAN flag set finds them together,
// so one of them must wait for a rebuild place. No other lookup has the
// VLAN flag, so only the row flags can flag them, and each profile must be
// flagged from detection until its rebuild ends.
task automatic rc_waiting_flag();
  string        name = "b3_waiting_flag";
  int           pairs = 5;
  acl_err_event e                        [$];
  acl_lk_item   triggers                 [$];
  longint       ended                    [$];

  if (PAIRS < 5) begin
    env_fail($sformatf("%s needs five pairs, the build has %0d", name, PAIRS));
    return;
  end
  rc_places_setup(pairs);
  for (int q = 0; q < pairs; q++)
    reg_wr(reg_prof(rc_row_prof(2 * q), REG_PROF_CTRL), {24'd0, 8'h10 | 8'(KTYPE_IPV4)});

  env_set_line_rate();
  fork
    rc_lookups();
    begin
      env_idle(300);
      for (int q = 0; q < pairs; q++) begin
        acl_err_event x;
        er_inject($sformatf("hidden word of row %0d", 2 * q), ET_ARRAY, er_array_addr(
                  2 * q, ER_STAGE_ALL, RC_HIDDEN_WORD), er_check_bit(q % 3), er_check_bit(3 + q % 3
                  ), 2, x);
        er.reach_word(x, 2 * q, ER_STAGE_ALL, RC_HIDDEN_WORD);
        e.push_back(x);
      end
      env_idle(500);
      foreach (e[i]) expect_eq({e[i].name, ": flagged lookups before the trigger"}, e[i].fails, 0);
      rc_trigger(pairs, triggers);
      $display("%s: trigger lookups accepted from cycle %0d", name, triggers[0].accept);
      env_idle(8 * ER_RBD_LIMIT);
      er_stop = 1'b1;
    end
  join
  env_drain();

  foreach (e[i]) begin
    longint found = triggers[i].result_cycle;
    longint clean = rc_flag_run(name, rc_row_prof(2 * i), found);
    checks++;
    if (!triggers[i].done || !triggers[i].result[RS_FAILSAFE])
      env_fail($sformatf("%s: the lookup that reads row %0d's word was not flagged", name, 2 * i));
    if (clean < 0) env_fail($sformatf("%s: row %0d never seen repaired", name, 2 * i));
    else begin
      e[i].closed = clean;
      ended.push_back(clean - triggers[i].accept);
    end
  end
  ended.sort();
  if (ended.size() == 5) begin
    measure_count({name, "_four_rows"}, ended[3], "cycles", longint'(ER_RBD_LIMIT),
                  ended[3] <= longint'(ER_RBD_LIMIT));
    measure_count({name, "_fifth_row"}, ended[4], "cycles", 2 * longint'(ER_RBD_LIMIT),
                  ended[4] <= 2 * longint'(ER_RBD_LIMIT));
  end
  er_check_counts("rows found together");
  er_expect_idle_repair(name);
  er_readback();

  // only the trigger lookups read the hidden word
  foreach (e[i]) e[i].reach = ER_READ_NONE;
  er_finish(name, 1'b0);
endtask

// one lookup of a profile with the VLAN flag set, reading word w of stage 30
task automatic rc_trigger_word(int prof, int word, output acl_lk_item item);
  hdr_t h = hdr_random();
  h.hvalid[HV_VLAN] = 1'b1;
  h.vlan[11:0] = 12'(word << 2);
  item = lk.send(hdr_pack(h), lk_user(prof, 64));
endtask

// The small build has two pairs, so the five rebuilds of B3 come from four
// words of pair 0 and one of row 2. Rows 0 and 1 each get a word found by
// one lookup, and after a gap each a second word, which takes a rebuild of
// its own when its row's reads have started. Row 2's word is found right
// after, as the fifth. Only lookups with the VLAN flag read these words, so
// profile B's flags come from row 2's reasons alone. The gap is swept over
// the rounds, and round 0, with row 2's word alone, gives the time of a
// rebuild that does not wait. The rounds in which row 2 took longer than
// that show a wait for a place, and at least one must.
task automatic rc_waiting_flag_small(int rounds);
  string  name = "b3_waiting_flag_small";
  int     words_a                        [4] = '{5, 6, 7, 8};
  int     rows_a                         [4] = '{0, 1, 0, 1};
  int     alone = -1;
  int     waited = 0;
  longint slowest = 0;

  if (PAIRS < 2) begin
    env_fail($sformatf("%s needs two pairs, the build has %0d", name, PAIRS));
    return;
  end
  rc_hold = 1'b0;
  rc_places_setup(2);
  for (int q = 0; q < 2; q++)
    reg_wr(reg_prof(rc_row_prof(2 * q), REG_PROF_CTRL), {24'd0, 8'h10 | 8'(KTYPE_IPV4)});

  env_set_line_rate();
  fork
    rc_lookups();
    begin
      env_idle(300);
      for (int n = 0; n < rounds; n++) begin
        int           gap = (n == 0) ? 0 : 4 * (n - 1);
        acl_err_event a                                [$];
        acl_err_event b;
        acl_lk_item   t                                [4];
        acl_lk_item   tb;
        longint       round_end;
        longint       clean_a;
        longint       clean_b;
        longint       took;

        if (n > 0)
          for (int i = 0; i < 4; i++) begin
            acl_err_event x;
            er_inject($sformatf("round %0d, word %0d of row %0d", n, words_a[i], rows_a[i]),
                      ET_ARRAY, er_array_addr(rows_a[i], ER_STAGE_ALL, words_a[i]), er_check_bit(
                      i % 3), er_check_bit(3 + i % 3), 2, x);
            er.reach_word(x, rows_a[i], ER_STAGE_ALL, words_a[i]);
            a.push_back(x);
          end
        er_inject($sformatf("round %0d, word 5 of row 2", n), ET_ARRAY, er_array_addr(
                  2, ER_STAGE_ALL, 5), er_check_bit(1), er_check_bit(4), 2, b);
        er.reach_word(b, 2, ER_STAGE_ALL, 5);
        env_idle(300);
        foreach (a[i])
        expect_eq({a[i].name, ": flagged lookups before the trigger"}, a[i].fails, 0);
        expect_eq({b.name, ": flagged lookups before the trigger"}, b.fails, 0);

        rc_hold = 1'b1;
        while (lk.outstanding() > 0) @(posedge clk);
        if (n > 0) begin
          rc_trigger_word(ER_PROF_A, words_a[0], t[0]);
          rc_trigger_word(ER_PROF_A, words_a[1], t[1]);
          while (t[1].accept < 0) @(posedge clk);
          repeat (gap) @(posedge clk);
          rc_trigger_word(ER_PROF_A, words_a[2], t[2]);
          rc_trigger_word(ER_PROF_A, words_a[3], t[3]);
        end
        rc_trigger_word(ER_PROF_B, 5, tb);
        while (tb.accept < 0) @(posedge clk);
        rc_hold = 1'b0;
        env_idle(4 * ER_RBD_LIMIT);
        while (!tb.done || (n > 0 && !t[3].done)) @(posedge clk);
        round_end = sys.cycle;

        checks++;
        if (!tb.result[RS_FAILSAFE])
          env_fail($sformatf("%s: round %0d, row 2's finding lookup not flagged", name, n));
        clean_b = rc_flag_window($sformatf("%s round %0d", name, n), ER_PROF_B, tb.result_cycle,
                                 round_end);
        took = (clean_b < 0) ? round_end - tb.accept : clean_b - tb.accept;
        if (n > 0) begin
          for (int i = 0; i < 4; i++) begin
            checks++;
            if (!t[i].result[RS_FAILSAFE])
              env_fail($sformatf(
                       "%s: round %0d, finding lookup %0d of profile A not flagged", name, n, i));
          end
          clean_a = rc_flag_window($sformatf("%s round %0d", name, n), ER_PROF_A, t[3].result_cycle,
                                   round_end);
          if (clean_a < 0)
            env_fail($sformatf("%s: round %0d, pair 0 never seen repaired", name, n));
          else begin
            foreach (a[i]) a[i].closed = clean_a;
            measure_count($sformatf("%s_pair0_round%0d", name, n), clean_a - t[0].accept, "cycles",
                          longint'(ER_RBD_LIMIT), clean_a - t[0].accept <= longint'(ER_RBD_LIMIT));
          end
        end
        if (clean_b < 0) env_fail($sformatf("%s: round %0d, row 2 never seen repaired", name, n));
        else b.closed = clean_b;
        if (n == 0) alone = took;
        else begin
          $display(
              "%s: round %0d, gap %0d cycles between the finding lookups, row 2 %0d cycles (%0d alone)",
              name, n, t[2].accept - t[1].accept, took, alone);
          if (took > alone + 16) waited++;
          if (took > slowest) slowest = took;
        end
        er_check_counts($sformatf("round %0d", n));
        foreach (a[i]) a[i].reach = ER_READ_NONE;
        b.reach = ER_READ_NONE;
      end
      er_stop = 1'b1;
    end
  join
  env_drain();

  measure_count({name, "_fifth_row"}, slowest, "cycles", 2 * longint'(ER_RBD_LIMIT),
                slowest <= 2 * longint'(ER_RBD_LIMIT));
  $display("%s: row 2 waited for a place in %0d of %0d rounds", name, waited, rounds - 1);
  checks++;
  if (waited == 0) env_fail($sformatf("%s: no round made row 2 wait for a place", name));
  er_expect_idle_repair(name);
  er_readback();
  er_finish(name, 1'b0);
endtask

// ============================================================================
// Back-to-back inserts into neighbouring full blocks
// ============================================================================

// Both pairs of one profile at 90%. Blocks k and k+1 are brought to one
// free position each, then four inserts go back to back: two that fill
// those positions without moves, and two whose gaps lie inside the now full
// blocks, so each of the last two needs a chain.
task automatic rc_back_to_back();
  string       name = "back_to_back_blocks";
  int          rid_at                       [$];
  int          positions;
  int          blocks;
  int          k;
  int          fills                        [2];
  int          middle                       [2];
  acl_cmd_item item                         [4];
  longint      took                         [2];
  bit          ready = 1'b1;

  er_begin();
  er_profile(ER_PROF_A, 0);
  rnd_bind(1, ER_PROF_A);
  rnd_wait_commands();
  positions = model.position_count(ER_PROF_A);
  blocks = positions / RC_BLOCK;
  er_fill(ER_PROF_A, (positions * 9 + 9) / 10);
  er_read_pct = 30;
  k = blocks / 2 - 1;

  env_set_line_rate();
  fork
    er_lookups();
    begin
      er_restore_rest(name);
      er_block_map(ER_PROF_A, positions, rid_at);

      // one free position left in each of the two blocks
      for (int b = k; b <= k + 1; b++) begin
        while (er_block_free(
            rid_at, b
        ) > 1) begin
          int spare = -1;
          bit ok;
          for (int p = b * RC_BLOCK; p < (b + 1) * RC_BLOCK && spare < 0; p++) begin
            int first;
            int last;
            int prio;
            if (rid_at[p] >= 0) continue;
            er_gap_of(rid_at, p, first, last, prio);
            if (prio >= 0 && first / RC_BLOCK == b && last / RC_BLOCK == b) spare = p;
          end
          if (spare < 0) break;
          er_insert_at($sformatf("fill block %0d down to one free position", b), rid_at, spare,
                       er_rid_next++, ok);
          if (!ok) break;
        end
      end
      er_restore_rest(name);
      er_block_map(ER_PROF_A, positions, rid_at);

      // the free position and a gap between two rules in the middle
      for (int i = 0; i < 2; i++) begin
        int b = k + i;
        fills[i]  = -1;
        middle[i] = -1;
        for (int p = b * RC_BLOCK; p < (b + 1) * RC_BLOCK; p++) if (rid_at[p] < 0) fills[i] = p;
        for (int p = b * RC_BLOCK + 4; p < (b + 1) * RC_BLOCK - 4 && middle[i] < 0; p++)
        if (rid_at[p] >= 0 && rid_at[p+1] >= 0 && p + 1 != fills[i] &&
            int'(model.rid_rule[rid_at[p]].prio) - int'(model.rid_rule[rid_at[p+1]].prio) >= 2)
          middle[i] = p;
        checks++;
        if (fills[i] < 0 || middle[i] < 0 || er_block_free(rid_at, b) != 1) begin
          env_fail($sformatf(
                   "block %0d: %0d free positions, no insert point", b, er_block_free(rid_at, b)));
          ready = 1'b0;
        end
      end
      if (ready) begin

        rc_insert_gap(ER_PROF_A, rid_at, fills[0], er_rid_next++, item[0]);
        rc_insert_gap(ER_PROF_A, rid_at, fills[1], er_rid_next++, item[1]);
        for (int i = 0; i < 2; i++) begin
          int hi = model.rid_rule[rid_at[middle[i]]].prio;
          int lo = model.rid_rule[rid_at[middle[i]+1]].prio;
          env_cmd_start(er_insert_cmd(er_rid_next++, ER_PROF_A, (hi + lo) / 2, $urandom()),
                        item[2+i]);
        end
        foreach (item[i])
        if (item[i] != null) rv_status($sformatf("insert %0d", i), item[i], ST_OK);
        for (int i = 0; i < 2; i++) begin
          acl_cmd_item c = item[2+i];
          if (!rc_ok(c)) continue;
          took[i] = c.cpl_first_valid - c.first_beat;
          $display(
              "%s: insert into full block %0d completed %0d cycles after its first beat, %0d moves",
              name, k + i, took[i], rc_moves(c));
          measure_count($sformatf("%s_insert_%0d", name, i + 1), took[i], "cycles",
                        longint'(UPDATE_LIMIT), took[i] <= longint'(UPDATE_LIMIT));
        end
      end
      er_restore_rest(name);
      er_stop = 1'b1;
    end
  join
  env_drain();
  er_readback();
  er_finish(name, 1'b0);
endtask

// ============================================================================
// Lost record during a move chain
// ============================================================================

localparam int LM_RULES = 15;
localparam int LM_NEW_RID = 15;
localparam int LM_BIT0 = 1;
localparam int LM_BIT1 = 3;
localparam int LM_SETTLE = 300;
localparam int LM_UPDATE_LIMIT = 392;

typedef struct {
  longint   offset;
  bit [7:0] insert_status;
  int       moves;
  int       position;
  longint   took;
  bit [7:0] victim_status;
  bit [7:0] next_status;
  int       wrong;
  int       widened;
  int       flagged;
  int       looked;
  int       errors;
  longint   first_cycle;
  longint   last_cycle;
  bit       done;
} lm_run_t;

bit lm_stop;
acl_lk_item lm_looks[$];
bit [11:0] lm_keys[$];

function automatic bit [15:0] lm_prio(int k);
  return 16'(2000 - 100 * k);
endfunction

function automatic cmd_beats_t lm_rule_cmd(int rid, bit [15:0] prio, bit [11:0] key,
                                           bit any_key = 1'b0);
  bit [383:0] value = '0;
  bit [383:0] mask = '0;
  value[K4_SIP_LSB+:32] = {20'($urandom()), key};
  if (!any_key) mask[K4_SIP_LSB+:32] = '1;
  return rnd_rule_cmd(
      OP_INSERT, rid, ER_PROF_A, 1'b0, prio, {32'h0000_4C00 | 32'(rid), $urandom()}, value, mask
  );
endfunction

// Three lookups in four carry the victim's key, and the rest a key one
// stored bit away from it, which no rule of exact keys may match, or the key
// that the new rule shares with another rule.
task automatic lm_lookups(acl_rule victim, acl_rule shared);
  while (!lm_stop) begin
    int      pick = $urandom_range(99, 0);
    acl_rule r = victim;
    while (lk.outstanding() > 16) @(posedge clk);
    if (pick >= 88) r = shared;
    else if (pick >= 75) begin
      r = victim.copy();
      r.value[K4_SIP_LSB+$urandom_range(11, 0)] ^= 1'b1;
    end
    lm_looks.push_back(lk.send(rnd_beat_for(r, model.prof_ctrl(ER_PROF_A)), lk_user(ER_PROF_A, 64)
                       ));
  end
endtask

// 15 rules in priority order with the free position at one end. A filler
// rule at that end fills the pair, so every rule has one place, and its
// delete leaves the end free.
task automatic lm_setup(string name, bit reverse, output bit ok);
  bit [11:0] used[bit [11:0]];
  ok = 1'b1;
  er_begin(0);
  reg_wr(REG_CTRL, 32'd0);
  axil.max_delay = 0;
  er_profile(ER_PROF_A, 0);

  lm_keys.delete();
  while (lm_keys.size() < LM_RULES + 1) begin
    bit [11:0] key = 12'($urandom());
    if (used.exists(key)) continue;
    used[key] = key;
    lm_keys.push_back(key);
  end
  for (int k = 0; k < LM_RULES; k++) rnd_issue(lm_rule_cmd(k, lm_prio(k), lm_keys[k]));
  rnd_issue(lm_rule_cmd(LM_NEW_RID, reverse ? 16'd3000 : 16'd10, lm_keys[LM_RULES]));
  rnd_wait_commands();
  rv_command("DELETE of the filler", rnd_simple_cmd(OP_DELETE, LM_NEW_RID), ST_OK);

  for (int k = 0; k < LM_RULES; k++) begin
    int pos;
    er_pos_of(k, pos);
    checks++;
    if (pos != (reverse ? k + 1 : k)) begin
      env_fail($sformatf(
               "%s: rule %0d of the setup at position %0d, expected %0d",
               name,
               k,
               pos,
               reverse ? k + 1 : k
               ));
      ok = 1'b0;
    end
  end
endtask

task automatic lm_go(string name, bit [23:0] addr, int row, output acl_axil_write w);
  acl_err_event e;
  bit           busy;
  e = er.add(name, ET_SHADOW, addr, LM_BIT0, LM_BIT1, 2, sys.cycle, ER_NEVER, 1'b0);
  e.row = row;
  e.reach = ER_MAY_FLAG;
  er_go_wait(ET_SHADOW, 2, e, 1'b0, w, busy);
  if (busy) env_fail($sformatf("%s: shadow injection still busy after %0d cycles", name, ER_GO_LIMIT));
endtask

task automatic lm_read(int rid, output bit [7:0] status, output int pos);
  acl_cmd_item item;
  env_cmd_start(rnd_simple_cmd(OP_READ, rid), item);
  env_cmd_done(item);
  status = item.cpl_beats[0][CPL_STATUS_LSB+:8];
  pos = item.cpl_beats[0][CPL_POS_LSB+:16];
endtask

// One INSERT whose chain moves every rule, with the GO write of a double-bit
// injection into the victim's record started lead cycles after the INSERT
// (before it when negative). A baseline run injects nothing.
task automatic lm_run(string name, bit reverse, int victim_pos, int word, int lead, bit baseline,
                      output lm_run_t res);
  int                   victim_rid = reverse ? victim_pos - 1 : victim_pos;
  int                   next_pos = reverse ? victim_pos + 1 : victim_pos - 1;
  int                   next_rid = reverse ? next_pos - 1 : next_pos;
  bit            [23:0] addr = acl_model::shadow_addr(victim_pos / SLOTS, victim_pos % SLOTS, word);
  int                   errors_before = env.total_errors();
  int                   lost = 0;
  int                   last_pos = -1;
  int                   last_rid = -1;
  bit                   ok;
  bit            [31:0] ded;
  bit            [31:0] head0;
  bit            [31:0] head1;
  acl_rule              victim;
  acl_rule              shared;
  acl_cmd_item          item;
  acl_axil_write        w;

  res = '{default: 0};
  res.offset = -1;
  res.first_cycle = sys.cycle;
  lm_setup(name, reverse, ok);
  if (!ok) begin
    res.errors = env.total_errors() - errors_before;
    return;
  end
  victim = model.rid_rule[victim_rid];
  shared = model.rid_rule[reverse?0 : LM_RULES-1];
  if (!baseline) begin
    int unsigned candidates[$] = '{victim_rid, next_rid};
    model.chain_through(victim_pos, candidates);
    er_inject_prep(addr, LM_BIT0, LM_BIT1);
  end

  // new rule at the far end: first and sharing the last rule's key, or last
  // and matching every key
  lm_stop = 1'b0;
  lm_looks.delete();
  env_set_lk_rate(93);
  fork
    lm_lookups(victim, shared);
    begin
      env_idle(100);
      fork
        begin
          env_idle((lead < 0) ? -lead : 0);
          env_cmd_start(reverse ? lm_rule_cmd(LM_NEW_RID, 16'd10, 12'd0, 1'b1) : lm_rule_cmd(
                        LM_NEW_RID, 16'd3000, lm_keys[LM_RULES-1]), item);
        end
        if (!baseline) begin
          env_idle((lead > 0) ? lead : 0);
          lm_go(name, addr, victim_pos / SLOTS, w);
        end
      join
      env_cmd_done(item);
      env_idle(LM_SETTLE);
      lm_stop = 1'b1;
    end
  join
  env_drain();

  res.insert_status = item.cpl_beats[0][CPL_STATUS_LSB+:8];
  res.moves = item.cpl_beats[0][CPL_MOVES_LSB+:8];
  res.position = item.cpl_beats[0][CPL_POS_LSB+:16];
  res.took = item.cpl_first_valid - item.first_beat;
  if (!baseline)
    res.offset = ((w.aw_handshake > w.w_handshake) ? w.aw_handshake :
                                   w.w_handshake) - item.first_beat;
  foreach (lm_looks[i]) begin
    acl_lk_item l = lm_looks[i];
    bit         hit_victim = l.result[RS_HIT] && int'(l.result[RS_RID_LSB+:RS_RID_W]) == victim_rid;
    if (!l.done) continue;
    if (l.result[RS_FAILSAFE]) res.flagged++;
    else if (victim.hit_by(acl_model::build_key(l.beat, model.prof_ctrl(ER_PROF_A), '0))) begin
      res.looked++;
      if (!hit_victim) res.wrong++;
    end else if (hit_victim) res.widened++;
  end

  // an OK INSERT has moved every rule and put the new one at the far end
  if (res.insert_status == ST_OK) begin
    expect_eq($sformatf("%s: moves of the INSERT", name), res.moves, LM_RULES);
    expect_eq($sformatf("%s: position of the new rule", name), res.position,
              reverse ? 2 * SLOTS - 1 : 0);
  end

  // rule order from READs, the lost rule at most one of the two
  for (int k = 0; k <= LM_RULES; k++) begin
    bit [7:0] status;
    int       pos;
    int       rid = reverse ? k : ((k == 0) ? LM_NEW_RID : k - 1);
    if (!model.rid_rule.exists(rid)) continue;
    lm_read(rid, status, pos);
    if (rid == victim_rid) res.victim_status = status;
    if (rid == next_rid) res.next_status = status;
    if (status == ST_LOST_RECORD) lost++;
    if (status != ST_OK) continue;
    checks++;
    if (pos <= last_pos)
      env_fail($sformatf(
               "%s: rule %0d at position %0d follows rule %0d at position %0d",
               name,
               rid,
               pos,
               last_rid,
               last_pos
               ));
    last_pos = pos;
    last_rid = rid;
  end
  expect_range($sformatf("%s: rules whose READ answers LOST_RECORD", name), lost, 0,
               baseline ? 0 : 1);
  checks++;
  if (res.victim_status == ST_LOST_RECORD && res.insert_status == ST_OK)
    env_fail($sformatf(
             "%s: INSERT answered OK with %0d moves, so rule %0d was moved, yet its READ answers LOST_RECORD",
             name,
             res.moves,
             victim_rid
             ));

  // counted and logged once, unless a stale copy was written over unread
  er_read(reg_err_ded(ET_SHADOW), ded);
  expect_range($sformatf("%s: ERR[3].DED", name), ded, (lost > 0) ? 1 : 0, baseline ? 0 : 1);
  if (ded == 1) begin
    er_read(REG_LOG_HEAD0, head0);
    er_read(REG_LOG_HEAD1, head1);
    expect_eq($sformatf("%s: table and kind of the log entry", name), head0[3:0], {1'b1, ET_SHADOW
              });
    expect_eq($sformatf("%s: address of the log entry", name), head1[23:0], addr);
  end

  // a lost rule is deleted and its key then misses
  for (int rid = 0; rid <= LM_NEW_RID; rid++) begin
    if (!model.rid_rule.exists(rid) || !model.record_lost(model.rid_rule[rid])) continue;
    rv_command($sformatf("%s: DELETE of lost rule %0d", name, rid), rnd_simple_cmd(OP_DELETE, rid),
               ST_OK);
    rv_command($sformatf("%s: READ of deleted rule %0d", name, rid), rnd_simple_cmd(OP_READ, rid),
               ST_RID_UNKNOWN);
  end
  void'(lk.send(rnd_beat_for(victim, model.prof_ctrl(ER_PROF_A)), lk_user(ER_PROF_A, 64)));
  er_readback();
  res.errors = env.total_errors() - errors_before;
  res.last_cycle = sys.cycle;
  res.done = 1'b1;
endtask

function automatic string lm_line(lm_run_t r, int victim_rid, int next_rid);
  return $sformatf(
      "GO at %0d: INSERT %s, %0d moves, %0d cycles; rule %0d %s, rule %0d %s; %0d victim-key lookups, %0d wrong, %0d neighbour keys hit rule %0d, %0d flagged; %0d errors; cycles %0d to %0d",
      r.offset,
      status_name(
          r.insert_status
      ),
      r.moves,
      r.took,
      victim_rid,
      status_name(
          r.victim_status
      ),
      next_rid,
      status_name(
          r.next_status
      ),
      r.looked,
      r.wrong,
      r.widened,
      victim_rid,
      r.flagged,
      r.errors,
      r.first_cycle,
      r.last_cycle
  );
endfunction

// The GO write is swept from before the INSERT's first beat to past its
// completion, one run from reset per cycle. word < 0 alternates key word 0
// and the meta word.
task automatic lm_sweep(string name, bit reverse, int victim_pos, int word);
  int      victim_rid = reverse ? victim_pos - 1 : victim_pos;
  int      next_rid = reverse ? victim_pos : victim_pos - 1;
  bit      covered                                            [longint];
  string   failing = "";
  int      failed = 0;
  longint  end_at;
  longint  start = sys.cycle;
  lm_run_t base;

  model.inject_present[ET_SHADOW] = 1'b1;
  lm_run(name, reverse, victim_pos, 7, 0, 1'b1, base);
  $display("%s: baseline %s", name, lm_line(base, victim_rid, next_rid));
  expect_eq({name, ": baseline INSERT status"}, base.insert_status, ST_OK);
  measure_count({name, "_chain_time"}, base.took, "cycles", longint'(LM_UPDATE_LIMIT),
                base.took <= longint'(LM_UPDATE_LIMIT));
  end_at = base.took + 2;

  for (int lead = -3; lead < 1000; lead++) begin
    lm_run_t r;
    int      w = (word >= 0) ? word : ((lead % 2 == 0) ? 0 : 7);
    lm_run(name, reverse, victim_pos, w, lead, 1'b0, r);
    $display("%s: word %0d %s", name, w, lm_line(r, victim_rid, next_rid));
    if (r.offset >= 0) covered[r.offset] = 1'b1;
    if (r.errors > 0) begin
      failing = {failing, $sformatf(" %0d", r.offset)};
      failed++;
    end
    if (r.took + 2 > end_at) end_at = r.took + 2;
    if (!r.done || r.offset > end_at) break;
  end
  model.inject_present[ET_SHADOW] = 1'b0;

  for (longint t = 0; t <= base.took; t++) begin
    checks++;
    if (!covered.exists(t)) env_fail($sformatf("%s: no run with GO at %0d", name, t));
  end
  $display("%s: %0d runs in %0d cycles, %0d failing, GO at%s", name, covered.num(),
           sys.cycle - start, failed, failing);
endtask

// ============================================================================
// Dispatcher
// ============================================================================

task automatic recovery_test(input string name, output bit known);
  known = 1'b1;
  case (name)
    "dr16_fresh_slots":      rc_fresh_slots();
    "dr17_restore_chain":    rc_restore_chain(4);
    "dr18_deleted_lost":     rc_deleted_lost();
    "dr19_map_scan":         rc_map_scan(4);
    "b2_lost_fifth":         rc_lost_fifth("b2_lost_fifth", 4, 1);
    "b2_lost_fifth_small":   rc_lost_fifth("b2_lost_fifth_small", 2, 2);
    "b3_waiting_flag":       rc_waiting_flag();
    "b3_waiting_flag_small": rc_waiting_flag_small(12);
    "back_to_back_blocks":   rc_back_to_back();
    "lost_move_chain_key":   lm_sweep(name, 1'b0, 7, 0);
    "lost_move_chain_meta":  lm_sweep(name, 1'b0, 7, 7);
    "lost_move_chain_back":  lm_sweep(name, 1'b1, 8, -1);
    default:                 known = 1'b0;
  endcase
endtask

// ============================================================================
// tests_lostmix.sv: random commands over lost records and damaged words
// ============================================================================

// ============================================================================
// Limits and test state
// ============================================================================

// two narrow profiles and a wide one
localparam int LX_PROFILES[3] = '{5, 6, 12};
localparam int LX_WIDE_PROFILE = 12;
localparam int LX_CMD_WATCHDOG = 200_000;
localparam int LX_SCRUB_IVL = 2000;
localparam int LX_QUIET_LIMIT = 20_000;
localparam int LX_FILLS[3] = '{40, 70, 90};

typedef enum int {
  LX_RECORD_VALID,
  LX_RECORD_DELETED,
  LX_INDEX_ENTRY,
  LX_ROW_BOUND,
  LX_FREE_BITMAP
} lx_kind_e;

// Rebuild bound of a placement word over lost records of positions that hold
// no valid rule, until the datasheet gives its figure
int lx_rebuild_bound;
int lx_fill;
int lx_round;
bit lx_injected[longint];
int lx_deleted[$];
int lx_recent_row;
int lx_kinds[string];
int lx_lost_found;
int lx_rewrites;
longint lx_longest;
int lx_end_checks;
int lx_resync[$];

// injected records, with SCRUB_PASSES read after the injection
typedef struct {
  int        pos;
  bit [31:0] passes;
} lx_scrub_wait_t;
lx_scrub_wait_t lx_scrub_waits[$];

function automatic string lx_kind_name(lx_kind_e kind);
  case (kind)
    LX_RECORD_VALID:   return "record of a valid rule";
    LX_RECORD_DELETED: return "record of a deleted rule's slot";
    LX_INDEX_ENTRY:    return "priority index entry";
    LX_ROW_BOUND:      return "row bound";
    default:           return "free bitmap word";
  endcase
endfunction

function automatic void lx_count(string key);
  lx_kinds[key] = lx_kinds.exists(key) ? lx_kinds[key] + 1 : 1;
endfunction

function automatic bit [7:0] lx_status(acl_cmd_item item);
  return item.cpl_beats[0][CPL_STATUS_LSB+:8];
endfunction

function automatic bit [15:0] lx_prio();
  if ($urandom_range(99, 0) < 60) return 16'(100 * $urandom_range(3, 1));
  return rnd_prio();
endfunction

function automatic int lx_pair_profile(int pair);
  return model.pair_bound[pair] ? int'(model.pair_prof[pair]) : -1;
endfunction

// ============================================================================
// Commands
// ============================================================================

// The oldest command is retired past the in-flight limit. A command that
// waits for a rebuild over lost records may take the rebuild bound, so the
// completion limit is the test's own watchdog.
task automatic lx_retire_one();
  acl_cmd_item item = rnd_inflight.pop_front();
  bit [7:0] status;
  longint took;
  env_cmd_done(item, LX_CMD_WATCHDOG);
  if (!item.cpl_seen) return;
  status = lx_status(item);
  took   = item.cpl_first_valid - item.first_beat;

  // A refusal that the model does not allow leaves the model holding the
  // command's rule, which the block does not hold. The rule is deleted later
  // to bring the two back in step, so that one fault is reported once.
  if (item.beats[0][CMD_OP_LSB+:8] inside {OP_INSERT, OP_MODIFY} && status != ST_OK) begin
    int rid = item.beats[0][CMD_RID_LSB+:12];
    if (model.rid_rule.exists(rid) && model.rid_rule[rid].born == item.version) begin
      $display("lost_mix: command %0d (rid %0d) refused with %s against the model, rule deleted",
               item.seq, rid, status_name(status));
      lx_resync.push_back(rid);
    end
  end
  rnd_status_count[status] = rnd_status_count.exists(status) ? rnd_status_count[status] + 1 : 1;
  if (took > lx_longest) lx_longest = took;
  if (took > rnd_upd_max) rnd_upd_max = took;
endtask

task automatic lx_issue(cmd_beats_t beats, output acl_cmd_item item);
  while (rnd_inflight.size() > 0 && (rnd_inflight[0].cpl_seen || rnd_inflight.size() >= rnd_cmd_limit))
  begin
    lx_retire_one();
  end
  env_cmd_start(beats, item);
  rnd_inflight.push_back(item);
endtask

task automatic lx_flush_resync();
  while (lx_resync.size() > 0) begin
    acl_cmd_item item;
    lx_issue(rnd_simple_cmd(OP_DELETE, lx_resync.pop_front()), item);
  end
endtask

task automatic lx_wait_commands();
  do begin
    while (rnd_inflight.size() > 0) lx_retire_one();
    lx_flush_resync();
  end while (rnd_inflight.size() > 0);
endtask

// one command and its completion, retired in order with the others
task automatic lx_command_done(cmd_beats_t beats, output acl_cmd_item item);
  lx_issue(beats, item);
  lx_wait_commands();
endtask

function automatic cmd_beats_t lx_insert_cmd(int prof, int rid);
  bit [  7:0] ctrl = model.prof_ctrl(prof);
  bit [383:0] value;
  bit [383:0] mask;
  rnd_rule_key(ctrl, value, mask);
  return rnd_rule_cmd(
      OP_INSERT, rid, prof, ctrl[1:0] == KTYPE_IPV6, lx_prio(), rnd_action(), value, mask
  );
endfunction

function automatic cmd_beats_t lx_modify_cmd(acl_rule old);
  bit [  7:0] ctrl = model.prof_ctrl(int'(old.prof));
  bit [383:0] value;
  bit [383:0] mask;
  rnd_rule_key(ctrl, value, mask);
  return rnd_rule_cmd(
      OP_MODIFY, old.rid, int'(old.prof), old.wide, lx_prio(), rnd_action(), value, mask
  );
endfunction

// positions of a rule's records, the odd row too for a wide rule
function automatic void lx_note_deleted(acl_rule r);
  if (r.pos < 0 || r.pos >= POSITIONS) return;
  lx_deleted.push_back(r.pos);
  if (r.wide && r.pos + SLOTS < POSITIONS) lx_deleted.push_back(r.pos + SLOTS);
endfunction

// a random command on a bound profile, steered toward the round's fill
task automatic lx_command(bit no_insert, output cmd_beats_t beats);
  int      bound                     [$];
  int      prof;
  int      positions;
  int      rules;
  int      r = $urandom_range(99, 0);
  acl_rule old;

  foreach (LX_PROFILES[i]) if (model.prof_bound(LX_PROFILES[i])) bound.push_back(LX_PROFILES[i]);
  beats.delete();
  if (bound.size() == 0) return;
  prof = bound[rnd_pick(bound.size())];
  positions = model.position_count(prof);
  rules = model.rule_count(prof);
  old = rnd_some_rule(prof);

  if (!no_insert && (old == null || (100 * rules < lx_fill * positions && r < 55) || r < 20)) begin
    beats = lx_insert_cmd(prof, rnd_free_rid());
    return;
  end
  if (old == null) return;
  if (r < 62) begin
    lx_note_deleted(old);
    beats = rnd_simple_cmd(OP_DELETE, old.rid);
  end else if (r < 80) beats = lx_modify_cmd(old);
  else if (r < 90) beats = rv_action_only(old.rid, prof, rnd_action());
  else beats = rnd_simple_cmd(OP_READ, old.rid);
endtask

// ============================================================================
// Injections
// ============================================================================

// A word is damaged at most once per round, because a second pair of flips
// in a word still waiting for its rebuild would defeat the code.
function automatic bit lx_fresh(bit [2:0] table_id, bit [23:0] addr);
  return !lx_injected.exists(longint'({table_id, addr}));
endfunction

// rows of the bound pairs
function automatic void lx_bound_rows(ref int rows[$]);
  rows.delete();
  for (int q = 0; q < PAIRS; q++)
  if (model.pair_bound[q]) begin
    rows.push_back(2 * q);
    rows.push_back(2 * q + 1);
  end
endfunction

// Picks a word of one kind, or returns 0 when there is none fresh. Shadow
// records name every rule of the pair's profile as a rule that may sit
// there, because moves and restoration change positions unreported.
function automatic bit lx_pick(lx_kind_e kind, output bit [2:0] table_id, output bit [23:0] addr,
                               output int row, output int pos);
  int rows[$];
  lx_bound_rows(rows);
  if (rows.size() == 0) return 1'b0;
  for (int tries = 0; tries < 16; tries++) begin
    row = rows[rnd_pick(rows.size())];
    if (lx_recent_row >= 0 && kind >= LX_INDEX_ENTRY && $urandom_range(99, 0) < 60)
      row = lx_recent_row;
    pos = row * SLOTS + $urandom_range(SLOTS - 1, 0);
    case (kind)
      LX_RECORD_VALID: begin
        int      prof = lx_pair_profile(row / 2);
        acl_rule r;
        if (prof < 0) return 1'b0;
        r = rnd_some_rule(prof);
        if (r == null) return 1'b0;
        pos = r.pos;
        if (r.wide && $urandom_range(1, 0) == 1) pos += SLOTS;
        if (pos < 0 || pos >= POSITIONS) continue;
        row = pos / SLOTS;
        table_id = ET_SHADOW;
        addr = er_shadow_addr(row, pos % SLOTS, ($urandom_range(1, 0) == 0) ? 7 :
                              $urandom_range(ER_KEY_WORDS - 1, 0));
      end
      LX_RECORD_DELETED: begin
        if (lx_deleted.size() == 0) return 1'b0;
        pos = lx_deleted[rnd_pick(lx_deleted.size())];
        row = pos / SLOTS;
        table_id = ET_SHADOW;
        addr = er_shadow_addr(row, pos % SLOTS, ($urandom_range(2, 0) != 0) ? 7 :
                              $urandom_range(ER_KEY_WORDS - 1, 0));
      end
      LX_INDEX_ENTRY: begin
        table_id = ET_PRIO;
        addr = 24'(pos);
      end
      LX_ROW_BOUND: begin
        table_id = ET_PRIO;
        addr = er_bounds_addr(row);
      end
      default: begin
        table_id = ET_PRIO;
        addr = er_bitmap_addr(row, pos % SLOTS);
      end
    endcase
    if (lx_fresh(table_id, addr)) return 1'b1;
  end
  return 1'b0;
endfunction

// one double-bit error, made at an offset around a command
task automatic lx_inject_episode(int step);
  lx_kind_e            kind;
  bit           [ 2:0] table_id;
  bit           [23:0] addr;
  int                  row;
  int                  pos;
  int                  bit0;
  int                  bit1;
  int                  offset = $urandom_range(300, 0) - 40;
  int                  r = $urandom_range(99, 0);
  cmd_beats_t          beats;
  acl_cmd_item         item = null;
  acl_err_event        e;
  string               what;

  if (r < 30) kind = LX_RECORD_VALID;
  else if (r < 45) kind = LX_RECORD_DELETED;
  else if (r < 65) kind = LX_INDEX_ENTRY;
  else if (r < 80) kind = LX_ROW_BOUND;
  else kind = LX_FREE_BITMAP;
  if (!lx_pick(kind, table_id, addr, row, pos)) return;

  // The model must know every rule that can sit at a record when it is
  // lost, so no INSERT is in flight across a shadow injection.
  if (table_id == ET_SHADOW) begin
    int pair_prof = lx_pair_profile(row / 2);
    lx_wait_commands();
    if (pair_prof >= 0 && model.rule_count(pair_prof) > 0) begin
      acl_rule     q   [$];
      int unsigned rids[$];
      model.rules_of(pair_prof, q);
      foreach (q[i]) rids.push_back(q[i].rid);
      model.chain_through(row * SLOTS + pos % SLOTS, rids);
    end
  end
  lx_command(table_id == ET_SHADOW, beats);

  bit0 = er_random_bit(table_id, addr);
  bit1 = er_random_bit(table_id, addr, bit0);
  er_inject_prep(addr, bit0, bit1);
  lx_injected[longint'({table_id, addr})] = 1'b1;
  what = $sformatf(
      "round %0d step %0d: %s, row %0d position %0d, table %0d addr %06h bits %0d/%0d",
      lx_round,
      step,
      lx_kind_name(
          kind
      ),
      row,
      pos,
      table_id,
      addr,
      bit0,
      bit1
  );
  if (beats.size() == 0) er_inject_go(what, table_id, addr, bit0, bit1, 2, e);
  else if (offset < 0) begin
    lx_issue(beats, item);
    while (item.first_beat < 0) @(posedge clk);
    env_idle(-offset);
    er_inject_go(what, table_id, addr, bit0, bit1, 2, e);
  end else begin
    fork
      er_inject_go(what, table_id, addr, bit0, bit1, 2, e);
      begin
        env_idle(offset);
        lx_issue(beats, item);
      end
    join
  end
  if (item != null)
    $display(
        "lost_mix: %s, GO at %0d, command %0d (op %0d rid %0d) first beat at %0d",
        what,
        e.from,
        item.seq,
        beats[0][CMD_OP_LSB+:8],
        beats[0][CMD_RID_LSB+:12],
        item.first_beat
    );
  else $display("lost_mix: %s, GO at %0d", what, e.from);
  if (table_id == ET_SHADOW) begin
    lx_scrub_wait_t w;
    w.pos = row * SLOTS + pos % SLOTS;
    er_read(REG_SCRUB_PASSES, w.passes);
    lx_scrub_waits.push_back(w);
    lx_recent_row = row;
  end
  lx_count(lx_kind_name(kind));
endtask

// Two scrub passes after an injection read every record, so a lost record
// of a position that held no valid rule has been rewritten with the unknown
// state. Commands in flight may have read it before, so they are retired
// before the model is told.
task automatic lx_scrub_check();
  bit [31:0] passes;
  bit        due = 1'b0;
  if (lx_scrub_waits.size() == 0) return;
  er_read(REG_SCRUB_PASSES, passes);
  foreach (lx_scrub_waits[i]) if (passes - lx_scrub_waits[i].passes >= 2) due = 1'b1;
  if (!due) return;
  lx_wait_commands();
  for (int i = lx_scrub_waits.size() - 1; i >= 0; i--) begin
    if (passes - lx_scrub_waits[i].passes < 2) continue;
    model.record_unknown(lx_scrub_waits[i].pos);
    lx_scrub_waits.delete(i);
  end
endtask

// ============================================================================
// End of a round
// ============================================================================

// READ of every rule, and the rule IDs whose records are lost
task automatic lx_read_all(ref int lost[$]);
  int          rids [$];
  acl_cmd_item items[$];
  lost.delete();
  lx_wait_commands();
  foreach (model.rid_rule[rid]) rids.push_back(rid);
  foreach (rids[i]) begin
    acl_cmd_item item;
    lx_issue(rnd_simple_cmd(OP_READ, rids[i]), item);
    items.push_back(item);
  end
  lx_wait_commands();
  foreach (items[i])
    if (items[i].cpl_seen && lx_status(items[i]) == ST_LOST_RECORD) lost.push_back(rids[i]);
endtask

// Rules with lost records are rewritten by a full MODIFY or removed, then
// a pair is sometimes emptied so that it can be bound again.
task automatic lx_rewrite_lost(int lost[$]);
  foreach (lost[i]) begin
    acl_rule     r = model.rid_rule.exists(lost[i]) ? model.rid_rule[lost[i]] : null;
    acl_cmd_item item;
    if (r == null) continue;
    lx_rewrites++;
    if ($urandom_range(99, 0) < 40) begin
      lx_command_done(lx_modify_cmd(r), item);
      $display("lost_mix: round %0d: full MODIFY of lost rule %0d answered %s", lx_round, r.rid,
               item.cpl_seen ? status_name(lx_status(item)) : "nothing");
      if (item.cpl_seen && lx_status(item) == ST_OK) continue;
    end
    lx_note_deleted(r);
    lx_command_done(rnd_simple_cmd(OP_DELETE, r.rid), item);
    $display("lost_mix: round %0d: DELETE of lost rule %0d answered %s", lx_round, r.rid,
             item.cpl_seen ? status_name(lx_status(item)) : "nothing");
    checks++;
    if (item.cpl_seen && lx_status(item) != ST_OK)
      env_fail($sformatf(
               "round %0d: DELETE of rule %0d with a lost record answered %s",
               lx_round,
               r.rid,
               status_name(
                   lx_status(item)
               )
               ));
  end
endtask

task automatic lx_empty_pair(int pair);
  acl_rule q[$];
  int prof = lx_pair_profile(pair);
  acl_cmd_item item;
  if (prof < 0) return;
  model.rules_of(prof, q);
  foreach (q[i]) begin
    if (rnd_pair_of(q[i]) != pair) continue;
    lx_note_deleted(q[i]);
    lx_issue(rnd_simple_cmd(OP_DELETE, q[i].rid), item);
  end
  lx_wait_commands();
endtask

// After the rewrites and the rebuild bound, no record is lost and no word
// waits on one, so every empty pair binds and every profile with room
// places an INSERT.
task automatic lx_round_end();
  int          lost [$];
  int          again[$];
  acl_cmd_item item;

  lx_read_all(lost);
  lx_lost_found += lost.size();
  $display("lost_mix: round %0d: %0d rules, %0d with lost records", lx_round,
           model.rule_count_all(), lost.size());
  lx_rewrite_lost(lost);
  if ($urandom_range(99, 0) < 60) lx_empty_pair($urandom_range(PAIRS - 1, 0));
  lx_wait_commands();
  env_idle(lx_rebuild_bound);
  lx_scrub_check();

  lx_read_all(again);
  foreach (again[i]) begin
    checks++;
    env_fail(
        $sformatf(
        "round %0d: READ of rule %0d answered LOST_RECORD after its rewrite", lx_round, again[i]));
  end

  for (int q = 0; q < PAIRS; q++) begin
    int next = LX_PROFILES[rnd_pick(3)];
    int prev = lx_pair_profile(q);
    if (!model.pair_surely_empty(q)) continue;
    lx_command_done(rnd_simple_cmd(OP_BIND, 0, next, q), item);
    lx_end_checks++;
    checks++;
    $display("lost_mix: round %0d: BIND of empty pair %0d to profile %0d answered %s, %0d cycles",
             lx_round, q, next, item.cpl_seen ? status_name(lx_status(item)) : "nothing",
             item.cpl_first_valid - item.first_beat);
    if (!item.cpl_seen || lx_status(item) == ST_OK) continue;
    env_fail($sformatf(
             "round %0d: BIND of pair %0d, which holds no valid rule, answered %s after a wait of %0d cycles",
             lx_round,
             q,
             status_name(
                 lx_status(item)
             ),
             lx_rebuild_bound
             ));

    // the model took the refused BIND, so the old binding is sent again
    if (prev >= 0 && prev != next) lx_command_done(rnd_simple_cmd(OP_BIND, 0, prev, q), item);
  end

  foreach (LX_PROFILES[i]) begin
    int prof = LX_PROFILES[i];
    if (!model.prof_bound(prof) || model.position_count(prof) <= model.rule_count(prof)) continue;
    lx_command_done(lx_insert_cmd(prof, rnd_free_rid()), item);
    lx_end_checks++;
    checks++;
    $display("lost_mix: round %0d: INSERT into profile %0d (%0d of %0d positions used) answered %s",
             lx_round, prof, model.rule_count(prof), model.position_count(prof),
             item.cpl_seen ? status_name(lx_status(item)) : "nothing");
    if (item.cpl_seen && lx_status(item) == ST_LOST_RECORD && !model.profile_has_lost(prof))
      env_fail($sformatf(
               "round %0d: INSERT into profile %0d with free positions answered LOST_RECORD with no record lost",
               lx_round,
               prof
               ));
  end
endtask

// ============================================================================
// Test
// ============================================================================

// The block is quiet when no command, rebuild or restoration is left over
task automatic lx_expect_quiet(string name);
  bit [31:0] data;
  longint    start = sys.cycle;
  do begin
    env_idle(100);
    er_read(REG_STATUS, data);
  end while ((data[STATUS_ENGINE_BUSY] || data[STATUS_REPAIR]) &&
             sys.cycle - start < longint'(LX_QUIET_LIMIT));
  checks++;
  if (data[STATUS_ENGINE_BUSY] || data[STATUS_REPAIR])
    env_fail($sformatf(
             "%s: STATUS %08h %0d cycles after the last command, the block is not quiet",
             name,
             data,
             LX_QUIET_LIMIT
             ));
endtask

task automatic lost_mix(string name, int rounds, int steps);
  er_begin(LX_SCRUB_IVL);
  model.inject_present[ET_SHADOW] = 1'b1;
  axil.max_delay = 0;
  rnd_cmd_limit = 4;
  lx_rebuild_bound = (ROWS > 2) ? 60_000 : 20_000;
  void'($value$plusargs("rebuild_bound=%d", lx_rebuild_bound));
  lx_kinds.delete();
  lx_lost_found = 0;
  lx_rewrites   = 0;
  lx_longest    = 0;
  lx_end_checks = 0;
  lx_scrub_waits.delete();
  bl_profiles.delete();
  foreach (LX_PROFILES[i]) begin
    rnd_setup_profile(LX_PROFILES[i],
                      (LX_PROFILES[i] == LX_WIDE_PROFILE) ? KTYPE_IPV6 : KTYPE_IPV4);
    bl_profiles.push_back(LX_PROFILES[i]);
  end
  rnd_profiles = bl_profiles;
  for (int q = 0; q < PAIRS; q++) rnd_bind(q, LX_PROFILES[rnd_pick(3)]);
  rnd_wait_commands();

  bl_stop = 1'b0;
  fork
    bl_lookups();
    begin
      for (lx_round = 0; lx_round < rounds; lx_round++) begin
        lx_injected.delete();
        lx_deleted.delete();
        lx_recent_row = -1;
        lx_fill = LX_FILLS[rnd_pick(3)];
        env_set_lk_rate($urandom_range(100, 50));
        $display("lost_mix: round %0d from cycle %0d, fill %0d%%", lx_round, sys.cycle, lx_fill);

        // commands, with double-bit errors among them
        for (int step = 0; step < steps; step++) begin
          if ($urandom_range(99, 0) < 25) lx_inject_episode(step);
          else begin
            cmd_beats_t  beats;
            acl_cmd_item item;
            lx_command(1'b0, beats);
            if (beats.size() > 0) lx_issue(beats, item);
          end
          lx_flush_resync();
          lx_scrub_check();
          bl_aim_all();
          env_idle($urandom_range(80, 0));
        end
        lx_round_end();
        bl_aim_all();
      end
      lx_wait_commands();
      bl_stop = 1'b1;
    end
  join
  env_drain();
  lx_expect_quiet(name);
  er_readback();
  model.inject_present[ET_SHADOW] = 1'b0;

  rnd_report_status(name);
  foreach (lx_kinds[key]) $display("%s: injected into a %s: %0d", name, key, lx_kinds[key]);
  $display("%s: %0d lost records found, %0d rules rewritten, %0d end-of-round checks", name,
           lx_lost_found, lx_rewrites, lx_end_checks);
  $display("%s: longest command %0d cycles", name, lx_longest);
  checks++;
  if (lx_kinds.num() == 0) env_fail($sformatf("%s: no error was injected", name));
  checks++;
  if (lx_end_checks == 0) env_fail($sformatf("%s: no end-of-round BIND or INSERT was made", name));
endtask

// ============================================================================
// Dispatcher
// ============================================================================

task automatic lost_mix_test(input string name, output bit known);
  int rounds = (ROWS > 2) ? 3 : 10;
  known = 1'b1;
  void'($value$plusargs("rounds=%d", rounds));
  case (name)
    "lost_mix": lost_mix(name, rounds, 60);
    default: known = 1'b0;
  endcase
endtask

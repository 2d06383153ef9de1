// ============================================================================
// tests_lostplace.sv: placement over placement words that wait on lost records
// ============================================================================

// ============================================================================
// Limits and test state
// ============================================================================

localparam int LP_PROF = 3;
localparam int LP_RID_L = 1;
localparam int LP_RID_H = 2;
localparam int LP_RID_X = 3;
localparam int LP_REPEAT_WAIT = 3000;
localparam int LP_REBUILD_WAIT = 2000;
localparam int LP_MESSAGES = 3;

localparam bit [11:0] LP_KEY_L = 12'h3C1;
localparam bit [11:0] LP_KEY_H = 12'h5A7;
localparam bit [11:0] LP_KEY_X = 12'h6E2;

typedef enum int {
  LP_INDEX,
  LP_BOUND
} lp_word_e;

// one case of the report: priorities, the damaged word and its two bits
typedef struct {
  lp_word_e word;
  int       prio_l;
  int       prio_h;
  int       prio_x;
  int       prio_new;
  int       bit0;
  int       bit1;
} lp_case_t;

localparam lp_case_t LP_CASE_INDEX = '{LP_INDEX, 126, 991, 430, 294, 8, 7};
localparam lp_case_t LP_CASE_BOUND = '{LP_BOUND, 84, 1090, 508, 917, 10, 6};

er_round_t lp_log = '{tag: "LOSTPLACE", label: "", fails: 0, first: ""};
bit lp_stop;
acl_rule lp_guard;
acl_rule lp_aims_pool[$];
acl_lk_item lp_looks[$];
acl_rule lp_aims[$];
int lp_new_rid;
int lp_statuses[string];

// ============================================================================
// Stimulus
// ============================================================================

// Lookups of the profile at about one in two cycles, half of them with the
// guarded rule's key and most of the rest with the key of another rule
task automatic lp_lookups();
  while (!lp_stop) begin
    acl_rule  r = null;
    lk_beat_t d;
    while (lk.outstanding() > 16 && !lp_stop) @(posedge clk);
    if (lp_stop) break;
    if (lp_guard != null && $urandom_range(1, 0) == 1) r = lp_guard;
    else if (lp_aims_pool.size() > 0 && $urandom_range(99, 0) < 80)
      r = lp_aims_pool[rnd_pick(lp_aims_pool.size())];
    if (r != null) d = rnd_beat_for(r, model.prof_ctrl(LP_PROF));
    else d = hdr_pack(hdr_random());
    lp_looks.push_back(lk.send(d, lk_user(LP_PROF, $urandom_range(1518, 60))));
    lp_aims.push_back(r);
  end
endtask

function automatic void lp_aim_all();
  lp_aims_pool.delete();
  foreach (model.rid_rule[rid]) lp_aims_pool.push_back(model.rid_rule[rid]);
endfunction

function automatic bit lp_listed(int rid, int rids[$]);
  foreach (rids[i]) if (rids[i] == rid) return 1'b1;
  return 1'b0;
endfunction

function automatic void lp_count(string key);
  lp_statuses[key] = lp_statuses.exists(key) ? lp_statuses[key] + 1 : 1;
endfunction

task automatic lp_setup();
  er_begin(0);
  model.inject_present[ET_SHADOW] = 1'b1;
  axil.max_delay = 0;
  er_profile_regs(LP_PROF);
  rnd_bind(0, LP_PROF);
  rnd_wait_commands();
  lp_guard = null;
  lp_aims_pool.delete();
  lp_looks.delete();
  lp_aims.delete();
endtask

// An INSERT with its completion and reported position
task automatic lp_insert(string what, int rid, int prio, bit [11:0] key, output acl_cmd_item item,
                         output int pos);
  env_cmd_start(bd_insert(rid, LP_PROF, 1'b0, prio, key), item);
  env_cmd_done(item);
  pos = -1;
  if (item.cpl_seen && item.cpl_beats[0][CPL_STATUS_LSB+:8] == ST_OK)
    pos = item.cpl_beats[0][CPL_POS_LSB+:16];
  $display("%s %s: %s", lp_log.tag, lp_log.label, item.cpl_seen ? $sformatf
           ("%s answered %s POS %0d PREDV %0d PRED %0d", what, status_name(
            item.cpl_beats[0][CPL_STATUS_LSB+:8]), pos, item.cpl_beats[0][CPL_PRED_VALID],
            item.cpl_beats[0][CPL_PRED_LSB+:CPL_PRED_W]) : "no completion");
endtask

// The INSERT of N over the damaged word answers LOST_RECORD or OK, and when
// OK its predecessor is a rule of priority at or above N's and next above it
// in rule order: pred_rid, or an earlier N of the same priority.
task automatic lp_insert_new(string what, int prio, bit [11:0] key, int pred_rid[$],
                             bit lost_allowed, output bit placed);
  acl_cmd_item       item;
  int                pos;
  bit          [7:0] status;
  int                pred;
  placed = 1'b0;
  lp_new_rid = rnd_free_rid();
  lp_insert(what, lp_new_rid, prio, key, item, pos);
  checks++;
  if (!item.cpl_seen) begin
    er_round_fail(lp_log, {what, ": no completion"});
    return;
  end
  status = item.cpl_beats[0][CPL_STATUS_LSB+:8];
  pred   = item.cpl_beats[0][CPL_PRED_LSB+:CPL_PRED_W];
  lp_count({what, " ", status_name(status)});
  if (status == ST_OK) begin
    checks++;
    if (!item.cpl_beats[0][CPL_PRED_VALID] || !lp_listed(pred, pred_rid))
      er_round_fail(lp_log, $sformatf(
                    "%s answered OK with POS %0d PREDV %0d PRED %0d, expected PRED in %p",
                    what,
                    pos,
                    item.cpl_beats[0][CPL_PRED_VALID],
                    pred,
                    pred_rid
                    ));
    placed = 1'b1;
  end else if (status != ST_LOST_RECORD || !lost_allowed)
    er_round_fail(lp_log, $sformatf(
                  "%s answered %s, expected %s",
                  what,
                  status_name(
                      status
                  ),
                  lost_allowed ? string'("OK or LOST_RECORD") : string'("OK")
                  ));
  checks++;
  if (item.cpl_first_valid - item.first_beat > UPDATE_LIMIT + ER_RBD_LIMIT)
    er_round_fail(lp_log, $sformatf(
                  "%s completed %0d cycles after its first beat, expected %0d at most",
                  what,
                  item.cpl_first_valid - item.first_beat,
                  UPDATE_LIMIT + ER_RBD_LIMIT
                  ));
endtask

task automatic lp_read_lost(string what, int rid);
  acl_cmd_item item;
  env_cmd_start(rnd_simple_cmd(OP_READ, rid), item);
  env_cmd_done(item);
  er_round_status(lp_log, what, item, ST_LOST_RECORD);
endtask

task automatic lp_inject(string what, bit [2:0] table_id, bit [23:0] addr, int bit0, int bit1,
                         output longint done);
  acl_err_event e;
  er_inject(what, table_id, addr, bit0, bit1, 2, e);
  er_any_syndrome();
  done = e.by;
endtask

// ============================================================================
// Checks
// ============================================================================

// Lookups with the guarded rule's key accepted before upto hit that rule
// with its action and no flag. Every lookup also goes to the scoreboard.
function automatic void lp_check_guard(acl_rule guard, longint upto);
  int wrong = 0;
  int seen = 0;
  foreach (lp_looks[i]) begin
    acl_lk_item l = lp_looks[i];
    rs_beat_t   res;
    if (lp_aims[i] != guard || !l.done || l.accept >= upto) continue;
    res = l.result;
    seen++;
    checks++;
    if (res[RS_HIT] && !res[RS_FAILSAFE] && !res[RS_ERROR] &&
        int'(res[RS_RID_LSB+:RS_RID_W]) == int'(guard.rid) && res[RS_ACT_LSB+:64] == guard.act)
      continue;
    wrong++;
    if (wrong <= LP_MESSAGES)
      er_round_fail(lp_log, $sformatf(
                    "lookup with the key of rule %0d accepted at cycle %0d answered %s, expected a hit of rule %0d with action %016h",
                    guard.rid,
                    l.accept,
                    rs_str(
                        res
                    ),
                    guard.rid,
                    guard.act
                    ));
  end
  if (wrong > LP_MESSAGES)
    er_round_fail(lp_log, $sformatf(
                  "%0d lookups with the key of rule %0d answered wrongly in all", wrong, guard.rid
                  ));
  checks++;
  if (seen == 0)
    er_round_fail(lp_log, $sformatf("no lookup with the key of rule %0d was answered", guard.rid));
endfunction

// ============================================================================
// Report cases: one round
// ============================================================================

// Rules L, H and X of the case, X's meta record lost, and X's index entry
// or its row's bound damaged over it (ahead of the loss when word_first).
// The INSERT of N, with the key of X (index case) or H (bound case), goes
// offset cycles after the later injection. Lookups of the guarded rule's key
// (X or H) must hit it until X is deleted. A full round then repeats the
// INSERT, deletes X, waits for the rebuilds and inserts N again, which must
// be placed. A report round reads X between the two injections, as the
// report did.
task automatic lp_round(lp_case_t c, bit word_first, int offset, bit full, bit report,
                        output int errors);
  int                 start_errors = env.total_errors();
  acl_cmd_item        item;
  acl_cmd_item        removal;
  int                 pos_l;
  int                 pos_h;
  int                 pos_x;
  int                 row;
  int                 slot;
  int                 pred_rid                          [$];
  bit                 placed;
  bit          [11:0] new_key;
  bit          [23:0] word_addr;
  string              word_name;
  longint             done;
  longint             guard_upto = ER_NEVER;
  acl_rule            guard;

  lp_log.fails = 0;
  lp_setup();
  lp_insert("INSERT of L", LP_RID_L, c.prio_l, LP_KEY_L, item, pos_l);
  er_round_status(lp_log, "INSERT of L", item, ST_OK);
  lp_insert("INSERT of H", LP_RID_H, c.prio_h, LP_KEY_H, item, pos_h);
  er_round_status(lp_log, "INSERT of H", item, ST_OK);
  lp_insert("INSERT of X", LP_RID_X, c.prio_x, LP_KEY_X, item, pos_x);
  er_round_status(lp_log, "INSERT of X", item, ST_OK);
  if (pos_x < 0 || !model.rid_rule.exists(LP_RID_X) || !model.rid_rule.exists(LP_RID_H)) begin
    errors = env.total_errors() - start_errors;
    return;
  end
  row  = pos_x / SLOTS;
  slot = pos_x % SLOTS;
  checks++;
  if (c.word == LP_BOUND && pos_h / SLOTS != row)
    er_round_fail(lp_log, $sformatf(
                  "H at POS %0d and X at POS %0d are in different rows", pos_h, pos_x));
  if (c.word == LP_INDEX) begin
    word_addr = 24'(pos_x);
    word_name = $sformatf("index entry of position %0d", pos_x);
    new_key   = LP_KEY_X;
    guard     = model.rid_rule[LP_RID_X];
    pred_rid  = '{LP_RID_X};
  end else begin
    word_addr = er_bounds_addr(row);
    word_name = $sformatf("row bound of row %0d", row);
    new_key   = LP_KEY_H;
    guard     = model.rid_rule[LP_RID_H];
    pred_rid  = '{LP_RID_H};
  end
  lp_guard = guard;
  lp_aim_all();

  lp_stop = 1'b0;
  env_set_lk_rate(50);
  fork
    lp_lookups();
    begin
      env_idle(200);

      // the loss and the damaged word, in the round's order
      if (word_first) begin
        lp_inject(word_name, ET_PRIO, word_addr, c.bit0, c.bit1, done);
        lp_inject("meta record of X", ET_SHADOW, er_shadow_addr(row, slot), 1, 3, done);
      end else begin
        lp_inject("meta record of X", ET_SHADOW, er_shadow_addr(row, slot), 1, 3, done);
        if (report) lp_read_lost("READ of X over its lost record", LP_RID_X);
        lp_inject(word_name, ET_PRIO, word_addr, c.bit0, c.bit1, done);
      end
      if (offset > int'(sys.cycle - done)) env_idle(offset - int'(sys.cycle - done));

      // N over the damaged word, then again some time later
      lp_insert_new("INSERT of N", c.prio_new, new_key, pred_rid, 1'b1, placed);
      if (placed) pred_rid.push_back(lp_new_rid);
      lp_aim_all();
      if (!report) lp_read_lost("READ of X after the INSERT", LP_RID_X);
      if (full) begin
        env_idle(LP_REPEAT_WAIT);
        lp_insert_new("INSERT of N repeated", c.prio_new, new_key, pred_rid, 1'b1, placed);
        if (placed) pred_rid.push_back(lp_new_rid);
        lp_aim_all();
        lp_read_lost("READ of X before its DELETE", LP_RID_X);
      end

      // DELETE of X rewrites its record, then the words can be rebuilt
      if (c.word == LP_INDEX) guard_upto = sys.cycle;
      env_cmd_start(rnd_simple_cmd(OP_DELETE, LP_RID_X), removal);
      env_cmd_done(removal);
      er_round_status(lp_log, "DELETE of X", removal, ST_OK);
      env_idle(LP_REBUILD_WAIT);
      if (c.word == LP_INDEX) begin
        pred_rid.delete(0);
        pred_rid.push_back(LP_RID_H);
      end
      lp_insert_new("INSERT of N after the DELETE of X", c.prio_new, new_key, pred_rid, 1'b0,
                    placed);
      lp_aim_all();
      env_idle(400);
      lp_stop = 1'b1;
    end
  join
  env_drain();
  lp_check_guard(guard, guard_upto);
  er_readback();
  er_expect_idle_repair(lp_log.label);
  model.inject_present[ET_SHADOW] = 1'b0;
  errors = env.total_errors() - start_errors;
endtask

task automatic lp_report(string name, lp_case_t c);
  int errors;
  lp_statuses.delete();
  lp_log.label = $sformatf("%s, report case", name);
  lp_round(c, 1'b0, 170, 1'b1, 1'b1, errors);
  $display("%s: %0d errors", name, errors);
endtask

// ============================================================================
// Report cases: sweep
// ============================================================================

// The damaged word ahead of and after the loss, and the INSERT at every
// step of offsets from the later injection, each round from reset
localparam int LP_SWEEP_LAST = 400;
localparam int LP_SWEEP_STEP = 20;

task automatic lp_sweep(string name, lp_case_t c);
  string failing = "";
  int    failed = 0;
  int    rounds = 0;
  lp_statuses.delete();
  for (int order = 0; order < 2; order++) begin
    for (int offset = 0; offset <= LP_SWEEP_LAST; offset += LP_SWEEP_STEP) begin
      int errors;
      lp_log.label = $sformatf(
          "%s, %s first, INSERT %0d cycles after the injections",
          name,
          (order == 1) ? string'("damaged word") : string'("loss"),
          offset
      );
      lp_round(c, order == 1, offset, 1'b0, 1'b0, errors);
      rounds++;
      $display("%s %s: %s", lp_log.tag, lp_log.label, (errors == 0) ? "pass" : $sformatf
               ("FAIL, %0d errors, first: %s", errors,
                (lp_log.fails > 0) ? lp_log.first : "scoreboard"));
      if (errors > 0) begin
        failed++;
        failing = {
          failing, $sformatf(" %s/%0d", (order == 1) ? string'("word") : string'("loss"), offset)
        };
      end
    end
  end
  foreach (lp_statuses[key]) $display("%s: %s: %0d", name, key, lp_statuses[key]);
  $display("LOSTPLACE SUMMARY %s: %0d rounds, %0d failed:%s", name, rounds, failed,
           (failing == "") ? " none" : failing);
endtask

// ============================================================================
// Bound refresh over a lost first or last rule
// ============================================================================

// A random fill of the pair, then the first or last rule X of row 0 loses its
// meta record and its index entry takes a double-bit error. INSERTs at the
// front of the profile and around X then move rules across row 0, so the
// engine refreshes the row's bound from X's entry, and later INSERTs read
// that bound. Every answer goes to the model, and lookups of X's key must
// hit X: every rule inserted with X's key is of lower priority.
localparam int LP_FILL = 9;
localparam int LP_REFRESH_INSERTS = 12;

task automatic lp_refresh_round(bit last, bit word_first, output int errors);
  int                 start_errors = env.total_errors();
  int                 rids                              [$];
  int                 row0                              [$];
  int                 pos;
  int                 pos_x = -1;
  int                 rid_x = -1;
  bit          [11:0] keys                              [$];
  acl_rule            x;
  acl_cmd_item        item;
  acl_cmd_item        removal;
  longint             done;
  longint             guard_upto;
  int                 top_prio = 0;

  lp_log.fails = 0;
  lp_setup();

  // distinct keys and priorities, placed in a random order
  for (int i = 0; i < LP_FILL; i++) begin
    bit [11:0] key;
    do key = 12'($urandom()); while (key inside {keys} || key == '0);
    keys.push_back(key);
    rids.push_back(i + 1);
  end
  rids.shuffle();
  foreach (rids[i]) begin
    rnd_issue(bd_insert(
              rids[i], LP_PROF, 1'b0, 4000 - 300 * rids[i] + $urandom_range(99, 0), keys[rids[i]-1]
              ));
  end
  rnd_wait_commands();
  env_idle(1000);

  // X is the rule at the first or last occupied slot of row 0
  foreach (model.rid_rule[rid]) begin
    er_pos_of(rid, pos);
    if (pos / SLOTS != 0) continue;
    if (pos_x < 0 || (last && pos > pos_x) || (!last && pos < pos_x)) begin
      pos_x = pos;
      rid_x = rid;
    end
    if (int'(model.rid_rule[rid].prio) > top_prio) top_prio = model.rid_rule[rid].prio;
  end
  checks++;
  if (rid_x < 0) begin
    er_round_fail(lp_log, "no rule was placed in row 0");
    errors = env.total_errors() - start_errors;
    return;
  end
  x = model.rid_rule[rid_x];
  $display("%s %s: X is rule %0d with priority %0d at POS %0d", lp_log.tag, lp_log.label, rid_x,
           x.prio, pos_x);
  lp_guard = x;
  lp_aim_all();

  lp_stop = 1'b0;
  env_set_lk_rate(50);
  fork
    lp_lookups();
    begin
      env_idle(200);
      if (word_first) begin
        lp_inject("index entry of X", ET_PRIO, 24'(pos_x), 2, 5, done);
        lp_inject("meta record of X", ET_SHADOW, er_shadow_addr(0, pos_x), 1, 3, done);
      end else begin
        lp_inject("meta record of X", ET_SHADOW, er_shadow_addr(0, pos_x), 1, 3, done);
        lp_inject("index entry of X", ET_PRIO, 24'(pos_x), 2, 5, done);
      end
      lp_read_lost("READ of X over its lost record", rid_x);

      // inserts at the front and just below X, now and then a DELETE of
      // another rule to keep room, each answer checked by the model
      for (int n = 0; n < LP_REFRESH_INSERTS; n++) begin
        int             prio;
        bit      [11:0] key;
        bit      [ 7:0] status;
        acl_rule        some;
        case ($urandom_range(
            3, 0
        ))
          0: prio = top_prio + 1 + $urandom_range(500, 0);
          1: prio = int'(x.prio) - 1 - $urandom_range(20, 0);
          2: prio = int'(x.prio) + 1 + $urandom_range(40, 0);
          default: prio = $urandom_range(4500, 0);
        endcase
        if (prio < 0) prio = 0;
        if (prio < int'(x.prio)) key = x.value[K4_SIP_LSB+:12];
        else do key = 12'($urandom()); while (key inside {keys} || key == '0);
        if (prio >= int'(x.prio)) keys.push_back(key);
        lp_new_rid = rnd_free_rid();
        lp_insert($sformatf("INSERT %0d, priority %0d", n, prio), lp_new_rid, prio, key, item, pos);
        if (item.cpl_seen) begin
          status = item.cpl_beats[0][CPL_STATUS_LSB+:8];
          lp_count(status_name(status));
        end
        lp_aim_all();
        if (model.rule_count(LP_PROF) >= POSITIONS - ROWS) begin
          do some = lp_aims_pool[rnd_pick(lp_aims_pool.size())]; while (int'(some.rid) == rid_x);
          rnd_issue(rnd_simple_cmd(OP_DELETE, some.rid));
          rnd_wait_commands();
          lp_aim_all();
        end
        env_idle($urandom_range(300, 0));
      end

      // X deleted, then the profile places normally again
      guard_upto = sys.cycle;
      env_cmd_start(rnd_simple_cmd(OP_DELETE, rid_x), removal);
      env_cmd_done(removal);
      er_round_status(lp_log, "DELETE of X", removal, ST_OK);
      lp_guard = null;
      env_idle(LP_REBUILD_WAIT);
      if (model.rule_count(LP_PROF) < POSITIONS) begin
        lp_new_rid = rnd_free_rid();
        lp_insert("INSERT after the DELETE of X", lp_new_rid, int'(x.prio) - 1,
                  x.value[K4_SIP_LSB+:12], item, pos);
        er_round_status(lp_log, "INSERT after the DELETE of X", item, ST_OK);
      end
      lp_aim_all();
      env_idle(400);
      lp_stop = 1'b1;
    end
  join
  env_drain();
  lp_check_guard(x, guard_upto);
  er_readback();
  er_expect_idle_repair(lp_log.label);
  model.inject_present[ET_SHADOW] = 1'b0;
  errors = env.total_errors() - start_errors;
endtask

localparam int LP_REFRESH_ROUNDS = 4;

task automatic lp_refresh(string name);
  string failing = "";
  int    failed = 0;
  int    rounds = 0;
  lp_statuses.delete();
  for (int variant = 0; variant < 4; variant++) begin
    for (int n = 0; n < LP_REFRESH_ROUNDS; n++) begin
      int errors;
      lp_log.label = $sformatf(
          "%s, %s rule of row 0, %s first, round %0d",
          name,
          variant[0] ? string'("last") : string'("first"),
          variant[1] ? string'("damaged entry") : string'("loss"),
          n
      );
      lp_refresh_round(variant[0], variant[1], errors);
      rounds++;
      $display("%s %s: %s", lp_log.tag, lp_log.label, (errors == 0) ? "pass" : $sformatf
               ("FAIL, %0d errors, first: %s", errors,
                (lp_log.fails > 0) ? lp_log.first : "scoreboard"));
      if (errors > 0) begin
        failed++;
        failing = {failing, $sformatf(" %0d/%0d", variant, n)};
      end
    end
  end
  foreach (lp_statuses[key]) $display("%s: %s: %0d", name, key, lp_statuses[key]);
  $display("LOSTPLACE SUMMARY %s: %0d rounds, %0d failed:%s", name, rounds, failed,
           (failing == "") ? " none" : failing);
endtask

// ============================================================================
// Dispatcher
// ============================================================================

task automatic lost_place_test(input string name, output bit known);
  known = 1'b1;
  case (name)
    "lost_place_index": lp_report(name, LP_CASE_INDEX);
    "lost_place_bound": lp_report(name, LP_CASE_BOUND);
    "lost_place_index_sweep": lp_sweep(name, LP_CASE_INDEX);
    "lost_place_bound_sweep": lp_sweep(name, LP_CASE_BOUND);
    "lost_place_refresh": lp_refresh(name);
    default: known = 1'b0;
  endcase
endtask

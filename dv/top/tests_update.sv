// ============================================================================
// tests_update.sv: update load, restoration and rule order tests
// ============================================================================

// ============================================================================
// Commands in flight
// ============================================================================

// The model takes a command with its completion, so stimulus that runs
// ahead of the completions keeps its own account of the rule IDs in flight.
int upd_busy[int];
int upd_inserts_open;
int upd_deletes_open;
acl_cmd_item upd_items[$];
int upd_item_op[$];
int upd_item_rid[$];
longint upd_item_offer[$];
int upd_item_rules[$];

// time from the cycle a command was handed to the command master
longint upd_took_offer[$];

// completion of the command reaped last
longint upd_last_cpl;

// rules that the lookup thread aims at half of the time
acl_rule upd_focus[$];

function automatic void upd_clear();
  upd_busy.delete();
  upd_inserts_open = 0;
  upd_deletes_open = 0;
  upd_items.delete();
  upd_item_op.delete();
  upd_item_rid.delete();
  upd_item_offer.delete();
  upd_item_rules.delete();
  upd_took_offer.delete();
  upd_focus.delete();
  upd_last_cpl = 0;
endfunction

function automatic bit upd_idle(int rid);
  return !upd_busy.exists(rid) || upd_busy[rid] == 0;
endfunction

// a rule of the profile with no command in flight, or null
function automatic acl_rule upd_pick_rule(int prof);
  acl_rule q[$];
  acl_rule free_q[$];
  model.rules_of(prof, q);
  foreach (q[i]) if (upd_idle(int'(q[i].rid))) free_q.push_back(q[i]);
  if (free_q.size() == 0) return null;
  return free_q[rnd_pick(free_q.size())];
endfunction

// a rule ID in use neither in the model nor in flight, drawn uniformly
function automatic int upd_free_rid();
  int ids[$];
  for (int rid = 0; rid < RULE_IDS; rid++)
  if (!model.rid_rule.exists(rid) && upd_idle(rid)) ids.push_back(rid);
  if (ids.size() == 0) return -1;
  return ids[rnd_pick(ids.size())];
endfunction

function automatic int upd_rule_count(int prof);
  return model.rule_count(prof) + upd_inserts_open - upd_deletes_open;
endfunction

function automatic acl_cmd_item upd_start(cmd_beats_t beats, int op, int rid);
  acl_cmd_item item;
  env_cmd_start(beats, item);
  upd_items.push_back(item);
  upd_item_op.push_back(op);
  upd_item_rid.push_back(rid);
  upd_item_offer.push_back(sys.cycle);
  upd_item_rules.push_back(model.rid_rule.size() + upd_inserts_open - upd_deletes_open);
  upd_busy[rid] = upd_busy.exists(rid) ? upd_busy[rid] + 1 : 1;
  if (op == OP_INSERT) upd_inserts_open++;
  if (op == OP_DELETE) upd_deletes_open++;
  return item;
endfunction

// drops completed commands from the account; statuses go to the report
function automatic void upd_reap(ref longint took[$]);
  while (upd_items.size() > 0 && upd_items[0].cpl_seen) begin
    acl_cmd_item item = upd_items.pop_front();
    int op = upd_item_op.pop_front();
    int rid = upd_item_rid.pop_front();
    longint offer = upd_item_offer.pop_front();
    int rules_then = upd_item_rules.pop_front();
    bit [7:0] st = item.cpl_beats[0][CPL_STATUS_LSB+:8];
    int prof = item.beats[0][CMD_PROF_LSB+:4];
    if (st != ST_OK) begin
      string what = cpl_str(item.cpl_beats[0]);
      int    held = model.rule_count(prof);
      int    room = model.position_count(prof);
      if (op == OP_DELETE) $display("refused at cycle %0d: %s", item.cpl_first_valid, what);
      else
        $display(
            "refused at cycle %0d: %s, profile %0d then held %0d rules in %0d positions",
            item.cpl_first_valid,
            what,
            prof,
            held,
            room
        );
    end
    if (item.cpl_first_valid - item.first_beat > UPDATE_LIMIT)
      $display(
          "over the update limit: %s, offered at %0d, first beat %0d, completion %0d, the command ahead completed at %0d, %0d rules held or on their way at the offer",
          cpl_str(
              item.cpl_beats[0]
          ),
          offer,
          item.first_beat,
          item.cpl_first_valid,
          upd_last_cpl,
          rules_then
      );
    upd_last_cpl = item.cpl_first_valid;
    upd_busy[rid]--;
    if (op == OP_INSERT) upd_inserts_open--;
    if (op == OP_DELETE) upd_deletes_open--;
    rnd_status_count[st] = rnd_status_count.exists(st) ? rnd_status_count[st] + 1 : 1;
    took.push_back(item.cpl_first_valid - item.first_beat);
    upd_took_offer.push_back(item.cpl_first_valid - offer);
  end
endfunction

task automatic upd_wait_all(ref longint took[$]);
  longint start = sys.cycle;
  while (upd_items.size() > 0) begin
    upd_reap(took);
    if (upd_items.size() == 0) break;
    @(posedge clk);
    if (sys.cycle - start > 200000) begin
      env_fail("commands still open 200000 cycles after the last was sent");
      return;
    end
  end
endtask

task automatic upd_one(cmd_beats_t beats, int op, int rid, ref longint took[$],
                       output acl_cmd_item item);
  item = upd_start(beats, op, rid);
  upd_wait_all(took);
endtask

function automatic bit [1:0] upd_ktype(bit wide);
  return wide ? KTYPE_IPV6 : KTYPE_IPV4;
endfunction

// worst and mean time from first command beat to completion
function automatic void upd_times(longint took[$], output longint worst, output real mean,
                                  output int slow);
  longint sum = 0;
  worst = 0;
  slow  = 0;
  foreach (took[i]) begin
    sum += took[i];
    if (took[i] > worst) worst = took[i];
    if (took[i] > longint'(UPDATE_LIMIT)) slow++;
  end
  mean = (took.size() > 0) ? real'(sum) / real'(took.size()) : 0.0;
endfunction

// MOVES of every OK completion since reset
function automatic longint upd_moves_reported();
  longint moves = 0;
  foreach (sb.cmds[i]) begin
    if (!sb.cmds[i].cpl_seen) continue;
    if (sb.cmds[i].cpl_beats[0][CPL_STATUS_LSB+:8] != ST_OK) continue;
    moves += longint'(sb.cmds[i].cpl_beats[0][CPL_MOVES_LSB+:8]);
  end
  return moves;
endfunction

// ============================================================================
// Restoration at rest
// ============================================================================

task automatic upd_restores(output longint count);
  bit [31:0] data;
  reg_rd(REG_STAT_RESTORE, data);
  count = longint'(data);
endtask

// Restoration is at rest when no move is counted over 400 cycles, which
// is many times the length of one move.
task automatic upd_settle(string name);
  longint earlier;
  longint after;
  upd_restores(after);
  for (int tries = 0; tries < 50; tries++) begin
    earlier = after;
    env_idle(400);
    upd_restores(after);
    if (after == earlier) return;
  end
  env_fail($sformatf("%s: restoration still moving rules after 20000 idle cycles", name));
endtask

// every rule read back, so that the model holds current positions
task automatic upd_read_all(int prof);
  acl_rule q[$];
  model.rules_of(prof, q);
  foreach (q[i]) rnd_issue(rnd_simple_cmd(OP_READ, int'(q[i].rid)));
  rnd_wait_commands();
endtask

// Every aligned block of 16 positions in a pair that holds rules keeps a
// free position, unless no block that restoration can reach has two to
// give. A block beyond a pair that holds no rule cannot be reached, because
// no rule is ever moved into such a pair.
function automatic string upd_vacancy_fault(int prof);
  int      pl  [$];
  acl_rule q   [$];
  bit      used[int];
  bit      held[int];
  int      free[$];
  model.profile_positions(prof, pl);
  model.rules_of(prof, q);
  foreach (q[i]) begin
    if (q[i].pos < 0) continue;
    used[q[i].pos] = 1'b1;
    held[(q[i].pos/SLOTS)/2] = 1'b1;
  end
  for (int b = 0; 16 * b < pl.size(); b++) begin
    int count = 0;
    for (int i = 16 * b; i < 16 * b + 16 && i < pl.size(); i++) if (!used.exists(pl[i])) count++;
    free.push_back(count);
  end

  foreach (free[f]) begin
    if (free[f] != 0 || !held.exists((pl[16*f] / SLOTS) / 2)) continue;
    foreach (free[d]) begin
      int low = (d < f) ? d : f;
      int high = (d < f) ? f : d;
      bit reach = 1'b1;
      if (free[d] < 2) continue;
      for (int i = 16 * low; i < 16 * high + 16 && i < pl.size(); i++)
      if (!held.exists((pl[i] / SLOTS) / 2)) reach = 1'b0;
      if (reach)
        return $sformatf(
            "profile %0d: block at position %0d has no free position while block at %0d has %0d",
            prof,
            pl[16*f],
            pl[16*d],
            free[d]
        );
    end
  end
  return "";
endfunction

// At rest, read positions must follow rule order and leave a vacancy in
// every block as far as the fill allows. A lost record stops moves through
// it, so the vacancy rule is not checked then.
task automatic upd_check_rest(int prof, string name);
  longint earlier;
  longint after;
  string  fault;
  upd_settle(name);
  for (int tries = 0; tries < 3; tries++) begin
    upd_restores(earlier);
    upd_read_all(prof);
    upd_restores(after);
    if (after == earlier) break;
    upd_settle(name);
  end
  if (after != earlier) begin
    env_fail($sformatf("%s: restoration moved rules while the table was read back", name));
    return;
  end
  checks++;
  fault = model.position_order_fault(prof);
  if (fault != "")
    env_fail($sformatf("%s: read-back positions out of rule order: %s", name, fault));
  if (model.profile_has_lost(prof)) return;
  checks++;
  fault = upd_vacancy_fault(prof);
  if (fault != "") env_fail($sformatf("%s: restoration left a block full: %s", name, fault));
endtask

// ============================================================================
// Lookups
// ============================================================================

// line-rate lookups, half aimed at the rules in focus while there are any
task automatic upd_lookups(int aim_pct);
  while (!rnd_stop) begin
    acl_rule    r = null;
    int         prof = rnd_profiles[rnd_pick(rnd_profiles.size())];
    lk_beat_t   d;
    acl_lk_item item;
    bit         aimed = 1'b0;

    while (lk.outstanding() > 16) @(posedge clk);
    if (upd_focus.size() > 0 && $urandom_range(1, 0) == 1) begin
      r    = upd_focus[rnd_pick(upd_focus.size())];
      prof = int'(r.prof);
    end else if ($urandom_range(99, 0) < aim_pct) begin
      r = rnd_some_rule(prof);
      aimed = (r != null);
    end
    d = (r != null) ? rnd_beat_for(r, model.prof_ctrl(prof), 1'b0) : hdr_pack(hdr_random());
    item = lk.send(d, lk_user(prof, $urandom_range(1518, 60)));
    if (aimed) rnd_aimed.push_back(item);
  end
endtask

// Cycles with s_lk_tready low, and such cycles closer than eight apart.
// With the result stream always ready, only table maintenance may hold
// the lookup port, for at most one cycle in eight.
int upd_tready_low;
int upd_tready_close;

task automatic upd_watch_tready();
  longint last_low = -100;
  upd_tready_low   = 0;
  upd_tready_close = 0;
  while (!rnd_stop) begin
    @(posedge clk);
    if (sys.rst_n !== 1'b1) continue;
    if (lk_if.tready !== 1'b1) begin
      upd_tready_low++;
      if (sys.cycle - last_low < 8) upd_tready_close++;
      last_low = sys.cycle;
    end
  end
endtask

// ============================================================================
// Setup
// ============================================================================

// one profile on every pair, filled without moves to fill_pct with
// distinct falling priorities spread over most of the 16-bit range, or over
// all of it when whole_range is set
task automatic upd_setup(int prof, bit wide, int fill_pct, output int positions, output int target,
                         input bit whole_range = 1'b0);
  int         order [$];
  bit [383:0] value;
  bit [383:0] mask;

  start_block();
  rnd_fields_init();
  rnd_status_count.delete();
  rnd_profiles.delete();
  rnd_profiles.push_back(prof);
  rnd_cmd_limit = 4;
  rnd_upd_max   = 0;
  upd_clear();
  rnd_setup_profile(prof, upd_ktype(wide));
  for (int i = 0; i < RANGES; i++) rnd_range_rewrite(i);
  for (int q = 0; q < PAIRS; q++) rnd_bind(q, prof);
  rnd_wait_commands();
  positions = model.position_count(prof);
  target = (positions * fill_pct + 99) / 100;

  rnd_fill_order(-1, positions, 0, target - 1, order);
  foreach (order[i]) begin
    rnd_rule_key(model.prof_ctrl(prof), value, mask);
    rnd_issue(rnd_rule_cmd(
              OP_INSERT,
              100 + order[i],
              prof,
              wide,
              whole_range ? 16'(65535 - (order[i] * 65536) / target) :
                  16'(64000 - order[i] * (60000 / target)),
              rnd_action(),
              value,
              mask
              ));
  end
  rnd_wait_commands();
  env_drain();
  if (model.rule_count(prof) != target)
    env_fail($sformatf("fill placed %0d of %0d rules", model.rule_count(prof), target));
endtask

// ============================================================================
// Update rate
// ============================================================================

// Running figures every UPD_PROGRESS_STEP completions, so that a run that is
// stopped early still leaves a partial result in its log
localparam int UPD_PROGRESS_STEP = 1000;

function automatic void upd_progress(string name, int updates, longint took[$], longint start_cycle,
                                     longint start_accepted, longint sent_before,
                                     longint results_before);
  longint worst;
  longint worst_offer;
  real    mean;
  real    mean_offer;
  int     slow;
  int     slow_offer;
  int     refused = 0;
  int     overdue = 0;
  real    mpps;

  upd_times(took, worst, mean, slow);
  upd_times(upd_took_offer, worst_offer, mean_offer, slow_offer);
  foreach (rnd_status_count[s]) if (s != ST_OK) refused += rnd_status_count[s];
  foreach (sb.waiting[i]) if (sys.cycle - sb.waiting[i].accept > longint'(LATENCY_LIMIT)) overdue++;
  mpps = (sys.cycle > start_cycle) ?
      real'(lk.count_accepted - start_accepted) / real'(sys.cycle - start_cycle) * CLK_MHZ : 0.0;
  $display("%s: PARTIAL at cycle %0d, %0d of %0d updates completed", name, sys.cycle - start_cycle,
           took.size(), updates);
  $display(
      "%s: PARTIAL completion from first beat worst %0d cycles, mean %0.1f cycles, %0d over %0d",
      name, worst, mean, slow, UPDATE_LIMIT);
  $display("%s: PARTIAL completion from offer worst %0d cycles, mean %0.1f cycles, %0d over %0d",
           name, worst_offer, mean_offer, slow_offer, UPDATE_LIMIT);
  $display("%s: PARTIAL %0d refused, %0.1f Mpps, lookups sent %0d, answered %0d, %0d late over %0d",
           name, refused, mpps, lk.seq - sent_before, sb.results_since_reset - results_before,
           overdue, LATENCY_LIMIT);
endfunction

// INSERT, DELETE and full MODIFY with uniformly random priorities and rule
// IDs, spaced uniformly from 0 to 850 cycles (1 M updates per second on
// average), on a table kept at fill_pct, with lookups offered at line rate.
// Every completion is held to the update limit, counted from the first
// beat's handshake and from the cycle the command was offered.
task automatic update_load(string name, int updates, int fill_pct, bit wide);
  int             prof = 1;
  int             positions;
  int             target;
  int             op_count       [3];
  int             issued = 0;
  longint         took           [$];
  longint         next_at;
  longint         start_cycle;
  longint         last_issue;
  longint         start_accepted;
  longint         sent_before;
  longint         results_before;
  int             report_at;
  longint         fill_sum = 0;
  int             fill_min;
  int             fill_max = 0;
  longint         worst;
  longint         worst_offer;
  real            mean;
  real            mean_offer;
  real            mpps;
  real            rate;
  real            fill_mean;
  int             slow;
  int             slow_offer;
  int             band;
  int             refused = 0;
  longint         restores;
  bit     [ 31:0] stat_max;
  bit     [383:0] value;
  bit     [383:0] mask;

  // The fill's priorities cover the whole range that the load draws from,
  // as in a table that the load itself has built. With part of the range
  // left out, the load's inserts of those priorities would pile up at one end
  // of the table and shift most of it, a drift that the burst tests measure.
  void'($value$plusargs("updates=%d", updates));
  upd_setup(prof, wide, fill_pct, positions, target, 1'b1);

  // The limit is stated for a table 90% full, so the rule count is held at
  // the nearest whole count and one either side. A wider band lets the table
  // run fuller than that, up to one free position per block of 16.
  target = (positions * fill_pct + 50) / 100;
  band = 1;
  fill_min = positions;
  $display("%s: %0d of %0d %s positions filled, %0d updates", name, model.rule_count(prof),
           positions, wide ? "wide" : "narrow", updates);
  reg_wr(REG_CTRL, CTRL_RESET | (32'd1 << CTRL_STATS_CLEAR));

  env_set_rs_ready(100);
  env_set_cpl_ready(100);
  lk.mode = LK_RATE;
  lk.rate = 300.0 / CLK_MHZ;
  lk.clear_stats();
  rnd_stop = 0;
  sb.clear_latency();
  start_cycle = sys.cycle;
  last_issue = sys.cycle;
  start_accepted = lk.count_accepted;
  sent_before = lk.seq;
  results_before = sb.results_since_reset;
  next_at = sys.cycle;
  report_at = UPD_PROGRESS_STEP;
  fork
    begin
      for (int n = 0; n < updates; n++) begin
        int      rules;
        int      insert_w;
        int      delete_w;
        int      pick;
        int      rid;
        acl_rule old;

        next_at += longint'($urandom_range(2 * UPDATE_PERIOD, 0));
        while (sys.cycle < next_at) @(posedge clk);
        upd_reap(took);
        if (took.size() >= report_at) begin
          upd_progress(name, updates, took, start_cycle, start_accepted, sent_before,
                       results_before);
          report_at += UPD_PROGRESS_STEP;
        end
        rules    = upd_rule_count(prof);
        insert_w = (rules < target) ? 50 : (rules > target) ? 17 : 34;
        delete_w = (rules > target) ? 50 : (rules < target) ? 17 : 33;

        // Hold the fill within the band, so that neither an INSERT nor the
        // new copy of a full MODIFY can meet a full table.
        if (rules >= target + band) insert_w = 0;
        if (rules <= target - band) delete_w = 0;
        pick = $urandom_range(insert_w + delete_w + 32, 0);
        fill_sum += rules;
        if (rules < fill_min) fill_min = rules;
        if (rules > fill_max) fill_max = rules;
        old = upd_pick_rule(prof);
        rnd_rule_key(model.prof_ctrl(prof), value, mask);
        if (old == null || pick < insert_w) begin
          rid = upd_free_rid();
          if (rid < 0) continue;
          op_count[0]++;
          void'(upd_start(
              rnd_rule_cmd(
                  OP_INSERT, rid, prof, wide, 16'($urandom()), rnd_action(), value, mask
              ),
              OP_INSERT,
              rid
          ));
        end else if (pick < insert_w + delete_w) begin
          op_count[1]++;
          void'(upd_start(rnd_simple_cmd(OP_DELETE, int'(old.rid)), OP_DELETE, int'(old.rid)));
        end else begin
          op_count[2]++;
          void'(upd_start(
              rnd_rule_cmd(
                  OP_MODIFY, int'(old.rid), prof, wide, 16'($urandom()), rnd_action(), value, mask
              ),
              OP_MODIFY,
              int'(old.rid)
          ));
        end
        issued++;
        last_issue = sys.cycle;
      end
      upd_wait_all(took);
      rnd_stop = 1;
    end
    rnd_lookups(85);
    upd_watch_tready();
  join
  mpps = real'(lk.count_accepted - start_accepted) / real'(sys.cycle - start_cycle) * CLK_MHZ;
  env_drain();
  upd_restores(restores);
  reg_rd(REG_STAT_UPD_MAX, stat_max);

  upd_times(took, worst, mean, slow);
  upd_times(upd_took_offer, worst_offer, mean_offer, slow_offer);
  rate = (last_issue > start_cycle) ? real'(issued) / real'(last_issue - start_cycle) * CLK_MHZ :
      0.0;
  fill_mean = (issued > 0) ? 100.0 * real'(fill_sum) / real'(issued) / real'(positions) : 0.0;
  foreach (rnd_status_count[s]) if (s != ST_OK) refused += rnd_status_count[s];
  $display("%s: %0d inserts, %0d deletes, %0d full modifies, table at %0d of %0d positions", name,
           op_count[0], op_count[1], op_count[2], model.rule_count(prof), positions);
  $display("%s: %0d updates at %0.3f M/s over %0d cycles, fill %0.1f%% mean, %0d to %0d rules",
           name, issued, rate, sys.cycle - start_cycle, fill_mean, fill_min, fill_max);
  $display("%s: completion from first beat worst %0d cycles, mean %0.1f cycles, %0d over %0d",
           name, worst, mean, slow, UPDATE_LIMIT);
  $display("%s: completion from offer worst %0d cycles, mean %0.1f cycles, %0d over %0d", name,
           worst_offer, mean_offer, slow_offer, UPDATE_LIMIT);
  $display("%s: STAT_UPD_MAX %0d cycles, %0d restoration moves", name, stat_max, restores);
  $display("%s: lookups sent %0d, answered %0d, largest backlog %0d, tready low %0d cycles", name,
           lk.seq - sent_before, sb.results_since_reset - results_before, lk.max_backlog,
           upd_tready_low);
  rnd_report(name);

  // the load is the one the limit is stated for
  checks++;
  if (issued != updates || took.size() != issued)
    env_fail($sformatf(
             "%s: %0d of %0d updates sent and %0d completed", name, issued, updates, took.size()));
  checks++;
  if (rate < 0.95 || rate > 1.05)
    env_fail($sformatf("%s: update rate %0.3f M/s, not 1 M/s", name, rate));
  checks++;
  if (fill_mean < real'(fill_pct) - 1.0 || fill_mean > real'(fill_pct) + 1.0)
    env_fail($sformatf("%s: mean fill %0.1f%%, not %0d%%", name, fill_mean, fill_pct));
  checks++;
  foreach (op_count[i])
    if (5 * op_count[i] < issued)
      env_fail($sformatf("%s: update kind %0d is under a fifth of the mix", name, i));

  measure_count({name, "_latency_max"}, worst, "cycles", longint'(UPDATE_LIMIT),
                worst <= longint'(UPDATE_LIMIT));
  measure({name, "_latency_mean"}, mean, "cycles", real'(UPDATE_LIMIT),
          mean <= real'(UPDATE_LIMIT));
  measure_count({name, "_latency_offer_max"}, worst_offer, "cycles", longint'(UPDATE_LIMIT),
                worst_offer <= longint'(UPDATE_LIMIT));
  measure_count({name, "_stat_upd_max_error"}, longint'(stat_max) - worst, "cycles", 2,
                longint'(stat_max) - worst <= 2 && worst - longint'(stat_max) <= 2);
  measure_count({name, "_refused"}, longint'(refused), "commands", 0, refused == 0);
  measure({name, "_lookups"}, mpps, "Mpps", LINE_MPPS, mpps >= LINE_MPPS);
  measure_count({name, "_lookups_lost"},
                (lk.seq - sent_before) - (sb.results_since_reset - results_before), "lookups", 0,
                lk.seq - sent_before == sb.results_since_reset - results_before);
  measure_count({name, "_tready_low_within_8"}, longint'(upd_tready_close), "cycles", 0,
                upd_tready_close == 0);
  measure_count({name, "_lookup_latency_spread"},
                longint'(sb.latency_max) - longint'(sb.latency_min), "cycles", 0,
                sb.latency_max == sb.latency_min && sb.latency_max <= LATENCY_LIMIT);
endtask

// ============================================================================
// Shared steps
// ============================================================================

// an INSERT with a random key and action
function automatic cmd_beats_t upd_insert_cmd(int prof, int rid, bit [15:0] prio, bit wide = 1'b0);
  bit [383:0] value;
  bit [383:0] mask;
  rnd_rule_key(model.prof_ctrl(prof), value, mask);
  return rnd_rule_cmd(OP_INSERT, rid, prof, wide, prio, rnd_action(), value, mask);
endfunction

function automatic bit upd_ok(acl_cmd_item item);
  return item.cpl_seen && item.cpl_beats[0][CPL_STATUS_LSB+:8] == ST_OK;
endfunction

// one command, waited for, with the restoration moves counted while it ran
task automatic upd_one_counted(cmd_beats_t beats, int op, int rid, ref longint took[$],
                               output acl_cmd_item item, output longint moves);
  longint earlier;
  longint after;
  upd_restores(earlier);
  upd_one(beats, op, rid, took, item);
  upd_restores(after);
  moves = after - earlier;
endtask

// A narrow profile on every pair at fill_pct, read back at rest, with
// lookups at line rate to follow
task automatic upd_begin(string name, int prof, int fill_pct, output int positions,
                         output int target, output longint restores_start);
  upd_setup(prof, 1'b0, fill_pct, positions, target);
  upd_check_rest(prof, name);
  upd_restores(restores_start);
  env_set_line_rate();
  rnd_stop = 0;
endtask

// every rule read back, then the figures of the run
task automatic upd_finish(string name, longint took[$], longint restores_start,
                          output longint restores, output longint worst, output real mean,
                          output int slow);
  env_drain();
  rnd_check_at_rest();
  upd_restores(restores);
  restores -= restores_start;
  upd_times(took, worst, mean, slow);
  rnd_report(name);
endtask

// ============================================================================
// Burst at one priority
// ============================================================================

// Rounds of up to 200 inserts of one priority into one place, each sent
// when the one before has completed, on a table at 80%. The rules of a round
// are deleted before the next round picks another place. Rounds repeat until
// +updates= commands have run (one round by default). Times are printed with
// no limit.
task automatic update_burst(string name);
  int     prof = 1;
  int     positions;
  int     target;
  int     count;
  int     updates = 0;
  int     rounds;
  longint took         [$];
  longint took_delete  [$];
  longint worst;
  real    mean;
  int     slow;
  longint worst_delete;
  real    mean_delete;
  int     slow_delete;
  int     placed = 0;

  upd_setup(prof, 1'b0, 80, positions, target);
  count = positions - target - positions / 32;
  if (count > 200) count = 200;
  void'($value$plusargs("updates=%d", updates));
  rounds = (updates > count) ? (updates + 3 * count - 1) / (2 * count) : 1;
  $display("%s: %0d rounds of %0d inserts at one priority on %0d of %0d positions", name, rounds,
           count, target, positions);
  env_set_line_rate();
  rnd_stop = 0;
  fork
    begin
      for (int round = 0; round < rounds; round++) begin
        acl_rule            q    [$];
        int                 burst[$];
        bit          [15:0] prio;
        acl_cmd_item        item;

        // a new place in the middle half of the table each round
        model.rules_of(prof, q);
        q.sort(r) with (r.prio);
        prio = q[q.size()/4+rnd_pick(q.size()/2)].prio;
        if (round < 4 || round == rounds - 1)
          $display("%s: round %0d at priority %0d", name, round, prio);
        for (int n = 0; n < count; n++) begin
          int rid = upd_free_rid();
          upd_one(upd_insert_cmd(prof, rid, prio), OP_INSERT, rid, took, item);
          if (upd_ok(item)) begin
            placed++;
            burst.push_back(rid);
          end
        end
        upd_times(took, worst, mean, slow);
        $display(
            "%s: PARTIAL round %0d of %0d, %0d inserts, %0d placed, worst %0d, mean %0.1f cycles",
            name, round + 1, rounds, took.size(), placed, worst, mean);
        if (round % 8 == 0 || round == rounds - 1) upd_check_rest(prof, name);
        if (round == rounds - 1) break;

        // the round's rules away again
        foreach (burst[i])
        upd_one(rnd_simple_cmd(OP_DELETE, burst[i]), OP_DELETE, burst[i], took_delete, item);
      end
      rnd_stop = 1;
    end
    rnd_lookups(85);
  join
  env_drain();
  upd_times(took, worst, mean, slow);
  upd_times(took_delete, worst_delete, mean_delete, slow_delete);
  rnd_report(name);
  $display("MEASURE %s_latency_max %0d cycles (no limit)", name, worst);
  $display("MEASURE %s_latency_mean %0.1f cycles (no limit)", name, mean);
  $display("%s: %0d of %0d inserts placed, %0d over %0d cycles", name, placed, took.size(), slow,
           UPDATE_LIMIT);
  $display("%s: %0d deletes, worst %0d cycles, mean %0.1f cycles, %0d over %0d cycles", name,
           took_delete.size(), worst_delete, mean_delete, slow_delete, UPDATE_LIMIT);
  checks++;
  if (took.size() != rounds * count || placed != rounds * count)
    env_fail($sformatf(
             "%0d of %0d inserts completed, %0d placed", took.size(), rounds * count, placed));
  checks++;
  if (took.size() + took_delete.size() < updates)
    env_fail($sformatf("%0d of %0d updates run", took.size() + took_delete.size(), updates));
endtask

// ============================================================================
// Restoration
// ============================================================================

// Profile 1 on every pair at 70%, then bursts of inserts at the priority of
// the rule in the middle, so that one block runs out of free positions and
// restoration refills it. The case picks what is sent right after each
// insert.
typedef enum int {
  RS_INSERT,
  RS_PREEMPT,
  RS_DELETE,
  RS_LOST
} rs_case_e;

// rules near a position, by the positions the block last reported
function automatic void upd_near(int prof, int pos, int span, ref acl_rule near[$]);
  acl_rule q[$];
  near.delete();
  model.rules_of(prof, q);
  foreach (q[i])
  if (q[i].pos >= 0 && q[i].pos >= pos - span && q[i].pos <= pos + span) near.push_back(q[i]);
endfunction

// A command sent right after an insert's completion may wait for the two
// restoration moves made ahead of it, so at most three are counted by the
// read that follows its completion (one more may end during that read).
localparam int UPD_MOVES_AHEAD = 3;

// Lookups go on aiming at a deleted rule for this long after its DELETE.
localparam int UPD_AIM_AFTER = 300;

// commands of each kind that can meet a restoration move
typedef enum int {
  MEET_DELETE,
  MEET_ACTION,
  MEET_MODIFY,
  MEET_READ
} meet_kind_e;

function automatic cmd_beats_t upd_meet_cmd(meet_kind_e kind, acl_rule r);
  case (kind)
    MEET_DELETE: return rnd_simple_cmd(OP_DELETE, int'(r.rid));
    MEET_ACTION: return rv_action_only(int'(r.rid), int'(r.prof), rnd_action());
    MEET_MODIFY:
    return rnd_rule_cmd(
        OP_MODIFY, int'(r.rid), int'(r.prof), r.wide, r.prio, rnd_action(), r.value, r.mask
    );
    default: return rnd_simple_cmd(OP_READ, int'(r.rid));
  endcase
endfunction

function automatic int upd_meet_op(meet_kind_e kind);
  case (kind)
    MEET_DELETE: return OP_DELETE;
    MEET_READ:   return OP_READ;
    default:     return OP_MODIFY;
  endcase
endfunction

// longest of two commands of one kind with restoration at rest
task automatic upd_rest_time(string name, int prof, meet_kind_e kind, ref longint took[$],
                             output longint base);
  base = 0;
  for (int n = 0; n < 2; n++) begin
    acl_rule     r = upd_pick_rule(prof);
    acl_cmd_item item;
    upd_settle(name);
    upd_one(upd_meet_cmd(kind, r), upd_meet_op(kind), int'(r.rid), took, item);
    if (item.cpl_seen && item.cpl_first_valid - item.first_beat > base)
      base = item.cpl_first_valid - item.first_beat;
  end
endtask

// a rule within three positions of either edge of the block holding pos
function automatic acl_rule upd_edge_rule(int prof, int pos, int skip_rid);
  int      pl         [$];
  int      index = -1;
  int      first;
  acl_rule q          [$];
  acl_rule edges      [$];
  model.profile_positions(prof, pl);
  foreach (pl[i]) if (pl[i] == pos) index = i;
  if (index < 0) return null;
  first = 16 * (index / 16);
  model.rules_of(prof, q);
  foreach (q[i]) begin
    int at = -1;
    if (int'(q[i].rid) == skip_rid || !upd_idle(int'(q[i].rid))) continue;
    foreach (pl[k]) if (pl[k] == q[i].pos) at = k;
    if (at < 0) continue;
    if ((at >= first - 3 && at <= first + 2) || (at >= first + 13 && at <= first + 18))
      edges.push_back(q[i]);
  end
  if (edges.size() == 0) return null;
  return edges[rnd_pick(edges.size())];
endfunction

task automatic restore_case(string name, rs_case_e kind);
  int      prof = 1;
  int      positions;
  int      target;
  longint  took              [$];
  longint  worst;
  real     mean;
  int      slow;
  acl_rule q                 [$];
  acl_rule hot;
  acl_rule lost = null;
  longint  restores_start;
  longint  restores;
  longint  delete_base;
  int      met = 0;
  int      preempt_cases = 0;
  int      deletes = 0;
  int      deletes_met = 0;

  upd_begin(name, prof, 70, positions, target, restores_start);
  if (kind == RS_DELETE) upd_rest_time(name, prof, MEET_DELETE, took, delete_base);
  model.rules_of(prof, q);
  q.sort(r) with (r.pos);
  hot = q[q.size()/2];

  // A rule two blocks from the hot place loses its record while the table
  // is at rest, so the position read back is still its own.
  if (kind == RS_LOST) begin
    acl_rule near[$];
    upd_near(prof, hot.pos + 20, 4, near);
    if (near.size() == 0) upd_near(prof, hot.pos - 20, 4, near);
    if (near.size() == 0) begin
      env_fail($sformatf("%s: no rule near the hot place to lose", name));
      return;
    end
    lost = near[0];
    model.inject_present[ET_SHADOW] = 1'b1;
    rv_inject(ET_SHADOW, acl_model::shadow_addr(lost.pos / SLOTS, lost.pos % SLOTS), 0, 1, 1'b1);
    $display("%s: record of rule %0d at position %0d lost", name, lost.rid, lost.pos);
    rv_command("READ of the lost rule", rnd_simple_cmd(OP_READ, int'(lost.rid)), ST_LOST_RECORD);
    upd_focus.push_back(lost);
  end

  $display("%s: inserts at priority %0d next to rule %0d at position %0d", name, hot.prio, hot.rid,
           hot.pos);
  fork
    begin
      for (int round = 0; round < 3; round++) begin
        for (int n = 0; n < 6; n++) begin
          int          rid = upd_free_rid();
          longint      earlier;
          longint      at_cpl;
          longint      after;
          longint      moves;
          acl_cmd_item item;

          if (kind == RS_PREEMPT) upd_settle(name);
          upd_restores(earlier);
          upd_one(upd_insert_cmd(prof, rid, hot.prio), OP_INSERT, rid, took, item);

          // right after the completion, restoration of the block may run
          case (kind)
            RS_PREEMPT: begin
              acl_rule other = upd_pick_rule(prof);
              if (other != null) begin
                if (n % 2 == 0)
                  upd_one(rnd_simple_cmd(OP_READ, int'(other.rid)), OP_READ, int'(other.rid), took,
                          item);
                else
                  upd_one(rv_action_only(int'(other.rid), prof, rnd_action()), OP_MODIFY,
                          int'(other.rid), took, item);
                upd_restores(at_cpl);
                upd_settle(name);
                upd_restores(after);
                if (after - earlier > UPD_MOVES_AHEAD) begin
                  preempt_cases++;
                  checks++;
                  if (at_cpl - earlier > UPD_MOVES_AHEAD || after == at_cpl)
                    env_fail($sformatf(
                             "%s: command after insert %0d waited for %0d of %0d restoration moves",
                             name,
                             rid,
                             at_cpl - earlier,
                             after - earlier
                             ));
                end
              end
            end
            RS_DELETE: begin
              // A DELETE at the edge of the block just filled, where
              // restoration takes its rules. Lookups aim at the rule until
              // well after it is gone.
              acl_rule aim = null;
              upd_restores(after);
              if (after > earlier) met++;
              if (n % 2 == 1 && n >= 3 && upd_ok(item))
                aim = upd_edge_rule(prof, int'(item.cpl_beats[0][CPL_POS_LSB+:16]), rid);
              if (aim != null && aim != hot) begin
                upd_focus.push_back(aim);
                upd_one_counted(rnd_simple_cmd(OP_DELETE, int'(aim.rid)), OP_DELETE, int'(aim.rid),
                                took, item, moves);
                deletes++;
                if (moves > 0 && item.cpl_seen &&
                    item.cpl_first_valid - item.first_beat > delete_base + 4)
                  deletes_met++;
                env_idle(UPD_AIM_AFTER);
                upd_focus.delete();
              end
            end
            default: begin
              // the insert met a restoration when moves were counted while it ran
              upd_restores(after);
              if (after > earlier) met++;
            end
          endcase
        end
        upd_check_rest(prof, name);
        if (lost != null)
          rv_command("READ of the lost rule", rnd_simple_cmd(OP_READ, int'(lost.rid)),
                     ST_LOST_RECORD);
      end
      rnd_stop = 1;
    end
    upd_lookups(85);
  join
  upd_focus.delete();

  // once the lost rule is deleted, restoration must refill every block
  if (lost != null) begin
    env_drain();
    rv_command("DELETE of the lost rule", rnd_simple_cmd(OP_DELETE, int'(lost.rid)), ST_OK);
    model.inject_present[ET_SHADOW] = 1'b0;
    upd_check_rest(prof, name);
  end
  upd_finish(name, took, restores_start, restores, worst, mean, slow);
  $display("MEASURE %s_latency_max %0d cycles (no limit)", name, worst);
  $display("%s: completion mean %0.1f cycles, %0d over %0d, %0d restoration moves", name, mean,
           slow, UPDATE_LIMIT, restores);
  checks++;
  if (restores == 0) env_fail($sformatf("%s: restoration never ran", name));
  case (kind)
    RS_PREEMPT: begin
      $display("%s: %0d commands sent with more than %0d restoration moves to come", name,
               preempt_cases, UPD_MOVES_AHEAD);
      checks++;
      if (preempt_cases == 0) env_fail($sformatf("%s: no command met a long restoration", name));
    end
    RS_DELETE: begin
      $display("%s: %0d DELETEs at the edge of a refilled block, %0d met a restoration move", name,
               deletes, deletes_met);
      checks++;
      if (deletes_met == 0) env_fail($sformatf("%s: no DELETE met a restoration move", name));
    end
    default: begin
      $display("%s: %0d inserts ran while restoration moved rules", name, met);
      if (kind == RS_INSERT) begin
        checks++;
        if (met == 0) env_fail($sformatf("%s: no insert met a running restoration", name));
      end
    end
  endcase
endtask

// Five inserts of one priority 425 cycles apart (1 M updates per second)
// into one place of a table near 90%, so that each lands in a block whose
// restoration is running. The table is brought back to 88% between rounds.
task automatic restore_spaced(string name, int rounds);
  int     prof = 1;
  int     positions;
  int     target;
  longint took           [$];
  longint worst;
  real    mean;
  int     slow;
  int     met = 0;
  longint restores_start;
  longint restores;

  upd_begin(name, prof, 88, positions, target, restores_start);
  fork
    begin
      for (int round = 0; round < rounds; round++) begin
        acl_rule q                   [$];
        acl_rule hot;
        longint  next_at = sys.cycle;
        longint  earlier;
        longint  after;

        model.rules_of(prof, q);
        q.sort(r) with (r.pos);
        hot = q[q.size()/8+rnd_pick(3*q.size()/4)];
        upd_restores(earlier);
        for (int n = 0; n < 5; n++) begin
          int rid = upd_free_rid();
          while (sys.cycle < next_at) @(posedge clk);
          upd_reap(took);
          void'(upd_start(upd_insert_cmd(prof, rid, hot.prio), OP_INSERT, rid));
          next_at += longint'(UPDATE_PERIOD);
        end
        upd_wait_all(took);
        upd_restores(after);
        if (after > earlier) met++;
        upd_check_rest(prof, name);

        // back to the starting fill, away from the hot place
        model.rules_of(prof, q);
        q.shuffle();
        foreach (q[i]) begin
          if (model.rule_count(prof) - upd_deletes_open <= target) break;
          if (q[i].pos >= hot.pos - 2 * 16 && q[i].pos <= hot.pos + 2 * 16) continue;
          void'(upd_start(rnd_simple_cmd(OP_DELETE, int'(q[i].rid)), OP_DELETE, int'(q[i].rid)));
        end
        upd_wait_all(took);
        upd_check_rest(prof, name);
      end
      rnd_stop = 1;
    end
    rnd_lookups(85);
  join
  upd_finish(name, took, restores_start, restores, worst, mean, slow);
  $display("%s: %0d rounds, %0d with restoration moves during the inserts, %0d moves in all", name,
           rounds, met, restores);
  checks++;
  if (met == 0) env_fail($sformatf("%s: no insert met a running restoration", name));
  measure_count({name, "_latency_max"}, worst, "cycles", longint'(UPDATE_LIMIT),
                worst <= longint'(UPDATE_LIMIT));
endtask

// ============================================================================
// Commands meeting a restoration move
// ============================================================================

// Each round fills one block with an insert, then sends a DELETE, an
// action-only MODIFY, a full MODIFY or a READ of a rule at the edge of that
// block, at a delay swept over the first moves of the restoration that
// follows. Lookups aim at that rule before and after. Which rule is moving
// cannot be seen at the ports, so a command counts as meeting a move when
// restoration moves were counted while it ran and it took longer than the
// same command at rest.
task automatic restore_meet(string name, int rounds);
  int     prof = 1;
  int     positions;
  int     target;
  longint took           [$];
  longint base           [4];
  int     sent           [4];
  int     met            [4];
  longint restores_start;
  longint restores;
  longint worst;
  real    mean;
  int     slow;

  upd_begin(name, prof, 70, positions, target, restores_start);
  fork
    begin
      for (int k = 0; k < 4; k++) upd_rest_time(name, prof, meet_kind_e'(k), took, base[k]);
      $display("%s: at rest DELETE %0d, action MODIFY %0d, full MODIFY %0d, READ %0d cycles", name,
               base[MEET_DELETE], base[MEET_ACTION], base[MEET_MODIFY], base[MEET_READ]);

      for (int round = 0; round < rounds; round++) begin
        meet_kind_e  kind = meet_kind_e'(round % 4);
        int          delay = (7 * (round / 4)) % 56;
        int          rid = upd_free_rid();
        acl_rule     hot;
        acl_rule     aim;
        acl_cmd_item item;
        longint      moves;

        // fresh positions, then an insert next to a rule in the middle
        upd_check_rest(prof, name);
        hot = upd_pick_rule(prof);
        upd_one(upd_insert_cmd(prof, rid, hot.prio), OP_INSERT, rid, took, item);
        if (!upd_ok(item)) continue;
        aim = upd_edge_rule(prof, int'(item.cpl_beats[0][CPL_POS_LSB+:16]), rid);
        if (aim == null) aim = upd_pick_rule(prof);
        upd_focus.push_back(aim);

        env_idle(delay);
        upd_one_counted(upd_meet_cmd(kind, aim), upd_meet_op(kind), int'(aim.rid), took, item,
                        moves);
        sent[kind]++;
        if (moves > 0 && item.cpl_first_valid - item.first_beat > base[kind] + 4) met[kind]++;

        // the rule's own lookups after the command
        env_idle(UPD_AIM_AFTER);
        upd_focus.delete();
      end
      upd_check_rest(prof, name);
      rnd_stop = 1;
    end
    upd_lookups(85);
  join
  upd_finish(name, took, restores_start, restores, worst, mean, slow);
  $display("%s: met a restoration move: DELETE %0d of %0d, action MODIFY %0d of %0d,", name,
           met[MEET_DELETE], sent[MEET_DELETE], met[MEET_ACTION], sent[MEET_ACTION]);
  $display("%s: full MODIFY %0d of %0d, READ %0d of %0d; %0d restoration moves", name,
           met[MEET_MODIFY], sent[MEET_MODIFY], met[MEET_READ], sent[MEET_READ], restores);
  foreach (met[k]) begin
    checks++;
    if (met[k] == 0)
      env_fail($sformatf("%s: no command of kind %0d met a restoration move", name, k));
  end
endtask

// ============================================================================
// Emptying a pair of a live profile
// ============================================================================

// Profile 1 holds pairs 0 and 1, the lower priorities in pair 1. Pair 1 is
// emptied by DELETEs of the rules it is read to hold, while inserts land
// above the lowest rule of pair 0, until a read shows it empty. Pair 0 is
// then filled to two free positions, so that restoration would want pair 1,
// and the bind of pair 1 to profile 2 follows the last insert at once. It
// must be accepted, because no move or restoration fills a pair that holds
// no rule.
task automatic rebind_empty_pair();
  int          prof = 1;
  int          other = 2;
  int          positions;
  int          target;
  int          floor_prio;
  longint      took           [$];
  acl_rule     q              [$];
  int          rounds = 0;
  int          table_full = 0;
  acl_cmd_item item;

  if (PAIRS < 2) begin
    env_fail("the build has one pair");
    return;
  end
  upd_setup(prof, 1'b0, 60, positions, target);
  rnd_setup_profile(other, KTYPE_IPV4);
  rnd_profiles.push_back(other);
  upd_read_all(prof);

  // lowest priority held in pair 0
  floor_prio = 65535;
  model.rules_of(prof, q);
  foreach (q[i]) if (q[i].pos / (2 * SLOTS) == 0 && q[i].prio < floor_prio) floor_prio = q[i].prio;

  env_set_line_rate();
  rnd_stop = 0;
  fork
    begin
      while (rounds < 20) begin
        int held = 0;
        model.rules_of(prof, q);
        foreach (q[i]) begin
          if (q[i].pos / (2 * SLOTS) != 1) continue;
          held++;
          if (upd_idle(int'(q[i].rid)))
            void'(upd_start(rnd_simple_cmd(OP_DELETE, int'(q[i].rid)), OP_DELETE, int'(q[i].rid)));
          // inserts above the floor keep pair 0 busy with moves
          if (held % 3 == 0 && model.free_positions(prof) > 8) begin
            int rid = upd_free_rid();
            void'(upd_start(
                upd_insert_cmd(
                    prof, rid, 16'($urandom_range(65535, floor_prio + 1))
                ),
                OP_INSERT,
                rid
            ));
          end
        end
        upd_wait_all(took);
        upd_read_all(prof);
        rounds++;
        if (held == 0) break;
      end

      // Pair 0 to two free positions, the bind right behind the last insert.
      // Restoration may have moved the old lowest rule into pair 1 before it
      // was deleted, so the floor is taken again. Each insert lands above the
      // lowest rule left, so its gap and the free position on one side lie in
      // pair 0, and TABLE_FULL is wrong here.
      checks++;
      if (!model.pair_empty(1)) env_fail("pair 1 still holds rules after 20 rounds of deletes");
      floor_prio = 65534;
      model.rules_of(prof, q);
      foreach (q[i]) if (q[i].prio < floor_prio) floor_prio = q[i].prio;
      for (int n = 0; n < 2 * SLOTS && model.rule_count(prof) < 2 * SLOTS - 2; n++) begin
        int rid = upd_free_rid();
        upd_one(upd_insert_cmd(prof, rid, 16'($urandom_range(65535, floor_prio + 1))), OP_INSERT,
                rid, took, item);
        if (item.cpl_seen && item.cpl_beats[0][CPL_STATUS_LSB+:8] == ST_TABLE_FULL) table_full++;
      end
      checks++;
      if (table_full > 0)
        env_fail($sformatf(
                 "%0d inserts above the lowest rule refused with TABLE_FULL while pair 0 had room",
                 table_full
                 ));
      env_cmd_start(rnd_simple_cmd(OP_BIND, 0, other, 1), item);
      env_cmd_done(item);
      if (item.cpl_seen)
        expect_eq("bind of the emptied pair", longint'(item.cpl_beats[0][CPL_STATUS_LSB+:8]),
                  longint'(ST_OK));
      rnd_stop = 1;
    end
    rnd_lookups(85);
  join
  env_drain();
  $display("empty_pair_rebind: pair 1 read empty after %0d rounds, %0d rules in pair 0,", rounds,
           model.rule_count(prof));

  // profile 1 reads back from pair 0 only, and both profiles take commands
  upd_read_all(prof);
  env_set_line_rate();
  rnd_stop = 0;
  fork
    begin
      for (int n = 0; n < 40; n++) rnd_command((n % 2 == 0) ? prof : other, 80);
      rnd_wait_commands();
      rnd_stop = 1;
    end
    rnd_lookups(85);
  join
  rnd_check_at_rest();
  rnd_report("empty_pair_rebind");
endtask

// ============================================================================
// Equal priorities with moves and restoration
// ============================================================================

// A few shared priorities at 90% fill, commands back to back so that moves
// and restoration overlap, and line-rate lookups. The scoreboard holds every
// PRED to the model's order and every result to that order.
task automatic equal_prio_restore(int commands);
  int             prof = 1;
  int             positions;
  int             target;
  longint         took           [$];
  longint         worst;
  real            mean;
  int             slow;
  longint         restores_start;
  longint         restores_end;
  longint         moves;
  bit     [383:0] value;
  bit     [383:0] mask;

  upd_setup(prof, 1'b0, 85, positions, target);
  target = (positions * 90) / 100;
  upd_restores(restores_start);
  env_set_line_rate();
  env_set_cpl_ready(70);
  rnd_stop = 0;
  fork
    begin
      for (int n = 0; n < commands; n++) begin
        int             rules = upd_rule_count(prof);
        int             pick = $urandom_range(99, 0);
        bit      [15:0] prio = 16'(1000 * $urandom_range(4, 1));
        acl_rule        old = upd_pick_rule(prof);
        int             rid;
        while (upd_items.size() >= 3) begin
          @(posedge clk);
          upd_reap(took);
        end
        rnd_rule_key(model.prof_ctrl(prof), value, mask);
        if (old == null || (rules < target && pick < 50) || pick < 30) begin
          rid = upd_free_rid();
          if (rid < 0) continue;
          void'(upd_start(
              rnd_rule_cmd(
                  OP_INSERT, rid, prof, 1'b0, prio, rnd_action(), value, mask
              ),
              OP_INSERT,
              rid
          ));
        end else if (pick < 70) begin
          void'(upd_start(rnd_simple_cmd(OP_DELETE, int'(old.rid)), OP_DELETE, int'(old.rid)));
        end else if (pick < 90) begin
          void'(upd_start(
              rnd_rule_cmd(
                  OP_MODIFY, int'(old.rid), prof, 1'b0, prio, rnd_action(), value, mask
              ),
              OP_MODIFY,
              int'(old.rid)
          ));
        end else begin
          void'(upd_start(rnd_simple_cmd(OP_READ, int'(old.rid)), OP_READ, int'(old.rid)));
        end
      end
      upd_wait_all(took);
      env_set_cpl_ready(100);
      upd_check_rest(prof, "equal_prio_restore");
      rnd_stop = 1;
    end
    rnd_lookups(90);
  join
  env_drain();
  rnd_check_at_rest();
  upd_restores(restores_end);
  moves = upd_moves_reported();
  upd_times(took, worst, mean, slow);
  rnd_report("equal_prio_restore");
  $display("MEASURE equal_prio_restore_latency_max %0d cycles (no limit)", worst);
  $display("equal_prio_restore: %0d moves reported, %0d restoration moves", moves,
           restores_end - restores_start);
  checks++;
  if (moves == 0 || restores_end == restores_start)
    env_fail("equal_prio_restore: the commands caused no moves or no restoration");
endtask

// ============================================================================
// Random update stress
// ============================================================================

// Pair layouts: every pair on the narrow profile, narrow and wide pairs
// side by side, or the L2 profile on pair 0 with the others alternating.
function automatic int upd_layout_prof(int layout, int pair, int narrow, int wide, int l2);
  case (layout)
    0:       return narrow;
    1:       return (pair % 2 == 0) ? narrow : wide;
    default: return (pair == 0) ? l2 : (pair % 2 == 1) ? wide : narrow;
  endcase
endfunction

// Deletes every rule that the pair is read to hold until a read shows none.
task automatic upd_empty_pair(string name, int pair);
  for (int tries = 0; tries < 4; tries++) begin
    acl_rule q[$];
    rnd_wait_commands();
    upd_settle(name);
    foreach (rnd_profiles[i]) upd_read_all(rnd_profiles[i]);
    foreach (model.rid_rule[rid])
    if (rnd_pair_of(model.rid_rule[rid]) == pair) q.push_back(model.rid_rule[rid]);
    if (q.size() == 0) return;
    foreach (q[i]) rnd_issue(rnd_simple_cmd(OP_DELETE, int'(q[i].rid)));
  end
  rnd_wait_commands();
  env_fail($sformatf(
           "%s: pair %0d still reads as holding rules after four rounds of deletes", name, pair));
endtask

// Two commands on one rule ID back to back, in one of four orders.
task automatic upd_same_rid(int prof);
  acl_rule    r = rnd_some_rule(prof);
  bit [383:0] value;
  bit [383:0] mask;
  if (r == null) return;
  case ($urandom_range(
      3, 0
  ))
    0: begin
      rnd_issue(rv_action_only(int'(r.rid), prof, rnd_action()));
      rnd_issue(rnd_simple_cmd(OP_READ, int'(r.rid)));
    end
    1: begin
      rnd_issue(rnd_simple_cmd(OP_DELETE, int'(r.rid)));
      rnd_issue(rnd_rule_cmd(
                OP_INSERT, int'(r.rid), prof, r.wide, r.prio, rnd_action(), r.value, r.mask));
    end
    2: begin
      rnd_rule_key(model.prof_ctrl(prof), value, mask);
      rnd_issue(rnd_rule_cmd(
                OP_MODIFY, int'(r.rid), prof, r.wide, rnd_prio(), rnd_action(), value, mask));
      rnd_issue(rv_action_only(int'(r.rid), prof, rnd_action()));
    end
    default: begin
      rnd_issue(rnd_simple_cmd(OP_DELETE, int'(r.rid)));
      rnd_issue(rnd_simple_cmd(OP_DELETE, int'(r.rid)));
    end
  endcase
endtask

task automatic update_stress(string name, int phases, int per_phase);
  int            narrow = 1;
  int            wide = 2;
  int            l2 = 3;
  int            ok_ops     [string];
  longint        restores;
  longint        moves;
  bit     [31:0] data;

  start_block();
  rnd_fields_init();
  rnd_status_count.delete();
  rnd_profiles.delete();
  upd_clear();
  rnd_stop = 0;
  rnd_cmd_limit = 4;
  rnd_upd_max = 0;
  rnd_profiles.push_back(narrow);
  rnd_profiles.push_back(wide);
  rnd_profiles.push_back(l2);
  rnd_setup_profile(narrow, KTYPE_IPV4);
  rnd_setup_profile(wide, KTYPE_IPV6);
  rnd_setup_profile(l2, KTYPE_L2);
  for (int i = 0; i < RANGES; i++) rnd_range_rewrite(i);
  for (int q = 0; q < PAIRS; q++) rnd_bind(q, narrow);
  rnd_wait_commands();

  for (int phase = 0; phase < phases; phase++) begin
    int layout = phase % 3;
    env_set_line_rate();
    env_set_rs_ready((phase % 4 == 3) ? 70 : 100);
    env_set_cpl_ready((phase % 2 == 1) ? 60 : 100);
    rnd_stop = 0;
    fork
      begin
        // rebind the pairs that the layout gives to another profile
        for (int q = 0; q < PAIRS; q++) begin
          int want = upd_layout_prof(layout, q, narrow, wide, l2);
          if (model.pair_bound[q] && int'(model.pair_prof[q]) == want) continue;
          upd_empty_pair(name, q);
          if (phase == 1 || $urandom_range(1, 0) == 1)
            rv_command($sformatf("unbind of pair %0d", q), rnd_simple_cmd(OP_BIND, 0, 0, q, 1'b1),
                       ST_OK);
          rv_command($sformatf("bind of pair %0d to profile %0d", q, want), rnd_simple_cmd(
                     OP_BIND, 0, want, q), ST_OK);
        end

        for (int n = 0; n < per_phase; n++) begin
          int pick = $urandom_range(99, 0);
          int prof = rnd_cmd_profile();
          if (n % 50 == 0) rnd_cmd_limit = $urandom_range(6, 1);
          if (pick < 84) rnd_command(prof, 90);
          else if (pick < 92) upd_same_rid(prof);
          else if (pick < 96) begin
            // a bind of a pair that holds rules, or of one an insert may reach first
            int q = rnd_pick(PAIRS);
            int to = rnd_profiles[rnd_pick(rnd_profiles.size())];
            if (!model.pair_empty(q) && (!model.pair_bound[q] || int'(model.pair_prof[q]) != to))
              rnd_issue(rnd_simple_cmd(OP_BIND, 0, to, q));
          end else begin
            rnd_issue(rnd_simple_cmd(OP_FENCE, 0));
            upd_same_rid(prof);
          end
        end
        rnd_wait_commands();
        rnd_stop = 1;
      end
      rnd_lookups(85);
    join
    env_set_rs_ready(100);
    env_set_cpl_ready(100);
    foreach (rnd_profiles[i])
    if (model.prof_bound(rnd_profiles[i])) upd_check_rest(rnd_profiles[i], name);
    foreach (rnd_profiles[i])
    $display(
        "%s: phase %0d, profile %0d holds %0d rules in %0d positions",
        name,
        phase,
        rnd_profiles[i],
        model.rule_count(
            rnd_profiles[i]
        ),
        model.position_count(
            rnd_profiles[i]
        )
    );
  end
  rnd_check_at_rest();
  upd_restores(restores);
  moves = upd_moves_reported();

  // accepted commands by kind
  foreach (sb.cmds[i]) begin
    cmd_beat_t h = sb.cmds[i].beats[0];
    string     kind;
    if (!sb.cmds[i].cpl_seen || sb.cmds[i].cpl_beats[0][CPL_STATUS_LSB+:8] != ST_OK) continue;
    case (h[CMD_OP_LSB+:8])
      OP_INSERT: kind = "INSERT";
      OP_DELETE: kind = "DELETE";
      OP_MODIFY: kind = h[CMD_ACTONLY] ? "MODIFY_ACTION" : "MODIFY_FULL";
      OP_READ:   kind = "READ";
      OP_BIND:   kind = h[CMD_UNBIND] ? "UNBIND" : "BIND";
      default:   kind = "FENCE";
    endcase
    ok_ops[kind] = ok_ops.exists(kind) ? ok_ops[kind] + 1 : 1;
  end
  rnd_report(name);
  foreach (ok_ops[k]) $display("%s: %-14s %6d accepted", name, k, ok_ops[k]);
  $display("%s: %0d moves reported, %0d restoration moves", name, moves, restores);
  $display("%s: results checked %0d, completions checked %0d", name, sb.results_checked,
           sb.completions_checked);
  foreach (ok_ops[k]) checks++;
  if (ok_ops.num() < 8)
    env_fail($sformatf("%s: only %0d kinds of command accepted", name, ok_ops.num()));
  checks++;
  if (moves == 0 || restores == 0) env_fail($sformatf("%s: no moves or no restoration", name));
endtask

// ============================================================================
// Dispatcher
// ============================================================================

task automatic update_test(input string name, output bit known);
  known = 1'b1;
  case (name)
    "update_rate_full_narrow": update_load(name, 10000, 90, 1'b0);
    "update_rate_full_wide":   update_load(name, 10000, 90, 1'b1);
    "burst_one_priority":      update_burst(name);
    "restoration_sequence":    restore_case(name, RS_INSERT);
    "restore_preempt":         restore_case(name, RS_PREEMPT);
    "restore_delete":          restore_case(name, RS_DELETE);
    "restore_lost":            restore_case(name, RS_LOST);
    "restore_spaced":          restore_spaced(name, 6);
    "restore_meet":            restore_meet(name, 48);
    "empty_pair_rebind":       rebind_empty_pair();
    "equal_prio_restore":      equal_prio_restore(1500);
    "update_stress":           update_stress(name, 6, 300);
    default:                   known = 1'b0;
  endcase
endtask

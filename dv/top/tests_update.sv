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

function automatic void upd_clear();
  upd_busy.delete();
  upd_inserts_open = 0;
  upd_deletes_open = 0;
  upd_items.delete();
  upd_item_op.delete();
  upd_item_rid.delete();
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

function automatic void upd_start(cmd_beats_t beats, int op, int rid);
  acl_cmd_item item;
  env_cmd_start(beats, item);
  upd_items.push_back(item);
  upd_item_op.push_back(op);
  upd_item_rid.push_back(rid);
  upd_busy[rid] = upd_busy.exists(rid) ? upd_busy[rid] + 1 : 1;
  if (op == OP_INSERT) upd_inserts_open++;
  if (op == OP_DELETE) upd_deletes_open++;
endfunction

// drops completed commands from the account; statuses go to the report
function automatic void upd_reap(ref longint took[$]);
  while (upd_items.size() > 0 && upd_items[0].cpl_seen) begin
    acl_cmd_item item = upd_items.pop_front();
    int op = upd_item_op.pop_front();
    int rid = upd_item_rid.pop_front();
    bit [7:0] st = item.cpl_beats[0][CPL_STATUS_LSB+:8];
    upd_busy[rid]--;
    if (op == OP_INSERT) upd_inserts_open--;
    if (op == OP_DELETE) upd_deletes_open--;
    rnd_status_count[st] = rnd_status_count.exists(st) ? rnd_status_count[st] + 1 : 1;
    took.push_back(item.cpl_first_valid - item.first_beat);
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

// ============================================================================
// Setup
// ============================================================================

// one profile on every pair, filled without moves to fill_pct with
// distinct falling priorities spread over the 16-bit range
task automatic upd_setup(int prof, bit wide, int fill_pct, output int positions, output int target);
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

// INSERT, DELETE and full MODIFY with uniformly random priorities and rule
// IDs, spaced uniformly from 0 to 850 cycles (1 M updates per second on
// average), on a table kept at fill_pct, with lookups offered at line rate.
// Every completion is held to the update limit.
task automatic update_load(string name, int updates, int fill_pct, bit wide);
  int             prof = 1;
  int             positions;
  int             target;
  int             op_count       [3];
  longint         took           [$];
  longint         next_at;
  longint         start_cycle;
  longint         start_accepted;
  longint         sent_before;
  longint         worst;
  real            mean;
  real            mpps;
  int             slow;
  int             refused = 0;
  bit     [383:0] value;
  bit     [383:0] mask;

  void'($value$plusargs("updates=%d", updates));
  upd_setup(prof, wide, fill_pct, positions, target);
  $display("%s: %0d of %0d %s positions filled, %0d updates", name, model.rule_count(prof),
           positions, wide ? "wide" : "narrow", updates);

  env_set_rs_ready(100);
  env_set_cpl_ready(100);
  lk.mode = LK_RATE;
  lk.rate = 300.0 / CLK_MHZ;
  lk.clear_stats();
  rnd_stop = 0;
  sb.clear_latency();
  start_cycle = sys.cycle;
  start_accepted = lk.count_accepted;
  sent_before = lk.seq;
  next_at = sys.cycle;
  fork
    begin
      for (int n = 0; n < updates; n++) begin
        int      rules = upd_rule_count(prof);
        int      insert_w = (rules < target) ? 50 : (rules > target) ? 17 : 34;
        int      delete_w = (rules > target) ? 50 : (rules < target) ? 17 : 33;
        int      pick = $urandom_range(99, 0);
        int      rid;
        acl_rule old;

        next_at += longint'($urandom_range(2 * UPDATE_PERIOD, 0));
        while (sys.cycle < next_at) @(posedge clk);
        upd_reap(took);
        old = upd_pick_rule(prof);
        rnd_rule_key(model.prof_ctrl(prof), value, mask);
        if (old == null || pick < insert_w) begin
          rid = upd_free_rid();
          if (rid < 0) continue;
          op_count[0]++;
          upd_start(rnd_rule_cmd(
                    OP_INSERT, rid, prof, wide, 16'($urandom()), rnd_action(), value, mask),
                    OP_INSERT, rid);
        end else if (pick < insert_w + delete_w) begin
          op_count[1]++;
          upd_start(rnd_simple_cmd(OP_DELETE, int'(old.rid)), OP_DELETE, int'(old.rid));
        end else begin
          op_count[2]++;
          upd_start(rnd_rule_cmd(
                    OP_MODIFY, int'(old.rid), prof, wide, 16'($urandom()), rnd_action(), value, mask
                    ), OP_MODIFY, int'(old.rid));
        end
      end
      upd_wait_all(took);
      rnd_stop = 1;
    end
    rnd_lookups(85);
  join
  mpps = real'(lk.count_accepted - start_accepted) / real'(sys.cycle - start_cycle) * CLK_MHZ;
  env_drain();

  upd_times(took, worst, mean, slow);
  foreach (rnd_status_count[s]) if (s != ST_OK) refused += rnd_status_count[s];
  $display("%s: %0d inserts, %0d deletes, %0d full modifies, table at %0d of %0d positions", name,
           op_count[0], op_count[1], op_count[2], model.rule_count(prof), positions);
  $display("%s: completion worst %0d cycles, mean %0.1f cycles, %0d over %0d", name, worst, mean,
           slow, UPDATE_LIMIT);
  $display("%s: lookups sent %0d, answered %0d, largest backlog %0d", name, lk.seq - sent_before,
           lk.count_accepted - start_accepted, lk.max_backlog);
  rnd_report(name);
  measure_count({name, "_latency_max"}, worst, "cycles", longint'(UPDATE_LIMIT),
                worst <= longint'(UPDATE_LIMIT));
  measure({name, "_latency_mean"}, mean, "cycles", real'(UPDATE_LIMIT),
          mean <= real'(UPDATE_LIMIT));
  measure_count({name, "_refused"}, longint'(refused), "commands", 0, refused == 0);
  measure({name, "_lookups"}, mpps, "Mpps", LINE_MPPS, mpps >= LINE_MPPS);
  measure_count({name, "_lookups_lost"},
                (lk.seq - sent_before) - (lk.count_accepted - start_accepted), "lookups", 0,
                lk.seq - sent_before == lk.count_accepted - start_accepted);
  measure_count({name, "_lookup_latency_spread"},
                longint'(sb.latency_max) - longint'(sb.latency_min), "cycles", 0,
                sb.latency_max == sb.latency_min && sb.latency_max <= LATENCY_LIMIT);
endtask

// ============================================================================
// Burst at one priority
// ============================================================================

// Up to 200 inserts of one priority into one place, each sent when the one
// before has completed, on a table at 80%. Times are printed with no limit.
task automatic update_burst();
  int              prof = 1;
  int              positions;
  int              target;
  int              count;
  longint          took      [$];
  longint          worst;
  real             mean;
  int              slow;
  acl_rule         q         [$];
  bit      [ 15:0] prio;
  bit      [383:0] value;
  bit      [383:0] mask;

  upd_setup(prof, 1'b0, 80, positions, target);
  count = positions - target - positions / 32;
  if (count > 200) count = 200;
  model.rules_of(prof, q);
  prio = q[q.size()/2].prio;
  $display("burst_one_priority: %0d inserts at priority %0d on %0d of %0d positions", count, prio,
           target, positions);
  env_set_line_rate();
  rnd_stop = 0;
  fork
    begin
      for (int n = 0; n < count; n++) begin
        int rid = upd_free_rid();
        rnd_rule_key(model.prof_ctrl(prof), value, mask);
        upd_start(rnd_rule_cmd(OP_INSERT, rid, prof, 1'b0, prio, rnd_action(), value, mask),
                  OP_INSERT, rid);
        upd_wait_all(took);
      end
      rnd_stop = 1;
    end
    rnd_lookups(85);
  join
  env_drain();
  upd_times(took, worst, mean, slow);
  rnd_report("burst_one_priority");
  $display("MEASURE burst_one_priority_latency_max %0d cycles (no limit)", worst);
  $display("MEASURE burst_one_priority_latency_mean %0.1f cycles (no limit)", mean);
  $display("burst_one_priority: %0d of %0d inserts over %0d cycles", slow, took.size(),
           UPDATE_LIMIT);
  checks++;
  if (took.size() != count) env_fail($sformatf("%0d of %0d inserts completed", took.size(), count));
endtask

// ============================================================================
// Restoration
// ============================================================================

// Profile 1 on every pair at fill_pct, then bursts of inserts at the
// priority of the rule in the middle, so that one block runs out of free
// positions and restoration refills it. The case picks what is sent right
// after each insert.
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

// every rule read back, so that the model holds current positions
task automatic upd_read_all(int prof);
  acl_rule q[$];
  model.rules_of(prof, q);
  foreach (q[i]) rnd_issue(rnd_simple_cmd(OP_READ, int'(q[i].rid)));
  rnd_wait_commands();
endtask

task automatic restore_case(string name, rs_case_e kind);
  int              prof = 1;
  int              positions;
  int              target;
  longint          took          [$];
  longint          worst;
  real             mean;
  int              slow;
  acl_rule         q             [$];
  acl_rule         hot;
  bit      [ 15:0] prio;
  int              lost_rid = -1;
  bit      [383:0] value;
  bit      [383:0] mask;

  upd_setup(prof, 1'b0, 70, positions, target);
  upd_read_all(prof);
  model.rules_of(prof, q);
  q.sort(r) with (r.pos);
  hot  = q[q.size()/2];
  prio = hot.prio;

  if (kind == RS_LOST) begin
    acl_rule near[$];
    // a rule two blocks from the hot place loses its record
    upd_near(prof, hot.pos + 20, 4, near);
    if (near.size() == 0) upd_near(prof, hot.pos - 20, 4, near);
    if (near.size() > 0) begin
      lost_rid = int'(near[0].rid);
      model.inject_present[ET_SHADOW] = 1'b1;
      rv_inject(ET_SHADOW, acl_model::shadow_addr(near[0].pos / SLOTS, near[0].pos % SLOTS), 0, 1,
                1'b1);
      $display("%s: record of rule %0d at position %0d lost", name, lost_rid, near[0].pos);
    end else env_fail("no rule near the hot place to lose");
  end

  $display("%s: inserts at priority %0d next to rule %0d at position %0d", name, prio, hot.rid,
           hot.pos);
  env_set_line_rate();
  rnd_stop = 0;
  fork
    begin
      for (int round = 0; round < 3; round++) begin
        for (int n = 0; n < 6; n++) begin
          int rid = upd_free_rid();
          rnd_rule_key(model.prof_ctrl(prof), value, mask);
          upd_start(rnd_rule_cmd(OP_INSERT, rid, prof, 1'b0, prio, rnd_action(), value, mask),
                    OP_INSERT, rid);
          upd_wait_all(took);

          // right after the completion, restoration of the block may run
          case (kind)
            RS_PREEMPT: begin
              acl_rule other = upd_pick_rule(prof);
              if (other != null) begin
                upd_start(rnd_simple_cmd(OP_READ, int'(other.rid)), OP_READ, int'(other.rid));
                upd_start(rv_action_only(int'(other.rid), prof, rnd_action()), OP_MODIFY,
                          int'(other.rid));
              end
            end
            RS_DELETE: begin
              acl_rule near[$];
              upd_near(prof, hot.pos, 20, near);
              foreach (near[i]) begin
                if (i >= 2 || !upd_idle(int'(near[i].rid)) || near[i] == hot) continue;
                upd_start(rnd_simple_cmd(OP_DELETE, int'(near[i].rid)), OP_DELETE,
                          int'(near[i].rid));
              end
            end
            default: ;
          endcase
          upd_wait_all(took);
        end
        // restoration runs on its own between the rounds
        env_idle(600);
        upd_read_all(prof);
      end
      rnd_stop = 1;
    end
    rnd_lookups(85);
  join
  env_drain();

  if (lost_rid >= 0) begin
    rv_command("delete of the lost rule", rnd_simple_cmd(OP_DELETE, lost_rid), ST_OK);
    model.inject_present[ET_SHADOW] = 1'b0;
  end
  rnd_check_at_rest();
  upd_times(took, worst, mean, slow);
  rnd_report(name);
  $display("MEASURE %s_latency_max %0d cycles (no limit)", name, worst);
  $display("%s: completion mean %0.1f cycles, %0d over %0d", name, mean, slow, UPDATE_LIMIT);
endtask

// ============================================================================
// Emptying a pair of a live profile
// ============================================================================

// Profile 1 holds pairs 0 and 1, the lower priorities in pair 1. Pair 1 is
// emptied by DELETEs of the rules it is read to hold, while inserts land
// above the lowest rule of pair 0, until a read shows it empty. It must then
// bind to profile 2 at once, because no move or restoration fills a pair
// that holds no rule.
task automatic rebind_empty_pair();
  int                  prof = 1;
  int                  other = 2;
  int                  positions;
  int                  target;
  int                  floor_prio;
  longint              took       [$];
  acl_rule             q          [$];
  int                  rounds = 0;
  acl_cmd_item         item;
  bit          [383:0] value;
  bit          [383:0] mask;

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
            upd_start(rnd_simple_cmd(OP_DELETE, int'(q[i].rid)), OP_DELETE, int'(q[i].rid));
          // inserts above the floor keep pair 0 busy with moves
          if (held % 3 == 0 && model.free_positions(prof) > 8) begin
            int rid = upd_free_rid();
            rnd_rule_key(model.prof_ctrl(prof), value, mask);
            upd_start(rnd_rule_cmd(
                      OP_INSERT,
                      rid,
                      prof,
                      1'b0,
                      16'($urandom_range(
                          65535, floor_prio + 1
                      )),
                      rnd_action(),
                      value,
                      mask
                      ), OP_INSERT, rid);
          end
        end
        upd_wait_all(took);
        upd_read_all(prof);
        rounds++;
        if (held == 0) break;
      end
      rnd_stop = 1;
    end
    rnd_lookups(85);
  join
  env_drain();
  $display("empty_pair_rebind: pair 1 read empty after %0d rounds, %0d rules left in pair 0",
           rounds, model.rule_count(prof));
  checks++;
  if (!model.pair_empty(1)) env_fail("pair 1 still holds rules after 20 rounds of deletes");

  env_cmd_start(rnd_simple_cmd(OP_BIND, 0, other, 1), item);
  env_cmd_done(item);
  if (item.cpl_seen)
    expect_eq("bind of the emptied pair", longint'(item.cpl_beats[0][CPL_STATUS_LSB+:8]),
              longint'(ST_OK));

  // both profiles serve lookups, and profile 1 keeps taking inserts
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
  longint         took      [$];
  longint         worst;
  real            mean;
  int             slow;
  bit     [383:0] value;
  bit     [383:0] mask;

  upd_setup(prof, 1'b0, 85, positions, target);
  target = (positions * 90) / 100;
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
          upd_start(rnd_rule_cmd(OP_INSERT, rid, prof, 1'b0, prio, rnd_action(), value, mask),
                    OP_INSERT, rid);
        end else if (pick < 70) begin
          upd_start(rnd_simple_cmd(OP_DELETE, int'(old.rid)), OP_DELETE, int'(old.rid));
        end else if (pick < 90) begin
          upd_start(rnd_rule_cmd(
                    OP_MODIFY, int'(old.rid), prof, 1'b0, prio, rnd_action(), value, mask),
                    OP_MODIFY, int'(old.rid));
        end else begin
          upd_start(rnd_simple_cmd(OP_READ, int'(old.rid)), OP_READ, int'(old.rid));
        end
      end
      upd_wait_all(took);
      rnd_stop = 1;
    end
    rnd_lookups(90);
  join
  env_set_cpl_ready(100);
  env_drain();
  rnd_check_at_rest();
  upd_times(took, worst, mean, slow);
  rnd_report("equal_prio_restore");
  $display("MEASURE equal_prio_restore_latency_max %0d cycles (no limit)", worst);
endtask

// ============================================================================
// Dispatcher
// ============================================================================

task automatic update_test(input string name, output bit known);
  known = 1'b1;
  case (name)
    "update_rate_full_narrow": update_load(name, 10000, 90, 1'b0);
    "update_rate_full_wide":   update_load(name, 10000, 90, 1'b1);
    "burst_one_priority":      update_burst();
    "restoration_sequence":    restore_case(name, RS_INSERT);
    "restore_preempt":         restore_case(name, RS_PREEMPT);
    "restore_delete":          restore_case(name, RS_DELETE);
    "restore_lost":            restore_case(name, RS_LOST);
    "empty_pair_rebind":       rebind_empty_pair();
    "equal_prio_restore":      equal_prio_restore(1500);
    default:                   known = 1'b0;
  endcase
endtask

// ============================================================================
// tests_bindlost.sv: BIND over damaged free bitmap words
// ============================================================================

// ============================================================================
// Common steps
// ============================================================================

localparam int BL_PROF_OLD = 3;
localparam int BL_PROF_NEW = 9;
localparam int BL_RID = 5;
localparam int BL_RID_BELOW = 6;
localparam int BL_RID_NEW = 7;
localparam int BL_REBUILD_WAIT = 2000;
localparam int BL_ANSWER_LIMIT = 4000;

bit bl_stop;
acl_rule bl_aim[$];
int bl_profiles[$];

// Lookups of every profile of the test, most of them with the key of a rule
// of any profile, so that a pair bound to the wrong profile shows at once.
task automatic bl_lookups();
  while (!bl_stop) begin
    int       prof = bl_profiles[rnd_pick(bl_profiles.size())];
    lk_beat_t d;
    while (lk.outstanding() > 16) @(posedge clk);
    if (bl_aim.size() > 0 && $urandom_range(99, 0) < 75)
      d = rnd_beat_for(bl_aim[rnd_pick(bl_aim.size())], model.prof_ctrl(prof));
    else d = hdr_pack(hdr_random());
    void'(lk.send(d, lk_user(prof, $urandom_range(1518, 60))));
  end
endtask

// every rule of the model, for the lookups to aim at
function automatic void bl_aim_all();
  bl_aim.delete();
  foreach (model.rid_rule[rid]) bl_aim.push_back(model.rid_rule[rid]);
endfunction

// Four lookups of a rule's key under one profile, each answered with a hit
// of rule hit_rid, or with a miss when hit_rid is negative
task automatic bl_expect_answers(string what, acl_rule r, int prof, int hit_rid);
  acl_lk_item looks             [$];
  longint     start = sys.cycle;
  bit         done;
  for (int i = 0; i < 4; i++)
    looks.push_back(lk.send(rnd_beat_for(r, model.prof_ctrl(prof)), lk_user(prof, 64)));
  do begin
    @(posedge clk);
    done = 1'b1;
    foreach (looks[i]) if (!looks[i].done) done = 1'b0;
  end while (!done && sys.cycle - start < BL_ANSWER_LIMIT);
  foreach (looks[i]) begin
    rs_beat_t res = looks[i].result;
    checks++;
    if (!looks[i].done)
      env_fail(
          $sformatf(
          "%s: lookup of profile %0d not answered within %0d cycles", what, prof, BL_ANSWER_LIMIT));
    else if (hit_rid >= 0 && (!res[RS_HIT] || int'(res[RS_RID_LSB+:RS_RID_W]) != hit_rid))
      env_fail($sformatf(
               "%s: lookup of profile %0d answered %s, expected a hit of rule %0d",
               what,
               prof,
               rs_str(
                   res
               ),
               hit_rid
               ));
    else if (hit_rid < 0 && !res[RS_MISS])
      env_fail($sformatf(
               "%s: lookup of profile %0d answered %s, expected a miss", what, prof, rs_str(res)));
  end
endtask

// BIND[0] holds the profile, bound and narrow
task automatic bl_expect_binding(string what, int prof);
  bit [31:0] data;
  reg_rd(reg_bind(0), data);
  expect_eq({what, ": BIND[0]"}, longint'(data), longint'(32'h0000_0100 | 32'(prof)));
endtask

// a command held for a rebuild completes within one rebuild time more
function automatic void bl_expect_time(string what, acl_cmd_item item);
  if (!item.cpl_seen) return;
  expect_range({what, ": cycles from first beat to completion"},
               item.cpl_first_valid - item.first_beat, 0, UPDATE_LIMIT + ER_RBD_LIMIT);
endfunction

function automatic cmd_beats_t bl_bind_cmd(int prof, bit unbind = 1'b0);
  return rnd_simple_cmd(OP_BIND, 0, prof, 0, unbind);
endfunction

// ============================================================================
// BIND while a free bitmap word waits on a lost record
// ============================================================================

// Pair 0 holds rule R alone, in row 0. R's shadow record is lost and the
// free bitmap word of row 0 takes R's bit and a check bit, so its data reads
// as an empty row. The word cannot be rebuilt while the record is lost, so
// every BIND of the pair must be refused, however long after the injection.
// DELETE of R rewrites the record, after which the word is rebuilt and the
// pair binds. In the second round the BIND is sent right behind the DELETE.
task automatic bl_lost_round(string name, bit queued);
  string                what;
  acl_rule              target;
  acl_cmd_item          item;
  acl_cmd_item          removal;
  acl_err_event         lost;
  acl_err_event         damage;
  bit           [383:0] value;
  bit           [383:0] mask;
  bit           [ 23:0] addr;
  int                   pos;
  int                   row;
  int                   slot;
  int                   check_bit;
  int                   waits                            [$];
  int                   first_error = env.total_errors();

  er_begin();
  model.inject_present[ET_SHADOW] = 1'b1;
  axil.max_delay = 0;
  er_profiles.delete();
  bl_profiles = '{BL_PROF_OLD, BL_PROF_NEW};
  foreach (bl_profiles[i]) er_profile_regs(bl_profiles[i]);
  rv_command("BIND of pair 0 to the old profile", bl_bind_cmd(BL_PROF_OLD), ST_OK);

  // R above a lower rule takes the front half of the gap, so row 0
  er_rule_key(32'h0000_0A5C, value, mask);
  rv_command(
      "INSERT of the lower rule", rnd_rule_cmd(
      OP_INSERT, BL_RID_BELOW, BL_PROF_OLD, 1'b0, 16'd100, 64'h0000_0B0B_0000_0001, value, mask),
      ST_OK);
  er_rule_key(32'h0000_0C35, value, mask);
  rv_command("INSERT of R", rnd_rule_cmd(
             OP_INSERT, BL_RID, BL_PROF_OLD, 1'b0, 16'd1000, 64'h0000_0A0A_0000_0011, value, mask),
             ST_OK);
  rv_command("DELETE of the lower rule", rnd_simple_cmd(OP_DELETE, BL_RID_BELOW), ST_OK);
  target = model.rid_rule[BL_RID];
  er_pos_of(BL_RID, pos);
  row  = pos / SLOTS;
  slot = pos % SLOTS;
  checks++;
  if (row != 0) env_fail($sformatf("%s: R was placed at POS %0d, outside row 0", name, pos));
  $display("%s: rule %0d at row %0d slot %0d", name, BL_RID, row, slot);
  bl_aim_all();

  env_set_lk_rate(50);
  bl_stop = 1'b0;
  fork
    bl_lookups();
    begin
      // R's record lost, and found by a READ
      er_inject("lost record of R", ET_SHADOW, er_shadow_addr(row, slot), 0, 5, 2, lost);
      rv_command("READ of R over its lost record", rnd_simple_cmd(OP_READ, BL_RID), ST_LOST_RECORD);

      // R's bit and the first Hamming check bit, so the data reads as empty
      addr = er_bitmap_addr(row, slot);
      check_bit = acl_err_model::data_width(ET_PRIO, addr);
      er_inject_prep(addr, slot % 64, check_bit);
      fork
        er_inject_go($sformatf("free bitmap word of row %0d", row), ET_PRIO, addr, slot % 64,
                     check_bit, 2, damage);
        begin
          env_idle(3);
          env_cmd_start(bl_bind_cmd(BL_PROF_NEW), item);
        end
      join
      rv_status("BIND over the damaged word", item, ST_PAIR_NOT_EMPTY);
      bl_expect_time("BIND over the damaged word", item);
      $display("%s: first BIND beat %0d cycles after the injection's GO handshake", name,
               item.first_beat - damage.from);
      bl_expect_binding("after the first BIND", BL_PROF_OLD);
      bl_expect_answers("after the first BIND", target, BL_PROF_OLD, BL_RID);
      bl_expect_answers("after the first BIND", target, BL_PROF_NEW, -1);

      // the word stays damaged, so waiting changes nothing
      if (queued) waits.push_back(200);
      else waits = '{1000, 5000, ER_SCRUB_IVL + 5000};
      foreach (waits[i]) begin
        what = $sformatf("BIND %0d cycles after the injection", waits[i]);
        env_idle(waits[i]);
        rv_command(what, bl_bind_cmd(BL_PROF_NEW), ST_PAIR_NOT_EMPTY);
        bl_expect_binding(what, BL_PROF_OLD);
        bl_expect_answers(what, target, BL_PROF_OLD, BL_RID);
        bl_expect_answers(what, target, BL_PROF_NEW, -1);
      end
      er_wait_counts("lost record and damaged word", 3 * ER_SCRUB_IVL);
      er_check_counts("lost record and damaged word");

      // DELETE rewrites the record, then the word can be rebuilt
      env_cmd_start(rnd_simple_cmd(OP_DELETE, BL_RID), removal);
      if (queued) begin
        env_cmd_start(bl_bind_cmd(BL_PROF_NEW), item);
        rv_status("DELETE of R", removal, ST_OK);
        rv_status("BIND right behind the DELETE", item, ST_OK);
        bl_expect_time("BIND right behind the DELETE", item);
      end else begin
        rv_status("DELETE of R", removal, ST_OK);
        env_idle(BL_REBUILD_WAIT);
        rv_command("BIND after the rewrite and rebuild", bl_bind_cmd(BL_PROF_NEW), ST_OK);
      end
      bl_expect_binding("after the accepted BIND", BL_PROF_NEW);
      bl_expect_answers("after the accepted BIND", target, BL_PROF_OLD, -1);
      bl_expect_answers("after the accepted BIND", target, BL_PROF_NEW, -1);

      // the new profile's rule with R's key answers, the old profile misses
      er_rule_key(32'h0000_0C35, value, mask);
      rv_command(
          "INSERT into the new profile", rnd_rule_cmd(
          OP_INSERT, BL_RID_NEW, BL_PROF_NEW, 1'b0, 16'd500, 64'h0000_0D0D_0000_0001, value, mask),
          ST_OK);
      bl_aim_all();
      bl_expect_answers("new binding", target, BL_PROF_NEW, BL_RID_NEW);
      bl_expect_answers("new binding", target, BL_PROF_OLD, -1);
      env_idle(1000);
      bl_stop = 1'b1;
    end
  join
  env_drain();
  er_check_counts("after the rewrite");
  er_expect_idle_repair(name);
  er_readback();
  er_finish(name, 1'b0);
  model.inject_present[ET_SHADOW] = 1'b0;
  $display("%s: %0d errors", name, env.total_errors() - first_error);
endtask

task automatic bl_lost(string name);
  bl_lost_round({name, ", BIND after the rebuild"}, 1'b0);
  bl_lost_round({name, ", BIND behind the DELETE"}, 1'b1);
endtask

// ============================================================================
// Random mix of commands, BINDs and free bitmap errors
// ============================================================================

// Pair 0 moves between two narrow profiles and a wide one, with INSERT and
// DELETE steered to fills of a few rules and BINDs sent most often while the
// pair holds none, one or two. Double-bit errors land in the free bitmap
// words of the pair at random times, and many of them at a swept offset
// around a BIND: bits of the pair's rules, so that the word reads emptier
// than it is, bits of free slots, so that it reads fuller, or any two bits.
// Every completion and lookup goes to the model, and every BIND is also held
// to the status that the pair's rules give.
localparam int BM_PROFILES[3] = '{1, 2, 4};
localparam int BM_WORD_GAP = 1000;
localparam int BM_CHECK_EVERY = 6;

typedef enum int {
  BM_EMPTIER,
  BM_FULLER,
  BM_ANY
} bm_bits_e;

longint bm_last_inject[ROWS];
int bm_injections;
int bm_unchecked;
int bm_binds[string];

function automatic int bm_bound_profile();
  return model.pair_bound[0] ? int'(model.pair_prof[0]) : -1;
endfunction

function automatic int bm_held();
  int prof = bm_bound_profile();
  return (prof < 0) ? 0 : model.rule_count(prof);
endfunction

task automatic bm_insert(int prof);
  bit [  7:0] ctrl = model.prof_ctrl(prof);
  bit         wide = (ctrl[1:0] == KTYPE_IPV6);
  bit [383:0] value;
  bit [383:0] mask;
  if ($urandom_range(99, 0) < 4) wide = !wide;
  rnd_rule_key(ctrl, value, mask);
  rnd_issue(rnd_rule_cmd(
            OP_INSERT, rnd_free_rid(), prof, wide, rnd_prio(), rnd_action(), value, mask));
endtask

// one command toward a fill of target rules
task automatic bm_command(int target);
  int      prof = bm_bound_profile();
  int      held = bm_held();
  int      r = $urandom_range(99, 0);
  acl_rule old;
  if (prof < 0 || r < 5) begin
    // a profile without the pair answers TABLE_FULL
    bm_insert(BM_PROFILES[rnd_pick(3)]);
    return;
  end
  if ((held < target && r < 80) || (held >= target && r < 20)) begin
    bm_insert(prof);
    return;
  end
  old = rnd_some_rule(prof);
  if (old == null || r >= 97) rnd_issue(rnd_simple_cmd(OP_DELETE, rnd_free_rid()));
  else rnd_issue(rnd_simple_cmd(OP_DELETE, old.rid));
endtask

// Slots of a row that hold a rule of the pair, from READ positions. A wide
// rule is reported at its even row, and its odd row is left out.
task automatic bm_row_slots(int row, output bit [SLOTS-1:0] used);
  acl_rule q                         [$];
  int      prof = bm_bound_profile();
  used = '0;
  if (prof < 0) return;
  model.rules_of(prof, q);
  foreach (q[i]) begin
    int pos;
    er_pos_of(q[i].rid, pos);
    if (pos / SLOTS == row) used[pos%SLOTS] = 1'b1;
  end
endtask

// two bits of the row's word of one kind, a check bit where data bits of the
// kind run short
function automatic void bm_pick_bits(bm_bits_e kind, bit [SLOTS-1:0] used, bit [23:0] addr,
                                     output int bit0, output int bit1);
  int d = acl_err_model::data_width(ET_PRIO, addr);
  int pool[$];
  for (int s = 0; s < SLOTS && s < 64; s++)
  if ((kind == BM_EMPTIER && used[s]) || (kind == BM_FULLER && !used[s])) pool.push_back(s);
  pool.shuffle();
  if (kind == BM_ANY || pool.size() == 0) begin
    bit0 = er_random_bit(ET_PRIO, addr);
    bit1 = er_random_bit(ET_PRIO, addr, bit0);
    return;
  end
  bit0 = pool[0];
  bit1 = (pool.size() > 1 && $urandom_range(3, 0) != 0) ? pool[1] :
      d + $urandom_range(acl_err_model::hamming_width(d), 0);
endfunction

function automatic string bm_kind_name(bm_bits_e kind);
  case (kind)
    BM_EMPTIER: return "emptier";
    BM_FULLER:  return "fuller";
    default:    return "any bits";
  endcase
endfunction

// picks a row whose word has had time to be rebuilt, -1 when there is none
function automatic int bm_free_row(int prefer);
  int rows[$];
  if (prefer >= 0 && sys.cycle - bm_last_inject[prefer] >= BM_WORD_GAP) return prefer;
  for (int r = 0; r < ROWS; r++)
  if (sys.cycle - bm_last_inject[r] >= BM_WORD_GAP) rows.push_back(r);
  return (rows.size() == 0) ? -1 : rows[rnd_pick(rows.size())];
endfunction

task automatic bm_inject_go(int row, int bit0, int bit1, string what, output acl_err_event e);
  bit [23:0] addr = er_bitmap_addr(row, 0);
  er_inject_go($sformatf("free bitmap word of row %0d, bits %0d/%0d, %s", row, bit0, bit1, what),
               ET_PRIO, addr, bit0, bit1, 2, e);
  bm_last_inject[row] = e.from;
  bm_injections++;
  bm_unchecked++;
endtask

// counts and log of the errors since the last check, with everything settled
task automatic bm_check_errors(string what);
  rnd_wait_commands();
  env_idle(BL_REBUILD_WAIT);
  er_wait_counts(what, 4 * BL_REBUILD_WAIT);
  er_check_counts(what);
  bm_unchecked = 0;
endtask

function automatic void bm_count(string key);
  bm_binds[key] = bm_binds.exists(key) ? bm_binds[key] + 1 : 1;
endfunction

// One BIND with its status from the rules the pair holds, and often a
// double-bit error in a word of the pair at an offset around it
task automatic bm_bind_episode(int n);
  int                       held;
  int                       prof = bm_bound_profile();
  int                       target;
  bit                       unbind = ($urandom_range(99, 0) < 6);
  bit           [      7:0] expected;
  bit           [      7:0] status;
  acl_cmd_item              item;
  acl_err_event             e = null;
  bm_bits_e                 kind = bm_bits_e'($urandom_range(2, 0));
  bit           [SLOTS-1:0] used = '0;
  int                       row = -1;
  int                       bit0;
  int                       bit1;
  int                       offset = $urandom_range(48, 0) - 8;
  string                    what;
  string                    key;
  cmd_beats_t               beats;

  rnd_wait_commands();
  held = bm_held();
  do target = BM_PROFILES[rnd_pick(3)]; while (target == prof && $urandom_range(9, 0) != 0);
  beats = bl_bind_cmd(target, unbind);
  expected = (held > 0) ? ST_PAIR_NOT_EMPTY : ST_OK;

  // a word of the pair, mostly the row of a rule, when one is rebuilt
  if ($urandom_range(99, 0) < 90) begin
    bit [SLOTS-1:0] even;
    bit [SLOTS-1:0] odd;
    bm_row_slots(0, even);
    bm_row_slots(1, odd);
    if (kind == BM_EMPTIER && odd != '0 && (even == '0 || $urandom_range(1, 0) == 1))
      row = bm_free_row(1);
    else if (kind == BM_EMPTIER) row = bm_free_row(0);
    else row = bm_free_row(-1);
    if (row >= 0) begin
      used = (row == 0) ? even : odd;
      if ((kind == BM_EMPTIER && used == '0) || (kind == BM_FULLER && used == '1)) kind = BM_ANY;
      bm_pick_bits(kind, used, er_bitmap_addr(row, 0), bit0, bit1);
      er_inject_prep(er_bitmap_addr(row, 0), bit0, bit1);
    end
  end

  what = $sformatf("BIND %0d of pair 0 to profile %0d, %0d rules held", n, target, held);
  if (unbind) what = $sformatf("UNBIND %0d of pair 0, %0d rules held", n, held);
  if (row < 0) env_cmd_start(beats, item);
  else if (offset < 0) begin
    env_cmd_start(beats, item);
    while (item.first_beat < 0) @(posedge clk);
    env_idle(-offset);
    bm_inject_go(row, bit0, bit1, bm_kind_name(kind), e);
  end else begin
    fork
      bm_inject_go(row, bit0, bit1, bm_kind_name(kind), e);
      begin
        env_idle(offset);
        env_cmd_start(beats, item);
      end
    join
  end
  env_cmd_done(item);
  if (!item.cpl_seen) return;
  status = item.cpl_beats[0][CPL_STATUS_LSB+:8];
  expect_eq({what, ": status"}, longint'(status), longint'(expected));
  bl_expect_time(what, item);
  if (e != null)
    $display(
        "bind_bitmap_mix: %s, word of row %0d %s (slots %b) bits %0d/%0d, first beat %0d cycles after GO, %s, took %0d cycles",
        what,
        row,
        bm_kind_name(
            kind
        ),
        used,
        bit0,
        bit1,
        item.first_beat - e.from,
        status_name(
            status
        ),
        item.cpl_first_valid - item.first_beat
    );
  key = "empty";
  if (held > 0) key = "held";
  if (e == null) key = {key, ", no error, ", status_name(status)};
  else key = {key, ", ", bm_kind_name(kind), ", ", status_name(status)};
  bm_count(key);
endtask

// an injection while commands run, into any word that has been rebuilt
task automatic bm_background_error();
  int           row = bm_free_row(-1);
  int           bit0;
  int           bit1;
  acl_err_event e;
  if (row < 0) return;
  bit0 = er_random_bit(ET_PRIO, er_bitmap_addr(row, 0));
  bit1 = er_random_bit(ET_PRIO, er_bitmap_addr(row, 0), bit0);
  er_inject_prep(er_bitmap_addr(row, 0), bit0, bit1);
  bm_inject_go(row, bit0, bit1, "under commands", e);
endtask

task automatic bm_mix(string name, int rounds);
  int targets[$] = '{0, 0, 1, 1, 2, 3, 5};
  int target = 2;
  bit [31:0] data;

  er_begin();
  axil.max_delay = 0;
  rnd_cmd_limit  = 4;
  bm_binds.delete();
  bm_injections = 0;
  bm_unchecked  = 0;
  foreach (bm_last_inject[r]) bm_last_inject[r] = -BM_WORD_GAP;
  er_profiles.delete();
  bl_profiles.delete();
  foreach (BM_PROFILES[i]) begin
    rnd_setup_profile(BM_PROFILES[i], (i == 2) ? KTYPE_IPV6 : KTYPE_IPV4);
    bl_profiles.push_back(BM_PROFILES[i]);
  end
  rnd_profiles = bl_profiles;
  rnd_bind(0, BM_PROFILES[0]);
  rnd_wait_commands();

  env_set_lk_rate(50);
  bl_stop = 1'b0;
  fork
    bl_lookups();
    begin
      for (int n = 0; n < rounds; n++) begin
        if (n % 4 == 0) target = targets[rnd_pick(targets.size())];

        // a burst of commands, now and then with an error under it
        for (int k = $urandom_range(5, 1); k > 0; k--) begin
          bm_command(target);
          bl_aim_all();
          if ($urandom_range(99, 0) < 12) bm_background_error();
          env_idle($urandom_range(60, 0));
        end
        bl_aim_all();

        // BINDs are denser while the pair holds few rules
        if (bm_held() <= 2 || $urandom_range(99, 0) < 25) bm_bind_episode(n);
        if (bm_unchecked >= BM_CHECK_EVERY) bm_check_errors($sformatf("%s, round %0d", name, n));
      end
      bm_check_errors({name, ", last round"});
      bl_stop = 1'b1;
    end
  join
  env_drain();
  reg_rd(reg_bind(0), data);
  er_expect_idle_repair(name);
  er_readback();
  er_finish(name);
  $display("%s: %0d free bitmap errors injected", name, bm_injections);
  foreach (bm_binds[key]) $display("%s: BIND %s: %0d", name, key, bm_binds[key]);
  $display("%s: %0d errors", name, env.total_errors());
  checks++;
  if (bm_injections == 0) env_fail($sformatf("%s: no free bitmap error was injected", name));
endtask

// ============================================================================
// Dispatcher
// ============================================================================

task automatic bind_lost_test(input string name, output bit known);
  known = 1'b1;
  case (name)
    "bind_bitmap_lost": bl_lost(name);
    "bind_bitmap_mix": bm_mix(name, 600);
    default: known = 1'b0;
  endcase
endtask

// ============================================================================
// tests_bind.sv: BIND swept over a damaged free bitmap word
// ============================================================================

// ============================================================================
// Limits and test state
// ============================================================================

localparam int BD_OLD = 3;
localparam int BD_NEW = 9;
localparam int BD_BEFORE = 8;
localparam int BD_AFTER = 8;
// update limit of the proof build
localparam int BD_UPDATE_LIMIT = 392;
localparam int BD_MESSAGES = 3;

localparam bit [11:0] BD_KEYS[4] = '{12'h5A3, 12'h1C6, 12'h70F, 12'h2B8};
localparam bit [63:0] BD_MISS_OLD = 64'h0000_E003_0000_0100;
localparam bit [63:0] BD_MISS_NEW = 64'h0000_E009_0000_0101;

typedef enum int {
  BD_RULES,
  BD_EMPTY,
  BD_WIDE_RULES_EVEN,
  BD_WIDE_RULES_ODD,
  BD_WIDE_EMPTY_EVEN,
  BD_WIDE_EMPTY_ODD
} bd_kind_e;

string bd_base;
er_round_t bd_log = '{tag: "BIND", label: "", fails: 0, first: ""};
bit bd_stop;
longint bd_took_max;
acl_rule bd_rules[$];
int bd_pos[$];
acl_rule bd_late;
acl_lk_item bd_looks[$];
acl_rule bd_aims[$];

function automatic string bd_kind_name(int kind);
  case (kind)
    BD_RULES:           return "narrow pair holding rules, even row";
    BD_EMPTY:           return "narrow empty pair, even row";
    BD_WIDE_RULES_EVEN: return "wide pair holding rules, even row";
    BD_WIDE_RULES_ODD:  return "wide pair holding rules, odd row";
    BD_WIDE_EMPTY_EVEN: return "wide empty pair, even row";
    default:            return "wide empty pair, odd row";
  endcase
endfunction

function automatic bit bd_wide(int kind);
  return kind >= BD_WIDE_RULES_EVEN;
endfunction

function automatic bit bd_holds(int kind);
  return kind inside {BD_RULES, BD_WIDE_RULES_EVEN, BD_WIDE_RULES_ODD};
endfunction

function automatic int bd_row(int kind);
  return (kind inside {BD_WIDE_RULES_ODD, BD_WIDE_EMPTY_ODD}) ? 1 : 0;
endfunction

function automatic cmd_beats_t bd_insert(int rid, int prof, bit wide, int prio, bit [11:0] key);
  bit [383:0] value = '0;
  bit [383:0] mask = '0;
  value[K4_SIP_LSB+:12] = key;
  mask[K4_SIP_LSB+:12]  = '1;
  if (wide) begin
    value[KEY_NARROW_W+:12] = ~key;
    mask[KEY_NARROW_W+:12]  = '1;
  end
  return rnd_rule_cmd(
      OP_INSERT, rid, prof, wide, 16'(prio), {32'hB1D0_0000 | 32'(rid), 20'd0, key}, value, mask
  );
endfunction

// ============================================================================
// Stimulus
// ============================================================================

// Lookups of both profiles, most of them carrying the key of one of the
// case's rules, at about one in two cycles
task automatic bd_lookups();
  while (!bd_stop) begin
    acl_rule  r = null;
    acl_rule  aims                                                 [$];
    int       prof = ($urandom_range(1, 0) == 1) ? BD_OLD : BD_NEW;
    lk_beat_t d;
    while (lk.outstanding() > 16 && !bd_stop) @(posedge clk);
    if (bd_stop) break;
    aims = bd_rules;
    if (bd_late != null) aims.push_back(bd_late);
    if (aims.size() > 0 && $urandom_range(99, 0) < 80) r = aims[rnd_pick(aims.size())];
    if (r != null) d = rnd_beat_for(r, model.prof_ctrl(r.prof));
    else d = hdr_pack(hdr_random());
    bd_looks.push_back(lk.send(d, lk_user(prof, $urandom_range(1518, 60))));
    bd_aims.push_back(r);
  end
endtask

// Profile BD_OLD bound to pair 0, IPv6 for a wide pair, and BD_NEW IPv4.
// Rules of higher priority go ahead of the earlier ones, so they are placed
// in the even row, and any placed in the odd row is deleted again.
task automatic bd_setup(int kind, output bit ok);
  bit wide = bd_wide(kind);
  int rid = 0;
  ok = 1'b1;
  er_begin(0);
  axil.max_delay = 0;
  reg_wr(reg_prof(BD_OLD, REG_PROF_CTRL), {24'd0, 6'd0, wide ? KTYPE_IPV6 : KTYPE_IPV4});
  set_action(BD_OLD, REG_PROF_MISS_LO, BD_MISS_OLD);
  set_action(BD_OLD, REG_PROF_FAIL_LO, 64'h0000_F003_0000_0200);
  reg_wr(reg_prof(BD_NEW, REG_PROF_CTRL), {24'd0, 6'd0, KTYPE_IPV4});
  set_action(BD_NEW, REG_PROF_MISS_LO, BD_MISS_NEW);
  set_action(BD_NEW, REG_PROF_FAIL_LO, 64'h0000_F009_0000_0201);
  rnd_bind(0, BD_OLD);
  rnd_wait_commands();

  bd_rules.delete();
  bd_pos.delete();
  bd_late = null;
  if (!bd_holds(kind)) return;
  while (bd_rules.size() < 2 && rid < 3) begin
    acl_cmd_item item;
    int          pos;
    env_cmd_start(bd_insert(rid, BD_OLD, wide, 1000 * (rid + 1), BD_KEYS[rid]), item);
    env_cmd_done(item);
    if (!item.cpl_seen || item.cpl_beats[0][CPL_STATUS_LSB+:8] != ST_OK) break;
    pos = item.cpl_beats[0][CPL_POS_LSB+:16];
    if (pos < SLOTS) bd_rules.push_back(model.rid_rule[rid]);
    else
      rv_command("DELETE of a rule placed in the odd row", rnd_simple_cmd(OP_DELETE, rid), ST_OK);
    rid++;
  end
  bd_pos.delete();
  foreach (bd_rules[i]) begin
    int pos;
    er_pos_of(bd_rules[i].rid, pos);
    bd_pos.push_back(pos);
  end
  checks++;
  if (bd_rules.size() != 2 || bd_pos[0] >= SLOTS || bd_pos[1] >= SLOTS) begin
    env_fail($sformatf("%s: setup did not place two rules in row 0", bd_kind_name(kind)));
    ok = 1'b0;
  end
endtask

// GO alone, placed by its later handshake, and done when GO reads 0
task automatic bd_go(bit [23:0] addr, int bit0, int bit1, output longint placed);
  acl_axil_write w;
  acl_err_event  e;
  bit            busy;
  e = er.add(bd_log.label, ET_PRIO, addr, bit0, bit1, 2, sys.cycle, ER_NEVER);
  er_any_syndrome();
  er_go_wait(ET_PRIO, 2, e, 1'b1, w, busy);
  placed = e.from;
  if (busy) er_round_fail(bd_log, $sformatf("injection still busy after %0d cycles", ER_GO_LIMIT));
endtask

// ============================================================================
// Checks
// ============================================================================

// A lookup carrying the key of one of the case's rules, against the answer
// the case allows from its setup on. Each rule is matched by its own key
// alone, and no lookup reads the free bitmap, so no result may carry the
// error flag. A rule of the new profile counts from its INSERT's completion.
function automatic void bd_check_look(acl_lk_item l, acl_rule aim, longint insert_valid,
                                      ref int wrong);
  int           prof = int'(l.user[LK_USER_PROF_LSB+:4]);
  bit           hit_expected;
  bit    [63:0] act_expected = (prof == BD_OLD) ? BD_MISS_OLD : BD_MISS_NEW;
  string        seen;
  if (!l.done || aim == null) return;
  if (aim == bd_late) begin
    if (prof == BD_NEW && l.accept <= insert_valid) return;
    hit_expected = (prof == BD_NEW);
  end else hit_expected = (prof == BD_OLD);
  if (hit_expected) act_expected = aim.act;
  checks++;
  if (l.result[RS_HIT] == hit_expected && l.result[RS_ACT_LSB+:64] == act_expected &&
      !l.result[RS_FAILSAFE] && !l.result[RS_ERROR] &&
      (!hit_expected || l.result[RS_RID_LSB+:RS_RID_W] == aim.rid))
    return;
  wrong++;
  if (wrong > BD_MESSAGES) return;
  seen = $sformatf(
      "HIT %0d rule %0d action %016h FAIL %0d ERR %0d",
      l.result[RS_HIT],
      l.result[RS_RID_LSB+:RS_RID_W],
      l.result[RS_ACT_LSB+:64],
      l.result[RS_FAILSAFE],
      l.result[RS_ERROR]
  );
  er_round_fail(bd_log, $sformatf(
                "lookup of profile %0d with the key of rule %0d, accepted at cycle %0d: %s, expected %s",
                prof,
                aim.rid,
                l.accept,
                seen,
                hit_expected ? $sformatf(
                    "HIT of rule %0d with action %016h", aim.rid, act_expected
                ) : $sformatf(
                    "miss action %016h", act_expected
                )
                ));
endfunction

// ============================================================================
// One round
// ============================================================================

// The BIND's first beat goes lead cycles after the start of the GO write
// (GO after the BIND when negative). A probe round sends a READ after GO
// reads 0 instead, whose answer waits for the rebuild of the word, and
// gives back when it came.
task automatic bd_round(int kind, int lead, bit probe, output int offset, output int settled,
                        output int errors);
  bit                 wide = bd_wide(kind);
  bit                 holds = bd_holds(kind);
  int                 row = bd_row(kind);
  int                 start_errors = env.total_errors();
  int                 bit0 = 3;
  int                 bit1 = 4;
  int                 wrong = 0;
  int                 first_look;
  bit                 ok;
  bit          [23:0] addr;
  bit          [31:0] data;
  bit          [ 9:0] bound;
  acl_cmd_item        bind_item;
  acl_cmd_item        item;
  longint             placed;
  longint             insert_valid = -1;

  bd_log.fails = 0;
  offset = 0;
  settled = 0;
  bd_setup(kind, ok);
  if (!ok) begin
    errors = env.total_errors() - start_errors;
    return;
  end
  if (holds) begin
    bit0 = bd_pos[0] % SLOTS;
    bit1 = bd_pos[1] % SLOTS;
  end
  addr = er_bitmap_addr(row, 0);
  er_inject_prep(addr, bit0, bit1);

  bd_looks.delete();
  bd_aims.delete();
  bd_stop = 1'b0;
  env_set_lk_rate(50);
  fork
    bd_lookups();
    begin
      env_idle(200);
      first_look = bd_looks.size();

      // the race
      if (probe) begin
        bd_go(addr, bit0, bit1, placed);
        env_cmd_start(holds ? rnd_simple_cmd(OP_READ, bd_rules[0].rid) : rnd_simple_cmd(
                      OP_READ, RULE_IDS - 1), item);
        env_cmd_done(item);
        er_round_status(bd_log, "READ after the injection", item, holds ? ST_OK : ST_RID_UNKNOWN);
        settled = int'(item.cpl_first_valid - placed);
      end else begin
        fork
          begin
            if (lead < 0) env_idle(-lead);
            bd_go(addr, bit0, bit1, placed);
          end
          begin
            if (lead > 0) env_idle(lead);
            env_cmd_start(rnd_simple_cmd(OP_BIND, 0, BD_NEW, 0), bind_item);
            while (bind_item.first_beat < 0) @(posedge clk);
          end
        join
        offset = int'(bind_item.first_beat - placed);
        bd_log.label = $sformatf("%s, BIND %0d cycles after the GO write", bd_base, offset);
        env_cmd_done(bind_item);
        er_round_status(bd_log, "BIND of pair 0", bind_item, holds ? ST_PAIR_NOT_EMPTY : ST_OK);
        if (bind_item.cpl_seen) begin
          longint took = bind_item.cpl_first_valid - bind_item.first_beat;
          if (took > bd_took_max) bd_took_max = took;
          checks++;
          if (took > longint'(BD_UPDATE_LIMIT + ER_RBD_LIMIT))
            er_round_fail(bd_log, $sformatf(
                          "BIND completed %0d cycles after its first beat, expected %0d at most",
                          took,
                          BD_UPDATE_LIMIT + ER_RBD_LIMIT
                          ));
        end
      end

      // the binding and the rules afterwards
      er_read(reg_bind(0), data);
      if (holds || probe) bound = {wide, 1'b1, 4'd0, 4'(BD_OLD)};
      else bound = {1'b0, 1'b1, 4'd0, 4'(BD_NEW)};
      er_round_expect(bd_log, "BIND[0]", longint'(data), longint'(bound));
      foreach (bd_rules[i]) begin
        env_cmd_start(rnd_simple_cmd(OP_READ, bd_rules[i].rid), item);
        env_cmd_done(item);
        er_round_status(bd_log, $sformatf("READ of rule %0d", bd_rules[i].rid), item, ST_OK);
        if (item.cpl_seen && item.cpl_beats[0][CPL_STATUS_LSB+:8] == ST_OK)
          er_round_expect(bd_log, $sformatf("PROF of rule %0d read back", bd_rules[i].rid),
                          longint'(item.cpl_beats[0][CPL_PROF_LSB+:4]), longint'(BD_OLD));
      end

      // a rule of the new profile goes into the rebound pair
      if (!holds && !probe) begin
        bd_late = null;
        env_cmd_start(bd_insert(RULE_IDS - 2, BD_NEW, 1'b0, 500, BD_KEYS[2]), item);
        env_cmd_done(item);
        er_round_status(bd_log, "INSERT into the rebound pair", item, ST_OK);
        if (item.cpl_seen && model.rid_rule.exists(RULE_IDS - 2)) begin
          insert_valid = item.cpl_first_valid;
          bd_late = model.rid_rule[RULE_IDS-2];
        end
      end
      env_idle(300);
      bd_stop = 1'b1;
    end
  join
  env_drain();

  // lookups from the race on
  for (int i = first_look; i < bd_looks.size(); i++)
    bd_check_look(bd_looks[i], bd_aims[i], insert_valid, wrong);
  if (wrong > BD_MESSAGES)
    er_round_fail(bd_log, $sformatf("%0d lookups answered wrongly in all", wrong));

  // the error counted and logged once
  er_check_counts(bd_log.label);
  er_expect_idle_repair(bd_log.label);
  errors = env.total_errors() - start_errors;
endtask

// ============================================================================
// Sweep
// ============================================================================

// A probe round finds when the word's rebuild has ended, and the BIND's
// first beat is then aimed at every offset from BD_BEFORE cycles ahead of
// the GO write to BD_AFTER cycles past that end. The masters add no delay,
// so the offset follows the lead by a constant that each round measures
// again.
task automatic bd_sweep(string name, int kind, ref int failed);
  string verdict             [int];
  int    lead_to_offset = 0;
  int    last;
  int    rounds = 0;
  int    target = -BD_BEFORE;
  int    offset;
  int    settled;
  int    errors;
  string failing = "";

  bd_took_max = 0;

  bd_base = $sformatf("%s, %s", name, bd_kind_name(kind));
  bd_log.label = {bd_base, ", probe"};
  bd_round(kind, 0, 1'b1, offset, settled, errors);
  if (errors > 0) begin
    failed++;
    $display("BIND SUMMARY %s: probe round failed, no sweep", bd_base);
    return;
  end
  last = settled + BD_AFTER;
  $display("BIND %s: READ after the injection answered %0d cycles after the GO write", bd_base,
           settled);
  checks++;
  if (settled > BD_UPDATE_LIMIT + ER_RBD_LIMIT)
    env_fail($sformatf(
             "%s: READ after the injection answered after %0d cycles, expected %0d at most",
             bd_base,
             settled,
             BD_UPDATE_LIMIT + ER_RBD_LIMIT
             ));

  while (target <= last) begin
    int lead;
    if (verdict.exists(target)) begin
      target++;
      continue;
    end
    if (rounds >= 2 * (last + BD_BEFORE + 1) + 4) break;
    lead = target - lead_to_offset;
    bd_log.label = $sformatf("%s, BIND aimed at %0d cycles after the GO write", bd_base, target);
    bd_round(kind, lead, 1'b0, offset, settled, errors);
    lead_to_offset = offset - lead;
    rounds++;
    if (!verdict.exists(offset))
      verdict[offset] = (errors == 0) ? "pass" : $sformatf(
          "FAIL, %0d errors, first: %s", errors, (bd_log.fails > 0) ? bd_log.first : "scoreboard"
      );
    $display("BIND %s: first beat %0d cycles after the GO write: %s", bd_base, offset,
             verdict[offset]);
  end

  foreach (verdict[o])
    if (verdict[o] != "pass") begin
      failing = {failing, $sformatf(" %0d", o)};
      failed++;
    end
  for (int o = -BD_BEFORE; o <= last; o++) begin
    checks++;
    if (!verdict.exists(o))
      env_fail($sformatf("%s: BIND never placed %0d cycles after the GO write", bd_base, o));
  end
  $display("BIND SUMMARY %s: %0d rounds, offsets %0d to %0d, longest BIND %0d cycles, failing:%s",
           bd_base, rounds, -BD_BEFORE, last, bd_took_max, (failing == "") ? " none" : failing);
endtask

task automatic bind_sweep(string name, int kinds[$]);
  int failed = 0;
  foreach (kinds[k]) bd_sweep(name, kinds[k], failed);
  $display("%s: %0d offsets failed", name, failed);
endtask

// ============================================================================
// Dispatcher
// ============================================================================

task automatic bind_test(input string name, output bit known);
  known = 1'b1;
  case (name)
    "bind_bitmap_rules": bind_sweep(name, '{BD_RULES});
    "bind_bitmap_empty": bind_sweep(name, '{BD_EMPTY});
    "bind_bitmap_wide":
    bind_sweep(name,
               '{BD_WIDE_RULES_EVEN, BD_WIDE_RULES_ODD, BD_WIDE_EMPTY_EVEN, BD_WIDE_EMPTY_ODD});
    default: known = 1'b0;
  endcase
endtask

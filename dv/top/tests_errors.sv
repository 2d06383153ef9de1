// ============================================================================
// tests_errors.sv: table errors, scrub, write-back and rebuild tests
// ============================================================================

// ============================================================================
// Limits and test state
// ============================================================================

localparam int ER_RBD_LIMIT = 850;
localparam longint ER_SCRUB_LIMIT = 425_000;
// A word is read again within SCRUB_IVL plus one pass, so at the reset
// interval a pass may take only what is left of the 1 ms.
localparam longint ER_PASS_LIMIT = ER_SCRUB_LIMIT - longint'(SCRUB_IVL_RESET);
localparam int ER_SCRUB_IVL = 40_000;
localparam int ER_REPAIR_WAIT = 20_000;
localparam longint ER_NEVER = 64'h7FFF_FFFF_FFFF_FFFF;
localparam int ER_GO_LIMIT = 4000;

// IPv4 key stage whose nibble is zero in every lookup of a profile with no
// options (VLAN VID bits), so word 0 of it is read by every lookup
localparam int ER_STAGE_ALL = 30;
localparam int ER_STAGE_ALL2 = 38;

// key words of a shadow record (48 strides of value and mask)
localparam int ER_KEY_WORDS = 6;

localparam int ER_PROF_A = 1;
localparam int ER_PROF_B = 2;

acl_err_model er;
bit er_stop;
acl_rule er_targets[$];
int er_read_pct;
int er_profiles[$];
acl_lk_item er_kept[$];
bit er_keep;
int er_rid_next;
int er_quiet_rid = -1;
// LOG_STATUS dropped count at the last check
int unsigned er_drop_base;
bit er_show_log;
// ingress port carried by every lookup of a profile
bit [7:0] er_inport[int];

// ============================================================================
// Messages of a swept round
// ============================================================================

// A sweep prints every failure under its tag and the round's label, and
// keeps the first for the round's verdict.
typedef struct {
  string tag;
  string label;
  int    fails;
  string first;
} er_round_t;

function automatic void er_round_fail(ref er_round_t round, input string msg);
  $display("%s %s: %s", round.tag, round.label, msg);
  if (round.fails == 0) round.first = msg;
  round.fails++;
  env_fail({round.label, ": ", msg});
endfunction

// SCRUB_PASSES polled until the given number of passes has ended since the
// call, or the limit has passed, which fails the round
task automatic er_wait_passes(ref er_round_t round, input int passes, input int limit);
  bit     [31:0] first;
  bit     [31:0] now;
  longint        start = sys.cycle;
  er_read(REG_SCRUB_PASSES, first);
  do begin
    env_idle(50);
    er_read(REG_SCRUB_PASSES, now);
  end while (now - first < passes && sys.cycle - start < longint'(limit));
  if (now - first < passes)
    er_round_fail(round, $sformatf("%0d scrub passes not ended within %0d cycles", passes, limit));
endtask

function automatic void er_round_expect(ref er_round_t round, input string what, longint seen,
                                        longint expected);
  checks++;
  if (seen != expected)
    er_round_fail(round, $sformatf("%s: 0x%0h, expected 0x%0h", what, seen, expected));
endfunction

function automatic void er_round_status(ref er_round_t round, input string what, acl_cmd_item item,
                                        bit [7:0] expected);
  bit [7:0] status;
  checks++;
  if (!item.cpl_seen) begin
    er_round_fail(round, {what, ": no completion"});
    return;
  end
  status = item.cpl_beats[0][CPL_STATUS_LSB+:8];
  if (status != expected)
    er_round_fail(round, $sformatf(
                  "%s answered %s, expected %s", what, status_name(status), status_name(expected)));
endfunction

// ============================================================================
// Registers
// ============================================================================

// error registers are read raw and compared with the error model
task automatic er_read(bit [15:0] addr, output bit [31:0] data);
  bit [1:0] resp;
  bit       ok;
  axil.read(addr, data, resp, ok);
  checks++;
  if (!ok) env_fail($sformatf("read 0x%04h not answered", addr));
  else if (resp != RESP_OKAY) env_fail($sformatf("read 0x%04h answered %0d", addr, resp));
endtask

// Injection into any table, done when GO reads 0. The error is known to
// the error model before the write, because a flagged result can come back
// before GO has been seen clear.
task automatic er_inject(string name, bit [2:0] table_id, bit [23:0] addr, int bit0, int bit1,
                         int flips, output acl_err_event e, input bit detect = 1'b1,
                         input bit every_lookup = 1'b0);
  er_inject_prep(addr, bit0, bit1);
  er_inject_go(name, table_id, addr, bit0, bit1, flips, e, detect, every_lookup);
endtask

// the address and bits, written ahead so that GO alone can be timed
task automatic er_inject_prep(bit [23:0] addr, int bit0, int bit1);
  reg_wr(REG_INJ_ADDR, {8'd0, addr});
  reg_wr(REG_INJ_BITS, {16'(bit1), 16'(bit0)});
endtask

task automatic er_inject_go(string name, bit [2:0] table_id, bit [23:0] addr, int bit0, int bit1,
                            int flips, output acl_err_event e, input bit detect = 1'b1,
                            input bit every_lookup = 1'b0);
  acl_axil_write w;
  bit            busy;
  e = er.add(name, table_id, addr, bit0, bit1, flips, sys.cycle, ER_NEVER, detect);
  if (every_lookup) er.reach_all(e);
  er_go_wait(table_id, flips, e, 1'b0, w, busy);
  if (busy) env_fail($sformatf("%s: injection still busy after %0d cycles", name, ER_GO_LIMIT));
endtask

// GO written for an event the error model already holds, then polled until
// it reads 0. The event counts from the W handshake, or from the later of
// the two handshakes when by_accept is set, because a sweep that aims the
// GO needs the cycle the register takes the write.
task automatic er_go_wait(bit [2:0] table_id, int flips, acl_err_event e, bit by_accept,
                          output acl_axil_write w, output bit busy);
  bit     [31:0] data;
  bit     [ 1:0] resp;
  bit            ok;
  longint        start;
  busy = 1'b0;
  axil.write(REG_INJ_CTRL, {1'b1, 26'd0, flips == 2, 1'b0, table_id}, 4'hF, w);
  e.from = (by_accept && w.aw_handshake > w.w_handshake) ? w.aw_handshake : w.w_handshake;
  start  = sys.cycle;
  do begin
    axil.read(REG_INJ_CTRL, data, resp, ok);
    if (sys.cycle - start > ER_GO_LIMIT) begin
      busy = 1'b1;
      break;
    end
  end while (ok && data[INJ_GO]);
  w.effect_by = sys.cycle;
  e.by = sys.cycle;
endtask

// The proof build's table widths are not given, so the syndrome of the
// error last added is left unchecked.
function automatic void er_any_syndrome();
  er_log_t entry = er.log_q[er.log_q.size()-1];
  entry.syndrome_care = '0;
  er.log_q[er.log_q.size()-1] = entry;
endfunction

function automatic bit [23:0] er_array_addr(int row, int stage, int word);
  return 24'((row << 18) | (stage << 4) | word);
endfunction

// meta record word 7, key words from 0
function automatic bit [23:0] er_shadow_addr(int row, int slot, int word = 7);
  return {row[0], 7'd0, 13'((row / 2) * SLOTS + slot), 3'(word)};
endfunction

function automatic bit [23:0] er_valid_addr(int row, int slot);
  return 24'((row << 18) | (slot / 64));
endfunction

function automatic bit [23:0] er_bounds_addr(int row);
  return 24'((row << 18) | (1 << 16));
endfunction

function automatic bit [23:0] er_bitmap_addr(int row, int slot);
  return 24'((row << 18) | (1 << 17) | (slot / 64));
endfunction

// A hit of the rule within 4 cycles of a counter injection writes over the
// flipped word, so lookups leave the rule alone until the injection is done.
task automatic er_counter_quiet(int rid);
  er_quiet_rid = rid;
  env_idle(LATENCY_LIMIT + 32);
endtask

// waits upto every expected count has been reached
task automatic er_wait_counts(string what, int limit);
  longint start = sys.cycle;
  bit     done;
  do begin
    done = 1'b1;
    for (int t = 0; t < 8; t++) begin
      bit [31:0] data;
      if (er.sec[t] > 0) begin
        er_read(reg_err_sec(t), data);
        if (data < er.sec[t]) done = 1'b0;
      end
      if (er.ded[t] > 0) begin
        er_read(reg_err_ded(t), data);
        if (data < er.ded[t]) done = 1'b0;
      end
    end
    if (!done) env_idle(200);
  end while (!done && sys.cycle - start < limit);
  if (!done) env_fail($sformatf("%s: errors not counted within %0d cycles", what, limit));
endtask

// A counter or configuration error reported in the same cycle as an error
// of a lower-numbered table is dropped from the log (section 13.6). The
// cycle cannot be predicted, so such an entry may be missing when a
// lower-numbered table counted an error in the step. Tables 0 to 5 reach
// the log through the pending-error table one word per cycle (section
// 11.3), so their entries never lose this way.
function automatic bit er_may_collide(er_log_t l, longint table_counted[8]);
  if (l.table_id != ET_COUNTER && l.table_id != ET_CONFIG) return 1'b0;
  for (int t = 0; t < int'(l.table_id); t++) if (table_counted[t] > 0) return 1'b1;
  return 1'b0;
endfunction

// Every counter within its allowed range (exactly, unless words found the
// pending table full), every log entry in any order, the dropped count and
// the interrupt events, LOG_OVERFLOW included. Every counted error is
// either logged or counted as dropped (section 13.6), so the counts that
// came on top of the logged entries must equal the new dropped entries, and
// each entry lost to a lower-numbered table must raise the dropped count
// once. Then counters, log and events are cleared for the next step.
task automatic er_check_counts(string what);
  bit          [31:0] data;
  bit          [31:0] head0;
  bit          [31:0] head1;
  int                 entries;
  int unsigned        dropped;
  longint             counted = 0;
  longint             table_counted[8];
  int                 collided = 0;
  for (int t = 0; t < 8; t++) begin
    er_read(reg_err_sec(t), data);
    counted += data;
    table_counted[t] = data;
    if (er.sec_extra[t] == 0)
      expect_eq($sformatf("%s: ERR[%0d].SEC", what, t), longint'(data), longint'(er.sec[t]));
    else
      expect_range($sformatf("%s: ERR[%0d].SEC", what, t), longint'(data), longint'(er.sec[t]),
                   longint'(er.sec[t] + er.sec_extra[t]));
    er_read(reg_err_ded(t), data);
    counted += data;
    table_counted[t] += data;
    if (er.ded_extra[t] == 0)
      expect_eq($sformatf("%s: ERR[%0d].DED", what, t), longint'(data), longint'(er.ded[t]));
    else
      expect_range($sformatf("%s: ERR[%0d].DED", what, t), longint'(data), longint'(er.ded[t]),
                   longint'(er.ded[t] + er.ded_extra[t]));
  end

  er_read(REG_LOG_STATUS, data);
  entries = data[LS_COUNT_LSB+:8];
  dropped = data[LS_DROPPED_LSB+:16] - er_drop_base;
  er_drop_base = data[LS_DROPPED_LSB+:16];
  begin
    int need = 0;
    foreach (er.log_q[i]) begin
      if (!er.log_q[i].optional && !er_may_collide(er.log_q[i], table_counted)) need++;
    end
    expect_range($sformatf("%s: log entries", what), longint'(entries), longint'(need),
                 longint'(er.log_q.size()));
  end
  expect_eq($sformatf("%s: errors counted but neither logged nor counted as dropped", what),
            counted - longint'(entries), longint'(dropped));

  // required entries are matched ahead of optional ones
  for (int n = 0; n < entries; n++) begin
    int found = -1;
    er_read(REG_LOG_HEAD0, head0);
    er_read(REG_LOG_HEAD1, head1);
    for (int pass = 0; pass < 2 && found < 0; pass++) begin
      foreach (er.log_q[i]) begin
        er_log_t l = er.log_q[i];
        if (found < 0 && l.optional == (pass == 1) && head0[LH0_TABLE_LSB+:3] == l.table_id &&
            head0[LH0_KIND] == l.kind && head1[23:0] == l.addr &&
            ((head0[LH0_SYNDROME_LSB+:12] ^ l.syndrome) & l.syndrome_care) == '0)
          found = i;
      end
    end
    checks++;
    if (er_show_log)
      $display(
          "%s: log entry %0d: table %0d kind %0d syndrome %03h address %06h",
          what,
          n,
          head0[LH0_TABLE_LSB+:3],
          head0[LH0_KIND],
          head0[LH0_SYNDROME_LSB+:12],
          head1[23:0]
      );
    if (found < 0)
      env_fail($sformatf(
               "%s: log entry table %0d kind %0d syndrome %03h address %06h was not expected",
               what,
               head0[LH0_TABLE_LSB+:3],
               head0[LH0_KIND],
               head0[LH0_SYNDROME_LSB+:12],
               head1[23:0]
               ));
    else er.log_q.delete(found);
    reg_wr(REG_LOG_POP, 0);
  end

  // entries lost to a report of a lower-numbered table in the same cycle
  foreach (er.log_q[i]) begin
    er_log_t l = er.log_q[i];
    if (l.optional) continue;
    if (er_may_collide(l, table_counted)) begin
      $display("%s: no log entry for table %0d kind %0d address %06h, taken as dropped", what,
               l.table_id, l.kind, l.addr);
      collided++;
    end else
      env_fail(
          $sformatf(
          "%s: no log entry for table %0d kind %0d address %06h", what, l.table_id, l.kind, l.addr
          ));
  end
  if (er.drop_max + collided == 0)
    expect_eq($sformatf("%s: log entries dropped", what), longint'(dropped), 0);
  else
    expect_range($sformatf("%s: log entries dropped", what), longint'(dropped),
                 longint'(er.drop_min + collided), longint'(er.drop_max + collided));
  er_read(REG_LOG_STATUS, data);
  expect_eq($sformatf("%s: log entries after popping", what), longint'(data[LS_COUNT_LSB+:8]), 0);

  er_read(REG_IRQ_RAW, data);
  expect_eq($sformatf("%s: IRQ_RAW error events", what), longint'(data[2:0] & ~er.irq_maybe[2:0]),
            longint'(er.irq_events[2:0] & ~er.irq_maybe[2:0]));
  // a dropped entry sets LOG_OVERFLOW, and nothing else does
  expect_eq($sformatf("%s: IRQ_RAW.LOG_OVERFLOW", what), longint'(data[IRQ_LOG_OVERFLOW]),
            longint'(dropped > 0));
  er_zero_counts();
endtask

// clears the error interrupts and counters and the model's counts
task automatic er_zero_counts();
  reg_wr(REG_IRQ_RAW, 32'h3F);
  for (int t = 0; t < 8; t++) begin
    reg_wr(reg_err_sec(t), 0);
    reg_wr(reg_err_ded(t), 0);
  end
  er.clear_counts();
endtask

// waits for lookups to show the word repaired: a lookup that reads it comes
// back clean after flagged ones
task automatic er_wait_clean(acl_err_event e, int limit = ER_REPAIR_WAIT);
  longint start = sys.cycle;
  while (e.clean_read < 0 && sys.cycle - start < limit) env_idle(50);
  if (e.clean_read < 0)
    env_fail($sformatf("%s: no lookup saw the word repaired within %0d cycles", e.name, limit));
  else e.closed = e.clean_read;
endtask

// waits for the first flagged lookup of an error
task automatic er_wait_flag(acl_err_event e, int limit = 4000);
  longint start = sys.cycle;
  while (e.fails == 0 && sys.cycle - start < limit) @(posedge clk);
  if (e.fails == 0) env_fail($sformatf("%s: no flagged lookup within %0d cycles", e.name, limit));
endtask

task automatic er_expect_idle_repair(string what);
  bit [31:0] data;
  env_idle(200);
  er_read(REG_STATUS, data);
  expect_eq({what, ": STATUS.REPAIR at rest"}, longint'(data[STATUS_REPAIR]), 0);
endtask

// ============================================================================
// Setup and stimulus
// ============================================================================

task automatic er_begin(bit [31:0] scrub_ivl = ER_SCRUB_IVL);
  bit [31:0] data;
  start_block();
  er = new(model);
  sb.err_model = er;
  er_stop = 1'b0;
  er_targets.delete();
  er_profiles.delete();
  er_kept.delete();
  er_keep = 1'b0;
  er_quiet_rid = -1;
  er_drop_base = 0;
  er_show_log = 1'b0;
  er_inport.delete();
  er_read_pct = 50;
  er_rid_next = 16;
  rnd_fields_init();
  rnd_status_count.delete();
  rnd_profiles.delete();
  rnd_cmd_limit = 4;
  rnd_upd_max   = 0;
  rnd_upd_slow  = 0;

  er_read(REG_FEATURES, data);
  checks++;
  if (!data[FT_SCRUB] || !data[FT_INJECT] || !data[FT_ERRLOG])
    env_fail(
        $sformatf(
        "FEATURES %08h: scrubber, injection or error log absent, the error tests cannot run", data
        ));
  reg_wr(REG_IRQ_ENABLE, 32'h3F);
  if (scrub_ivl != 0) reg_wr(REG_SCRUB_IVL, scrub_ivl);
endtask

// a narrow profile without options, so stage 30 is zero
task automatic er_profile_regs(int prof);
  reg_wr(reg_prof(prof, REG_PROF_CTRL), {24'd0, 6'd0, KTYPE_IPV4});
  set_action(prof, REG_PROF_MISS_LO, {32'h0000_E000 | 32'(prof), 32'h0000_0100});
  set_action(prof, REG_PROF_FAIL_LO, {32'h0000_F000 | 32'(prof), 32'h0000_0200});
endtask

// one such profile per pair
task automatic er_profile(int prof, int pair);
  er_profile_regs(prof);
  rnd_bind(pair, prof);
  rnd_wait_commands();
  er_profiles.push_back(prof);
  rnd_profiles.push_back(prof);
endtask

// exact source address, sometimes a protocol
function automatic void er_rule_key(bit [31:0] sip, output bit [383:0] value,
                                    output bit [383:0] mask);
  value = '0;
  mask = '0;
  value[K4_SIP_LSB+:32] = sip;
  mask[K4_SIP_LSB+:32] = '1;
  if ($urandom_range(2, 0) == 0) begin
    value[K4_PROTO_LSB+:8] = 8'd6;
    mask[K4_PROTO_LSB+:8]  = '1;
  end
endfunction

function automatic cmd_beats_t er_insert_cmd(int rid, int prof, int prio, bit [31:0] sip);
  bit [383:0] value;
  bit [383:0] mask;
  er_rule_key(sip, value, mask);
  return rnd_rule_cmd(
      OP_INSERT, rid, prof, 1'b0, 16'(prio), {32'hACE0_0000 | 32'(rid), $urandom()}, value, mask
  );
endfunction

// rules of distinct priorities placed without moves
task automatic er_fill(int prof, int count);
  int positions = model.position_count(prof);
  int order[$];
  rnd_fill_order(-1, positions, 0, count - 1, order);
  foreach (order[i]) begin
    rnd_issue(er_insert_cmd(
              er_rid_next + order[i], prof, 60000 - order[i] * (50000 / count), $urandom()));
  end
  er_rid_next += count;
  rnd_wait_commands();
endtask

// Positions come from READ completions, because moves change them without
// a command naming the rule.
task automatic er_pos_of(int rid, output int pos);
  acl_cmd_item item;
  pos = 0;
  env_cmd_start(rnd_simple_cmd(OP_READ, rid), item);
  env_cmd_done(item);
  if (!item.cpl_seen) return;
  if (item.cpl_beats[0][CPL_STATUS_LSB+:8] != ST_OK)
    env_fail($sformatf(
             "READ of rule %0d for its position answered %s",
             rid,
             status_name(
                 item.cpl_beats[0][CPL_STATUS_LSB+:8]
             )
             ));
  pos = item.cpl_beats[0][CPL_POS_LSB+:16];
endtask

function automatic int er_nibble(acl_rule r, int stage);
  return int'(r.value[STRIDE*stage+:STRIDE]);
endfunction

// rules of the profile in one row with the same nibble at a stage
function automatic void er_rules_reading(int prof, int stage, int word, ref acl_rule q[$]);
  acl_rule all[$];
  q.delete();
  model.rules_of(prof, all);
  foreach (all[i]) begin
    if (all[i].mask[STRIDE*stage+:STRIDE] == '1 && er_nibble(all[i], stage) == word)
      q.push_back(all[i]);
  end
endfunction

// Lookups at the line rate: a share aimed at the target rules, the rest
// aimed at any rule of the test's profiles or random.
task automatic er_lookups();
  while (!er_stop) begin
    acl_rule    r = null;
    int         prof = er_profiles[rnd_pick(er_profiles.size())];
    lk_beat_t   d;
    acl_lk_item item;
    while (lk.outstanding() > 16) @(posedge clk);
    if (er_targets.size() > 0 && $urandom_range(99, 0) < er_read_pct) begin
      r = er_targets[rnd_pick(er_targets.size())];
      prof = r.prof;
    end else if ($urandom_range(99, 0) < 80) r = rnd_some_rule(prof);
    if (r != null && int'(r.rid) == er_quiet_rid) r = null;
    if (r != null) d = rnd_beat_for(r, model.prof_ctrl(prof), $urandom_range(99, 0) < 5);
    else d = hdr_pack(hdr_random());
    if (er_inport.exists(prof)) d[LK_INPORT_LSB+:8] = er_inport[prof];
    item = lk.send(d, lk_user(prof, $urandom_range(1518, 60)));
    if (er_keep) er_kept.push_back(item);
  end
endtask

// random updates on one profile at about one per period
task automatic er_updates(int prof, int period, int fill_pct);
  while (!er_stop) begin
    env_idle($urandom_range(2 * period - 1, 1));
    if (er_stop) break;
    rnd_command(prof, fill_pct);
  end
  rnd_wait_commands();
endtask

// inserts of the priorities around a rule, which read its priority entry
task automatic er_neighbours(acl_rule r, int count);
  for (int i = 0; i < count; i++) begin
    int prio = int'(r.prio) + ((i % 2 == 0) ? 1 : -1) * (1 + i / 2);
    rnd_issue(er_insert_cmd(er_rid_next++, r.prof, (prio < 0) ? 0 : prio, $urandom()));
  end
  rnd_wait_commands();
endtask

// reads back every rule and aims a lookup at each at rest
task automatic er_readback();
  int        rids [$];
  bit [31:0] data;
  env_drain();
  foreach (model.rid_rule[rid]) rids.push_back(rid);
  foreach (rids[i]) rnd_issue(rnd_simple_cmd(OP_READ, rids[i]));
  rnd_wait_commands();
  foreach (rids[i]) begin
    acl_rule r = model.rid_rule[rids[i]];
    void'(lk.send(rnd_beat_for(r, model.prof_ctrl(r.prof)), lk_user(r.prof, 64)));
  end
  env_drain();
endtask

// flag times against the rebuild limit, and every double-bit error that
// lookups read must have been flagged and repaired
task automatic er_finish(string name, bit check_span = 1'b1);
  bit [31:0] data;
  int        flagging = 0;
  foreach (er.events[i]) begin
    acl_err_event e = er.events[i];
    if (e.flips != 2 || e.reach == ER_READ_NONE) continue;
    flagging++;
    $display("%s: %s", name, er.summary(e));
    checks++;
    if (e.reads == 0) env_fail($sformatf("%s: no lookup read the damaged word", e.name));
    else if (e.fails == 0) env_fail($sformatf("%s: no lookup was flagged", e.name));
    if (e.closed < 0) env_fail($sformatf("%s: never seen repaired", e.name));
  end
  er_read(REG_STAT_REBUILDS, data);
  $display("%s: STAT_REBUILDS %0d", name, data);
  er_read(REG_STAT_RBD_MAX, data);
  $display("%s: STAT_RBD_MAX %0d cycles", name, data);

  // rebuilds that wait on software are not held to the limit
  if (flagging == 0) $display("%s: no double-bit error read by lookups, no flag time", name);
  else if (check_span)
    measure_count({name, "_flag_time"}, er.worst_flag_span(), "cycles", longint'(ER_RBD_LIMIT),
                  er.worst_flag_span() <= longint'(ER_RBD_LIMIT));
  else $display("%s: longest flag time %0d cycles, waits on software", name, er.worst_flag_span());
  if (check_span) begin
    checks++;
    if (data > ER_RBD_LIMIT)
      env_fail($sformatf(
               "STAT_RBD_MAX %0d cycles is over the rebuild limit of %0d", data, ER_RBD_LIMIT));
  end
endtask

// clean lookups of a profile inside a window show that its flag dropped
task automatic er_expect_flagged(string what, int prof, longint from, longint upto);
  int clean = 0;
  int flagged = 0;
  foreach (er_kept[i]) begin
    acl_lk_item l = er_kept[i];
    if (!l.done || int'(l.user[LK_USER_PROF_LSB+:4]) != prof) continue;
    if (l.accept <= from || l.accept >= upto) continue;
    if (l.result[RS_FAILSAFE]) flagged++;
    else clean++;
  end
  checks++;
  if (flagged == 0)
    env_fail(
        $sformatf(
        "%s: no flagged lookup of profile %0d between cycles %0d and %0d", what, prof, from, upto));
  if (clean > 0)
    env_fail($sformatf(
             "%s: %0d lookups of profile %0d between cycles %0d and %0d were not flagged",
             what,
             clean,
             prof,
             from,
             upto
             ));
endtask

// ============================================================================
// Injection into each table
// ============================================================================

// Two single-bit errors in one word, the second after the first is found, so
// a missing write-back shows as a double-bit error. Then a double-bit error.
// Part 1 picks a shadow key word or the row bounds, part 2 the free bitmap.
task automatic er_table(bit [2:0] table_id, int part = 0);
  string name = $sformatf("err_inject_t%0d_%0d", table_id, part);
  acl_rule all[$];
  acl_rule target;
  int pos;
  int row;
  int slot;
  int other;
  bit [23:0] addr;
  int sec_bits[2];
  int ded_bits[2];
  int stage = 0;
  int word = 0;
  int wait_limit = 3 * ER_SCRUB_IVL + 4000;
  acl_err_event e;
  bit [31:0] data;

  er_begin();
  er_profile(ER_PROF_A, 0);
  er_profile(ER_PROF_B, 1);
  er_fill(ER_PROF_A, 20);
  er_fill(ER_PROF_B, 16);

  model.rules_of(ER_PROF_A, all);
  target = all[rnd_pick(all.size())];
  er_pos_of(target.rid, pos);
  row   = pos / SLOTS;
  slot  = pos % SLOTS;
  other = (slot + 1 + $urandom_range(SLOTS - 2, 0)) % SLOTS;
  case (table_id)
    ET_ARRAY: begin
      stage = $urandom_range(7, 0);
      word = er_nibble(target, stage);
      addr = er_array_addr(row, stage, word);
      sec_bits = '{slot, other};
      ded_bits = '{slot, other};
      er_rules_reading(ER_PROF_A, stage, word, er_targets);
    end
    ET_VALID: begin
      addr = er_valid_addr(row, slot);
      sec_bits = '{slot % 64, other % 64};
      ded_bits = '{slot % 64, other % 64};
      er_targets.push_back(target);
    end
    ET_ACTION: begin
      addr = 24'(pos);
      sec_bits = '{5, 40};
      ded_bits = '{3, 41};
      er_targets.push_back(target);
    end
    ET_SHADOW: begin
      addr = er_shadow_addr(row, slot, (part == 1) ? $urandom_range(ER_KEY_WORDS - 1, 0) : 7);
      sec_bits = '{3, 60};
      ded_bits = '{1, 70};
      model.inject_present[ET_SHADOW] = 1'b1;
    end
    ET_RIDMAP: begin
      addr = 24'(target.rid);
      sec_bits = '{4, 9};
      ded_bits = '{1, 7};
    end
    ET_PRIO: begin
      case (part)
        1: begin
          addr = er_bounds_addr(row);
          sec_bits = '{3, 20};
          ded_bits = '{1, 30};
        end
        2: begin
          addr = er_bitmap_addr(row, slot);
          sec_bits = '{slot % 64, other % 64};
          ded_bits = '{slot % 64, other % 64};
        end
        default: begin
          addr = 24'(pos);
          sec_bits = '{2, 11};
          ded_bits = '{0, 9};
        end
      endcase
    end
    default: begin
      addr = 24'(target.rid);
      sec_bits = '{6, 33};
      ded_bits = '{2, 50};
    end
  endcase
  $display("%s: rule %0d at row %0d slot %0d, address %06h, stage %0d word %0d", name, target.rid,
           row, slot, addr, stage, word);

  env_set_line_rate();
  fork
    er_lookups();
    er_updates(ER_PROF_B, UPDATE_PERIOD, 80);
    begin
      // an absent counter table ignores injections
      if (table_id == ET_COUNTER) begin
        er_read(REG_FEATURES, data);
        if (!data[FT_COUNTERS]) begin
          er_inject("counter word", table_id, addr, sec_bits[0], sec_bits[0], 1, e, 1'b0);
          checks++;
          if (e.by - e.from > 8)
            env_fail("injection into the absent counter table did not finish at once");
          env_idle(2000);
          er_check_counts("absent counter table");
          er_stop = 1'b1;
        end
      end

      if (!er_stop) begin
        // commands read the shadow side's words, lookups and the scrubber the rest
        for (int n = 0; n < 2; n++) begin
          if (table_id == ET_COUNTER) er_counter_quiet(target.rid);
          er_inject($sformatf("single-bit error %0d", n), table_id, addr, sec_bits[n], sec_bits[n],
                    1, e);
          er_quiet_rid = -1;
          if (table_id inside {ET_SHADOW, ET_RIDMAP})
            rv_command("READ over a single-bit error", rnd_simple_cmd(OP_READ, target.rid), ST_OK);
          if (table_id == ET_PRIO) er_neighbours(target, 4);
          er_wait_counts($sformatf("single-bit error %0d", n), wait_limit);
          env_idle(500);
        end
        er_check_counts("single-bit errors");

        if (table_id == ET_COUNTER) er_counter_quiet(target.rid);
        er_inject("double-bit error", table_id, addr, ded_bits[0], ded_bits[1], 2, e);
        er_quiet_rid = -1;
        case (table_id)
          ET_ARRAY:  er.reach_word(e, row, stage, word);
          ET_VALID:  er.reach_row(e, row);
          ET_ACTION: er.reach_winner(e, row, target.rid);
          default:   ;
        endcase
        if (e.reach != ER_READ_NONE) begin
          er_wait_flag(e);
          er_wait_clean(e);
        end
        er_wait_counts("double-bit error", wait_limit);
        env_idle(1000);
        er_check_counts("double-bit error");

        // the lost record or rule ID map entry, as the command checks say
        if (table_id == ET_SHADOW) begin
          bit [383:0] value;
          bit [383:0] mask;
          rv_command("READ of the lost rule", rnd_simple_cmd(OP_READ, target.rid), ST_LOST_RECORD);
          er_rule_key($urandom(), value, mask);
          rv_command("full MODIFY of the lost rule", rnd_rule_cmd(
                     OP_MODIFY,
                     target.rid,
                     ER_PROF_A,
                     1'b0,
                     $urandom_range(
                         60000, 1000
                     ),
                     64'h0000_0C0C_0000_0001,
                     value,
                     mask
                     ), ST_OK);
          rv_command("READ of the rewritten rule", rnd_simple_cmd(OP_READ, target.rid), ST_OK);
        end

        // a rule ID map entry is rebuilt from the records
        if (table_id == ET_RIDMAP)
          rv_command("READ after the entry was rebuilt", rnd_simple_cmd(OP_READ, target.rid),
                     ST_OK);
        if (table_id == ET_PRIO) er_neighbours(target, 4);
        env_idle(2000);
        er_stop = 1'b1;
      end
    end
  join
  env_drain();
  er_expect_idle_repair(name);
  er_readback();
  er_finish(name);
  model.inject_present[ET_SHADOW] = 1'b0;
endtask

// ============================================================================
// Review case: one upset read by every lookup
// ============================================================================

// A single-bit error in a word that every lookup reads, under back-to-back
// lookups, is counted and logged once. Then two double-bit errors that one
// lookup reads at two stages are both rebuilt.
task automatic er_every_lookup();
  acl_rule      all    [$];
  acl_rule      target;
  int           pos;
  int           row;
  acl_err_event e;
  acl_err_event e2;

  er_begin();
  er_profile(ER_PROF_A, 0);
  er_fill(ER_PROF_A, 24);
  model.rules_of(ER_PROF_A, all);
  target = all[rnd_pick(all.size())];
  er_pos_of(target.rid, pos);
  row = pos / SLOTS;

  env_set_lk_rate(100);
  fork
    er_lookups();
    begin
      env_idle(200);
      er_inject("upset read by every lookup", ET_ARRAY, er_array_addr(row, ER_STAGE_ALL, 0),
                pos % SLOTS, 0, 1, e);
      er_wait_counts("upset read by every lookup", 4000);
      env_idle(2000);
      er_check_counts("upset read by every lookup");

      er_inject("double-bit error at one stage", ET_ARRAY, er_array_addr(row, ER_STAGE_ALL, 0),
                pos % SLOTS, (pos + 1) % SLOTS, 2, e);
      er.reach_word(e, row, ER_STAGE_ALL, 0);
      er_inject("double-bit error at another stage", ET_ARRAY, er_array_addr(row, ER_STAGE_ALL2, 0),
                (pos + 2) % SLOTS, (pos + 5) % SLOTS, 2, e2);
      er.reach_word(e2, row, ER_STAGE_ALL2, 0);
      er_wait_flag(e);
      er_wait_clean(e);
      er_wait_clean(e2);
      env_idle(1000);
      er_check_counts("two double-bit errors");
      er_stop = 1'b1;
    end
  join
  env_drain();
  er_expect_idle_repair("every_lookup_upset");
  er_readback();
  er_finish("every_lookup_upset");
endtask

// ============================================================================
// Review case: a rebuild opened between the column writes of an insert
// ============================================================================

// Every insert writes a column of each stage, so word 0 of the stage that
// every lookup reads is written by it in whichever row the rule lands. An
// error is injected into that word of both rows while the insert runs.
task automatic er_mid_insert(int rounds);
  er_begin();
  er_profile(ER_PROF_A, 0);
  er_fill(ER_PROF_A, 12);
  er_read_pct = 0;
  env_set_line_rate();
  fork
    er_lookups();
    begin
      for (int n = 0; n < rounds; n++) begin
        int           rid = 900 + n;
        int           delay = (n * 7) % 24;
        acl_cmd_item  item;
        acl_err_event e                    [2];

        env_cmd_start(er_insert_cmd(rid, ER_PROF_A, $urandom_range(60000, 1000), $urandom()), item);
        env.cmd_sent(item);
        env_idle(delay);
        for (int row = 0; row < 2; row++) begin
          er_inject($sformatf(
                    "round %0d: rebuild of row %0d during the insert of rule %0d", n, row, rid),
                    ET_ARRAY, er_array_addr(row, ER_STAGE_ALL, 0), 3 + row, 8 + 2 * n, 2, e[row]);
          er.reach_word(e[row], row, ER_STAGE_ALL, 0);
        end
        env_cmd_done(item);
        if (item.cpl_seen)
          $display(
              "rebuild_mid_insert: round %0d, rule %0d at position %0d, injections %0d and %0d cycles after the first beat, completion after %0d",
              n,
              rid,
              item.cpl_beats[0][CPL_POS_LSB+:16],
              e[0].from - item.first_beat,
              e[1].from - item.first_beat,
              item.cpl_first_valid - item.first_beat
          );
        er_wait_flag(e[0]);
        er_wait_clean(e[0]);
        er_wait_clean(e[1]);
        env_idle(300);
        er_check_counts($sformatf("round %0d", n));
      end
      er_stop = 1'b1;
    end
  join
  env_drain();
  er_expect_idle_repair("rebuild_mid_insert");
  er_readback();
  er_finish("rebuild_mid_insert");
endtask

// ============================================================================
// Review case: a second rebuild of a row while the first's flag is set
// ============================================================================

// A word found after the reads of its row have started opens a second
// rebuild of the row, which must keep the row flagged after the first one
// clears its own reason. The reads of a small row take about 45 cycles, so
// the second word is injected at a delay swept over the rounds. A round
// counts as two open rebuilds when no rebuild had ended by the time the
// second word was flagged and two ended in all.
task automatic er_second_rebuild();
  string               name = "second_rebuild_flag";
  acl_err_event        e1;
  acl_err_event        e2;
  bit           [31:0] data;
  bit           [31:0] rebuilds_start;
  bit           [31:0] at_second;
  bit           [23:0] second_addr;
  longint              upto;
  int                  overlapped = 0;
  int                  joined = 0;

  er_begin();
  er_profile(ER_PROF_A, 0);
  er_fill(ER_PROF_A, 20);
  er_keep     = 1'b1;
  er_read_pct = 0;

  env_set_line_rate();
  fork
    er_lookups();
    begin
      for (int n = 0; n < 10; n++) begin
        int row = n % 2;
        int delay = 5 * n;

        env_idle(300);
        er_read(REG_STAT_REBUILDS, rebuilds_start);
        second_addr = er_array_addr(row, ER_STAGE_ALL2, 0);
        er_inject($sformatf("round %0d: first word of row %0d", n, row), ET_ARRAY, er_array_addr(
                  row, ER_STAGE_ALL, 0), er_check_bit(n % 3), er_check_bit(3 + n % 3), 2, e1);
        er.reach_word(e1, row, ER_STAGE_ALL, 0);
        er_inject_prep(second_addr, er_check_bit(1 + n % 3), er_check_bit(4 + n % 3));
        env_idle(delay);
        er_inject_go($sformatf("round %0d: second word of row %0d", n, row), ET_ARRAY, second_addr,
                     er_check_bit(1 + n % 3), er_check_bit(4 + n % 3), 2, e2);
        er.reach_word(e2, row, ER_STAGE_ALL2, 0);
        er_wait_flag(e2);
        er_read(REG_STAT_REBUILDS, at_second);

        er_wait_clean(e1);
        er_wait_clean(e2);
        env_idle(500);
        er_read(REG_STAT_REBUILDS, data);
        $display("%s: round %0d, delay %0d, rebuilds ended %0d by the second flag and %0d in all",
                 name, n, delay, at_second - rebuilds_start, data - rebuilds_start);
        expect_range($sformatf("%s: rebuilds of round %0d", name, n),
                     longint'(data - rebuilds_start), 1, 2);
        if (at_second == rebuilds_start && data - rebuilds_start == 2) overlapped++;
        if (data - rebuilds_start == 1) joined++;

        // flagged from the first error until both words read clean
        upto = (e1.clean_read > e2.clean_read) ? e1.clean_read : e2.clean_read;
        er_expect_flagged($sformatf("%s: round %0d", name, n), ER_PROF_A, e1.first_fail + 64, upto);
        er_check_counts($sformatf("%s: round %0d", name, n));
        er_kept.delete();
      end
      er_stop = 1'b1;
    end
  join
  env_drain();

  $display("%s: %0d rounds with two open rebuilds, %0d with the words in one rebuild", name,
           overlapped, joined);
  checks++;
  if (overlapped == 0) env_fail($sformatf("%s: no round had two rebuilds of the row open", name));
  er_expect_idle_repair(name);
  er_readback();
  er_finish(name, 1'b0);
endtask

// ============================================================================
// Review cases: double-bit errors while rules move through the row
// ============================================================================

// A column write replaces the data bit it writes, so a move into an injected
// slot would leave a single-bit error. The two flipped bits are check bits,
// which column writes keep, to keep the expected counts exact.
function automatic int er_check_bit(int index);
  return SLOTS + index;
endfunction

localparam int ER_BLOCK = 16;

// the rule ID at every position of the profile, -1 where free, from READs
task automatic er_block_map(int prof, int positions, ref int rid_at[$]);
  acl_rule all[$];
  rid_at.delete();
  repeat (positions) rid_at.push_back(-1);
  model.rules_of(prof, all);
  foreach (all[i]) begin
    int pos;
    er_pos_of(int'(all[i].rid), pos);
    checks++;
    if (pos >= positions)
      env_fail($sformatf("rule %0d read back at position %0d of %0d", all[i].rid, pos, positions));
    else rid_at[pos] = int'(all[i].rid);
  end
endtask

function automatic int er_block_free(ref int rid_at[$], input int block);
  int free = 0;
  for (int p = block * ER_BLOCK; p < (block + 1) * ER_BLOCK; p++) if (rid_at[p] < 0) free++;
  return free;
endfunction

// The gap of a priority strictly between the rules around a free position
// holds exactly the free positions between those rules (datasheet 10.2).
function automatic void er_gap_of(ref int rid_at[$], input int pos, output int first,
                                  output int last, output int prio);
  int hi = 65536;
  int lo = -1;
  first = pos;
  last  = pos;
  while (first > 0 && rid_at[first-1] < 0) first--;
  while (last < rid_at.size() - 1 && rid_at[last+1] < 0) last++;
  if (first > 0) hi = int'(model.rid_rule[rid_at[first-1]].prio);
  if (last < rid_at.size() - 1) lo = int'(model.rid_rule[rid_at[last+1]].prio);
  prio = (hi - lo >= 2) ? (hi + lo) / 2 : -1;
endfunction

// an insert into the gap around a free position, which must take a free
// position of that gap without moves
task automatic er_insert_at(string what, ref int rid_at[$], input int pos, input int rid,
                            output bit placed_ok);
  acl_cmd_item item;
  int          first;
  int          last;
  int          prio;
  int          placed;
  placed_ok = 1'b0;
  er_gap_of(rid_at, pos, first, last, prio);
  if (prio < 0) begin
    env_fail($sformatf("%s: no priority left between the rules around position %0d", what, pos));
    return;
  end
  env_cmd_start(er_insert_cmd(rid, ER_PROF_A, prio, $urandom()), item);
  rv_status(what, item, ST_OK);
  if (!item.cpl_seen || item.cpl_beats[0][CPL_STATUS_LSB+:8] != ST_OK) return;
  placed = int'(item.cpl_beats[0][CPL_POS_LSB+:16]);
  checks++;
  if (placed < first || placed > last || item.cpl_beats[0][CPL_MOVES_LSB+:8] != 0)
    env_fail($sformatf(
             "%s: placed at position %0d with %0d moves, the gap holds free positions %0d to %0d",
             what,
             placed,
             item.cpl_beats[0][CPL_MOVES_LSB+:8],
             first,
             last
             ));
  else begin
    rid_at[placed] = rid;
    placed_ok = 1'b1;
  end
endtask

// Sets up a restoration that runs through both rows of the pair: the end
// block x and the block b next to it keep one free position each, and block
// d beyond b holds two or more, so that filling the free position of x (or
// of b, when the gap reaches into it) makes restoration take a position of
// d and move every rule of b (datasheet 10.4). Deletes make room in d, and
// inserts without moves take the spare positions of x and b. Returns the
// free position of x.
task automatic er_restore_arrange(string name, int n, int positions, ref int rid_at[$],
                                  output int target);
  int blocks = positions / ER_BLOCK;
  int x = (n % 2 == 0) ? 0 : blocks - 1;
  int step = (x == 0) ? 1 : -1;
  int b = x + step;
  int d = x + 2 * step;
  int full;
  bit ok;

  target = -1;
  for (int tries = 0; tries < 4; tries++) begin
    er_restore_rest(name);
    er_block_map(ER_PROF_A, positions, rid_at);
    while (er_block_free(
        rid_at, d
    ) < 2) begin
      int held[$];
      int victim;
      for (int p = d * ER_BLOCK; p < (d + 1) * ER_BLOCK; p++) if (rid_at[p] >= 0) held.push_back(p);
      victim = held[rnd_pick(held.size())];
      rv_command($sformatf("round %0d: delete to make room in block %0d", n, d), rnd_simple_cmd(
                 OP_DELETE, rid_at[victim]), ST_OK);
      rid_at[victim] = -1;
    end
    full = 0;
    for (int k = 0; k < blocks; k++) if (er_block_free(rid_at, k) == 0) full++;
    if (full == 0) break;
  end
  checks++;
  if (full != 0) begin
    env_fail($sformatf("round %0d: %0d blocks still hold no free position", n, full));
    return;
  end

  for (int k = x; k != d; k += step) begin
    while (er_block_free(
        rid_at, k
    ) > 1) begin
      int spare = -1;
      for (int p = k * ER_BLOCK; p < (k + 1) * ER_BLOCK && spare < 0; p++) begin
        int first;
        int last;
        int prio;
        if (rid_at[p] >= 0) continue;
        er_gap_of(rid_at, p, first, last, prio);
        if (prio >= 0 && first / ER_BLOCK == k && last / ER_BLOCK == k) spare = p;
      end
      if (spare < 0) begin
        env_fail($sformatf("round %0d: no gap inside block %0d to fill", n, k));
        return;
      end
      er_insert_at($sformatf("round %0d: fill block %0d", n, k), rid_at, spare, er_rid_next++, ok);
      if (!ok) return;
    end
  end
  for (int p = x * ER_BLOCK; p < (x + 1) * ER_BLOCK; p++) if (rid_at[p] < 0) target = p;
endtask

// Each round makes room, picks a placed rule and inserts a rule of the same
// priority next to it. With restoration clear, the error goes into the row
// of that rule while the insert's moves run. With restoration set, the
// rounds use er_restore_arrange instead, the insert completes first and the
// errors go into both rows of the pair while restoration moves rules, which
// STAT_RESTORE shows.
task automatic er_move_rounds(string name, bit restoration, int rounds, int spare, int rid_base);
  int positions;
  int busy_rounds = 0;
  er_begin();
  er_profile(ER_PROF_A, 0);
  positions = model.position_count(ER_PROF_A);
  er_fill(ER_PROF_A, positions - spare);
  er_read_pct = 0;

  env_set_line_rate();
  fork
    er_lookups();
    begin
      for (int n = 0; n < rounds; n++) begin
        acl_rule             all                [$];
        acl_rule             a;
        acl_cmd_item         item;
        int                  rid = rid_base + n;
        int                  pos;
        int                  moves;
        bit           [31:0] restored_before;
        bit           [31:0] restored_after;
        acl_err_event        e                  [$];
        acl_err_event        x;

        if (restoration) begin
          int rid_at[$];
          int first;
          int last;
          int prio;
          er_restore_arrange(name, n, positions, rid_at, pos);
          if (pos < 0) break;
          er_gap_of(rid_at, pos, first, last, prio);
          env_cmd_start(er_insert_cmd(rid, ER_PROF_A, prio, $urandom()), item);
        end else begin
          if (model.free_positions(ER_PROF_A) <= 1) begin
            acl_rule victim = rnd_some_rule(ER_PROF_A);
            rv_command("delete to make room", rnd_simple_cmd(OP_DELETE, victim.rid), ST_OK);
          end
          model.rules_of(ER_PROF_A, all);
          a = all[rnd_pick(all.size())];
          er_pos_of(a.rid, pos);
          env_cmd_start(er_insert_cmd(rid, ER_PROF_A, a.prio, $urandom()), item);
        end
        env.cmd_sent(item);
        if (restoration) begin
          rv_status($sformatf("round %0d insert", n), item, ST_OK);
          er_read(REG_STAT_RESTORE, restored_before);
        end
        for (int row = 0; row < 2; row++) begin
          if (!restoration && row != pos / SLOTS) continue;
          er_inject($sformatf("round %0d: row %0d after the insert of rule %0d", n, row, rid),
                    ET_ARRAY, er_array_addr(row, ER_STAGE_ALL, 0), er_check_bit((n + row) % 3),
                    er_check_bit(3 + (n + 2 * row) % 3), 2, x);
          er.reach_word(x, row, ER_STAGE_ALL, 0);
          e.push_back(x);
        end
        if (restoration) begin
          er_read(REG_STAT_RESTORE, restored_after);
          if (restored_after != restored_before) busy_rounds++;
          $display("%s: round %0d, %0d restoration moves while the errors were injected", name, n,
                   restored_after - restored_before);
        end else begin
          env_cmd_done(item);
          moves = item.cpl_seen ? int'(item.cpl_beats[0][CPL_MOVES_LSB+:8]) : 0;
          if (moves > 0) busy_rounds++;
          $display("%s: round %0d, %0d moves, injection %0d cycles after the first beat", name, n,
                   moves, e[0].from - item.first_beat);
        end

        er_wait_flag(e[0]);
        foreach (e[i]) er_wait_clean(e[i]);
        env_idle(300);
        er_check_counts($sformatf("round %0d", n));
      end
      er_stop = 1'b1;
    end
  join
  env_drain();
  checks++;
  if (restoration) begin
    $display("%s: restoration moved rules during %0d of %0d injections", name, busy_rounds, rounds);
    if (busy_rounds < rounds)
      env_fail($sformatf(
               "restoration moved rules during only %0d of %0d injections", busy_rounds, rounds));
  end else begin
    $display("%s: %0d inserts with moves", name, busy_rounds);
    if (busy_rounds < rounds / 2)
      env_fail($sformatf("only %0d of %0d inserts needed moves", busy_rounds, rounds));
  end
  er_expect_idle_repair(name);
  er_readback();
  er_finish(name);
endtask

// ============================================================================
// Review case: lost shadow records, then DELETE and full MODIFY
// ============================================================================

// The rebuild of a row needs a lost record, so the row stays flagged upto
// the rule is deleted, then (for a second rule) rewritten. No command hangs.
task automatic er_lost_then_rewrite();
  acl_rule              all        [$];
  acl_rule              victim;
  int                   pos;
  int                   row;
  acl_err_event         lost;
  acl_err_event         e;
  longint               release_at;
  bit           [383:0] value;
  bit           [383:0] mask;

  er_begin();
  model.inject_present[ET_SHADOW] = 1'b1;
  er_profile(ER_PROF_A, 0);
  er_fill(ER_PROF_A, 20);
  er_keep = 1'b1;
  er_read_pct = 0;

  env_set_line_rate();
  fork
    er_lookups();
    begin
      for (int n = 0; n < 2; n++) begin
        model.rules_of(ER_PROF_A, all);
        victim = all[rnd_pick(all.size())];
        er_pos_of(victim.rid, pos);
        row = pos / SLOTS;
        er_inject($sformatf("lost record of rule %0d", victim.rid), ET_SHADOW, er_shadow_addr(
                  row, pos % SLOTS), 0, 5, 2, lost);
        env_idle(200);
        er_inject($sformatf("rebuild needing rule %0d", victim.rid), ET_ARRAY, er_array_addr(
                  row, ER_STAGE_ALL, 0), (pos + 1) % SLOTS, (pos + 4) % SLOTS, 2, e);
        er.reach_word(e, row, ER_STAGE_ALL, 0);
        er_wait_flag(e);
        env_idle(2 * ER_RBD_LIMIT);
        release_at = sys.cycle;

        if (n == 0)
          rv_command("DELETE of the lost rule", rnd_simple_cmd(OP_DELETE, victim.rid), ST_OK);
        else begin
          er_rule_key($urandom(), value, mask);
          rv_command("full MODIFY of the lost rule", rnd_rule_cmd(
                     OP_MODIFY,
                     victim.rid,
                     ER_PROF_A,
                     1'b0,
                     $urandom_range(
                         60000, 1000
                     ),
                     64'h0000_0D0D_0000_0001,
                     value,
                     mask
                     ), ST_OK);
        end
        er_wait_clean(e);
        er_expect_flagged($sformatf("row flag held for the lost record of rule %0d", victim.rid),
                          ER_PROF_A, e.first_fail + 64, release_at);
        env_idle(500);
        er_check_counts($sformatf("lost record %0d", n));
      end
      er_stop = 1'b1;
    end
  join
  env_drain();
  er_expect_idle_repair("lost_record_rewrite");
  er_readback();
  er_finish("lost_record_rewrite", 1'b0);
  model.inject_present[ET_SHADOW] = 1'b0;
endtask

// ============================================================================
// Corner case: a double-bit error in the shadow while a rebuild reads it
// ============================================================================

// Either the rebuild read the record before it was lost and completes, or
// it keeps the row flagged upto the rule is deleted. Both must end with
// every result correct and the lost rule refused as the datasheet says.
task automatic er_shadow_in_rebuild();
  acl_rule             all    [$];
  acl_rule             victim;
  int                  pos;
  int                  row;
  acl_err_event        lost;
  acl_err_event        e;
  bit           [31:0] data;

  er_begin();
  model.inject_present[ET_SHADOW] = 1'b1;
  er_profile(ER_PROF_A, 0);
  er_fill(ER_PROF_A, 20);
  er_read_pct = 0;
  model.rules_of(ER_PROF_A, all);
  victim = all[rnd_pick(all.size())];
  er_pos_of(victim.rid, pos);
  row = pos / SLOTS;

  env_set_line_rate();
  fork
    er_lookups();
    begin
      env_idle(300);
      er_inject("rebuild", ET_ARRAY, er_array_addr(row, ER_STAGE_ALL, 0), pos % SLOTS,
                (pos + 3) % SLOTS, 2, e);
      er.reach_word(e, row, ER_STAGE_ALL, 0);
      er_wait_flag(e);
      er_inject($sformatf("record of rule %0d lost during the rebuild", victim.rid), ET_SHADOW,
                er_shadow_addr(row, pos % SLOTS), 2, 6, 2, lost);
      env_idle(2 * ER_RBD_LIMIT);
      rv_command("READ of the lost rule", rnd_simple_cmd(OP_READ, victim.rid), ST_LOST_RECORD);
      er_read(REG_STATUS, data);
      $display("shadow_ded_rebuild: rebuild %s after the record was lost",
               (e.clean_read >= 0) ? "completed" : "held open");
      rv_command("DELETE of the lost rule", rnd_simple_cmd(OP_DELETE, victim.rid), ST_OK);
      er_wait_clean(e);
      env_idle(500);
      er_check_counts("shadow error during the rebuild");
      er_stop = 1'b1;
    end
  join
  env_drain();
  er_expect_idle_repair("shadow_ded_rebuild");
  er_readback();
  er_finish("shadow_ded_rebuild", 1'b0);
  model.inject_present[ET_SHADOW] = 1'b0;
endtask

// ============================================================================
// Review case: rebuilds under continuous updates
// ============================================================================

task automatic er_rebuild_updates(int errors);
  er_begin();
  er_profile(ER_PROF_A, 0);
  er_fill(ER_PROF_A, (model.position_count(ER_PROF_A) * 7) / 10);
  er_read_pct = 0;

  env_set_line_rate();
  fork
    er_lookups();
    er_updates(ER_PROF_A, UPDATE_PERIOD, 90);
    begin
      for (int n = 0; n < errors; n++) begin
        acl_err_event e;
        int           row = n % 2;
        env_idle($urandom_range(1500, 500));
        // Two check bits, because a move that writes one of two flipped data
        // bits leaves a single-bit error (datasheet 11.4), which the error
        // model would take for the end of the repair
        er_inject($sformatf("error %0d in row %0d", n, row), ET_ARRAY, er_array_addr(
                  row, ER_STAGE_ALL, 0), er_check_bit(n % 3), er_check_bit(3 + n % 3), 2, e);
        er.reach_word(e, row, ER_STAGE_ALL, 0);
        er_wait_flag(e);
        er_wait_clean(e);
      end
      env_idle(1000);
      er_stop = 1'b1;
    end
  join
  env_drain();
  er_check_counts("rebuilds under updates");
  er_expect_idle_repair("rebuild_updates");
  er_readback();
  rnd_report_status("rebuild_updates");
  measure_count("rebuild_updates_update_latency", rnd_upd_max, "cycles",
                longint'(UPDATE_LIMIT + ER_RBD_LIMIT),
                rnd_upd_max <= longint'(UPDATE_LIMIT + ER_RBD_LIMIT));
  er_finish("rebuild_updates");
endtask

// ============================================================================
// Review case: double-bit errors in two rows of each bank and two stages
// ============================================================================

task automatic er_two_rows();
  acl_err_event e[$];
  er_begin();
  er_profile(ER_PROF_A, 0);
  er_profile(ER_PROF_B, 1);
  er_fill(ER_PROF_A, 20);
  er_fill(ER_PROF_B, 20);
  er_read_pct = 0;

  env_set_line_rate();
  fork
    er_lookups();
    begin
      acl_err_event x;
      env_idle(300);
      for (int row = 0; row < ROWS && row < 4; row++) begin
        er_inject($sformatf("row %0d stage %0d", row, ER_STAGE_ALL), ET_ARRAY, er_array_addr(
                  row, ER_STAGE_ALL, 0), 2 * row, 2 * row + 5, 2, x);
        er.reach_word(x, row, ER_STAGE_ALL, 0);
        e.push_back(x);
      end
      er_inject("row 0, second stage", ET_ARRAY, er_array_addr(0, ER_STAGE_ALL - 1, 0), 11, 12, 2,
                x);
      er.reach_word(x, 0, ER_STAGE_ALL - 1, 0);
      e.push_back(x);
      foreach (e[i]) er_wait_clean(e[i]);
      env_idle(1000);
      er_check_counts("concurrent double-bit errors");
      er_stop = 1'b1;
    end
  join
  env_drain();
  er_expect_idle_repair("ded_two_rows");
  er_readback();
  er_finish("ded_two_rows");
endtask

// ============================================================================
// Review case: a lost binding repaired without emptying the pair
// ============================================================================

// A double-bit error in the lookup copy of a pair binding flags every
// profile from the injection until the engine has sent its own copy again
// and 128 cycles more. The pair keeps its rules and its binding.
task automatic er_lost_binding();
  acl_err_event        e;
  bit           [31:0] data;
  int                  rules_before;

  er_begin();
  er_profile(ER_PROF_A, 0);
  er_profile(ER_PROF_B, 1);
  er_fill(ER_PROF_A, 16);
  er_fill(ER_PROF_B, 16);
  rules_before = model.rule_count(ER_PROF_A);
  er_read_pct  = 0;

  env_set_line_rate();
  fork
    er_lookups();
    begin
      env_idle(300);
      er_inject("binding of pair 0", ET_CONFIG, {8'd0, reg_bind(0)}, 1, 8, 2, e, 1'b1, 1'b1);
      er_wait_flag(e);
      er_wait_clean(e);
      er_wait_counts("lost binding", 4000);
      env_idle(1000);
      er_read(reg_bind(0), data);
      expect_eq("BIND[0] after the repair", longint'(data), longint'({
                22'd0, 1'b0, 1'b1, 4'd0, 4'(ER_PROF_A)}));
      er_check_counts("lost binding");
      er_stop = 1'b1;
    end
  join
  env_drain();
  expect_eq("rules of the pair after the repair", longint'(model.rule_count(ER_PROF_A)),
            longint'(rules_before));
  er_readback();
  er_finish("lost_binding_repair");
endtask

// ============================================================================
// Configuration registers, action staging register and pair bindings
// ============================================================================

localparam int ER_RANGE = 5;
localparam bit [31:0] ER_RANGE_VALUE = {16'd2000, 16'd1000};
localparam bit [15:0] ER_STAGING = 16'h0600;
localparam bit [23:0] ER_ENGINE_COPY = 24'h01_0000;

typedef struct {
  string        what;
  int           prof;
  longint from;
  longint       upto;
} er_window_t;

er_window_t er_windows[$];

// rules of profile A that match only with the hit of one range checker
task automatic er_range_rules(int count);
  int roff = rnd_range_lsb(KTYPE_IPV4);
  reg_wr(reg_range(ER_RANGE), ER_RANGE_VALUE);
  for (int i = 0; i < count; i++) begin
    bit [383:0] value;
    bit [383:0] mask;
    er_rule_key($urandom(), value, mask);
    value[roff+ER_RANGE] = 1'b1;
    mask[roff+ER_RANGE]  = 1'b1;
    rnd_issue(rnd_rule_cmd(
              OP_INSERT,
              er_rid_next + i,
              ER_PROF_A,
              1'b0,
              16'(61000 + i),
              {
                32'hBA5E_0000 | 32'(i), $urandom()
              },
              value,
              mask
              ));
  end
  rnd_wait_commands();
  for (int i = 0; i < count; i++)
    if (model.rid_rule.exists(er_rid_next + i)) er_targets.push_back(model.rid_rule[er_rid_next+i]);
  er_rid_next += count;
endtask

// The second error goes in after the first was counted, so a missing
// write-back shows as a double-bit error.
task automatic er_cfg_singles(string what, bit [23:0] addr, int bit0, int bit1);
  acl_err_event e;
  er_inject({what, ", first single-bit error"}, ET_CONFIG, addr, bit0, bit0, 1, e);
  er_wait_counts({what, ", first single-bit error"}, 4000);
  env_idle(300);
  er_inject({what, ", second single-bit error"}, ET_CONFIG, addr, bit1, bit1, 1, e);
  er_wait_counts({what, ", second single-bit error"}, 4000);
  env_idle(300);
  er_check_counts({what, ", single-bit errors"});
endtask

// the damage is held for a while before the test rewrites the register
task automatic er_cfg_double(string what, bit [23:0] addr, int bit0, int bit1, output longint from);
  acl_err_event e;
  er_inject({what, ", double-bit error"}, ET_CONFIG, addr, bit0, bit1, 2, e);
  from = e.by;
  er_wait_counts({what, ", double-bit error"}, 4000);
  env_idle(1000);
  er_check_counts({what, ", double-bit error"});
endtask

function automatic void er_window(string what, int prof, longint from, longint upto);
  er_windows.push_back('{what: what, prof: prof, from : from, upto: upto});
endfunction

task automatic er_config_registers();
  bit     [23:0] range_addr = {8'd0, reg_range(ER_RANGE)};
  bit     [23:0] ctrl_addr = {8'd0, reg_prof(ER_PROF_A, REG_PROF_CTRL)};
  bit     [23:0] miss_addr = {8'd0, reg_prof(ER_PROF_A, REG_PROF_MISS_LO)};
  bit     [23:0] fail_addr = {8'd0, reg_prof(ER_PROF_A, REG_PROF_FAIL_LO)};
  longint        from;

  // The low bound's top bits make the checker miss every port, so the
  // aimed rules show an uncorrected single-bit error.
  er_cfg_singles("range checker", range_addr, 15, 14);
  er_cfg_double("range checker", range_addr, 3, 35, from);

  // every lookup answers fail-safe now, so a wrong fail-safe action shows
  er_cfg_singles("fail-safe action", fail_addr, 1, 50);
  er_window("range checker", ER_PROF_A, from, sys.cycle);
  er_window("range checker", ER_PROF_B, from, sys.cycle);
  reg_wr(reg_range(ER_RANGE), ER_RANGE_VALUE);
  env_idle(500);

  // KTYPE bits change the key of every lookup
  er_cfg_singles("profile control", ctrl_addr, 0, 1);
  er_cfg_double("profile control", ctrl_addr, 4, 9, from);
  er_window("profile control", ER_PROF_A, from, sys.cycle);
  reg_wr(ctrl_addr[15:0], {24'd0, model.prof_ctrl(ER_PROF_A)});
  env_idle(500);

  er_cfg_singles("miss action", miss_addr, 0, 40);
  er_cfg_double("miss action", miss_addr, 3, 66, from);
  er_window("miss action", ER_PROF_A, from, sys.cycle);
  set_action(ER_PROF_A, REG_PROF_MISS_LO, rv_action(ER_PROF_A, REG_PROF_MISS_LO));
  env_idle(500);

  er_cfg_double("fail-safe action", fail_addr, 5, 70, from);
  er_window("fail-safe action", ER_PROF_A, from, sys.cycle);
  set_action(ER_PROF_A, REG_PROF_FAIL_LO, rv_action(ER_PROF_A, REG_PROF_FAIL_LO));
  env_idle(500);
endtask

// The staged low half goes into the miss action of profile A, which every
// missing lookup returns. A double-bit error refuses every high half write
// until a low half is written with every byte strobe set.
task automatic er_staging();
  acl_err_event        e;
  bit           [15:0] miss_lo = reg_prof(ER_PROF_A, REG_PROF_MISS_LO);
  bit           [15:0] miss_hi = reg_prof(ER_PROF_A, REG_PROF_MISS_HI);
  bit           [15:0] fail_hi = reg_prof(ER_PROF_A, REG_PROF_FAIL_HI);
  bit           [31:0] data;

  reg_wr(miss_lo, 32'h5151_0C0C);
  er_inject("staging register, first single-bit error", ET_CONFIG, {8'd0, ER_STAGING}, 3, 3, 1, e);
  reg_wr(miss_hi, 32'h0000_7C7C);
  er_wait_counts("staging register, first single-bit error", 4000);
  er_inject("staging register, second single-bit error", ET_CONFIG, {8'd0, ER_STAGING}, 20, 20, 1,
            e);
  reg_wr(fail_hi, 32'h0000_7D7D);
  er_wait_counts("staging register, second single-bit error", 4000);
  er_check_counts("staging register, single-bit errors");
  er_read(miss_lo, data);
  expect_eq("miss action low half staged through single-bit errors", longint'(data),
            longint'(32'h5151_0C0C));
  env_idle(1000);

  reg_wr(miss_lo, 32'h6262_0D0D);
  er_inject("staging register, double-bit error", ET_CONFIG, {8'd0, ER_STAGING}, 5, 33, 2, e);
  reg_wr(miss_hi, 32'h0000_8D8D, RESP_SLVERR);
  reg_wr(fail_hi, 32'h0000_8D8D, RESP_SLVERR);
  reg_wr(miss_lo, 32'h0000_AAAA, RESP_OKAY, 4'b0011);
  reg_wr(miss_hi, 32'h0000_8D8D, RESP_SLVERR);
  er_wait_counts("staging register, double-bit error", 4000);
  reg_wr(miss_lo, 32'h7373_0E0E);
  reg_wr(miss_hi, 32'h0000_9E9E);
  env_idle(1000);
  er_check_counts("staging register, double-bit error");
  er_read(miss_hi, data);
  expect_eq("miss action high half after the rewrite", longint'(data), longint'(32'h0000_9E9E));
endtask

// Lookup copy and engine copy of a binding. Pair 1 takes the updates, so
// its engine copy is read by placement while it is damaged.
task automatic er_bindings();
  acl_err_event        e;
  bit           [31:0] data;
  bit           [31:0] bound_b = {22'd0, 1'b0, 1'b1, 4'd0, 4'(ER_PROF_B)};
  bit           [23:0] lookup_copy = {8'd0, reg_bind(1)};
  bit           [23:0] engine_copy = ER_ENGINE_COPY | {8'd0, reg_bind(1)};

  er_cfg_singles("lookup copy of the binding of pair 0", {8'd0, reg_bind(0)}, 2, 7);
  er_cfg_singles("lookup copy of the binding of pair 1", lookup_copy, 4, 10);
  er_cfg_singles("engine copy of the binding of pair 1", engine_copy, 0, 9);

  // no lookup is affected, and BIND[1] reads the lookup copy meanwhile
  er_inject("engine copy of the binding of pair 1, double-bit error", ET_CONFIG, engine_copy, 1, 3,
            2, e);
  er_read(reg_bind(1), data);
  expect_eq("BIND[1] with its engine copy damaged", longint'(data), longint'(bound_b));
  er_wait_counts("engine copy, double-bit error", 4000);
  env_idle(1000);
  er_check_counts("engine copy, double-bit error");
  er_read(reg_bind(1), data);
  expect_eq("BIND[1] after the engine copy was rebuilt", longint'(data), longint'(bound_b));

  // every profile fails safe until the engine has sent the binding again
  er_inject("lookup copy of the binding of pair 1, double-bit error", ET_CONFIG, lookup_copy, 0, 5,
            2, e, 1'b1, 1'b1);
  er_wait_flag(e);
  er_wait_clean(e);
  er_wait_counts("lookup copy, double-bit error", 4000);
  env_idle(1000);
  er_check_counts("lookup copy, double-bit error");
  er_read(reg_bind(1), data);
  expect_eq("BIND[1] after the lookup copy was rebuilt", longint'(data), longint'(bound_b));
endtask

// One and two flipped bits under line-rate lookups and updates on profile
// B. Part 0 takes the range checker and the profile registers, part 1 the
// staging register, part 2 both copies of the pair bindings.
task automatic er_config(int part);
  string name = (part == 0) ? "err_inject_config" :
      (part == 1) ? "err_inject_staging" : "err_inject_binding";

  er_begin();
  er_windows.delete();
  er_profile(ER_PROF_A, 0);
  er_profile(ER_PROF_B, 1);
  er_fill(ER_PROF_A, 20);
  er_fill(ER_PROF_B, 16);
  er_range_rules(4);
  er_keep = 1'b1;

  env_set_line_rate();
  fork
    er_lookups();
    er_updates(ER_PROF_B, UPDATE_PERIOD, 80);
    begin
      env_idle(300);
      case (part)
        0: er_config_registers();
        1: er_staging();
        default: er_bindings();
      endcase
      env_idle(1000);
      er_stop = 1'b1;
    end
  join
  env_drain();
  foreach (er_windows[i])
    er_expect_flagged({name, ": ", er_windows[i].what}, er_windows[i].prof, er_windows[i].from,
                      er_windows[i].upto);
  er_readback();
  rnd_report_status(name);
  er_finish(name);
endtask

// ============================================================================
// Measurement: a full scrub pass under load
// ============================================================================

// Lookups take 70% of the slots (297.6 Mpps) and updates run at one per
// 425 cycles. An interval of 1 runs passes back to back, so the time between
// two pass ends is the time of one pass. Each end is known to lie between two
// reads of SCRUB_PASSES, and the longest time the reads allow is compared.
task automatic er_scrub_pass();
  bit     [31:0] passes;
  bit     [31:0] last_passes;
  bit     [31:0] ivl;
  longint        seen_old    [$];
  longint        seen_new    [$];
  longint        worst = 0;
  longint        start;
  longint        last_read;
  bit     [31:0] bubbles;

  er_begin(0);
  er_read(REG_SCRUB_IVL, ivl);
  expect_eq("SCRUB_IVL reset value", longint'(ivl), longint'(SCRUB_IVL_RESET));
  reg_wr(REG_SCRUB_IVL, 1);
  er_profile(ER_PROF_A, 0);
  er_fill(ER_PROF_A, (model.position_count(ER_PROF_A) * 7) / 10);
  er_read(REG_SCRUB_PASSES, last_passes);
  last_read = sys.cycle;

  env_set_line_rate();
  fork
    er_lookups();
    er_updates(ER_PROF_A, UPDATE_PERIOD, 90);
    begin
      start = sys.cycle;
      while (seen_new.size() < 4 && sys.cycle - start < 4 * ER_SCRUB_LIMIT) begin
        env_idle(64);
        er_read(REG_SCRUB_PASSES, passes);
        if (passes != last_passes) begin
          seen_old.push_back(last_read);
          seen_new.push_back(sys.cycle);
          last_passes = passes;
        end
        last_read = sys.cycle;
      end
      er_stop = 1'b1;
    end
  join
  env_drain();
  er_read(REG_STAT_BUBBLES, bubbles);
  $display("full_scrub_pass: %0d forced bubbles", bubbles);
  checks++;
  if (seen_new.size() < 2)
    env_fail($sformatf(
             "only %0d scrub passes ended in %0d cycles", seen_new.size(), 4 * ER_SCRUB_LIMIT));
  for (int i = 1; i < seen_new.size(); i++) begin
    $display("full_scrub_pass: pass took %0d to %0d cycles", seen_old[i] - seen_new[i-1],
             seen_new[i] - seen_old[i-1]);
    if (seen_new[i] - seen_old[i-1] > worst) worst = seen_new[i] - seen_old[i-1];
  end
  measure_count("full_scrub_pass", worst, "cycles", ER_PASS_LIMIT,
                seen_new.size() >= 2 && worst <= ER_PASS_LIMIT);
  er_finish("full_scrub_pass", 1'b0);
endtask

// ============================================================================
// Measurement: time between two scrub reads of one word
// ============================================================================

localparam int ER_WORD_RESEED = 400;
localparam int ER_WORD_LEAD = 3_000;
localparam int ER_WORD_ACTION = POSITIONS - 1;

bit er_word_stop;

// Random headers on any profile. No pair is bound, so every lookup misses
// and no lookup reads an action word. For an array word, headers whose key
// selects the word in either half are passed over, because a lookup reads
// the word its key selects in every row.
task automatic er_word_lookups(bit array_word);
  while (!er_word_stop) begin
    int       prof = $urandom_range(PROFILES - 1, 0);
    lk_beat_t d;
    key_t     key;
    bit       reads;
    while (lk.outstanding() > 16 && !er_word_stop) @(posedge clk);
    do begin
      d = hdr_pack(hdr_random());
      key = acl_model::build_key(d, model.prof_ctrl(prof),
                                 model.range_hits(d, model.cfg_at(model.gver_now)));
      reads = key[STRIDE*(STAGES-1)+:STRIDE] == STRIDE'(WORDS - 1) ||
          key[192+STRIDE*(STAGES-1)+:STRIDE] == STRIDE'(WORDS - 1);
    end while (array_word && reads);
    env_lk_send(d, lk_user(prof, $urandom_range(1518, 60)));
  end
endtask

// waits for irq to rise and returns its cycle, or -1 after limit cycles
task automatic er_wait_irq(longint limit, output longint seen);
  longint start = sys.cycle;
  seen = -1;
  while (sys.cycle - start < limit) begin
    @(posedge clk);
    if (sys.irq === 1'b1) begin
      seen = sys.cycle;
      return;
    end
  end
endtask

// Every register keeps its reset value except IRQ_ENABLE, which enables SEC
// alone, so that irq rises at most two cycles after the scrub read that
// counts an error. A single-bit error in the last action position (or the
// last array word address of the last row and stage) is counted by the
// first pass on an idle port. A second one goes into the word 400 cycles
// later, and lookups at the line rate start 3,000 cycles before the next
// pass is due, so the second read comes as late in its pass as the load
// makes it. Both reads are timed by the rise of irq, so the time between
// them is exact to the cycle in which each count is raised.
task automatic er_word_interval(bit array_word);
  string               name = array_word ? "scrub_array_interval" : "scrub_word_interval";
  string               word;
  bit           [ 2:0] table_id;
  bit           [23:0] addr;
  int                  bits                                                               [2];
  bit           [31:0] ivl;
  bit           [31:0] data;
  longint              init_end;
  longint              first_read;
  longint              second_read;
  longint              load_start;
  longint              accepted_from;
  longint              interval;
  acl_err_event        e;

  if (array_word) begin
    table_id = ET_ARRAY;
    addr = er_array_addr(ROWS - 1, STAGES - 1, WORDS - 1);
    bits = '{2, 5};
    word = $sformatf("array word %06h", addr);
  end else begin
    table_id = ET_ACTION;
    addr = 24'(ER_WORD_ACTION);
    bits = '{5, 40};
    word = $sformatf("action position %0d", ER_WORD_ACTION);
  end

  er_begin(0);
  init_end = env.logic_out_of_reset + env.init_cycles;
  reg_wr(REG_IRQ_ENABLE, 32'(1 << IRQ_SEC));
  er_read(REG_SCRUB_IVL, ivl);
  $display("%s: SCRUB_IVL %0d, initialization ended at cycle %0d", name, ivl, init_end);

  // first error, read by the first pass on an idle port
  er_inject({"first single-bit error in ", word}, table_id, addr, bits[0], bits[0], 1, e);
  er_wait_irq(longint'(ivl) + 20_000, first_read);
  checks++;
  if (first_read < 0) begin
    env_fail($sformatf("the first pass counted no error in %s", word));
    return;
  end
  $display("%s: first read counted at cycle %0d, %0d cycles after the pass was due", name,
           first_read, first_read - (init_end + longint'(ivl)));
  expect_range("first read of the word, cycles after initialization", first_read - init_end,
               longint'(ivl), longint'(ivl) + 4_112);
  er_check_counts("first scrub read");

  // second error, before the next pass
  env_idle(int'(first_read + ER_WORD_RESEED - sys.cycle));
  er_inject({"second single-bit error in ", word}, table_id, addr, bits[1], bits[1], 1, e);
  $display("%s: second error injected %0d cycles after the first read", name, e.from - first_read);
  checks++;
  if (sys.irq === 1'b1) env_fail("irq still high after the first error was cleared");

  // lookups at the line rate from 3,000 cycles before the next pass
  load_start = init_end + 2 * longint'(ivl) - ER_WORD_LEAD;
  er_wait_irq(load_start - sys.cycle, second_read);
  checks++;
  if (second_read >= 0) begin
    env_fail($sformatf("the word was read again at cycle %0d, before the next pass", second_read));
    return;
  end
  env_set_line_rate();
  er_word_stop  = 1'b0;
  accepted_from = lk.count_accepted;
  fork
    er_word_lookups(array_word);
    begin
      er_wait_irq(first_read + ER_SCRUB_LIMIT + 40_000 - sys.cycle, second_read);
      er_word_stop = 1'b1;
    end
  join
  checks++;
  if (second_read < 0) begin
    env_fail($sformatf("the next pass counted no error in %s", word));
    env_drain();
    return;
  end
  $display("%s: second read counted at cycle %0d, %0d lookups accepted in %0d cycles of load",
           name, second_read, lk.count_accepted - accepted_from, second_read - load_start);
  env_drain();
  er_check_counts("second scrub read");

  interval = second_read - first_read;
  measure_count(name, interval, "cycles", ER_SCRUB_LIMIT, interval <= ER_SCRUB_LIMIT);
  er_read(REG_STAT_BUBBLES, data);
  $display("%s: %0d forced bubbles", name, data);
  er_read(REG_SCRUB_PASSES, data);
  $display("%s: %0d scrub passes", name, data);
endtask

// ============================================================================
// Single-bit report merged with a double-bit one
// ============================================================================

// The row bound or a free bitmap word of row 0 takes a single-bit error
// (bit 0), and 0 to 40 cycles later a double-bit error (bits 0 and 1). The
// row bounds and free bitmaps are checked every cycle, so the first error is
// reported and written back at once, and the second report merges into the
// entry made for the first. Both must be counted and logged, the word must
// be rebuilt before the command that follows is placed, and no checker may
// fire. A third, single-bit error in the word is then counted once, which
// shows that the word was whole again.
task automatic er_hold_upgrade(int delay_max);
  er_begin();
  er_rid_next = 0;
  er_profile(ER_PROF_A, 0);
  er_fill(ER_PROF_A, 9);

  env_set_lk_rate(50);
  fork
    er_lookups();
    begin
      for (int delay = 0; delay <= delay_max; delay++) begin
        bit [23:0] addr = (delay % 2 == 0) ? er_bounds_addr(0) : er_bitmap_addr(0, 0);
        string word = (delay % 2 == 0) ? "row bound of row 0" : "free bitmap word of row 0";
        string what = $sformatf("%s, %0d cycles", word, delay);
        bit insert = ((delay / 2) % 2 == 0);
        acl_err_event first;
        acl_err_event second;
        acl_err_event e;
        acl_rule victim;
        longint gap;

        // one setting of the bits serves both injections, so GO alone is timed
        er_inject_prep(addr, 0, 1);
        er_inject_go({what, ": single-bit error"}, ET_PRIO, addr, 0, 0, 1, first);
        env_idle(delay);
        er_inject_go({what, ": double-bit error"}, ET_PRIO, addr, 0, 1, 2, second);
        gap = second.from - first.by;
        $display("pend_hold_upgrade: %s, second GO written %0d cycles after the first was done",
                 word, gap);
        er_wait_counts(what, ER_REPAIR_WAIT);

        // placement waits for the rebuild of the word
        if (model.rule_count(ER_PROF_A) <= 1) insert = 1'b1;
        if (model.rule_count(ER_PROF_A) >= model.position_count(ER_PROF_A) - 1) insert = 1'b0;
        if (insert)
          rv_command({what, ": INSERT"}, er_insert_cmd(
                     rnd_free_rid(), ER_PROF_A, $urandom_range(60000, 1000), $urandom()), ST_OK);
        else begin
          victim = rnd_some_rule(ER_PROF_A);
          rv_command({what, ": DELETE"}, rnd_simple_cmd(OP_DELETE, victim.rid), ST_OK);
        end
        env_idle(400);
        er_check_counts(what);

        // the rebuilt word takes a new error as a whole word does
        er_inject_prep(addr, 2, 2);
        er_inject_go({what, ": single-bit error after the rebuild"}, ET_PRIO, addr, 2, 2, 1, e);
        er_wait_counts({what, ", after the rebuild"}, ER_REPAIR_WAIT);
        env_idle(300);
        er_check_counts({what, ", after the rebuild"});
      end
      er_stop = 1'b1;
    end
  join
  env_drain();
  er_expect_idle_repair("pend_hold_upgrade");
  er_readback();
  rnd_report_status("pend_hold_upgrade");
  er_finish("pend_hold_upgrade");
endtask

// ============================================================================
// Random error stress
// ============================================================================

localparam int ER_STRESS_IVL = 2000;
localparam int ER_STRESS_BATCH = 6;
localparam int ER_STAGE_ZERO_FIRST = 26;
localparam int ER_STAGE_ZERO_LAST = 39;

// one random code word bit, data or check
function automatic int er_random_bit(bit [2:0] table_id, bit [23:0] addr, int avoid = -1);
  int d = acl_err_model::data_width(table_id, addr);
  int last = d + acl_err_model::hamming_width(d);
  int b;
  do b = $urandom_range(last, 0); while (b == avoid);
  return b;
endfunction

// waits for every double-bit error of a batch to be flagged and repaired,
// then checks the batch's counts and log entries
task automatic er_stress_settle(string what, ref acl_err_event batch[$]);
  foreach (batch[i]) begin
    if (batch[i].flips != 2 || batch[i].reach == ER_READ_NONE) continue;
    er_wait_flag(batch[i]);
    er_wait_clean(batch[i]);
  end
  er_wait_counts(what, ER_REPAIR_WAIT + 4 * ER_STRESS_IVL);
  env_idle(500);
  er_check_counts(what);
  batch.delete();
endtask

// Single and double flips at random times into random tables under
// line-rate lookups and updates. Profile A on pair 0 takes the errors and no
// command, so its words change only by injection, write-back and repair.
// Profile B on pair 1 takes the updates. Shadow records and configuration
// registers get single flips only, because a lost record or a damaged
// register waits for software.
task automatic er_stress(int events);
  acl_rule      rules         [$];
  int           rule_pos      [int];
  bit           busy          [string];
  acl_err_event batch         [$];
  int           counter_rids  [$];
  int           map_rebuilt   [$];
  int           per_table     [8];
  int           singles = 0;
  int           doubles = 0;
  int           tries = 0;
  int           checks_before;

  er_begin(ER_STRESS_IVL);
  er_profile(ER_PROF_A, 0);
  er_profile(ER_PROF_B, 1);
  er_fill(ER_PROF_A, 24);
  er_fill(ER_PROF_B, 20);
  model.rules_of(ER_PROF_A, rules);
  foreach (rules[i]) begin
    int pos;
    er_pos_of(rules[i].rid, pos);
    rule_pos[rules[i].rid] = pos;
  end
  er_read_pct   = 40;
  checks_before = checks;

  env_set_line_rate();
  fork
    er_lookups();
    er_updates(ER_PROF_B, UPDATE_PERIOD, 80);
    begin
      int n = 0;
      while (n < events && tries < 20 * events) begin
        acl_rule             r = rules[rnd_pick(rules.size())];
        int                  pos = rule_pos[r.rid];
        int                  row = pos / SLOTS;
        int                  kind = $urandom_range(9, 0);
        bit                  two = $urandom_range(99, 0) < 35;
        bit           [ 2:0] table_id;
        bit           [23:0] addr;
        int                  stage = 0;
        int                  word = 0;
        int                  bit0;
        int                  bit1;
        string               key;
        acl_err_event        e;

        tries++;
        case (kind)
          0, 1: begin
            table_id = ET_ARRAY;
            if ($urandom_range(1, 0) == 0) begin
              stage = $urandom_range(ER_STAGE_ZERO_LAST, ER_STAGE_ZERO_FIRST);
              word  = 0;
            end else begin
              stage = $urandom_range(7, 0);
              word  = er_nibble(r, stage);
            end
            addr = er_array_addr(row, stage, word);
          end
          2: begin
            table_id = ET_VALID;
            addr = er_valid_addr(row, pos % SLOTS);
          end
          3: begin
            table_id = ET_ACTION;
            addr = 24'(pos);
          end
          4: begin
            table_id = ET_SHADOW;
            addr = er_shadow_addr(
                row,
                pos % SLOTS,
                ($urandom_range(
                    ER_KEY_WORDS, 0
                ) == ER_KEY_WORDS) ? 7 : $urandom_range(
                    ER_KEY_WORDS - 1, 0)
            );
            two = 1'b0;
          end
          5: begin
            table_id = ET_RIDMAP;
            addr = 24'(($urandom_range(3, 0) == 0) ? rnd_free_rid() : int'(r.rid));
          end
          6: begin
            table_id = ET_PRIO;
            case ($urandom_range(
                2, 0
            ))
              0: addr = 24'(pos);
              1: addr = er_bounds_addr(row);
              default: addr = er_bitmap_addr(row, pos % SLOTS);
            endcase
          end
          7: begin
            table_id = ET_COUNTER;
            addr = {11'd0, 1'($urandom_range(1, 0)), 12'(r.rid)};
          end
          default: begin
            table_id = ET_CONFIG;
            addr = {
              8'd0,
              ($urandom_range(
                  1, 0
              ) == 0) ? reg_range(
                  $urandom_range(RANGES - 1, 0)
              ) : reg_prof(
                  ER_PROF_A, REG_PROF_CTRL
              )
            };
            two = 1'b0;
          end
        endcase
        key = $sformatf("%0d:%06h", table_id, addr);
        if (busy.exists(key)) continue;
        busy[key] = 1'b1;

        bit0 = er_random_bit(table_id, addr);
        bit1 = two ? er_random_bit(table_id, addr, bit0) : bit0;
        env_idle($urandom_range(400, 20));
        if (table_id == ET_COUNTER) er_counter_quiet(r.rid);
        er_inject($sformatf("stress %0d", n), table_id, addr, bit0, bit1, two ? 2 : 1, e);
        er_quiet_rid = -1;
        $display(
            "err_random_stress: injection %0d at %0d, table %0d addr %06h bits %0d/%0d%s, rule %0d",
            n, e.from, table_id, addr, bit0, bit1, two ? " double" : "", r.rid);
        if (two && table_id == ET_RIDMAP && addr == 24'(r.rid)) map_rebuilt.push_back(r.rid);
        if (two) begin
          case (table_id)
            ET_ARRAY: begin
              er.reach_word(e, row, stage, word);
              if (word != 0) er_targets.push_back(r);
            end
            ET_VALID: er.reach_row(e, row);
            ET_ACTION: begin
              er.reach_winner(e, row, r.rid);
              er_targets.push_back(r);
            end
            default:  ;
          endcase
        end
        if (table_id == ET_COUNTER) counter_rids.push_back(r.rid);
        batch.push_back(e);
        per_table[table_id]++;
        if (two) doubles++;
        else singles++;
        n++;

        if (n % ER_STRESS_BATCH == 0 || n == events) begin
          er_stress_settle($sformatf("injections %0d to %0d", n - batch.size(), n - 1), batch);
          busy.delete();

          // A rebuilt map entry holds the position of the rule's record, so
          // the rule reads back once the rebuild limit has passed.
          if (map_rebuilt.size() > 0) env_idle(ER_RBD_LIMIT);
          foreach (map_rebuilt[i])
          rv_command($sformatf("READ of rule %0d after its map entry was rebuilt", map_rebuilt[i]),
                     rnd_simple_cmd(OP_READ, map_rebuilt[i]), ST_OK);
          map_rebuilt.delete();
        end
      end
      checks++;
      if (n < events)
        env_fail($sformatf("only %0d of %0d injections found a free word", n, events));
      er_stop = 1'b1;
    end
  join
  env_drain();
  er_expect_idle_repair("err_random_stress");
  er_readback();
  foreach (counter_rids[i]) ct_snapshot_check(counter_rids[i], 1'b0);
  er_finish("err_random_stress");
  $display("err_random_stress: %0d injections, %0d single and %0d double", singles + doubles,
           singles, doubles);
  for (int t = 0; t < 8; t++) $display("err_random_stress: table %0d took %0d", t, per_table[t]);
  $display(
      "err_random_stress: %0d register and count checks, %0d results and %0d completions checked",
      checks - checks_before, sb.results_checked, sb.completions_checked);
endtask

// ============================================================================
// Shadow-side words corrected by the scrubber
// ============================================================================

// Profile A takes no command and no update runs while the errors wait, so
// only the scrubber's walk reads the rule ID map, the records and the
// priority index. Each word takes a second single-bit error after the first
// was counted, so a wrong write-back shows in the counts or in the commands
// that follow.
task automatic er_scrub_shadow();
  acl_rule             all       [$];
  acl_rule             target    [4];
  int                  pos       [4];
  int                  picked    [$];
  int                  map_check;
  int                  key_word;
  acl_err_event        e;
  string               what      [4];
  bit           [ 2:0] tables    [4];
  bit           [23:0] addrs     [4];
  int                  bits      [4] [2];

  er_begin(ER_STRESS_IVL);
  er_profile(ER_PROF_A, 0);
  er_profile(ER_PROF_B, 1);
  er_fill(ER_PROF_A, 20);
  er_fill(ER_PROF_B, 16);
  model.rules_of(ER_PROF_A, all);
  while (picked.size() < 4) begin
    int i = rnd_pick(all.size());
    bit seen = 1'b0;
    foreach (picked[k]) if (picked[k] == i) seen = 1'b1;
    if (!seen) picked.push_back(i);
  end
  foreach (target[n]) begin
    target[n] = all[picked[n]];
    er_pos_of(target[n].rid, pos[n]);
  end
  map_check = acl_err_model::data_width(ET_RIDMAP);
  key_word  = $urandom_range(ER_KEY_WORDS - 1, 0);

  // a data bit and a check bit of two map entries, a meta and a key word
  what[0]   = $sformatf("rule ID map entry of rule %0d", target[0].rid);
  tables[0] = ET_RIDMAP;
  addrs[0]  = 24'(target[0].rid);
  bits[0]   = '{2, 6};
  what[1]   = $sformatf("rule ID map entry of rule %0d, check bits", target[1].rid);
  tables[1] = ET_RIDMAP;
  addrs[1]  = 24'(target[1].rid);
  bits[1]   = '{map_check + 1, map_check + 3};
  what[2]   = $sformatf("meta record of rule %0d", target[2].rid);
  tables[2] = ET_SHADOW;
  addrs[2]  = er_shadow_addr(pos[2] / SLOTS, pos[2] % SLOTS);
  bits[2]   = '{10, 80};
  what[3]   = $sformatf("key word %0d of rule %0d", key_word, target[3].rid);
  tables[3] = ET_SHADOW;
  addrs[3]  = er_shadow_addr(pos[3] / SLOTS, pos[3] % SLOTS, key_word);
  bits[3]   = '{7, 70};
  foreach (what[n])
    $display("err_scrub_shadow: %s at address %06h, position %0d", what[n], addrs[n], pos[n]);

  env_set_line_rate();
  fork
    er_lookups();
    begin
      for (int round = 0; round < 2; round++) begin
        foreach (what[n]) begin
          er_inject($sformatf("%s, single-bit error %0d", what[n], round), tables[n], addrs[n],
                    bits[n][round], bits[n][round], 1, e);
        end
        er_inject($sformatf("priority entry of position %0d, single-bit error %0d", pos[2], round),
                  ET_PRIO, 24'(pos[2]), 3 + 9 * round, 3 + 9 * round, 1, e);
        er_wait_counts($sformatf("scrubbed errors, round %0d", round), ER_REPAIR_WAIT);
        env_idle(500);
        er_check_counts($sformatf("scrubbed errors, round %0d", round));
      end

      // the corrected words answer commands and placement
      foreach (target[n]) begin
        rv_command($sformatf("READ of rule %0d", target[n].rid), rnd_simple_cmd(
                   OP_READ, target[n].rid), ST_OK);
      end
      er_neighbours(target[2], 4);
      er_stop = 1'b1;
    end
  join
  env_drain();
  er_expect_idle_repair("err_scrub_shadow");
  er_readback();
  rnd_report_status("err_scrub_shadow");
endtask

// ============================================================================
// Two damaged priority entries of one row
// ============================================================================

// A double-bit error in one index entry and a single-bit error in another
// entry of the same row, the second injected at a growing delay after the
// first, while updates on profile B load the index rows. Both must be
// counted and logged, so neither the rebuild of the first nor the load that
// finds it may correct the second without a report.
task automatic er_prio_pair(int rounds);
  acl_rule all[$];

  er_begin();
  er_profile(ER_PROF_A, 0);
  er_profile(ER_PROF_B, 1);
  er_fill(ER_PROF_A, 20);
  er_fill(ER_PROF_B, 16);
  model.rules_of(ER_PROF_A, all);

  env_set_line_rate();
  fork
    er_lookups();
    er_updates(ER_PROF_B, UPDATE_PERIOD, 80);
    begin
      for (int n = 0; n < rounds; n++) begin
        acl_rule      first;
        acl_rule      second;
        int           first_pos;
        int           second_pos;
        int           delay = n * 60;
        acl_err_event e;

        // two rules of profile A in one row
        do begin
          first  = all[rnd_pick(all.size())];
          second = all[rnd_pick(all.size())];
          er_pos_of(first.rid, first_pos);
          er_pos_of(second.rid, second_pos);
        end while (first.rid == second.rid || first_pos / SLOTS != second_pos / SLOTS);

        er_inject($sformatf("round %0d: double-bit error in priority entry %0d", n, first_pos),
                  ET_PRIO, 24'(first_pos), 1, 10, 2, e);
        env_idle(delay);
        er_inject($sformatf("round %0d: single-bit error in priority entry %0d", n, second_pos),
                  ET_PRIO, 24'(second_pos), 4, 4, 1, e);
        er_wait_counts($sformatf("round %0d", n), ER_REPAIR_WAIT);
        env_idle(500);
        er_check_counts(
            $sformatf(
            "round %0d, entries %0d and %0d %0d cycles apart", n, first_pos, second_pos, delay));
      end
      er_neighbours(all[rnd_pick(all.size())], 4);
      er_stop = 1'b1;
    end
  join
  env_drain();
  er_expect_idle_repair("err_inject_prio_pair");
  er_readback();
  rnd_report_status("err_inject_prio_pair");
endtask

// ============================================================================
// Dispatcher
// ============================================================================

task automatic error_test(input string name, output bit known);
  known = 1'b1;
  case (name)
    "err_inject_array":      er_table(ET_ARRAY);
    "err_inject_valid":      er_table(ET_VALID);
    "err_inject_action":     er_table(ET_ACTION);
    "err_inject_shadow":     er_table(ET_SHADOW);
    "err_inject_ridmap":     er_table(ET_RIDMAP);
    "err_inject_prio":       er_table(ET_PRIO);
    "err_inject_bounds":     er_table(ET_PRIO, 1);
    "err_inject_bitmap":     er_table(ET_PRIO, 2);
    "err_inject_shadow_key": er_table(ET_SHADOW, 1);
    "err_inject_counter":    er_table(ET_COUNTER);
    "every_lookup_upset":    er_every_lookup();
    "rebuild_mid_insert":    er_mid_insert(8);
    "second_rebuild_flag":   er_second_rebuild();
    "ded_move_chain":        er_move_rounds("ded_move_chain", 1'b0, 8, 6, 1000);
    "ded_restoration":       er_move_rounds("ded_restoration", 1'b1, 6, 8, 1100);
    "lost_record_rewrite":   er_lost_then_rewrite();
    "shadow_ded_rebuild":    er_shadow_in_rebuild();
    "rebuild_updates":       er_rebuild_updates(8);
    "ded_two_rows":          er_two_rows();
    "lost_binding_repair":   er_lost_binding();
    "err_inject_config":     er_config(0);
    "err_inject_staging":    er_config(1);
    "err_inject_binding":    er_config(2);
    "full_scrub_pass":       er_scrub_pass();
    "err_random_stress":     er_stress(30);
    "err_scrub_shadow":      er_scrub_shadow();
    "err_inject_prio_pair":  er_prio_pair(8);
    "pending_table_fill":    er_pending_fill();
    "shadow_queue_fill":     er_shadow_queue_fill();
    "late_ded_placement":    er_late_placement(36);
    "ridmap_sec_writeback":  er_ridmap_writeback(12);
    "log_overflow":          er_log_overflow(20);
    "scrub_word_interval":   er_word_interval(1'b0);
    "scrub_array_interval":  er_word_interval(1'b1);
    "pend_hold_upgrade":     er_hold_upgrade(40);
    "inj_race_delete":       race_test(name);
    "inj_race_modify":       race_test(name);
    "inj_race_map":          race_test(name);
    default:                 known = 1'b0;
  endcase
endtask

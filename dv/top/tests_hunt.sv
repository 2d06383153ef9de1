// ============================================================================
// tests_hunt.sv: tests where several mechanisms meet
// ============================================================================

// ============================================================================
// Common steps
// ============================================================================

localparam longint HN_STAT_MAX = 64'h0000_FFFF;

// The old error model may still hold events of the table before a reset,
// so every reset starts a new one.
task automatic hn_new_err_model();
  er = new(model);
  sb.err_model = er;
  er_drop_base = 0;
  er_targets.delete();
  er_kept.delete();
  er_profiles.delete();
  rnd_profiles.delete();
endtask

// lookups aimed at the rules of the profiles, until hn_stop
bit hn_stop;
bit hn_read_ok;

// registers that a reset clears, read back against the model
bit [15:0] hn_reset_map[$] = '{
    REG_CTRL,
    REG_STATUS,
    REG_IRQ_RAW,
    REG_IRQ_ENABLE,
    REG_IRQ_PENDING,
    REG_LOG_STATUS,
    REG_LOG_HEAD0,
    REG_LOG_HEAD1,
    REG_INJ_CTRL,
    REG_INJ_ADDR,
    REG_INJ_BITS,
    REG_SCRUB_IVL,
    REG_STAT_CMDS,
    REG_STAT_REFUSED,
    REG_STAT_REBUILDS,
    REG_STAT_RBD_MAX,
    REG_STAT_LOOKUPS,
    REG_STAT_RESTORE,
    REG_SNAP_CTRL,
    REG_SNAP_STATUS,
    REG_SNAP_PKT_LO,
    REG_SNAP_PKT_HI,
    REG_SNAP_BYTE_LO,
    REG_SNAP_BYTE_HI
};


task automatic hn_lookups(int aim_pct);
  while (!hn_stop) begin
    acl_rule  r = null;
    int       prof;
    lk_beat_t d;
    while (lk.outstanding() > 16 && !hn_stop) @(posedge clk);
    if (hn_stop) break;
    prof = (er_profiles.size() > 0) ? er_profiles[rnd_pick(er_profiles.size())] : 1;
    if ($urandom_range(99, 0) < aim_pct) r = rnd_some_rule(prof);
    if (r != null) d = rnd_beat_for(r, model.prof_ctrl(prof), $urandom_range(99, 0) < 5);
    else d = hdr_pack(hdr_random());
    void'(lk.send(d, lk_user(prof, $urandom_range(1518, 60))));
  end
endtask

// ============================================================================
// Reset in the middle of each mechanism
// ============================================================================

typedef enum int {
  HN_REBUILD,
  HN_MOVES,
  HN_INJECT,
  HN_SNAPSHOT,
  HN_LOST_WAIT,
  HN_MECHANISMS
} hn_mech_e;

function automatic string hn_mech_name(int kind);
  case (kind)
    HN_REBUILD:   return "rebuild";
    HN_MOVES:     return "move chain";
    HN_INJECT:    return "injection";
    HN_SNAPSHOT:  return "clearing snapshot";
    HN_LOST_WAIT: return "rebuild waiting on a lost record";
    default:      return "none";
  endcase
endfunction

// A counting rule that every aimed lookup of the snapshot case hits
function automatic cmd_beats_t hn_count_cmd(int rid, int prof, int prio, bit [31:0] sip);
  bit [383:0] value = '0;
  bit [383:0] mask = '0;
  bit [ 63:0] act = {32'hC047_0000 | 32'(rid), 32'h0000_0011};
  value[K4_SIP_LSB+:32] = sip;
  mask[K4_SIP_LSB+:32]  = '1;
  return rnd_rule_cmd(OP_INSERT, rid, prof, 1'b0, 16'(prio), act, value, mask);
endfunction

function automatic acl_lk_item hn_count_look(int prof, bit [31:0] sip);
  hdr_t h = hdr_random();
  h.sip[31:0] = sip;
  return lk.send(hdr_pack(h), lk_user(prof, $urandom_range(1518, 60)));
endfunction

// Applies the reset and makes the first accesses: a register read and a
// register write in the first cycles out of reset, and a lookup and a
// command queued during initialization, so both are taken in the first
// cycle that their stream opens.
task automatic hn_reset(string what, int old_rid);
  bit [31:0] data;
  bit [1:0] resp;
  bit ok;
  acl_axil_write w;
  acl_lk_item early;
  acl_cmd_item early_cmd;
  bit [31:0] range_value = {16'($urandom_range(9000, 5000)), 16'($urandom_range(4000, 0))};

  rnd_inflight.delete();
  env.apply_reset(2 + $urandom_range(12, 0));

  axil.max_delay = 0;
  axil.read(REG_STATUS, data, resp, ok);
  expect_eq({what, ": STATUS read in the first cycle out of reset answered"}, longint'(ok), 1);
  expect_eq({what, ": STATUS.INIT_DONE in the first cycle"}, longint'(data[STATUS_INIT_DONE]), 0);
  expect_eq({what, ": STATUS.REPAIR in the first cycle"}, longint'(data[STATUS_REPAIR]), 0);
  expect_eq({what, ": STATUS.LOG_NONEMPTY in the first cycle"}, longint'(data[STATUS_LOG_NONEMPTY]),
            0);
  axil.write(reg_range(7), range_value, 4'hF, w);
  axil.max_delay = 2;
  expect_eq({what, ": RANGE write during initialization answered"}, longint'(w.done), 1);
  expect_eq({what, ": irq right after reset"}, longint'(sys.irq), 0);

  early = lk.send(hdr_pack(hdr_random()), lk_user(ER_PROF_A, 64));
  env_cmd_start(rnd_simple_cmd(OP_READ, old_rid), early_cmd);
  env.wait_init();
  env_cmd_done(early_cmd);
  if (early_cmd.cpl_seen)
    expect_eq({what, ": READ of a rule from before the reset"},
              longint'(early_cmd.cpl_beats[0][CPL_STATUS_LSB+:8]), longint'(ST_RID_UNKNOWN));
  env_drain();
  checks++;
  if (!early.done || early.accept < 0)
    env_fail({what, ": the lookup queued during initialization got no result"});
  else if (early.accept > env.logic_out_of_reset + env.init_cycles + 2)
    env_fail($sformatf(
             "%s: lookup queued during initialization taken at cycle %0d, the input opened at %0d",
             what,
             early.accept,
             env.logic_out_of_reset + env.init_cycles
             ));
endtask

// Every register that the reset clears reads its reset value, and nothing
// from before the reset is counted, logged or pending.
task automatic hn_reset_values(string what);
  bit [31:0] data;
  for (int t = 0; t < 8; t++) begin
    er_read(reg_err_sec(t), data);
    expect_eq($sformatf("%s: ERR[%0d].SEC after reset", what, t), longint'(data), 0);
    er_read(reg_err_ded(t), data);
    expect_eq($sformatf("%s: ERR[%0d].DED after reset", what, t), longint'(data), 0);
  end
  er_read(REG_LOG_STATUS, data);
  expect_eq({what, ": LOG_STATUS after reset"}, longint'(data), 0);
  // the READ of a rule from before the reset was refused
  er_read(REG_IRQ_RAW, data);
  expect_eq({what, ": IRQ_RAW after reset"}, longint'(data), longint'(1 << IRQ_CMD_REFUSED));
  er_read(REG_INJ_CTRL, data);
  expect_eq({what, ": INJ_CTRL after reset"}, longint'(data), 0);
  er_read(REG_SNAP_CTRL, data);
  expect_eq({what, ": SNAP_CTRL after reset"}, longint'(data), 0);
  er_read(REG_SNAP_STATUS, data);
  expect_eq({what, ": SNAP_STATUS after reset"}, longint'(data), 0);
  er_read(REG_STAT_REBUILDS, data);
  expect_eq({what, ": STAT_REBUILDS after reset"}, longint'(data), 0);
  er_read(REG_STAT_RBD_MAX, data);
  expect_eq({what, ": STAT_RBD_MAX after reset"}, longint'(data), 0);
  er_read(REG_STATUS, data);
  expect_eq({what, ": STATUS.REPAIR after reset"}, longint'(data[STATUS_REPAIR]), 0);
  expect_eq({what, ": STATUS.LOG_NONEMPTY after reset"}, longint'(data[STATUS_LOG_NONEMPTY]), 0);

  // the same registers and the rest of the map against the model
  foreach (hn_reset_map[i]) reg_rd(hn_reset_map[i], data);
  for (int i = 0; i < RANGES; i++) reg_rd(reg_range(i), data);
  for (int q = 0; q < PAIRS; q++) reg_rd(reg_bind(q), data);
  for (int p = 0; p < 4; p++) begin
    reg_rd(reg_prof(p, REG_PROF_CTRL), data);
    reg_rd(reg_prof(p, REG_PROF_MISS_LO), data);
    reg_rd(reg_prof(p, REG_PROF_FAIL_HI), data);
  end
endtask


// After the reset every mechanism must work again: counting and logging of
// a single-bit error, flag and rebuild of a double-bit one, a move chain,
// and a snapshot that counts from zero.
task automatic hn_after_reset(string what, int round);
  acl_rule             all                                    [$];
  acl_err_event        e;
  int                  pos;
  int                  row;
  int                  count_rid = 3000 + round;
  bit           [31:0] count_sip = 32'hC0DE_0000 | 32'(round);
  int                  hits = 40 + $urandom_range(40, 0);

  hn_new_err_model();
  reg_wr(REG_IRQ_ENABLE, 32'h3F);
  reg_wr(REG_SCRUB_IVL, ER_SCRUB_IVL);
  er_profile(ER_PROF_A, 0);
  er_profile(ER_PROF_B, 1);
  er_fill(ER_PROF_A, 16);
  er_fill(ER_PROF_B, 8);
  model.rules_of(ER_PROF_A, all);
  er_pos_of(all[0].rid, pos);
  row = pos / SLOTS;

  env_set_line_rate();
  hn_stop = 1'b0;
  fork
    hn_lookups(80);
    begin
      env_idle(200);
      er_inject({what, ": single-bit error after reset"}, ET_ARRAY, er_array_addr(
                row, ER_STAGE_ALL, 0), (pos + 3) % SLOTS, 0, 1, e);
      er_wait_counts({what, ": single-bit error after reset"}, 4000);
      env_idle(300);
      er_check_counts({what, ": single-bit error after reset"});
      er_inject({what, ": double-bit error after reset"}, ET_ARRAY, er_array_addr(
                row, ER_STAGE_ALL, 0), er_check_bit(0), er_check_bit(2), 2, e);
      er.reach_word(e, row, ER_STAGE_ALL, 0);
      er_wait_flag(e);
      er_wait_clean(e);
      env_idle(300);
      er_check_counts({what, ": double-bit error after reset"});

      // an insert between two neighbours of a dense pair moves rules
      er_fill(ER_PROF_B, 40);
      rv_command({what, ": insert with moves after reset"}, er_insert_cmd(
                 2000 + round, ER_PROF_B, 60000 - 20 * (50000 / 40) - 3, $urandom()), ST_OK);
      hn_stop = 1'b1;
    end
  join
  env_drain();

  // counts restart from zero
  rv_command({what, ": counting rule after reset"}, hn_count_cmd(
             count_rid, ER_PROF_A, 65000, count_sip), ST_OK);
  for (int i = 0; i < hits; i++) void'(hn_count_look(ER_PROF_A, count_sip));
  env_drain();
  ct_snapshot_check(count_rid, 1'b1);
  er_expect_idle_repair(what);
  er_readback();
endtask

// The mechanism is started under line-rate lookups and the reset falls at
// a random point in it.
task automatic hn_reset_round(int round, int kind);
  string        what = $sformatf("round %0d, reset during a %s", round, hn_mech_name(kind));
  acl_rule      all                                                                         [$];
  acl_rule      victim;
  acl_err_event e;
  acl_cmd_item  item;
  int           pos;
  int           row;
  int           delay;
  int           old_rid;

  er_begin();
  reg_wr(REG_SCRUB_IVL, 2000);
  er_profile(ER_PROF_A, 0);
  er_profile(ER_PROF_B, 1);
  er_fill(ER_PROF_A, (kind == HN_MOVES) ? 2 * SLOTS - 4 : 20);
  er_fill(ER_PROF_B, 8);
  model.rules_of(ER_PROF_A, all);
  victim  = all[rnd_pick(all.size())];
  old_rid = victim.rid;
  er_pos_of(victim.rid, pos);
  row = pos / SLOTS;
  if (kind == HN_LOST_WAIT) model.inject_present[ET_SHADOW] = 1'b1;

  if (kind == HN_SNAPSHOT) begin
    rv_command({what, ": counting rule"}, hn_count_cmd(2999, ER_PROF_A, 65000, 32'hC0DE_FFFF),
               ST_OK);
    old_rid = 2999;
  end

  if (kind == HN_INJECT || kind == HN_SNAPSHOT) env_set_lk_rate(100);
  else env_set_line_rate();
  hn_stop = 1'b0;
  fork
    begin
      if (kind == HN_SNAPSHOT) begin
        while (!hn_stop) begin
          while (lk.outstanding() > 16 && !hn_stop) @(posedge clk);
          if (!hn_stop) void'(hn_count_look(ER_PROF_A, 32'hC0DE_FFFF));
        end
      end else hn_lookups(80);
    end
    begin
      env_idle(200 + $urandom_range(200, 0));
      case (kind)
        HN_REBUILD: begin
          er_inject({what, ": double-bit error"}, ET_ARRAY, er_array_addr(row, ER_STAGE_ALL, 0),
                    er_check_bit(1), er_check_bit(4), 2, e);
          er.reach_word(e, row, ER_STAGE_ALL, 0);
          delay = $urandom_range(120, 0);
        end
        HN_MOVES: begin
          // a priority between two rules in the middle of the dense pair
          env_cmd_start(
              er_insert_cmd(
              2998, ER_PROF_A, 60000 - (SLOTS - 2) * (50000 / (2 * SLOTS - 4)) - 7, $urandom()),
              item);
          while (item.first_beat < 0) @(posedge clk);
          delay = $urandom_range(300, 0);
        end
        HN_INJECT: begin
          acl_axil_write w;
          bit [2:0] table_id = 3'($urandom_range(2, 0));
          bit [23:0] addr = (table_id == ET_ARRAY) ? er_array_addr(
              row, ER_STAGE_ALL, 0
          ) : (table_id == ET_VALID) ? er_valid_addr(
              row, pos % SLOTS
          ) : 24'(pos);
          er_inject_prep(addr, 1, 2);
          axil.write(REG_INJ_CTRL, {1'b1, 26'd0, 1'($urandom_range(1, 0)), 1'b0, table_id}, 4'hF,
                     w);
          delay = $urandom_range(12, 0);
        end
        HN_SNAPSHOT: begin
          acl_axil_write w;
          axil.write(REG_SNAP_CTRL, {1'b1, 14'd0, 1'b1, 4'd0, 12'd2999}, 4'hF, w);
          delay = $urandom_range(16, 0);
        end
        default: begin
          acl_err_event lost;
          er_inject({what, ": lost record"}, ET_SHADOW, er_shadow_addr(row, pos % SLOTS), 0, 5, 2,
                    lost);
          env_idle(100);
          er_inject({what, ": rebuild that waits on the lost record"}, ET_ARRAY, er_array_addr(
                    row, ER_STAGE_ALL, 0), er_check_bit(0), er_check_bit(3), 2, e);
          er.reach_word(e, row, ER_STAGE_ALL, 0);
          er_wait_flag(e);
          delay = 300 + $urandom_range(600, 0);
        end
      endcase
      env_idle(delay);
      $display("reset_mid_op: %s, %0d cycles into it", what, delay);
      hn_stop = 1'b1;
      hn_reset(what, old_rid);
    end
  join
  model.inject_present[ET_SHADOW] = 1'b0;
  hn_reset_values(what);
  hn_after_reset(what, round);
endtask

task automatic hunt_reset_mid_op();
  int order[$];
  for (int k = 0; k < HN_MECHANISMS; k++) order.push_back(k);
  order.shuffle();
  foreach (order[i]) hn_reset_round(i, order[i]);
  er_finish("reset_mid_op", 1'b0);
endtask

// ============================================================================
// Saturating maxima and long stalls of both output streams
// ============================================================================

// Completions held for longer than STAT_UPD_MAX can count, lookups flowing
// meanwhile; a row left flagged by a lost record for longer than a 16-bit
// maximum can count; results held while commands run.
task automatic hunt_stall_saturation();
  acl_cmd_item         items          [$];
  acl_rule             all            [$];
  acl_rule             victim;
  acl_err_event        lost;
  acl_err_event        e;
  acl_err_event        sec;
  bit           [31:0] data;
  longint              longest = 0;
  longint              results_before;
  longint              release_at;
  longint              hold = 70_000;
  int                  pos;
  int                  row;
  int                  accepted = 0;

  er_begin();
  model.inject_present[ET_SHADOW] = 1'b1;
  er_profile(ER_PROF_A, 0);
  er_profile(ER_PROF_B, 1);
  er_fill(ER_PROF_A, 20);
  er_fill(ER_PROF_B, 12);
  er_read_pct = 0;

  // completions held: commands queue up behind the first
  env_set_lk_rate(15);
  cpl.ready.mode = RDY_NEVER;
  fork
    er_lookups();
    begin
      env_idle(100);
      results_before = rs.count;
      for (int i = 0; i < 4; i++) begin
        acl_cmd_item item;
        env_cmd_start(er_insert_cmd(1500 + i, ER_PROF_B, 100 + i, $urandom()), item);
        items.push_back(item);
      end
      env_idle(int'(hold));
      foreach (items[i]) if (items[i].first_beat >= 0) accepted++;
      $display("stall_saturation: %0d of 4 commands accepted while completions were held",
               accepted);
      checks++;
      if (rs.count - results_before < hold / 20)
        env_fail($sformatf(
                 "only %0d results while completions were held for %0d cycles",
                 rs.count - results_before,
                 hold
                 ));
      cpl.ready.mode = RDY_ALWAYS;
      foreach (items[i]) env_cmd_done(items[i]);
      foreach (items[i]) begin
        if (items[i].cpl_seen && items[i].cpl_first_valid - items[i].first_beat > longest)
          longest = items[i].cpl_first_valid - items[i].first_beat;
      end
      er_read(REG_STAT_UPD_MAX, data);
      $display("stall_saturation: STAT_UPD_MAX %0d, longest first beat to first valid %0d", data,
               longest);
      checks++;
      if (data > HN_STAT_MAX) env_fail($sformatf("STAT_UPD_MAX %0h is wider than 16 bits", data));
      if (longest - 2 >= HN_STAT_MAX)
        expect_eq("STAT_UPD_MAX saturated", longint'(data), HN_STAT_MAX);
      else if (longint'(data) < longest - 2)
        env_fail($sformatf("STAT_UPD_MAX %0d is below a completion time of %0d", data, longest));
      er_stop = 1'b1;
    end
  join
  env_drain();

  // A rebuild that meets the lost record of a valid rule ends at once and
  // leaves reason 5 on the row, so no rebuild is open during the hold, the
  // row stays flagged and STAT_RBD_MAX keeps the short rebuild time.
  model.rules_of(ER_PROF_A, all);
  victim = all[rnd_pick(all.size())];
  er_pos_of(victim.rid, pos);
  row = pos / SLOTS;
  er_stop = 1'b0;
  er_keep = 1'b1;
  fork
    er_lookups();
    begin
      env_idle(200);
      er_inject($sformatf("lost record of rule %0d", victim.rid), ET_SHADOW, er_shadow_addr(
                row, pos % SLOTS), 0, 5, 2, lost);
      env_idle(100);
      er_inject("rebuild meeting the lost record", ET_ARRAY, er_array_addr(row, ER_STAGE_ALL, 0),
                er_check_bit(0), er_check_bit(5), 2, e);
      er.reach_word(e, row, ER_STAGE_ALL, 0);
      er_wait_flag(e);
      env_idle(int'(hold));

      er_read(REG_STATUS, data);
      expect_eq("STATUS.REPAIR with only the lost-record reason set", longint'(data[STATUS_REPAIR]),
                0);
      er_read(REG_STAT_REBUILDS, data);
      expect_eq("STAT_REBUILDS after the rebuild that met the lost record", longint'(data), 1);
      er_read(REG_STAT_RBD_MAX, data);
      $display("stall_saturation: STAT_RBD_MAX %0d, row flagged for %0d cycles", data,
               sys.cycle - e.first_fail);
      expect_range("STAT_RBD_MAX of the rebuild that met the lost record", longint'(data), 1,
                   ER_RBD_LIMIT);

      release_at = sys.cycle;
      rv_command("DELETE of the lost rule", rnd_simple_cmd(OP_DELETE, victim.rid), ST_OK);
      er_wait_clean(e);
      er_expect_flagged("row flag held by the lost record", ER_PROF_A, e.first_fail + 64,
                        release_at);
      env_idle(500);
      er_check_counts("row flag held by a lost record");
      er_stop = 1'b1;
    end
  join
  env_drain();
  er_keep = 1'b0;
  er_kept.delete();

  // results held with the input at full rate while commands run and an
  // injection goes in: every update within its limit, every result in order
  env_set_lk_rate(100);
  rs.ready.mode = RDY_NEVER;
  er_stop = 1'b0;
  fork
    er_lookups();
    begin
      env_idle(600);
      checks++;
      if (env.rs_vif.tvalid !== 1'b1) env_fail("no result waiting while the result stream is held");
      er_inject("single-bit error while results are held", ET_ARRAY, er_array_addr(
                row, ER_STAGE_ALL, 0), (pos + 6) % SLOTS, 0, 1, sec);
      for (int i = 0; i < 16; i++) begin
        acl_cmd_item item;
        env_cmd_start((i % 2 == 0) ? er_insert_cmd(1600 + i, ER_PROF_B, 30000 + 7 * i, $urandom()
                      ) : rnd_simple_cmd(OP_DELETE, 1600 + i - 1), item);
        env_cmd_done(item);
        if (item.cpl_seen && item.cpl_first_valid - item.first_beat > longint'(UPDATE_LIMIT))
          env_fail($sformatf(
                   "command %0d took %0d cycles with the result stream held",
                   i,
                   item.cpl_first_valid - item.first_beat
                   ));
        checks++;
      end
      rs.ready.mode = RDY_LONG;
      er_wait_counts("single-bit error while results are held", 8000);
      env_idle(2000);
      rs.ready.mode = RDY_ALWAYS;
      env_idle(500);
      er_check_counts("single-bit error while results are held");
      er_stop = 1'b1;
    end
  join
  env_drain();
  model.inject_present[ET_SHADOW] = 1'b0;
  er_readback();
  er_finish("stall_saturation", 1'b0);
endtask

// ============================================================================
// Shadow single-bit errors met by moves, rebuilds and the scrubber
// ============================================================================

// Single-bit errors go into the shadow records of several slots of a row,
// then a rebuild reads the row, an insert moves rules through it and a full
// MODIFY rewrites one of its rules, with the scrubber running back to back.
// A write-back that lands after a newer write of its record would show in a
// READ, or in the lookups after a second rebuild that rebuilds the array
// from the records.
task automatic hn_shadow_round(int round);
  string                what = $sformatf("round %0d", round);
  acl_rule              all                                  [$];
  acl_rule              target;
  acl_err_event         e;
  acl_err_event         rbd                                  [2];
  int                   row = $urandom_range(1, 0);
  int                   rbd_row = $urandom_range(1, 0);
  int                   slots                                [$];
  int                   count = 4 + $urandom_range(6, 0);
  int                   offset = $urandom_range(80, 0);
  acl_cmd_item          insert_item;
  acl_cmd_item          modify_item;
  int                   prio;
  bit           [383:0] value;
  bit           [383:0] mask;
  int                   lost_answers = 0;

  for (int s = 0; s < SLOTS; s++) slots.push_back(s);
  slots.shuffle();
  for (int i = 0; i < count; i++) begin
    int word = ($urandom_range(2, 0) == 0) ? 7 : $urandom_range(ER_KEY_WORDS - 1, 0);
    int width = (word == 7) ? 99 : 64;
    er_inject(
        $sformatf(
        "%s: single-bit error in the record of row %0d slot %0d word %0d", what, row, slots[i], word
        ), ET_SHADOW, er_shadow_addr(row, slots[i], word), $urandom_range(width - 1, 0), 0, 1, e);
    er.may_vanish(e);
  end

  // the rebuild, the insert and the modify start close together
  model.rules_of(ER_PROF_A, all);
  target = all[rnd_pick(all.size())];
  prio   = int'(all[all.size()/2].prio) + 1;
  er_rule_key($urandom(), value, mask);
  fork
    begin
      er_inject($sformatf("%s: rebuild of row %0d", what, rbd_row), ET_ARRAY, er_array_addr(
                rbd_row, ER_STAGE_ALL, 0), er_check_bit(1), er_check_bit(5), 2, rbd[0]);
      er.reach_word(rbd[0], rbd_row, ER_STAGE_ALL, 0);
    end
    begin
      env_idle(offset);
      env_cmd_start(er_insert_cmd(er_rid_next++, ER_PROF_A, prio, $urandom()), insert_item);
      env_cmd_start(rnd_rule_cmd(
                    OP_MODIFY,
                    target.rid,
                    ER_PROF_A,
                    1'b0,
                    16'($urandom_range(
                        60000, 1000
                    )),
                    {
                      32'hD0D0_0000 | 32'(round), $urandom()
                    },
                    value,
                    mask
                    ), modify_item);
      env_cmd_done(insert_item, 6000);
      env_cmd_done(modify_item, 6000);
    end
  join
  er_wait_flag(rbd[0]);
  er_wait_clean(rbd[0]);

  // one delete keeps the fill steady
  model.rules_of(ER_PROF_A, all);
  rv_command_any(rnd_simple_cmd(OP_DELETE, all[rnd_pick(all.size())].rid), lost_answers);

  // every record as the model holds it
  env_idle(6000);
  er_check_counts({what, ": shadow single-bit errors"});
  hn_readback_live();

  // the array of both rows rebuilt from the records
  for (int r = 0; r < 2; r++) begin
    er_inject($sformatf("%s: rebuild of row %0d from the records", what, r), ET_ARRAY,
              er_array_addr(r, ER_STAGE_ALL, 0), er_check_bit(2), er_check_bit(5), 2, rbd[r]);
    er.reach_word(rbd[r], r, ER_STAGE_ALL, 0);
  end
  er_wait_flag(rbd[0]);
  er_wait_clean(rbd[0]);
  er_wait_clean(rbd[1]);
  env_idle(400);
  er_check_counts({what, ": rebuild of both rows"});
  hn_readback_live();
endtask

// every rule read back and aimed at by a lookup, while other lookups run
task automatic hn_readback_live();
  int rids[$];
  foreach (model.rid_rule[rid]) rids.push_back(rid);
  foreach (rids[i]) rnd_issue(rnd_simple_cmd(OP_READ, rids[i]));
  rnd_wait_commands();
  foreach (rids[i]) begin
    acl_rule r;
    if (!model.rid_rule.exists(rids[i])) continue;
    r = model.rid_rule[rids[i]];
    void'(lk.send(rnd_beat_for(r, model.prof_ctrl(r.prof)), lk_user(r.prof, 64)));
  end
  env_idle(LATENCY_LIMIT + 64);
endtask

task automatic hunt_shadow_sec_moves(int rounds);
  er_begin(1);
  er_profile(ER_PROF_A, 0);
  er_profile(ER_PROF_B, 1);
  er_fill(ER_PROF_A, 2 * SLOTS - 8);
  er_fill(ER_PROF_B, 12);
  er_read_pct = 0;
  env_set_line_rate();
  fork
    er_lookups();
    begin
      for (int n = 0; n < rounds; n++) hn_shadow_round(n);
      er_stop = 1'b1;
    end
  join
  env_drain();
  er_expect_idle_repair("shadow_sec_moves");
  er_readback();
  er_finish("shadow_sec_moves");
endtask

// ============================================================================
// Binding under traffic
// ============================================================================

// Pair 0 stays with profile 1, whose updates keep restoration busy. Pair 1
// is bound in turn to the other profiles, to profile 1 itself and to none,
// while lookups of every profile run at the line rate and range checkers,
// actions and options are rewritten.
bit hn_p1_hold;

// the bind thread and the register thread share the register port
bit hn_axil_lock;

task automatic hn_lock();
  while (hn_axil_lock) @(posedge clk);
  hn_axil_lock = 1'b1;
endtask

task automatic hn_p1_commands();
  while (!rnd_stop) begin
    if (hn_p1_hold) begin
      @(posedge clk);
      continue;
    end
    env_idle($urandom_range(120, 0));
    if (!rnd_stop && !hn_p1_hold) rnd_command(1, 90);
  end
endtask

// Range checkers, actions and options are rewritten under the lookups. A
// key type change is tried only on profile 1, which pair 0 holds all along,
// because on the other profiles it would race the binds of pair 1.
task automatic hn_register_activity();
  while (!rnd_stop) begin
    int        prof = rnd_profiles[rnd_pick(rnd_profiles.size())];
    bit [ 7:0] ctrl;
    bit [31:0] data;
    env_idle($urandom_range(300, 30));
    hn_lock();
    ctrl = model.prof_ctrl(prof);
    case ($urandom_range(
        8, 0
    ))
      0, 1, 2: rnd_range_rewrite($urandom_range(RANGES - 1, 0));
      3: set_action(prof, REG_PROF_MISS_LO, rnd_action());
      4: set_action(prof, REG_PROF_FAIL_LO, rnd_action());
      5: reg_wr(reg_prof(prof, REG_PROF_CTRL), {24'd0, 4'($urandom()), 2'b00, ctrl[1:0]});
      6: begin
        bit [7:0] ctrl1 = model.prof_ctrl(1);
        reg_wr(reg_prof(1, REG_PROF_CTRL), {
               24'd0, ctrl1[7:2], (ctrl1[1:0] == KTYPE_L2) ? KTYPE_IPV4 : KTYPE_L2}, RESP_SLVERR);
      end
      7: reg_rd(reg_range($urandom_range(RANGES - 1, 0)), data);
      default: reg_rd(reg_bind($urandom_range(PAIRS - 1, 0)), data);
    endcase
    hn_axil_lock = 1'b0;
  end
endtask

// Waits for the first valid cycle of the command's own completion. The
// completion of the command ahead can still be on the stream in the cycle
// the test goes on, so the first beat and the tag are matched too.
task automatic hn_wait_cpl_valid(acl_cmd_item item, int limit = 5000);
  longint start = sys.cycle;
  cmd_beat_t h = item.beats[0];
  while (sys.cycle - start < limit) begin
    if (item.first_beat >= 0 && cpl.vif.tvalid === 1'b1 &&
        cpl.vif.tdata[CPL_OP_LSB+:8] == h[CMD_OP_LSB+:8] &&
        cpl.vif.tdata[CPL_TAG_LSB+:16] == h[CMD_TAG_LSB+:16])
      return;
    @(posedge clk);
  end
  env_fail($sformatf("no completion of command %0d valid in %0d cycles", item.seq, limit));
endtask

// empties pair 1: deletes the rules that READs place in it, then binds
task automatic hn_rebind_pair1(int prof, bit unbind, int attempt_limit);
  for (int attempt = 0; attempt < attempt_limit; attempt++) begin
    acl_cmd_item       item;
    int                rids                                                        [$];
    bit          [7:0] status;
    int                owner = model.pair_bound[1] ? int'(model.pair_prof[1]) : -1;

    if (owner >= 0) begin
      acl_rule q[$];
      model.rules_of(owner, q);
      foreach (q[i]) rids.push_back(q[i].rid);
      foreach (rids[i]) begin
        int where;
        if (!model.rid_rule.exists(rids[i])) continue;
        if (owner == 1) begin
          er_pos_of(rids[i], where);
          if (where / SLOTS / 2 != 1) continue;
        end
        rnd_issue(rnd_simple_cmd(OP_DELETE, rids[i]));
      end
    end

    // the bind goes right behind the deletes
    env_cmd_start(rnd_simple_cmd(OP_BIND, $urandom_range(4095, 0), prof, 1, unbind), item);
    rnd_wait_commands();
    env_cmd_done(item);
    if (!item.cpl_seen) return;
    status = item.cpl_beats[0][CPL_STATUS_LSB+:8];
    if (status == ST_OK) return;
    checks++;
    if (status != ST_PAIR_NOT_EMPTY)
      env_fail($sformatf("BIND of pair 1 answered %s", status_name(status)));
  end
  env_fail($sformatf("pair 1 could not be emptied for a bind in %0d attempts", attempt_limit));
endtask

task automatic hn_bind_thread(int rounds);
  for (int n = 0; n < rounds; n++) begin
    int       choice = $urandom_range(5, 0);
    int       prof = (choice >= 4) ? 1 : rnd_profiles[choice];
    bit       unbind = (choice == 4);
    bit [7:0] ctrl;
    int       inserts = $urandom_range(20, 4);

    env_idle($urandom_range(600, 50));
    hn_p1_hold = (prof == 1) || (model.pair_bound[1] && model.pair_prof[1] == 1);
    if (hn_p1_hold) rnd_wait_commands();

    // an unbound profile may change its key type before the bind
    if (prof != 1 && !model.prof_bound(prof) && $urandom_range(1, 0) == 1) begin
      hn_lock();
      rnd_setup_profile(prof, 2'($urandom_range(2, 0)));
      hn_axil_lock = 1'b0;
    end
    hn_rebind_pair1(prof, unbind, 6);
    $display("bind_under_traffic: round %0d, pair 1 %s", n, unbind ? "unbound" : $sformatf
             ("bound to profile %0d", prof));

    // inserts right behind the bind fill the pair again
    ctrl = model.prof_ctrl(prof);
    if (!unbind)
      for (int i = 0; i < inserts; i++) begin
        bit [383:0] value;
        bit [383:0] mask;
        rnd_rule_key(ctrl, value, mask);
        rnd_issue(rnd_rule_cmd(
                  OP_INSERT,
                  rnd_free_rid(),
                  prof,
                  ctrl[1:0] == KTYPE_IPV6,
                  rnd_prio(),
                  rnd_action(),
                  value,
                  mask
                  ));
      end
    rnd_wait_commands();
    hn_p1_hold = 0;
  end
endtask

task automatic hunt_bind_under_traffic(int rounds);
  start_block();
  rnd_fields_init();
  rnd_profiles.delete();
  rnd_status_count.delete();
  rnd_stop = 0;
  rnd_cmd_limit = 4;
  hn_p1_hold = 0;
  hn_axil_lock = 0;
  reg_wr(REG_IRQ_ENABLE, 32'h3F);

  rnd_profiles.push_back(1);
  rnd_setup_profile(1, KTYPE_IPV4);
  rnd_profiles.push_back(2);
  rnd_setup_profile(2, KTYPE_IPV6);
  rnd_profiles.push_back(3);
  rnd_setup_profile(3, KTYPE_L2);
  rnd_profiles.push_back(4);
  rnd_setup_profile(4, 2'($urandom_range(2, 0)));
  for (int i = 0; i < RANGES; i++) rnd_range_rewrite(i);
  rnd_bind(0, 1);
  rnd_wait_commands();
  for (int i = 0; i < 2 * SLOTS * 85 / 100; i++) rnd_command(1, 85);
  rnd_wait_commands();

  env_set_line_rate();
  env_set_rs_ready(90);
  env_set_cpl_ready(70);
  fork
    rnd_lookups(85);
    hn_register_activity();
    hn_p1_commands();
    begin
      hn_bind_thread(rounds);
      rnd_stop = 1;
    end
  join
  env_set_rs_ready(100);
  env_set_cpl_ready(100);
  rnd_check_at_rest();
  rnd_report("bind_under_traffic");
endtask

// ============================================================================
// Key type rewrite racing a bind of the profile
// ============================================================================

// The write and the BIND are started at offsets around each other. A write
// whose later handshake comes before the BIND's first beat takes effect
// first and the BIND binds the pair with the new key type. From the first
// beat on, the BIND holds the key type, and after its completion the bound
// pair does, so such a write answers SLVERR. Either way a pair bound to a
// profile is wide exactly when the profile's key type is IPv6, and a write
// answered OKAY must have changed the key type.
task automatic hunt_ktype_bind_race(int rounds);
  int prof = 5;
  int rid = RULE_IDS - 3;
  int pair = PAIRS - 1;

  start_block();
  rnd_fields_init();
  rnd_profiles.delete();
  rnd_status_count.delete();
  rnd_cmd_limit = 4;
  rnd_profiles.push_back(1);
  rnd_profiles.push_back(prof);
  rnd_setup_profile(1, KTYPE_IPV4);
  rnd_setup_profile(prof, KTYPE_IPV4);
  // profile 1 keeps pair 0 busy where the build has a second pair
  if (pair > 0) begin
    rnd_bind(0, 1);
    rnd_wait_commands();
    for (int i = 0; i < 20; i++) rnd_command(1, 60);
    rnd_wait_commands();
  end
  env_set_line_rate();
  rnd_stop = 0;

  fork
    rnd_lookups(80);
    begin
      for (int n = 0; n < rounds; n++) begin
        int offset = (n % 2 == 0) ? (n / 2) % 24 - 8 : $urandom_range(40, 0) - 16;
        bit [7:0] old_ctrl = model.prof_ctrl(prof);
        bit [1:0] new_ktype = (old_ctrl[1:0] == KTYPE_IPV6) ? KTYPE_IPV4 : KTYPE_IPV6;
        bit [31:0] ctrl_read;
        bit [31:0] bind_read;
        bit [1:0] resp;
        acl_axil_write w;
        acl_cmd_item item;
        bit wide;
        bit [383:0] value;
        bit [383:0] mask;
        longint write_at;
        bit [1:0] resp_rule;

        fork
          begin
            if (offset > 0) env_idle(offset);
            axil.write(reg_prof(prof, REG_PROF_CTRL), {24'd0, old_ctrl[7:2], new_ktype}, 4'hF, w);
          end
          begin
            if (offset < 0) env_idle(-offset);
            env_cmd_start(rnd_simple_cmd(OP_BIND, 0, prof, pair), item);
            env_cmd_done(item);
          end
        join
        write_at  = (w.aw_handshake > w.w_handshake) ? w.aw_handshake : w.w_handshake;
        resp_rule = (write_at >= item.first_beat) ? RESP_SLVERR : RESP_OKAY;
        env_idle(200);
        axil.read(reg_prof(prof, REG_PROF_CTRL), ctrl_read, resp, hn_read_ok);
        axil.read(reg_bind(pair), bind_read, resp, hn_read_ok);
        $display(
            "ktype_bind_race: round %0d offset %0d: write %s, BIND %s, CTRL %02h, BIND[%0d] %03h; BIND first beat %0d, completion valid %0d, write address %0d, data %0d, response %0d",
            n, offset, (w.resp == RESP_OKAY) ? "OKAY" : "SLVERR", item.cpl_seen ? status_name(
            item.cpl_beats[0][CPL_STATUS_LSB+:8]) : "none", ctrl_read[7:0], pair, bind_read[9:0],
            item.first_beat, item.cpl_first_valid, w.aw_handshake, w.w_handshake, w.b_first);
        checks++;
        if (w.resp != resp_rule)
          env_fail($sformatf(
                   "round %0d: key type write with its later handshake %0d cycles after the BIND's first beat answered %s, expected %s",
                   n,
                   write_at - item.first_beat,
                   (w.resp == RESP_OKAY) ? "OKAY" : "SLVERR",
                   (resp_rule == RESP_OKAY) ? "OKAY" : "SLVERR"
                   ));
        if (ctrl_read[7:0] != model.prof_ctrl(prof) || bind_read != model.bind_value(pair))
          env_fail($sformatf(
                   "round %0d: CTRL %02h and BIND[%0d] %03h read, the model holds %02h and %03h",
                   n,
                   ctrl_read[7:0],
                   pair,
                   bind_read[9:0],
                   model.prof_ctrl(
                       prof
                   ),
                   model.bind_value(
                       pair
                   )
                   ));
        if (w.resp == RESP_OKAY && ctrl_read[1:0] != new_ktype)
          env_fail($sformatf(
                   "round %0d: key type write answered OKAY but reads %0d", n, ctrl_read[1:0]));
        if (w.resp != RESP_OKAY && ctrl_read[1:0] != old_ctrl[1:0])
          env_fail(
              $sformatf(
              "round %0d: refused key type write changed the key type to %0d", n, ctrl_read[1:0]));
        if (!bind_read[BD_BOUND] || bind_read[3:0] != 4'(prof))
          env_fail($sformatf(
                   "round %0d: BIND of the empty pair %0d left it as %03h", n, pair, bind_read[9:0]
                   ));
        if (bind_read[BD_WIDE] != (ctrl_read[1:0] == KTYPE_IPV6))
          env_fail($sformatf(
                   "round %0d: pair %0d bound %s to profile %0d whose key type is %0d",
                   n,
                   pair,
                   bind_read[BD_WIDE] ? "wide" : "narrow",
                   prof,
                   ctrl_read[1:0]
                   ));

        // a rule of the width the pair took, found by lookups
        wide = bind_read[BD_WIDE];
        rnd_rule_key({ctrl_read[7:2], (wide ? KTYPE_IPV6 : ctrl_read[1:0])}, value, mask);
        env_cmd_start(rnd_rule_cmd(OP_INSERT, rid, prof, wide, 16'd10, rnd_action(), value, mask),
                      item);
        env_cmd_done(item);
        if (item.cpl_seen && item.cpl_beats[0][CPL_STATUS_LSB+:8] != ST_OK)
          $display(
              "ktype_bind_race: round %0d: INSERT of width %0d answered %s",
              n,
              wide,
              status_name(
                  item.cpl_beats[0][CPL_STATUS_LSB+:8]
              )
          );
        env_idle(300);
        rnd_issue(rnd_simple_cmd(OP_DELETE, rid));
        rnd_issue(rnd_simple_cmd(OP_BIND, 0, 0, pair, 1'b1));
        rnd_wait_commands();
      end
      rnd_stop = 1;
    end
  join
  rnd_check_at_rest();
  rnd_report_status("ktype_bind_race");
endtask

// ============================================================================
// BIND register read just after the completion
// ============================================================================

// The completion stream is held, so the BIND completion stays valid, and
// BIND[1] is read at once. A read accepted after the completion became
// valid must return the new binding (datasheet 13.5). Lookups of every
// profile run meanwhile, and each binding gets two rules that are then
// deleted again.
task automatic hunt_bind_read_after_cpl(int rounds);
  int profiles[4] = '{2, 3, 4, 0};
  start_block();
  rnd_fields_init();
  rnd_profiles.delete();
  rnd_status_count.delete();
  rnd_cmd_limit = 4;
  rnd_stop = 0;
  rnd_profiles.push_back(1);
  rnd_profiles.push_back(2);
  rnd_profiles.push_back(3);
  rnd_profiles.push_back(4);
  rnd_setup_profile(1, KTYPE_IPV4);
  rnd_setup_profile(2, KTYPE_IPV6);
  rnd_setup_profile(3, KTYPE_L2);
  rnd_setup_profile(4, KTYPE_IPV4);
  rnd_bind(0, 1);
  rnd_wait_commands();
  for (int i = 0; i < 20; i++) rnd_command(1, 60);
  rnd_wait_commands();
  env_set_line_rate();

  fork
    rnd_lookups(80);
    begin
      for (int n = 0; n < rounds; n++) begin
        int prof = profiles[$urandom_range(3, 0)];
        bit unbind = (prof == 0);
        bit [7:0] ctrl = model.prof_ctrl(prof);
        bit     [31:0] expected = unbind ? 32'd0 : {22'd0, ctrl[1:0] == KTYPE_IPV6, 1'b1, 4'd0, 4'(prof)};
        bit [31:0] data;
        bit [1:0] resp;
        bit ok;
        acl_cmd_item item;
        acl_rule q[$];
        longint valid_at;

        cpl.ready.mode = RDY_NEVER;
        env_cmd_start(rnd_simple_cmd(OP_BIND, 0, prof, 1, unbind), item);
        hn_wait_cpl_valid(item);
        valid_at = sys.cycle;
        axil.max_delay = 0;
        axil.read(reg_bind(1), data, resp, ok);
        axil.max_delay = 2;
        checks++;
        if (model.bind_value(1) != expected)
          env_fail($sformatf(
                   "round %0d: the model holds BIND[1] %03h after the completion became valid at %0d, expected %03h",
                   n,
                   model.bind_value(
                       1
                   ),
                   valid_at,
                   expected
                   ));
        if (data != expected) begin
          longint read_at = sys.cycle;
          longint changed = -1;

          // how long the old binding stays, with the completion held and after
          while (changed < 0 && sys.cycle - read_at < 200) begin
            axil.read(reg_bind(1), data, resp, ok);
            if (data == expected) changed = sys.cycle;
          end
          cpl.ready.mode = RDY_ALWAYS;
          while (changed < 0 && sys.cycle - read_at < 400) begin
            axil.read(reg_bind(1), data, resp, ok);
            if (data == expected) changed = sys.cycle;
          end
          env_fail($sformatf(
                   "round %0d: BIND[1] read after the BIND completion became valid at %0d reads the old binding (expected %03h), the new one first read at %0d%s",
                   n,
                   valid_at,
                   expected,
                   changed,
                   (changed > read_at + 200) ? ", after the completion was taken" : ""
                   ));
        end
        env_idle($urandom_range(20, 0));
        cpl.ready.mode = RDY_ALWAYS;
        env_cmd_done(item);

        // two rules, lookups, then the pair is emptied again
        if (!unbind)
          for (int i = 0; i < 2; i++) begin
            bit [383:0] value;
            bit [383:0] mask;
            rnd_rule_key(ctrl, value, mask);
            rnd_issue(rnd_rule_cmd(
                      OP_INSERT,
                      rnd_free_rid(),
                      prof,
                      ctrl[1:0] == KTYPE_IPV6,
                      rnd_prio(),
                      rnd_action(),
                      value,
                      mask
                      ));
          end
        rnd_wait_commands();
        env_idle(300);
        if (!unbind) begin
          model.rules_of(prof, q);
          foreach (q[i]) rnd_issue(rnd_simple_cmd(OP_DELETE, q[i].rid));
          rnd_wait_commands();
        end
      end
      rnd_stop = 1;
    end
  join
  rnd_check_at_rest();
  rnd_report_status("bind_read_after_cpl");
endtask

// ============================================================================
// Register writes while an injection or a snapshot is busy
// ============================================================================

// Writes to INJ_ADDR and INJ_BITS while INJ_CTRL.GO reads 1, and a second
// SNAP_CTRL write while SNAP_CTRL.GO reads 1, must be ignored (datasheet
// 13.1). Lookups in every cycle make the array injection wait for its two
// empty slots, and hits of the two counting rules in most cycles make the
// snapshot wait, so the second writes land while the first is busy.
localparam int HN_RID_ONE = 3100;
localparam int HN_RID_TWO = 3101;
localparam bit [31:0] HN_SIP_ONE = 32'hC0DE_3100;
localparam bit [31:0] HN_SIP_TWO = 32'hC0DE_3101;

task automatic hn_busy_lookups();
  while (!hn_stop) begin
    int pick = $urandom_range(99, 0);
    while (lk.outstanding() > 16 && !hn_stop) @(posedge clk);
    if (hn_stop) break;
    if (pick < 45) void'(hn_count_look(ER_PROF_A, HN_SIP_ONE));
    else if (pick < 90) void'(hn_count_look(ER_PROF_A, HN_SIP_TWO));
    else void'(lk.send(hdr_pack(hdr_random()), lk_user(ER_PROF_A, $urandom_range(1518, 60))));
  end
endtask

task automatic hn_busy_injection(int round, ref int landed);
  acl_rule              all       [$];
  acl_rule              target;
  acl_err_event         e;
  acl_axil_write        w;
  bit            [31:0] data;
  bit            [31:0] addr_read;
  bit            [31:0] bits_read;
  bit            [ 1:0] resp;
  bit                   ok;
  bit                   busy;
  int                   pos;
  int                   other;
  bit            [23:0] addr;
  int                   bit0;
  longint               start;

  model.rules_of(ER_PROF_A, all);
  target = all[rnd_pick(all.size())];
  er_pos_of(target.rid, pos);
  addr  = er_array_addr(pos / SLOTS, ER_STAGE_ALL, 0);
  bit0  = (pos + 1 + round) % SLOTS;
  other = (pos + 2) % POSITIONS;
  er_inject_prep(addr, bit0, 0);
  e = er.add(
      $sformatf(
          "round %0d: injection with later writes to its registers", round
      ),
      ET_ARRAY,
      addr,
      bit0,
      0,
      1,
      sys.cycle,
      ER_NEVER
  );

  // the second address and bits name another array word
  axil.max_delay = 0;
  axil.write(REG_INJ_CTRL, {1'b1, 26'd0, 1'b0, 1'b0, ET_ARRAY}, 4'hF, w);
  e.from = w.w_handshake;
  axil.write(REG_INJ_ADDR, {8'd0, 24'(other)}, 4'hF, w);
  axil.write(REG_INJ_BITS, {16'd0, 16'd7}, 4'hF, w);
  axil.read(REG_INJ_CTRL, data, resp, ok);
  axil.max_delay = 2;
  busy = data[INJ_GO];
  start = sys.cycle;
  while (data[INJ_GO] && sys.cycle - start < 4000) axil.read(REG_INJ_CTRL, data, resp, ok);
  e.by = sys.cycle;
  axil.read(REG_INJ_ADDR, addr_read, resp, ok);
  axil.read(REG_INJ_BITS, bits_read, resp, ok);
  if (busy) begin
    landed++;
    expect_eq($sformatf("round %0d: INJ_ADDR after a write while GO read 1", round),
              longint'(addr_read), longint'({8'd0, addr}));
    expect_eq($sformatf("round %0d: INJ_BITS after a write while GO read 1", round),
              longint'(bits_read), longint'(bit0));
  end
  er_wait_counts($sformatf("round %0d: injection", round), 4000);
  env_idle(400);
  er_check_counts($sformatf("round %0d: only the first injection address", round));
endtask

task automatic hn_busy_snapshot(int round, ref int landed);
  acl_axil_write        w1;
  acl_axil_write        w2;
  bit            [31:0] data;
  bit            [31:0] ctrl_read;
  bit            [ 1:0] resp;
  bit                   ok;
  bit                   busy;
  bit            [63:0] pkt;
  bit            [63:0] bytes;
  longint               t_from1;
  longint               t_from2;
  longint               t_to;
  longint               start;
  string                reason;
  bit                   second_clear = $urandom_range(1, 0);

  axil.max_delay = 0;
  axil.write(REG_SNAP_CTRL, {1'b1, 14'd0, 1'b0, 4'd0, 12'(HN_RID_ONE)}, 4'hF, w1);
  axil.write(REG_SNAP_CTRL, {1'b1, 14'd0, second_clear, 4'd0, 12'(HN_RID_TWO)}, 4'hF, w2);
  axil.read(REG_SNAP_CTRL, data, resp, ok);
  axil.max_delay = 2;
  busy = data[31];
  t_from1 = (w1.aw_handshake > w1.w_handshake) ? w1.aw_handshake : w1.w_handshake;
  t_from2 = (w2.aw_handshake > w2.w_handshake) ? w2.aw_handshake : w2.w_handshake;
  start = sys.cycle;
  do begin
    axil.read(REG_SNAP_STATUS, data, resp, ok);
    if (sys.cycle - start > 4000) begin
      env_fail($sformatf("round %0d: snapshot not done after 4000 cycles", round));
      return;
    end
  end while (!data[0]);
  t_to = sys.cycle;
  axil.read(REG_SNAP_CTRL, ctrl_read, resp, ok);
  axil.read(REG_SNAP_PKT_LO, data, resp, ok);
  pkt[31:0] = data;
  axil.read(REG_SNAP_PKT_HI, data, resp, ok);
  pkt[63:32] = data;
  axil.read(REG_SNAP_BYTE_LO, data, resp, ok);
  bytes[31:0] = data;
  axil.read(REG_SNAP_BYTE_HI, data, resp, ok);
  bytes[63:32] = data;
  axil.read(REG_SNAP_STATUS, data, resp, ok);
  start = sys.cycle;
  while (!sb.checked_through(t_to) && sys.cycle - start < 20000) @(posedge clk);

  // the rule ID field tells which write the block took last
  checks++;
  if (busy) landed++;
  if (ctrl_read[11:0] == 12'(HN_RID_TWO)) begin
    if (busy)
      env_fail(
          $sformatf(
          "round %0d: SNAP_CTRL written while GO read 1 was taken (reads %08h)", round, ctrl_read));
    if (!model.snap_check(HN_RID_TWO, second_clear, t_from2, t_to, pkt, bytes, data[1], reason))
      env_fail(reason);
  end else begin
    expect_eq($sformatf("round %0d: SNAP_CTRL rule ID", round), longint'(ctrl_read[11:0]),
              longint'(HN_RID_ONE));
    if (!model.snap_check(HN_RID_ONE, 1'b0, t_from1, t_to, pkt, bytes, data[1], reason))
      env_fail(reason);
  end
endtask

task automatic hunt_busy_register_writes(int rounds);
  int inj_landed = 0;
  int snap_landed = 0;

  er_begin();
  er_profile(ER_PROF_A, 0);
  er_profile(ER_PROF_B, 1);
  er_fill(ER_PROF_A, 16);
  er_fill(ER_PROF_B, 8);
  rv_command("first counting rule", hn_count_cmd(HN_RID_ONE, ER_PROF_A, 65000, HN_SIP_ONE), ST_OK);
  rv_command("second counting rule", hn_count_cmd(HN_RID_TWO, ER_PROF_A, 64999, HN_SIP_TWO), ST_OK);

  env_set_lk_rate(100);
  hn_stop = 1'b0;
  fork
    hn_busy_lookups();
    begin
      for (int n = 0; n < rounds; n++) begin
        hn_busy_injection(n, inj_landed);
        hn_busy_snapshot(n, snap_landed);
      end
      hn_stop = 1'b1;
    end
  join
  env_drain();

  // the counts of both rules over every snapshot so far
  ct_snapshot_check(HN_RID_ONE, 1'b1);
  ct_snapshot_check(HN_RID_TWO, 1'b1);
  $display(
      "busy_register_writes: %0d of %0d injection writes and %0d of %0d snapshot writes landed while GO read 1",
      inj_landed, rounds, snap_landed, rounds);
  checks++;
  if (inj_landed == 0 || snap_landed == 0)
    env_fail("no write landed while GO read 1, the stimulus missed its window");
  er_readback();
  er_finish("busy_register_writes");
endtask

// ============================================================================
// Statistics clear under traffic
// ============================================================================

// CTRL.STATS_CLEAR is written while commands complete and lookups are
// accepted. An event in the cycle of the clear counts from zero (datasheet
// 13.8), so each counter must hold the events from about the clear on; the
// cycle of the clear itself is taken as uncertain by two cycles each way.
task automatic hunt_stats_clear_race(int rounds);
  acl_lk_item  looks[$];
  acl_cmd_item cmds [$];

  start_block();
  rnd_fields_init();
  rnd_profiles.delete();
  rnd_status_count.delete();
  rnd_cmd_limit = 4;
  rnd_profiles.push_back(1);
  rnd_profiles.push_back(2);
  rnd_setup_profile(1, KTYPE_IPV4);
  rnd_setup_profile(2, KTYPE_IPV6);
  rnd_bind(0, 1);
  rnd_bind(1, 2);
  rnd_wait_commands();
  for (int i = 0; i < 40; i++) rnd_command(rnd_profiles[i%2], 60);
  rnd_wait_commands();

  for (int n = 0; n < rounds; n++) begin
    acl_axil_write        w;
    bit            [31:0] data;
    bit            [ 1:0] resp;
    bit                   ok;
    longint               t_clear;
    longint               lo;
    longint               hi;
    longint               lo_valid;
    longint               hi_valid;

    looks.delete();
    cmds.delete();
    env_set_line_rate();
    hn_stop = 1'b0;
    fork
      while (!hn_stop) begin
        acl_rule  r;
        int       prof = rnd_profiles[rnd_pick(2)];
        lk_beat_t d;
        while (lk.outstanding() > 16 && !hn_stop) @(posedge clk);
        if (hn_stop) break;
        r = rnd_some_rule(prof);
        d = (r != null) ? rnd_beat_for(r, model.prof_ctrl(prof)) : hdr_pack(hdr_random());
        looks.push_back(lk.send(d, lk_user(prof, $urandom_range(1518, 60))));
      end
      while (!hn_stop) begin
        acl_cmd_item item;
        int          prof = rnd_profiles[rnd_pick(2)];
        acl_rule     r = rnd_some_rule(prof);
        env_idle($urandom_range(30, 0));
        if (hn_stop) break;
        case ($urandom_range(
            3, 0
        ))
          0: env_cmd_start(rnd_simple_cmd(OP_READ, (r != null) ? int'(r.rid) : 4000), item);
          1: env_cmd_start(rnd_simple_cmd(OP_READ, 4001 + $urandom_range(90, 0)), item);
          2: env_cmd_start(rnd_simple_cmd(OP_FENCE, 0), item);
          default:
          env_cmd_start(rv_action_only((r != null) ? int'(r.rid) : 4000, prof, rnd_action()), item);
        endcase
        cmds.push_back(item);
        env_cmd_done(item);
      end
      begin
        env_idle($urandom_range(1500, 200));
        axil.write(REG_CTRL, 32'h0000_0003, 4'hF, w);
        t_clear = (w.aw_handshake > w.w_handshake) ? w.aw_handshake : w.w_handshake;
        env_idle($urandom_range(1500, 300));
        hn_stop = 1'b1;
      end
    join
    env_drain();

    // lookups accepted and completions sent from about the clear on
    lo = 0;
    hi = 0;
    foreach (looks[i]) begin
      if (looks[i].accept > t_clear + 2) lo++;
      if (looks[i].accept >= t_clear - 2) hi++;
    end
    axil.read(REG_STAT_LOOKUPS, data, resp, ok);
    expect_range($sformatf("round %0d: STAT_LOOKUPS after a clear under lookups", n), data, lo, hi);

    // A completion is sent when its last beat is taken, which for a READ
    // that answers OK comes two or four beats after its first. Counting from
    // the first valid cycle instead is shown beside it.
    lo = 0;
    hi = 0;
    lo_valid = 0;
    hi_valid = 0;
    foreach (cmds[i]) begin
      if (cmds[i].cpl_last_handshake > t_clear + 2) lo++;
      if (cmds[i].cpl_last_handshake >= t_clear - 2) hi++;
      if (cmds[i].cpl_first_valid > t_clear + 2) lo_valid++;
      if (cmds[i].cpl_first_valid >= t_clear - 2) hi_valid++;
    end
    axil.read(REG_STAT_CMDS, data, resp, ok);
    if (data < lo_valid || data > hi_valid) begin
      $display(
          "stats_clear_race: round %0d, STAT_CMDS %0d, %0d to %0d by the last beat, %0d to %0d by the first valid cycle",
          n, data, lo, hi, lo_valid, hi_valid);
      foreach (cmds[i])
      if (cmds[i].cpl_first_valid >= t_clear - 6 && cmds[i].cpl_first_valid <= t_clear + 2)
        $display(
            "stats_clear_race: clear at %0d, completion of opcode %0d, %0d beats, valid at %0d, last beat at %0d",
            t_clear,
            cmds[i].cpl_beats[0][CPL_OP_LSB+:8],
            cmds[i].cpl_beats.size(),
            cmds[i].cpl_first_valid,
            cmds[i].cpl_last_handshake
        );
    end
    expect_range($sformatf("round %0d: STAT_CMDS after a clear under commands", n), data, lo, hi);
    lo = 0;
    hi = 0;
    foreach (cmds[i]) begin
      if (cmds[i].cpl_beats[0][CPL_STATUS_LSB+:8] == ST_OK) continue;
      if (cmds[i].cpl_last_handshake > t_clear + 2) lo++;
      if (cmds[i].cpl_last_handshake >= t_clear - 2) hi++;
    end
    axil.read(REG_STAT_REFUSED, data, resp, ok);
    expect_range($sformatf("round %0d: STAT_REFUSED after a clear under commands", n), data, lo,
                 hi);
    axil.read(REG_CTRL, data, resp, ok);
    expect_eq($sformatf("round %0d: CTRL.STATS_CLEAR reads 0", n), longint'(data[1]), 0);
  end
  rnd_report_status("stats_clear_race");
endtask

// ============================================================================
// Key type write right after a BIND or an unbind completes
// ============================================================================

// Once a completion is valid its command has taken effect (datasheet 11.1).
// A key type write right after an unbind of the profile's only pair must be
// accepted, and one right after a BIND of the profile must be refused.
task automatic hunt_ktype_after_bind(int rounds);
  int prof = 5;
  int pair = PAIRS - 1;

  start_block();
  rnd_fields_init();
  rnd_profiles.delete();
  rnd_status_count.delete();
  rnd_cmd_limit = 4;
  rnd_stop = 0;
  rnd_profiles.push_back(1);
  rnd_profiles.push_back(prof);
  rnd_setup_profile(1, KTYPE_IPV4);
  rnd_setup_profile(prof, KTYPE_IPV4);
  if (pair > 0) begin
    rnd_bind(0, 1);
    rnd_wait_commands();
    for (int i = 0; i < 20; i++) rnd_command(1, 60);
    rnd_wait_commands();
  end
  env_set_line_rate();

  fork
    rnd_lookups(80);
    begin
      for (int n = 0; n < rounds; n++) begin
        bit            [ 7:0] ctrl = model.prof_ctrl(prof);
        bit            [ 1:0] other = (ctrl[1:0] == KTYPE_IPV6) ? KTYPE_IPV4 : KTYPE_IPV6;
        bit            [31:0] data;
        bit            [ 1:0] resp;
        bit                   ok;
        acl_axil_write        w;
        acl_cmd_item          item;
        int                   delay = $urandom_range(3, 0);

        // bind, then a key type write at once: refused
        env_cmd_start(rnd_simple_cmd(OP_BIND, 0, prof, pair), item);
        hn_wait_cpl_valid(item);
        env_idle(delay);
        axil.max_delay = 0;
        axil.write(reg_prof(prof, REG_PROF_CTRL), {24'd0, ctrl[7:2], other}, 4'hF, w);
        axil.max_delay = 2;
        env_cmd_done(item);
        $display(
            "ktype_after_bind: round %0d: BIND first beat %0d, completion valid %0d, write address %0d, data %0d, response %s",
            n, item.first_beat, item.cpl_first_valid, w.aw_handshake, w.w_handshake,
            (w.resp == RESP_OKAY) ? "OKAY" : "SLVERR");
        expect_eq(
            $sformatf(
            "round %0d: key type write %0d cycles after the BIND completion was valid", n, delay),
            longint'(w.resp), longint'(RESP_SLVERR));
        env_idle(200);

        // unbind, then a key type write at once: accepted
        env_cmd_start(rnd_simple_cmd(OP_BIND, 0, 0, pair, 1'b1), item);
        hn_wait_cpl_valid(item);
        env_idle(delay);
        axil.max_delay = 0;
        axil.write(reg_prof(prof, REG_PROF_CTRL), {24'd0, ctrl[7:2], other}, 4'hF, w);
        axil.max_delay = 2;
        env_cmd_done(item);
        expect_eq(
            $sformatf(
            "round %0d: key type write %0d cycles after the unbind completion was valid", n, delay),
            longint'(w.resp), longint'(RESP_OKAY));
        axil.read(reg_prof(prof, REG_PROF_CTRL), data, resp, ok);
        if (w.resp == RESP_OKAY)
          expect_eq($sformatf("round %0d: key type after the accepted write", n),
                    longint'(data[1:0]), longint'(other));
        env_idle(200);
      end
      rnd_stop = 1;
    end
  join
  rnd_check_at_rest();
  rnd_report_status("ktype_after_bind");
endtask

// ============================================================================
// Malformed and boundary commands back to back
// ============================================================================

// Packets of every opcode with right and wrong beat counts, rule IDs at the
// ends of their range, pairs past the last one, and a full table, sent with
// no gap between packets and with the completion stream throttled.
function automatic cmd_beats_t hn_boundary_cmd(int prof_narrow, int prof_wide);
  cmd_beats_t b;
  int kind = $urandom_range(11, 0);
  int rid = ($urandom_range(
      1, 0
  ) == 1) ? RULE_IDS - 1 - $urandom_range(
      3, 0
  ) : $urandom_range(
      3, 0
  );
  bit [383:0] value;
  bit [383:0] mask;
  bit [7:0] ctrl;
  int prof = ($urandom_range(1, 0) == 1) ? prof_narrow : prof_wide;
  bit wide = (prof == prof_wide);
  ctrl = model.prof_ctrl(prof);
  rnd_rule_key(ctrl, value, mask);
  if ($urandom_range(3, 0) == 0) wide = !wide;
  case (kind)
    0, 1, 2: b = rnd_rule_cmd(OP_INSERT, rid, prof, wide, rnd_prio(), rnd_action(), value, mask);
    3: b = rnd_simple_cmd(OP_DELETE, rid);
    4: b = rnd_rule_cmd(OP_MODIFY, rid, prof, wide, rnd_prio(), rnd_action(), value, mask);
    5: b = rv_action_only(rid, prof, rnd_action());
    6: b = rnd_simple_cmd(OP_READ, rid);
    7: b = rnd_simple_cmd(OP_FENCE, rid);
    8: b = rnd_simple_cmd(OP_BIND, rid, prof, $urandom_range(15, PAIRS), 1'($urandom_range(1, 0)));
    9: b = rnd_simple_cmd(OP_BIND, rid, prof_wide, 1, 1'b0);
    default: begin
      b = rnd_simple_cmd(OP_READ, rid);
      b[0][CMD_OP_LSB+:8] = ($urandom_range(1, 0) == 1) ? 8'h00 : 8'($urandom_range(255, 7));
    end
  endcase

  // a beat count other than the opcode's
  if ($urandom_range(3, 0) == 0) begin
    if (b.size() > 1 && $urandom_range(1, 0) == 1) void'(b.pop_back());
    else b.push_back(b[b.size()-1]);
  end
  return b;
endfunction

task automatic hunt_cmd_boundaries(int packets);
  int prof_narrow = 1;
  int prof_wide = 2;

  start_block();
  rnd_fields_init();
  rnd_profiles.delete();
  rnd_status_count.delete();
  rnd_cmd_limit = 8;
  rnd_stop = 0;
  reg_wr(REG_IRQ_ENABLE, 32'h3F);
  rnd_profiles.push_back(prof_narrow);
  rnd_profiles.push_back(prof_wide);
  rnd_setup_profile(prof_narrow, KTYPE_IPV4);
  rnd_setup_profile(prof_wide, KTYPE_IPV6);
  rnd_bind(0, prof_narrow);
  rnd_bind(1, prof_wide);
  rnd_wait_commands();

  // a full wide profile and a nearly full narrow one
  while (model.rule_count(
      prof_wide
  ) < model.position_count(
      prof_wide
  )) begin
    bit [383:0] value;
    bit [383:0] mask;
    rnd_rule_key(model.prof_ctrl(prof_wide), value, mask);
    rnd_issue(rnd_rule_cmd(
              OP_INSERT, rnd_free_rid(), prof_wide, 1'b1, rnd_prio(), rnd_action(), value, mask));
    rnd_wait_commands();
  end
  for (int i = 0; i < model.position_count(prof_narrow) - 3; i++) rnd_command(prof_narrow, 100);
  rnd_wait_commands();

  env_set_line_rate();
  cmd.gap_pct = 0;
  fork
    rnd_lookups(85);
    begin
      for (int n = 0; n < packets; n++) begin
        env_set_cpl_ready((n / 50) % 2 == 0 ? 100 : 25);
        rnd_issue(hn_boundary_cmd(prof_narrow, prof_wide));
      end
      rnd_wait_commands();
      rnd_stop = 1;
    end
  join
  env_set_cpl_ready(100);
  rnd_check_at_rest();
  rnd_report_status("cmd_boundaries");
endtask

// ============================================================================
// Single-bit write-back racing a write of the same word
// ============================================================================

// A lookup finds a single-bit error and its write-back is offered while a
// command writes the same word: an action-only MODIFY of the action word, a
// DELETE that clears the valid bit, or an insert whose column writes cover
// the array word. A write-back that carried the old word over the new one
// would bring back the old action, the deleted rule or the old column, and
// the lookups after the command would show it.
task automatic hn_writeback_error(string what, bit [2:0] table_id, bit [23:0] addr, int bit0,
                                  output acl_err_event e);
  er_log_t l;
  er_inject_go(what, table_id, addr, bit0, 0, 1, e);

  // Written over before any read, counted once, or counted once more for
  // the one wrong bit that a late write-back may leave (datasheet 11.3).
  er.may_vanish(e);
  er.sec_extra[table_id]++;
  l.table_id      = table_id;
  l.kind          = 1'b0;
  l.addr          = addr;
  l.syndrome      = '0;
  l.syndrome_care = '0;
  l.optional      = 1'b1;
  er.log_q.push_back(l);
endtask

// The error goes in before the command or while its first beats are taken,
// at a random offset.
task automatic hn_writeback_meet(string what, bit [2:0] table_id, bit [23:0] addr, int bit0,
                                 cmd_beats_t beats, bit command_first, int offset,
                                 output acl_cmd_item item);
  acl_err_event e;
  er_inject_prep(addr, bit0, 0);
  if (command_first) begin
    env_cmd_start(beats, item);
    env_idle(offset);
    hn_writeback_error(what, table_id, addr, bit0, e);
  end else begin
    hn_writeback_error(what, table_id, addr, bit0, e);
    env_idle(offset);
    env_cmd_start(beats, item);
  end
  env_cmd_done(item);
  if (item.cpl_seen)
    expect_eq({what, ": status"}, longint'(item.cpl_beats[0][CPL_STATUS_LSB+:8]), longint'(ST_OK));
endtask

task automatic hn_writeback_round(int round);
  string               what;
  acl_rule             all                                                 [$];
  acl_rule             target;
  acl_cmd_item         item;
  int                  kind = round % 3;
  bit                  command_first = (round / 3) % 2 == 1;
  int                  offset = $urandom_range(command_first ? 30 : 40, 0);
  int                  pos;
  int                  row;
  int                  slot;
  int                  stage;
  int                  word;
  int                  rid_new = er_rid_next++;
  bit          [383:0] value;
  bit          [383:0] mask;

  model.rules_of(ER_PROF_A, all);
  target = all[rnd_pick(all.size())];
  er_pos_of(target.rid, pos);
  row  = pos / SLOTS;
  slot = pos % SLOTS;
  er_targets.delete();
  er_targets.push_back(target);
  env_idle(200);

  case (kind)
    0: begin
      what = $sformatf("round %0d: action word of rule %0d and its action-only MODIFY", round,
                       target.rid);
      hn_writeback_meet(what, ET_ACTION, 24'(pos), $urandom_range(63, 0), rv_action_only(
                        target.rid, ER_PROF_A, {32'hA11C_0000 | 32'(round), $urandom()}),
                        command_first, offset, item);
    end
    1: begin
      what = $sformatf("round %0d: valid word of rule %0d and its DELETE", round, target.rid);
      hn_writeback_meet(what, ET_VALID, er_valid_addr(row, slot), slot % 64, rnd_simple_cmd(
                        OP_DELETE, target.rid), command_first, offset, item);
      env_idle(100);
      rv_command({what, ", insert again"}, er_insert_cmd(
                 rid_new, ER_PROF_A, target.prio, target.value[K4_SIP_LSB+:32]), ST_OK);
    end
    default: begin
      // a stage whose nibble the rule and the new rule share
      stage = $urandom_range(5, 0);
      word = er_nibble(target, stage);
      what = $sformatf(
          "round %0d: array word stage %0d word %0d of rule %0d and an insert next to it",
          round,
          stage,
          word,
          target.rid
      );
      er_rule_key(target.value[K4_SIP_LSB+:32] ^ 32'h8000_0000, value, mask);
      hn_writeback_meet(what, ET_ARRAY, er_array_addr(row, stage, word), slot, rnd_rule_cmd(
                        OP_INSERT,
                        rid_new,
                        ER_PROF_A,
                        1'b0,
                        16'(int'(target.prio) + 1),
                        {
                          32'hA77A_0000 | 32'(round), $urandom()
                        },
                        value,
                        mask
                        ), command_first, offset, item);
      if (item.cpl_seen)
        $display(
            "writeback_race: %s, new rule at position %0d, rule at %0d",
            what,
            item.cpl_beats[0][CPL_POS_LSB+:16],
            pos
        );
    end
  endcase
  if (model.rid_rule.exists(rid_new)) er_targets.push_back(model.rid_rule[rid_new]);
  env_idle(600);
  er_check_counts(what);

  // keep the fill steady
  if (kind == 2) rv_command({what, ": delete"}, rnd_simple_cmd(OP_DELETE, target.rid), ST_OK);
endtask

task automatic hunt_writeback_race(int rounds);
  er_begin();
  er_profile(ER_PROF_A, 0);
  er_profile(ER_PROF_B, 1);
  er_fill(ER_PROF_A, 24);
  er_fill(ER_PROF_B, 8);
  er_read_pct = 70;
  env_set_line_rate();
  fork
    er_lookups();
    begin
      for (int n = 0; n < rounds; n++) hn_writeback_round(n);
      er_stop = 1'b1;
    end
  join
  env_drain();
  er_expect_idle_repair("writeback_race");
  er_readback();
  er_finish("writeback_race");
endtask

// ============================================================================
// Dropped log entries up to saturation
// ============================================================================

// A double-bit error that lookups have read and seen repaired no longer
// touches any result, so it leaves the error model's list after its round
task automatic hn_retire(string what, ref acl_err_event held[$]);
  foreach (held[i]) begin
    checks++;
    if (held[i].reads == 0 || held[i].fails == 0 || held[i].closed < 0)
      env_fail($sformatf("%s: %s", what, er.summary(held[i])));
    for (int k = er.events.size() - 1; k >= 0; k--)
    if (er.events[k] == held[i]) er.events.delete(k);
  end
endtask

// The scrubber is off. In each round eight double-bit errors that lookups of
// profile A read fill the pending table, and two single-bit errors in the
// port stages of profile B, which every lookup of B reads and no lookup of A
// reads, find it full. Lookups of B alone then run in every cycle, so the two
// refused words take the report in turn and each read is counted and dropped
// again (datasheet 11.3), until the rebuilds end and the table frees. Rounds go on until the dropped count of
// LOG_STATUS has read 0xFFFF in three rounds.
task automatic hunt_log_drop_saturation();
  string               name = "log_drop_saturation";
  acl_err_event        held                         [$];
  acl_err_event        refused                      [$];
  acl_err_event        e;
  bit           [31:0] data;
  bit           [31:0] ded_base;
  int unsigned         dropped;
  int unsigned         last = 0;
  int                  saturated_rounds = 0;
  int                  rounds = 0;
  longint              full_at;
  longint              start;
  longint              window_start;
  longint              window = 0;
  int                  errors_before;

  er_begin();
  reg_wr(REG_CTRL, 32'd0);
  er_profile(ER_PROF_A, 0);
  er_profile_port(ER_PROF_B, 1, ER_B_INPORT);
  er_fill(ER_PROF_A, 20);
  er_fill(ER_PROF_B, 16);
  er_restore_rest(name);
  er_read_pct = 0;
  start = sys.cycle;
  errors_before = env.errors;

  // rounds stop at the first failure, which the next rounds would repeat
  while (saturated_rounds < 3 && rounds < 1000 && env.errors == errors_before) begin
    // Each round's flips differ from the last, so that a write-back of the
    // last round that had not yet passed could not undo them.
    er_hold_inject(ER_STAGE_ZERO_LO, held);
    refused.delete();
    er_inject($sformatf("round %0d: refused word in row 2", rounds), ET_ARRAY, er_array_addr(
              2, ER_PORT_STAGE + 1, er_port_word(ER_B_INPORT, ER_PORT_STAGE + 1)), er_check_bit(
              rounds % 6), er_check_bit(rounds % 6), 1, e);
    refused.push_back(e);
    er_inject($sformatf("round %0d: refused word in row 3", rounds), ET_ARRAY, er_array_addr(
              3, ER_PORT_STAGE, er_port_word(ER_B_INPORT, ER_PORT_STAGE)), er_check_bit(
              5 - rounds % 6), er_check_bit(5 - rounds % 6), 1, e);
    refused.push_back(e);

    er_read(reg_err_ded(ET_ARRAY), ded_base);
    er_profiles.delete();
    er_profiles.push_back(ER_PROF_A);
    env_set_line_rate();
    er_stop = 1'b0;
    fork
      er_lookups();
      begin
        er_hold_fill($sformatf("%s round %0d", name, rounds), ded_base, full_at);
        er_profiles.delete();
        er_profiles.push_back(ER_PROF_B);
        env_set_lk_rate(100);

        // only the eight held words are logged while the table is full
        env_idle(60);
        er_read(REG_LOG_STATUS, data);
        expect_eq($sformatf("%s round %0d: log entries while the table is full", name, rounds),
                  longint'(data[LS_COUNT_LSB+:8]), ER_PENDING_ENTRIES);

        // the table frees and both refused words are logged
        window_start = sys.cycle;
        do begin
          er_read(REG_LOG_STATUS, data);
          dropped = data[LS_DROPPED_LSB+:16];
          checks++;
          if (dropped < last)
            env_fail($sformatf("%s: dropped count went from %0d down to %0d", name, last, dropped));
          last = dropped;
        end while (data[LS_COUNT_LSB+:8] < ER_PENDING_ENTRIES + 2 &&
                   sys.cycle - window_start < 4000);
        expect_eq($sformatf("%s round %0d: log entries once the table is free", name, rounds),
                  longint'(data[LS_COUNT_LSB+:8]), ER_PENDING_ENTRIES + 2);
        if (sys.cycle - window_start > window) window = sys.cycle - window_start;

        // lookups of A see every held word repaired
        er_profiles.push_back(ER_PROF_A);
        env_set_line_rate();
        foreach (held[i]) er_wait_clean(held[i], 4000);
        er_stop = 1'b1;
      end
    join
    env_drain();
    hn_retire($sformatf("%s round %0d", name, rounds), held);
    foreach (refused[i])
    for (int k = er.events.size() - 1; k >= 0; k--)
    if (er.events[k] == refused[i]) er.events.delete(k);
    er_read(REG_LOG_STATUS, data);
    for (int n = 0; n < int'(data[LS_COUNT_LSB+:8]); n++) reg_wr(REG_LOG_POP, 0);
    if (last == 16'hFFFF) saturated_rounds++;
    rounds++;

    // every entry of the round is freed before the next one fills the table
    env_idle(300);
  end
  $display(
      "%s: dropped count %0d after %0d rounds and %0d cycles, longest wait for the table to free %0d cycles",
      name, last, rounds, sys.cycle - start, window);
  expect_eq({name, ": dropped count saturated"}, longint'(last), 64'h0000_FFFF);
  er_read(reg_err_sec(ET_ARRAY), data);
  checks++;
  if (data < 32'h0000_FFFF)
    env_fail($sformatf("%s: ERR[0].SEC %0d is below the saturated dropped count", name, data));
  er_read(REG_IRQ_RAW, data);
  expect_eq({name, ": LOG_OVERFLOW"}, longint'(data[IRQ_LOG_OVERFLOW]), 1);

  // clear what the saturated count cannot balance
  er_zero_counts();
  er_profiles.delete();
  er_profiles.push_back(ER_PROF_A);
  er_profiles.push_back(ER_PROF_B);
  env_set_line_rate();
  er_stop = 1'b0;
  fork
    er_lookups();
    begin
      env_idle(2000);
      er_stop = 1'b1;
    end
  join
  env_drain();
  er_expect_idle_repair(name);
  er_readback();
  er_finish(name, 1'b0);
endtask

// ============================================================================
// Row bound refreshed over a damaged free bitmap word
// ============================================================================

// Profile 0 holds rules of evenly falling priorities from 60000 to 0, one
// on each of its positions in rule order, each with its own source address.
// A move carries the last rule of a full row into the first slot of the
// next row of the profile, or in a wide pair of one row shifts the rules
// after the first. A double-bit error lands in the free bitmap word of the destination
// row at a swept offset from the first beat of the command that starts the
// move. Once the word is rebuilt, an INSERT of one less than that rule's
// priority, with the same key, must come right after it.
localparam int BB_PROF = 0;
localparam int BB_SETTLE_LIMIT = 6000;

typedef enum int {
  BB_RESTORE,
  BB_RESTORE_SHIFT,
  BB_QUEUED,
  BB_CHAIN,
  BB_WIDE_EVEN,
  BB_WIDE_ODD,
  BB_PAIRS_EVEN,
  BB_PAIRS_ODD
} bb_kind_e;

int bb_rid[$];
int bb_pos[$];
int bb_step;
int bb_failed[$];

function automatic string bb_kind_name(int kind);
  case (kind)
    BB_RESTORE:       return "restoration, one move";
    BB_RESTORE_SHIFT: return "restoration, two moves";
    BB_QUEUED:        return "restoration, two moves, INSERT waiting";
    BB_CHAIN:         return "insert chain";
    BB_WIDE_EVEN:     return "wide chain, even row";
    BB_WIDE_ODD:      return "wide chain, odd row";
    BB_PAIRS_EVEN:    return "wide restoration across pairs, even row";
    default:          return "wide restoration across pairs, odd row";
  endcase
endfunction

function automatic bit [11:0] bb_key(int index);
  return 12'h105 + 12'(index * 12'h093);
endfunction

function automatic cmd_beats_t bb_insert(int rid, bit wide, int prio, bit [11:0] key);
  bit [383:0] value = '0;
  bit [383:0] mask = '0;
  value[K4_SIP_LSB+:12] = key;
  mask[K4_SIP_LSB+:12]  = '1;
  return rnd_rule_cmd(
      OP_INSERT, rid, BB_PROF, wide, 16'(prio), {32'hB0B0_0000 | 32'(rid), 32'(key)}, value, mask
  );
endfunction

function automatic int bb_prio(int index);
  return 60000 - bb_step * index;
endfunction

// rule index i has priority bb_prio(i), rule ID bb_rid[i], position bb_pos[i]
task automatic bb_fill(bit wide);
  int order [$];
  int count;
  model.profile_positions(BB_PROF, bb_pos);
  count   = bb_pos.size();
  bb_step = 60000 / (count - 1);
  bb_rid.delete();
  for (int i = 0; i < count; i++) bb_rid.push_back(i);
  bb_rid.shuffle();
  rnd_fill_order(-1, count, 0, count - 1, order);
  foreach (order[i])
    rnd_issue(bb_insert(bb_rid[order[i]], wide, bb_prio(order[i]), bb_key(order[i])));
  rnd_wait_commands();
endtask

task automatic bb_begin(bit wide, int pairs);
  rnd_inflight.delete();
  start_block();
  hn_new_err_model();
  rnd_fields_init();
  rnd_cmd_limit  = 4;
  axil.max_delay = 0;
  reg_wr(reg_prof(BB_PROF, REG_PROF_CTRL), {24'd0, 6'd0, wide ? KTYPE_IPV6 : KTYPE_IPV4});
  set_action(BB_PROF, REG_PROF_MISS_LO, 64'h0000_E000_0000_0100);
  set_action(BB_PROF, REG_PROF_FAIL_LO, 64'h0000_F000_0000_0200);
  for (int q = 0; q < pairs; q++) rnd_bind(q, BB_PROF);
  rnd_wait_commands();
endtask

function automatic acl_rule bb_rule(int index);
  return model.rid_rule.exists(bb_rid[index]) ? model.rid_rule[bb_rid[index]] : null;
endfunction

task automatic bb_expect_pos(string what, int index, int pos);
  int seen;
  er_pos_of(bb_rid[index], seen);
  expect_eq($sformatf("%s: POS of rule %0d (priority %0d)", what, bb_rid[index], bb_prio(index)),
            longint'(seen), longint'(pos));
endtask

task automatic bb_delete(int index);
  rv_command($sformatf("DELETE of rule %0d", bb_rid[index]), rnd_simple_cmd(OP_DELETE, bb_rid[index]
             ), ST_OK);
endtask

// restoration has made its last move and every bitmap word is whole
task automatic bb_settle(string what);
  bit     [31:0] last;
  bit     [31:0] now;
  longint        start = sys.cycle;
  int            quiet = 0;
  env_idle(100);
  er_read(REG_STAT_RESTORE, last);
  while (quiet < 3) begin
    env_idle(100);
    er_read(REG_STAT_RESTORE, now);
    quiet = (now == last) ? quiet + 1 : 0;
    last  = now;
    if (sys.cycle - start > BB_SETTLE_LIMIT) begin
      env_fail($sformatf("%s: restoration still moving rules now %0d cycles", what, BB_SETTLE_LIMIT
               ));
      break;
    end
  end
endtask

// One round at one offset. Rule index mover ends at position mover_pos,
// and the new rule belongs right after rule index lead and ahead of the rule
// next_rid.
task automatic bb_round(int kind, int offset);
  string               what = $sformatf("%s, offset %0d", bb_kind_name(kind), offset);
  bit                  wide = (kind >= BB_WIDE_EVEN);
  int                  pairs = (kind >= BB_PAIRS_EVEN) ? 2 : 1;
  int                  mover = SLOTS - 1;
  int                  mover_pos;
  int                  lead = SLOTS - 1;
  int                  next_rid;
  int                  row;
  int                  first_error = env.total_errors();
  int                  insert_rid;
  int                  prio;
  bit           [23:0] addr;
  bit           [31:0] restore_from;
  bit           [31:0] restore_to;
  acl_cmd_item         trigger;
  acl_cmd_item         insert;
  acl_err_event        e;
  acl_rule             above;
  acl_lk_item          looks                                                          [$];
  int                  pos_above;
  int                  pos_new;
  int                  pos_next;
  cmd_beats_t          trigger_cmd;
  int                  injected_at;

  bb_begin(wide, pairs);
  bb_fill(wide);
  // the positions around the first row end, every one on a small table
  foreach (bb_pos[i])
    if (bb_pos.size() <= 16 || (i >= SLOTS - 4 && i < SLOTS + 8))
      bb_expect_pos({what, ": full table"}, i, bb_pos[i]);

  // the layout ahead of the move
  case (kind)
    BB_RESTORE, BB_RESTORE_SHIFT, BB_QUEUED, BB_PAIRS_EVEN, BB_PAIRS_ODD: begin
      bit shift = (kind == BB_RESTORE_SHIFT || kind == BB_QUEUED);
      mover_pos = bb_pos[SLOTS];
      row = bb_pos[SLOTS] / SLOTS + ((kind == BB_PAIRS_ODD) ? 1 : 0);
      next_rid = bb_rid[SLOTS+(shift?0 : 1)];
      bb_delete(SLOTS + (shift ? 1 : 0));

      // In the small build the destination row holds two blocks of 16, and
      // a free position in the second keeps restoration off it, so that the
      // full block ahead of the row is refilled.
      if (kind == BB_PAIRS_EVEN || kind == BB_PAIRS_ODD) bb_delete(SLOTS + 24);
      trigger_cmd = rnd_simple_cmd(OP_DELETE, bb_rid[SLOTS+4]);
      insert_rid  = bb_rid[SLOTS+4];
    end
    BB_CHAIN: begin
      mover_pos = bb_pos[SLOTS];
      row = 1;
      next_rid = bb_rid[SLOTS+1];
      bb_delete(SLOTS);
      bb_delete(3);
      insert_rid  = bb_rid[3];
      trigger_cmd = bb_insert(bb_rid[SLOTS], 1'b0, bb_prio(SLOTS - 1) + bb_step / 2, 12'hFFF);
    end
    default: begin
      mover = 1;
      mover_pos = 2;
      lead = 0;
      next_rid = bb_rid[SLOTS-2];
      row = (kind == BB_WIDE_EVEN) ? 0 : 1;
      bb_delete(SLOTS - 1);
      bb_delete(SLOTS - 2);
      insert_rid  = bb_rid[SLOTS-1];
      trigger_cmd = bb_insert(bb_rid[SLOTS-2], 1'b1, bb_prio(0) - bb_step / 2, 12'hFFF);
    end
  endcase
  bb_settle({what, ": layout"});
  er_read(REG_STAT_RESTORE, restore_from);

  // the move, and the error at the offset from its command's first beat
  prio  = bb_prio(lead) - 1;
  above = bb_rule(lead);
  addr  = er_bitmap_addr(row, 0);
  er_inject_prep(addr, 0, 1);
  env_cmd_start(trigger_cmd, trigger);
  if (kind == BB_QUEUED) env_cmd_start(bb_insert(insert_rid, wide, prio, bb_key(lead)), insert);
  while (trigger.first_beat < 0) @(posedge clk);
  env_idle(offset);
  er_inject_go($sformatf("%s: free bitmap word of row %0d", what, row), ET_PRIO, addr, 0, 1, 2, e);
  injected_at = int'(e.from - trigger.first_beat);
  env_cmd_done(trigger);
  expect_eq({what, ": status of the moving command"},
            longint'(trigger.cpl_beats[0][CPL_STATUS_LSB+:8]), longint'(ST_OK));
  if (kind != BB_QUEUED) begin
    bb_settle({what, ": move"});
    er_read(REG_STAT_RESTORE, restore_to);
    bb_expect_pos({what, ": after the move"}, mover, mover_pos);

    // the insert whose gap lies right after the moved rule
    env_cmd_start(bb_insert(insert_rid, wide, prio, bb_key(lead)), insert);
  end
  env_cmd_done(insert);
  if (kind == BB_QUEUED) er_read(REG_STAT_RESTORE, restore_to);
  if (insert.cpl_seen) begin
    bit [127:0] c = insert.cpl_beats[0];
    expect_eq({what, ": INSERT status"}, longint'(c[CPL_STATUS_LSB+:8]), longint'(ST_OK));
    expect_eq({what, ": INSERT PREDV"}, longint'(c[CPL_PRED_VALID]), 1);
    expect_eq($sformatf(
              "%s: INSERT of priority %0d, PRED (rule %0d has priority %0d)",
              what,
              prio,
              above.rid,
              above.prio
              ), longint'(c[CPL_PRED_LSB+:CPL_PRED_W]), longint'(above.rid));
    $display(
        "bound_bitmap: %s, injected %0d cycles after the first beat (completion at %0d), restoration moves %0d, INSERT POS %0d PRED %0d MOVES %0d",
        what, injected_at, trigger.cpl_first_valid - trigger.first_beat, restore_to - restore_from,
        c[CPL_POS_LSB+:16], c[CPL_PRED_LSB+:CPL_PRED_W], c[CPL_MOVES_LSB+:8]);
  end

  // the rules around it read back
  er_pos_of(above.rid, pos_above);
  er_pos_of(insert_rid, pos_new);
  er_pos_of(next_rid, pos_next);
  checks++;
  if (!(pos_above < pos_new && pos_new < pos_next))
    env_fail($sformatf(
             "%s: rule %0d (priority %0d) at POS %0d, new rule %0d (priority %0d) at POS %0d, rule %0d (priority %0d) at POS %0d",
             what,
             above.rid,
             above.prio,
             pos_above,
             insert_rid,
             prio,
             pos_new,
             next_rid,
             model.rid_rule[next_rid].prio,
             pos_next
             ));

  // a key both rules match goes to the one of higher priority
  for (int i = 0; i < 4; i++)
    looks.push_back(lk.send(rnd_beat_for(above, model.prof_ctrl(BB_PROF)), lk_user(BB_PROF, 64)));
  env_drain();
  foreach (looks[i]) begin
    checks++;
    if (!looks[i].done || !looks[i].result[RS_HIT] ||
        looks[i].result[RS_RID_LSB+:RS_RID_W] != above.rid)
      env_fail($sformatf(
               "%s: lookup of key %03h answered HIT %0d rule %0d, expected rule %0d",
               what,
               bb_key(
                   lead
               ),
               looks[i].result[RS_HIT],
               looks[i].result[RS_RID_LSB+:RS_RID_W],
               above.rid
               ));
  end

  // every rule read back in order, and the error counted and logged once
  bb_settle({what, ": after the insert"});
  er_readback();
  begin
    string fault = model.position_order_fault(BB_PROF);
    checks++;
    if (fault != "") env_fail($sformatf("%s: positions out of rule order: %s", what, fault));
  end
  er_check_counts(what);
  if (env.total_errors() != first_error) bb_failed.push_back(injected_at);
endtask

// +bb_from= and +bb_offsets= narrow the sweep when a single offset is chased
task automatic hunt_bound_bitmap(string name, int kinds[$], int offsets);
  int from = 0;
  void'($value$plusargs("bb_from=%d", from));
  void'($value$plusargs("bb_offsets=%d", offsets));
  bb_failed.delete();
  foreach (kinds[k]) begin
    int first = bb_failed.size();
    for (int offset = from; offset < from + offsets; offset++) bb_round(kinds[k], offset);
    $write("%s: %s, %0d of %0d offsets failed", name, bb_kind_name(kinds[k]),
           bb_failed.size() - first, offsets);
    for (int i = first; i < bb_failed.size(); i++) $write(" %0d", bb_failed[i]);
    $write("\n");
  end
endtask

// ============================================================================
// Dispatcher
// ============================================================================

task automatic hunt_test(input string name, output bit known);
  known = 1'b1;
  case (name)
    "reset_mid_op": hunt_reset_mid_op();
    "stall_saturation": hunt_stall_saturation();
    "shadow_sec_moves": hunt_shadow_sec_moves(8);
    "bind_under_traffic": hunt_bind_under_traffic(14);
    "ktype_bind_race": hunt_ktype_bind_race(24);
    "cmd_boundaries": hunt_cmd_boundaries(2000);
    "writeback_race": hunt_writeback_race(60);
    "log_drop_saturation": hunt_log_drop_saturation();
    "bind_read_after_cpl": hunt_bind_read_after_cpl(40);
    "busy_register_writes": hunt_busy_register_writes(30);
    "stats_clear_race": hunt_stats_clear_race(12);
    "ktype_after_bind": hunt_ktype_after_bind(30);
    "bound_bitmap_narrow": hunt_bound_bitmap(name, '{BB_RESTORE, BB_RESTORE_SHIFT, BB_QUEUED}, 200);
    "bound_bitmap_chain": hunt_bound_bitmap(name, '{BB_CHAIN}, 300);
    "bound_bitmap_wide": hunt_bound_bitmap(name, '{BB_WIDE_EVEN, BB_WIDE_ODD}, 200);
    "bound_bitmap_pairs": begin
      if (PAIRS < 2) env_fail("bound_bitmap_pairs needs a build of two pairs or more");
      else hunt_bound_bitmap(name, '{BB_PAIRS_EVEN, BB_PAIRS_ODD}, 100);
    end
    default: known = 1'b0;
  endcase
endtask

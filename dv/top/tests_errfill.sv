// ============================================================================
// tests_errfill.sv: a full pending-error table, shadow reports that wait for
// the queue, late index errors under placement, rule ID map write-back
// ============================================================================

// IPv4 key stages 26 to 39 (bits 104 to 159: DSCP, TCP flags, VLAN and the
// ingress port) are zero in every lookup of a profile with no options, so
// word 0 of each is read by every lookup of the profile
localparam int ER_STAGE_ZERO_LO = 26;
localparam int ER_STAGE_ZERO_HI = 39;

// Profile B adds the ingress port (key bits 133 to 140, stages 33 to 35) and
// its lookups carry this port, so they read a word other than 0 in each of
// those stages, where lookups of profile A read word 0
localparam bit [7:0] ER_B_INPORT = 8'hB5;
localparam int ER_PORT_STAGE = K4_INPORT_LSB / STRIDE;

localparam int ER_PENDING_ENTRIES = 8;
localparam int ER_SHADOW_QUEUE = 4;
localparam int ER_LOG_DEPTH = 16;

// ============================================================================
// Helpers
// ============================================================================

// restoration moves rules, and so rewrites their words, without a command;
// injections that must stay until read wait until it is at rest
task automatic er_restore_rest(string what, int limit = 40000);
  bit     [31:0] a;
  bit     [31:0] b;
  longint        start = sys.cycle;
  er_read(REG_STAT_RESTORE, a);
  forever begin
    env_idle(600);
    er_read(REG_STAT_RESTORE, b);
    if (a == b) break;
    a = b;
    if (sys.cycle - start > limit) begin
      env_fail($sformatf("%s: restoration still moving rules after %0d cycles", what, limit));
      break;
    end
  end
endtask

// the profile's key holds the ingress port, which every lookup of it carries
task automatic er_profile_port(int prof, int pair, bit [7:0] port);
  er_profile_regs(prof);
  reg_wr(reg_prof(prof, REG_PROF_CTRL), {24'd0, 8'(1 << PC_OPT_INPORT) | 8'(KTYPE_IPV4)});
  rnd_bind(pair, prof);
  rnd_wait_commands();
  er_profiles.push_back(prof);
  rnd_profiles.push_back(prof);
  er_inport[prof] = port;
endtask

// word of a port stage that the lookups of such a profile read
function automatic int er_port_word(bit [7:0] port, int stage);
  bit [191:0] key = 192'(port) << K4_INPORT_LSB;
  return int'(key[STRIDE*stage+:STRIDE]);
endfunction

// a rule of the profile in the given row, -1 position when there is none
task automatic er_rule_in_row(int prof, int row, ref acl_rule skip[$], output acl_rule r,
                              output int pos);
  acl_rule all[$];
  model.rules_of(prof, all);
  all.shuffle();
  r   = null;
  pos = -1;
  foreach (all[i]) begin
    int p;
    bit used = 1'b0;
    foreach (skip[k]) if (skip[k] == all[i]) used = 1'b1;
    if (used) continue;
    er_pos_of(all[i].rid, p);
    if (p / SLOTS == row) begin
      r   = all[i];
      pos = p;
      return;
    end
  end
endtask

// Reads ERR, the log count, the dropped count since the last check and
// LOG_OVERFLOW without popping or clearing anything
task automatic er_peek(output int unsigned sec[8], output int unsigned ded[8], output int entries,
                       output int unsigned dropped, output bit overflow);
  bit [31:0] data;
  for (int t = 0; t < 8; t++) begin
    er_read(reg_err_sec(t), data);
    sec[t] = data;
    er_read(reg_err_ded(t), data);
    ded[t] = data;
  end
  er_read(REG_LOG_STATUS, data);
  entries = data[LS_COUNT_LSB+:8];
  dropped = data[LS_DROPPED_LSB+:16] - er_drop_base;
  er_read(REG_IRQ_RAW, data);
  overflow = data[IRQ_LOG_OVERFLOW];
endtask

// CTRL.SCRUB_EN; a pass in progress runs to its end
task automatic er_scrub(bit on);
  reg_wr(REG_CTRL, {31'd0, on});
  if (!on) env_idle(3 * ER_STRESS_IVL);
endtask

// lookups of a profile accepted from a cycle on, which can each read a word
// of the profile's rows once
function automatic int er_lookups_since(int prof, longint from, longint upto);
  int n = 0;
  foreach (er_kept[i]) begin
    if (int'(er_kept[i].user[LK_USER_PROF_LSB+:4]) != prof) continue;
    if (er_kept[i].accept >= from && er_kept[i].accept <= upto) n++;
  end
  return n;
endfunction

// ============================================================================
// pending_table_fill
// ============================================================================

// Eight double-bit errors in word 0 of four stages of rows 0 and 1, which
// every lookup of profile A reads. The scrubber is off and no lookup of A
// runs, so none is found until the lookups start.
task automatic er_hold_inject(int first_stage, ref acl_err_event held[$]);
  acl_err_event e;
  held.delete();
  for (int n = 0; n < ER_PENDING_ENTRIES; n++) begin
    int row = n / 4;
    int stage = first_stage + n % 4;
    er_inject($sformatf("held error %0d: row %0d stage %0d", n, row, stage), ET_ARRAY,
              er_array_addr(row, stage, 0), er_check_bit(n % 3), er_check_bit(3 + n % 3), 2, e);
    er.reach_word(e, row, stage, 0);
    held.push_back(e);
  end
endtask

// Runs beside er_lookups started with profile A alone. The first lookups of
// A find all eight held words within a few cycles, and their entries stay
// until 128 cycles after their rebuilds end, so the table is full from the
// eighth count on for at least that long. ERR[0].DED held base before.
task automatic er_hold_fill(string what, int unsigned base, output longint full_at);
  bit     [31:0] data;
  longint        start = sys.cycle;
  do begin
    er_read(reg_err_ded(ET_ARRAY), data);
  end while (data < base + ER_PENDING_ENTRIES && sys.cycle - start < 2000);
  full_at = sys.cycle;
  expect_eq($sformatf("%s: ERR[0].DED once the held words are found", what), longint'(data),
            longint'(base + ER_PENDING_ENTRIES));
endtask

// ERR[0], the log count and the dropped count at each change, until the
// log holds the given number of entries
task automatic er_trace_counts(string what, int cycles, int entries);
  bit     [31:0] sec;
  bit     [31:0] ded;
  bit     [31:0] status;
  bit     [95:0] last = '1;
  longint        start = sys.cycle;
  do begin
    er_read(reg_err_sec(ET_ARRAY), sec);
    er_read(reg_err_ded(ET_ARRAY), ded);
    er_read(REG_LOG_STATUS, status);
    if ({sec, ded, status} != last)
      $display(
          "%s: cycle %0d, ERR[0].SEC %0d, ERR[0].DED %0d, log entries %0d, dropped %0d",
          what,
          sys.cycle,
          sec,
          ded,
          status[LS_COUNT_LSB+:8],
          status[LS_DROPPED_LSB+:16]
      );
    last = {sec, ded, status};
  end while (int'(status[LS_COUNT_LSB+:8]) < entries && sys.cycle - start < cycles);
endtask

// Polls the listed counters until each reaches its least value
task automatic er_poll_counts(string what, bit [15:0] addr[$], int unsigned least[$], int limit);
  bit     [31:0] data;
  bit            done;
  longint        start = sys.cycle;
  do begin
    done = 1'b1;
    foreach (addr[i]) begin
      er_read(addr[i], data);
      if (data < least[i]) begin
        done = 1'b0;
        break;
      end
    end
  end while (!done && sys.cycle - start < limit);
  if (!done) env_fail($sformatf("%s: not counted within %0d cycles", what, limit));
endtask

// The scrubber is off, and each step injects eight double-bit errors that
// every lookup of profile A reads, and refused words in the port stages of
// profile B, which only lookups of B read. Lookups of A start alone, and
// lookups of B join once the eight are counted, while the table is still
// full. Then:
//  1. One single-bit error in an array word that every lookup of B reads
//     finds the table full: counted once, one dropped entry, LOG_OVERFLOW,
//     no log entry, and not counted again by the reads that follow while it
//     is the word refused last. Once the rebuilds end and an entry is free,
//     it is logged and counted once more and written back.
//  2. Two array words and two action words (one single-, one double-bit
//     error) find the table full: each counted at least once, nothing logged
//     while the table is full, every count a dropped entry. Once entries are
//     free each is logged and counted once more, every single-bit error
//     written back and the double-bit action word flagged and rebuilt.
//  3. A second flip in each refused single-bit word is a single-bit error
//     again, so the write-backs were made.
task automatic er_pending_fill();
  string               name = "pending_table_fill";
  acl_rule             skip                        [$];
  acl_rule             b_sec;
  acl_rule             b_ded;
  int                  b_sec_pos;
  int                  b_ded_pos;
  acl_err_event        held                        [$];
  acl_err_event        refused                     [$];
  acl_err_event        x;
  acl_err_event        y;
  acl_err_event        z;
  acl_err_event        e;
  acl_err_event        ad;
  bit           [15:0] poll_addr                   [$];
  int unsigned         poll_least                  [$];
  int                  entries;
  int unsigned         dropped_before;
  int unsigned         dropped_after;
  longint              refused_count;
  bit           [31:0] data;
  longint              full_at;
  longint              peek_at;
  longint              t0;
  longint              t_end;
  int                  reads_b;

  er_begin();
  reg_wr(REG_CTRL, 32'd0);
  er_profile(ER_PROF_A, 0);
  er_profile_port(ER_PROF_B, 1, ER_B_INPORT);
  er_fill(ER_PROF_A, 20);
  er_fill(ER_PROF_B, 16);
  er_rule_in_row(ER_PROF_B, 2 + $urandom_range(1, 0), skip, b_sec, b_sec_pos);
  if (b_sec != null) skip.push_back(b_sec);
  er_rule_in_row(ER_PROF_B, 2 + $urandom_range(1, 0), skip, b_ded, b_ded_pos);
  if (b_sec == null || b_ded == null) begin
    env_fail($sformatf("%s: profile B has too few rules", name));
    return;
  end
  $display("%s: action words of rules %0d (position %0d) and %0d (position %0d)", name, b_sec.rid,
           b_sec_pos, b_ded.rid, b_ded_pos);
  er_restore_rest(name);
  er_keep = 1'b1;
  er_show_log = 1'b1;
  env_set_line_rate();

  // 1. one refused word
  er_hold_inject(ER_STAGE_ZERO_LO, held);
  er_inject("refused single-bit error in row 2", ET_ARRAY, er_array_addr(
            2, ER_PORT_STAGE + 1, er_port_word(ER_B_INPORT, ER_PORT_STAGE + 1)), er_check_bit(1),
            er_check_bit(1), 1, x);
  er.refused(x, 1, 1);
  er_profiles.delete();
  er_profiles.push_back(ER_PROF_A);
  er_stop = 1'b0;
  fork
    er_lookups();
    begin
      er_hold_fill(name, 0, full_at);
      er_profiles.push_back(ER_PROF_B);
      poll_addr.push_back(reg_err_sec(ET_ARRAY));
      poll_least.push_back(1);
      er_poll_counts("refused word in row 2", poll_addr, poll_least, 600);
      env_idle(40);

      // counted once, refused, nothing logged while the table is full
      peek_at = sys.cycle;
      er_read(reg_err_sec(ET_ARRAY), data);
      expect_eq($sformatf("%s: ERR[0].SEC of the one refused word", name), longint'(data), 1);
      er_read(REG_LOG_STATUS, data);
      expect_eq($sformatf("%s: log entries while the table is full", name),
                longint'(data[LS_COUNT_LSB+:8]), ER_PENDING_ENTRIES);
      expect_eq($sformatf("%s: dropped entries for the one refused word", name),
                longint'(data[LS_DROPPED_LSB+:16] - er_drop_base), 1);
      er_read(REG_IRQ_RAW, data);
      expect_eq($sformatf("%s: LOG_OVERFLOW for the refused word", name),
                longint'(data[IRQ_LOG_OVERFLOW]), 1);
      $display("%s: table full from cycle %0d, read while full from %0d to %0d", name, full_at,
               peek_at, sys.cycle);
      er_trace_counts({name, ": table freeing"}, 1500, ER_PENDING_ENTRIES + 1);

      foreach (held[i]) er_wait_clean(held[i]);
      er_wait_counts("one refused word logged", ER_REPAIR_WAIT);
      env_idle(1000);
      er_check_counts("one refused word logged once the table was free");
      er_stop = 1'b1;
    end
  join
  env_drain();

  // 2. several refused words, single- and double-bit, array and action
  er_read(REG_LOG_STATUS, data);
  $display("%s: before the second fill, log entries %0d, dropped %0d", name, data[LS_COUNT_LSB+:8],
           data[LS_DROPPED_LSB+:16]);
  er_hold_inject(ER_STAGE_ZERO_LO + 6, held);
  er_inject("refused single-bit error in row 2", ET_ARRAY, er_array_addr(
            2, ER_PORT_STAGE, er_port_word(ER_B_INPORT, ER_PORT_STAGE)), er_check_bit(2),
            er_check_bit(2), 1, y);
  er.refused(y, 1, 1);
  refused.push_back(y);
  er_inject("refused single-bit error in row 3", ET_ARRAY, er_array_addr(
            3, ER_PORT_STAGE + 2, er_port_word(ER_B_INPORT, ER_PORT_STAGE + 2)), er_check_bit(0),
            er_check_bit(0), 1, z);
  er.refused(z, 1, 1);
  refused.push_back(z);
  er_inject($sformatf("refused single-bit error in the action word of rule %0d", b_sec.rid),
            ET_ACTION, 24'(b_sec_pos), 5, 5, 1, e);
  er.refused(e, 1, 1);
  refused.push_back(e);
  er_inject($sformatf("refused double-bit error in the action word of rule %0d", b_ded.rid),
            ET_ACTION, 24'(b_ded_pos), 3, 41, 2, ad);
  er.reach_winner(ad, b_ded_pos / SLOTS, b_ded.rid);
  er.refused(ad, 1, 1);
  refused.push_back(ad);
  er_profiles.delete();
  er_profiles.push_back(ER_PROF_A);
  er_targets.delete();
  er_stop = 1'b0;
  fork
    er_lookups();
    begin
      er_trace_counts({name, ": second fill"}, 400, ER_PENDING_ENTRIES);
      er_hold_fill(name, 0, full_at);
      t0 = sys.cycle;
      er_read_pct = 50;
      er_targets.push_back(b_sec);
      er_targets.push_back(b_ded);
      er_profiles.push_back(ER_PROF_B);
      poll_addr.delete();
      poll_least.delete();
      poll_addr.push_back(reg_err_sec(ET_ARRAY));
      poll_least.push_back(2);
      poll_addr.push_back(reg_err_sec(ET_ACTION));
      poll_least.push_back(1);
      poll_addr.push_back(reg_err_ded(ET_ACTION));
      poll_least.push_back(1);
      er_poll_counts("four refused words", poll_addr, poll_least, 600);

      // Every lookup of B reads both refused array words, and each takes the
      // report in turn, so their counts keep rising while they are read. The
      // counts are read between two reads of the dropped count.
      peek_at = sys.cycle;
      er_read(REG_LOG_STATUS, data);
      dropped_before = data[LS_DROPPED_LSB+:16] - er_drop_base;
      refused_count  = 0;
      er_read(reg_err_sec(ET_ARRAY), data);
      refused_count += data;
      er_read(reg_err_sec(ET_ACTION), data);
      refused_count += data;
      er_read(reg_err_ded(ET_ACTION), data);
      refused_count += data;
      er_read(REG_LOG_STATUS, data);
      dropped_after = data[LS_DROPPED_LSB+:16] - er_drop_base;
      entries = data[LS_COUNT_LSB+:8];
      expect_eq($sformatf("%s: log entries while four words are refused", name), longint'(entries),
                ER_PENDING_ENTRIES);
      expect_range($sformatf("%s: refused counts that are not dropped entries", name),
                   longint'(refused_count), longint'(dropped_before), longint'(dropped_after));
      er_read(REG_IRQ_RAW, data);
      expect_eq($sformatf("%s: LOG_OVERFLOW with four refused words", name),
                longint'(data[IRQ_LOG_OVERFLOW]), 1);
      $display("%s: table full from cycle %0d, read while full from %0d to %0d", name, full_at,
               peek_at, sys.cycle);

      foreach (held[i]) er_wait_clean(held[i]);
      er_wait_clean(ad);
      er_wait_counts("refused words logged", ER_REPAIR_WAIT);
      env_idle(1000);
      t_end   = sys.cycle;

      // a word is counted again only by a read that finds the table full:
      // every lookup of profile B reads each array word once, and a scrub
      // read needs a slot of its own
      reads_b = er_lookups_since(ER_PROF_B, t0 - LATENCY_LIMIT, t_end);
      foreach (refused[i]) er.refused_upto(refused[i], reads_b + int'((t_end - t0) / 16) + 2);
      $display("%s: %0d lookups of profile B and %0d cycles while words were refused", name,
               reads_b, t_end - t0);
      er_check_counts("refused words logged once the table was free");

      // 3. every single-bit error was written back: a second flip in each
      // word is a single-bit error again, counted and logged once
      er_inject("second flip in the first refused word", ET_ARRAY, x.addr, er_check_bit(4),
                er_check_bit(4), 1, e);
      er_inject("second flip in a refused word of row 2", ET_ARRAY, y.addr, er_check_bit(5),
                er_check_bit(5), 1, e);
      er_inject("second flip in the refused word of row 3", ET_ARRAY, z.addr, er_check_bit(3),
                er_check_bit(3), 1, e);
      er_inject("second flip in the refused action word", ET_ACTION, 24'(b_sec_pos), 9, 9, 1, e);
      er_wait_counts("second flips", 4000);
      env_idle(2000);
      er_check_counts("second flips after the write-backs");
      er_stop = 1'b1;
    end
  join
  env_drain();
  er_expect_idle_repair(name);
  er_readback();
  er_finish(name, 1'b0);
endtask

// ============================================================================
// shadow_queue_fill
// ============================================================================

// Shadow reports wait in a queue of 4 for the pending table, and while the
// queue is full the shadow side holds the next report at its source, so no
// report is lost (section 11.3). Round 1: lost records, rule ID map and
// priority index errors of profile A, read by READ commands while a rebuild
// of row 3 shares the shadow port with them. Round 2: single-bit errors in
// more records of row 2 than the table and the queue hold together, read in
// one burst by the rebuild of row 2 while READ commands also use the port.
// Every error is counted and logged exactly once, nothing is dropped, and
// each lost record is logged once and sets SHADOW_LOST.
task automatic er_shadow_queue_fill();
  string               name = "shadow_queue_fill";
  bit           [31:0] ctrl;
  acl_rule             all                        [$];
  acl_rule             a_rules                    [$];
  int                  a_pos                      [$];
  acl_rule             skip                       [$];
  acl_err_event        e;
  acl_err_event        rb;
  int                  slots                      [$];
  int                  records;
  bit                  reading;
  int                  lost_answers;

  er_begin(ER_STRESS_IVL);
  model.inject_present[ET_SHADOW] = 1'b1;
  er_profile(ER_PROF_A, 0);
  er_profile(ER_PROF_B, 1);
  er_fill(ER_PROF_A, 20);
  er_fill(ER_PROF_B, 16);
  model.rules_of(ER_PROF_A, all);
  all.shuffle();
  for (int i = 0; i < 7; i++) begin
    int p;
    er_pos_of(all[i].rid, p);
    a_rules.push_back(all[i]);
    a_pos.push_back(p);
  end
  er_restore_rest(name);

  // more records than the table (8, less the rebuild's entry) and the
  // queue (4) and the held report at the source take together
  records = ER_PENDING_ENTRIES + ER_SHADOW_QUEUE + 2;
  for (int s = 0; s < SLOTS; s++) slots.push_back(s);
  slots.shuffle();
  while (slots.size() > records) void'(slots.pop_back());

  env_set_line_rate();
  fork
    er_lookups();
    begin
      // The scrubber is stopped while the errors go in, so that the
      // commands and the rebuild find them, and started again to find any
      // that a report dropped inside the shadow side left (section 11.6).
      er_scrub(1'b0);
      // round 1: three lost records, two map entries, two index entries
      for (int i = 0; i < 3; i++)
      er_inject($sformatf("lost record of rule %0d", a_rules[i].rid), ET_SHADOW, er_shadow_addr(
                a_pos[i] / SLOTS, a_pos[i] % SLOTS, (i == 0) ? 7 : i), 1 + i, 60 + i, 2, e);
      for (int i = 3; i < 5; i++)
      er_inject($sformatf("rule ID map entry of rule %0d", a_rules[i].rid), ET_RIDMAP,
                24'(a_rules[i].rid), i - 3, i - 3, 1, e);
      for (int i = 5; i < 7; i++)
      er_inject($sformatf("priority entry of position %0d", a_pos[i]), ET_PRIO, 24'(a_pos[i]),
                2 * i, 2 * i, 1, e);
      er_inject("rebuild of row 3 sharing the shadow port", ET_ARRAY, er_array_addr(
                3, ER_STAGE_ALL, 0), er_check_bit(0), er_check_bit(2), 2, rb);
      er.reach_word(rb, 3, ER_STAGE_ALL, 0);
      rnd_cmd_limit = 4;
      for (int k = 0; k < 3; k++)
      foreach (a_rules[i]) rnd_issue(rnd_simple_cmd(OP_READ, a_rules[i].rid));
      rnd_wait_commands();
      er_scrub(1'b1);
      er_wait_clean(rb);
      er_wait_counts("round 1", ER_REPAIR_WAIT);
      env_idle(600);
      er_check_counts("round 1: lost records, map and index entries");

      // a marked lost record is reported by no later read
      for (int i = 0; i < 3; i++)
      rv_command("READ of the lost rule again", rnd_simple_cmd(OP_READ, a_rules[i].rid),
                 ST_LOST_RECORD);
      env_idle(600);
      er_check_counts("round 1: no lost record reported twice");

      // round 2: a burst of single-bit errors in records of row 2
      er_scrub(1'b0);
      foreach (slots[i])
      er_inject($sformatf("record of row 2 slot %0d", slots[i]), ET_SHADOW, er_shadow_addr(
                2, slots[i], (i % 2 == 0) ? 7 : (i / 2) % ER_KEY_WORDS), 3 + i, 3 + i, 1, e);
      er_inject("rebuild of row 2 reading every record", ET_ARRAY, er_array_addr(2, ER_STAGE_ALL2, 0
                ), er_check_bit(1), er_check_bit(3), 2, rb);
      er.reach_word(rb, 2, ER_STAGE_ALL2, 0);
      model.rules_of(ER_PROF_B, all);
      foreach (all[i]) rnd_issue(rnd_simple_cmd(OP_READ, all[i].rid));
      rnd_wait_commands();
      er_scrub(1'b1);
      er_wait_clean(rb);
      er_wait_counts("round 2", ER_REPAIR_WAIT);
      env_idle(600);
      er_check_counts("round 2: a burst of shadow reports");

      // every record error was written back: the next reads find none
      foreach (all[i]) rnd_issue(rnd_simple_cmd(OP_READ, all[i].rid));
      rnd_wait_commands();
      env_idle(2 * ER_STRESS_IVL);
      er_check_counts("round 2: nothing found again");

      // the lost rules are deleted, which rewrites their records
      for (int i = 0; i < 3; i++)
      rv_command("DELETE of the lost rule", rnd_simple_cmd(OP_DELETE, a_rules[i].rid), ST_OK);
      env_idle(600);
      er_check_counts("lost rules deleted");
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
// late_ded_placement
// ============================================================================

// A double-bit error in a priority index entry, a row bound or a free
// bitmap word, injected at a swept delay after the first beat of an INSERT
// whose placement reads that word. Some land before the hold, some between
// the hold and placement's read (section 11.6, last paragraphs), some after.
// Every completion keeps rule order (the model checks PRED and every
// lookup), comes within the update limit plus one rebuild time, and each
// error is counted and logged once.
task automatic er_late_placement(int rounds);
  string name = "late_ded_placement";
  int    worst = 0;
  int    worst_round = -1;

  er_begin();
  er_profile(ER_PROF_A, 0);
  er_profile(ER_PROF_B, 1);
  er_fill(ER_PROF_A, 24);
  er_fill(ER_PROF_B, 16);
  er_read_pct = 0;

  env_set_line_rate();
  fork
    er_lookups();
    begin
      for (int n = 0; n < rounds; n++) begin
        int                  kind = n % 3;
        int                  delay = 3 * (n / 3);
        acl_rule             all                 [$];
        acl_rule             a;
        int                  pos;
        int                  row;
        int                  took;
        bit           [23:0] addr;
        int                  b0;
        int                  b1;
        acl_cmd_item         item;
        acl_err_event        e;
        string               what;
        int                  moves = 0;
        bit           [31:0] restored_before;
        bit           [31:0] restored_after;

        // room for the insert, then a neighbour of its priority
        while (model.free_positions(
            ER_PROF_A
        ) <= 8) begin
          acl_rule victim = rnd_some_rule(ER_PROF_A);
          rv_command("delete to make room", rnd_simple_cmd(OP_DELETE, victim.rid), ST_OK);
        end
        model.rules_of(ER_PROF_A, all);
        a = all[rnd_pick(all.size())];
        er_pos_of(a.rid, pos);
        row = pos / SLOTS;
        case (kind)
          0: begin
            what = $sformatf("priority entry %0d", pos);
            addr = 24'(pos);
            b0   = n % 16;
            b1   = 16 + n % 5;
          end
          1: begin
            what = $sformatf("row bound of row %0d", row);
            addr = er_bounds_addr(row);
            b0   = n % 32;
            b1   = 32 + n % 6;
          end
          default: begin
            what = $sformatf("free bitmap word of row %0d", row);
            addr = er_bitmap_addr(row, pos % SLOTS);
            b0   = pos % SLOTS;
            b1   = (pos + 1 + n) % SLOTS;
          end
        endcase
        er_restore_rest(name);
        er_read(REG_STAT_RESTORE, restored_before);
        er_inject_prep(addr, b0, b1);

        // an insert of the neighbour's priority or one next to it
        env_cmd_start(er_insert_cmd(
                      er_rid_next++,
                      ER_PROF_A,
                      int'(a.prio) + $urandom_range(
                          1, 0
                      ) - ((n % 2) ? 1 : 0),
                      $urandom()
                      ), item);
        env.cmd_sent(item);
        env_idle(delay);
        er_inject_go($sformatf("round %0d: %s, %0d cycles after the first beat", n, what, delay),
                     ET_PRIO, addr, b0, b1, 2, e);
        env_cmd_done(item);
        if (item.cpl_seen) begin
          took  = int'(item.cpl_first_valid - item.first_beat);
          moves = int'(item.cpl_beats[0][CPL_MOVES_LSB+:8]);
          $display(
              "%s: round %0d, %s injected %0d cycles after the first beat, status %s, %0d moves, completion after %0d cycles",
              name, n, what, e.from - item.first_beat, status_name(
              item.cpl_beats[0][CPL_STATUS_LSB+:8]), moves, took);
          if (took > worst) begin
            worst = took;
            worst_round = n;
          end
          checks++;
          if (took > UPDATE_LIMIT + ER_RBD_LIMIT)
            env_fail($sformatf(
                     "%s: round %0d completed after %0d cycles, over the update limit plus one rebuild (%0d)",
                     name,
                     n,
                     took,
                     UPDATE_LIMIT + ER_RBD_LIMIT
                     ));
        end

        // the next command on the profile reads the rebuilt word
        er_neighbours(a, 2);
        // An index entry is read only by commands and the scrubber, so a move
        // of the insert or of restoration can write over it before any read
        // finds the error; the row bounds and free bitmaps are checked on
        // every cycle and always report.
        er_read(REG_STAT_RESTORE, restored_after);
        if (kind == 0 && (moves > 0 || restored_after != restored_before)) begin
          er.may_vanish(e);
          $display(
              "%s: round %0d, %0d moves and %0d restoration moves may have written over the entry",
              name, n, moves, restored_after - restored_before);
        end
        er_wait_counts($sformatf("round %0d", n), ER_REPAIR_WAIT);
        env_idle(400);
        er_check_counts($sformatf("round %0d: %s", n, what));
      end
      er_stop = 1'b1;
    end
  join
  env_drain();
  measure_count("late_ded_placement_update_max", longint'(worst), "cycles",
                longint'(UPDATE_LIMIT + ER_RBD_LIMIT), worst <= UPDATE_LIMIT + ER_RBD_LIMIT);
  $display("%s: longest completion in round %0d", name, worst_round);
  er_expect_idle_repair(name);
  er_readback();
  begin
    string fault;
    er_restore_rest(name);
    er_readback();
    fault = model.position_order_fault(ER_PROF_A);
    checks++;
    if (fault != "")
      env_fail($sformatf("%s: reported positions out of rule order: %s", name, fault));
  end
  er_finish(name);
endtask

// ============================================================================
// ridmap_sec_writeback
// ============================================================================

// A single-bit error in a rule ID map entry is read by a READ just after a
// READ of a rule whose shadow record holds a single-bit error, while the
// rebuild of that rule's row reads the same bank. The rebuild's own reads
// neither report nor write back the record, so the engine's read finds it
// and its write-back competes with the map entry's. The delay is swept.
// The map entry must be written back: the error is counted once, later reads
// of the entry more than 128 cycles on find nothing, and a second flip in
// the entry is a single-bit error again, not a lost entry.
task automatic er_ridmap_writeback(int rounds);
  string name = "ridmap_sec_writeback";
  acl_rule all[$];

  er_begin();
  model.inject_present[ET_RIDMAP] = 1'b1;
  model.inject_present[ET_SHADOW] = 1'b1;
  er_profile(ER_PROF_A, 0);
  er_profile(ER_PROF_B, 1);
  er_fill(ER_PROF_A, 20);
  er_fill(ER_PROF_B, 20);
  er_restore_rest(name);
  er_read_pct = 0;

  env_set_line_rate();
  fork
    er_lookups();
    begin
      for (int n = 0; n < rounds; n++) begin
        acl_rule      target;
        acl_rule      skip            [$];
        acl_rule      other;
        int           other_pos;
        int           row = 2 + n % 2;
        int           delay = 4 * n;
        acl_err_event e;
        acl_err_event rb;
        acl_cmd_item  record_read;

        model.rules_of(ER_PROF_A, all);
        target = all[rnd_pick(all.size())];
        er_rule_in_row(ER_PROF_B, row, skip, other, other_pos);
        if (other == null) continue;

        // a record error that an engine read finds during the rebuild
        er_inject($sformatf("round %0d: record of rule %0d", n, other.rid), ET_SHADOW,
                  er_shadow_addr(row, other_pos % SLOTS), 4 + n, 4 + n, 1, e);
        er_inject($sformatf("round %0d: rebuild of row %0d", n, row), ET_ARRAY, er_array_addr(
                  row, ER_STAGE_ZERO_LO + n % 14, 0), er_check_bit(n % 3), er_check_bit(3 + n % 3),
                  2, rb);
        er.reach_word(rb, row, ER_STAGE_ZERO_LO + n % 14, 0);
        er_inject_prep(24'(target.rid), n % 8, n % 8);
        er_wait_flag(rb, 2000);
        env_cmd_start(rnd_simple_cmd(OP_READ, other.rid), record_read);
        env_idle(delay);
        er_inject_go($sformatf("round %0d: map entry of rule %0d", n, target.rid), ET_RIDMAP,
                     24'(target.rid), n % 8, n % 8, 1, e);
        rv_command("READ over the map error", rnd_simple_cmd(OP_READ, target.rid), ST_OK);
        rv_status("READ of the record with the single-bit error", record_read, ST_OK);
        er_wait_clean(rb);
        er_wait_counts($sformatf("round %0d", n), ER_REPAIR_WAIT);
        env_idle(300);
        er_check_counts($sformatf("round %0d: map entry read %0d cycles into the rebuild", n, delay
                        ));

        // reads well after the entry was freed find the entry corrected
        for (int k = 0; k < 3; k++) begin
          env_idle(200);
          rv_command("READ after the write-back", rnd_simple_cmd(OP_READ, target.rid), ST_OK);
        end
        env_idle(300);
        er_check_counts($sformatf("round %0d: map entry not found again", n));

        // a second flip is a single-bit error again
        er_inject($sformatf("round %0d: second flip in the map entry of rule %0d", n, target.rid),
                  ET_RIDMAP, 24'(target.rid), 8 + n % 5, 8 + n % 5, 1, e);
        rv_command("READ over the second flip", rnd_simple_cmd(OP_READ, target.rid), ST_OK);
        er_wait_counts($sformatf("round %0d, second flip", n), ER_REPAIR_WAIT);
        env_idle(300);
        er_check_counts($sformatf("round %0d: second flip", n));
      end
      er_stop = 1'b1;
    end
  join
  env_drain();
  er_expect_idle_repair(name);
  er_readback();
  er_finish(name);
  model.inject_present[ET_RIDMAP] = 1'b0;
  model.inject_present[ET_SHADOW] = 1'b0;
endtask

// ============================================================================
// A full error log
// ============================================================================

// Single-bit errors in more action words than the log holds, one at a time,
// each found by lookups or the scrubber before the next goes in. The first
// 16 are logged in order, the rest are counted as dropped.
task automatic er_log_overflow(int words);
  string              name = "log_overflow";
  acl_rule            all                   [$];
  int                 positions             [$];
  int unsigned        sec                   [8];
  int unsigned        ded                   [8];
  int                 entries;
  int unsigned        dropped;
  bit                 overflow;
  bit          [31:0] head0;
  bit          [31:0] head1;
  bit          [31:0] data;

  er_begin();
  er_profile(ER_PROF_A, 0);
  er_fill(ER_PROF_A, words);
  er_restore_rest(name);
  model.rules_of(ER_PROF_A, all);

  env_set_line_rate();
  fork
    er_lookups();
    begin
      for (int n = 0; n < words; n++) begin
        acl_err_event e;
        int           pos;
        er_pos_of(all[n].rid, pos);
        positions.push_back(pos);
        er_targets.delete();
        er_targets.push_back(all[n]);
        er_inject($sformatf("single-bit error %0d in the action word of rule %0d", n, all[n].rid),
                  ET_ACTION, 24'(pos), 5 + n % 60, 5 + n % 60, 1, e);
        er_wait_counts($sformatf("action word %0d", n), ER_REPAIR_WAIT);
        env_idle(300);
      end

      // counts, log size, dropped entries and the interrupt
      er_peek(sec, ded, entries, dropped, overflow);
      expect_eq({name, ": ERR[2].SEC"}, longint'(sec[ET_ACTION]), longint'(words));
      expect_eq({name, ": log entries"}, longint'(entries), longint'(ER_LOG_DEPTH));
      expect_eq({name, ": dropped entries"}, longint'(dropped), longint'(words - ER_LOG_DEPTH));
      expect_eq({name, ": IRQ_RAW.LOG_OVERFLOW"}, longint'(overflow), 1);
      er_read(REG_IRQ_PENDING, data);
      expect_eq({name, ": IRQ_PENDING.LOG_OVERFLOW"}, longint'(data[IRQ_LOG_OVERFLOW]), 1);

      // the oldest 16 errors, in the order they were found
      for (int n = 0; n < ER_LOG_DEPTH; n++) begin
        er_read(REG_LOG_HEAD0, head0);
        er_read(REG_LOG_HEAD1, head1);
        expect_eq($sformatf("%s: table of log entry %0d", name, n),
                  longint'(head0[LH0_TABLE_LSB+:3]), longint'(ET_ACTION));
        expect_eq($sformatf("%s: kind of log entry %0d", name, n), longint'(head0[LH0_KIND]), 0);
        expect_eq($sformatf("%s: address of log entry %0d", name, n), longint'(head1[23:0]),
                  longint'(positions[n]));
        reg_wr(REG_LOG_POP, 32'd1);
      end
      er_read(REG_LOG_STATUS, data);
      expect_eq({name, ": log entries after popping"}, longint'(data[LS_COUNT_LSB+:8]), 0);
      er_read(REG_LOG_HEAD0, head0);
      expect_eq({name, ": LOG_HEAD0 of the empty log"}, longint'(head0), 0);

      er_drop_base += dropped;
      reg_wr(REG_IRQ_RAW, 32'h3F);
      for (int t = 0; t < 8; t++) reg_wr(reg_err_sec(t), 0);
      er.clear_counts();
      er_stop = 1'b1;
    end
  join
  env_drain();
  er_expect_idle_repair(name);
  er_finish(name);
endtask


// ============================================================================
// inj_race: a single-bit shadow injection meeting a command's write
// ============================================================================

localparam int RACE_RULES = 8;

typedef enum int {
  RACE_DELETE,
  RACE_ACTION_ONLY,
  RACE_FULL_MODIFY
} race_command_e;

er_round_t race_log = '{tag: "RACE", label: "", fails: 0, first: ""};
int race_round_count;

task automatic race_command(string what, cmd_beats_t beats, bit [7:0] expected,
                            output acl_cmd_item item);
  env_cmd_start(beats, item);
  env_cmd_done(item);
  er_round_status(race_log, what, item, expected);
endtask

// GO alone, placed by its later handshake; the address and bits were
// written ahead. The shadow side reports only what a read finds, so a flip
// that the command's write replaced is never counted.
task automatic race_go(string name, bit [2:0] table_id, bit [23:0] addr, int bit_index,
                       output acl_err_event e, output longint placed);
  acl_axil_write w;
  bit            busy;
  e = er.add(name, table_id, addr, bit_index, bit_index, 1, sys.cycle, ER_NEVER);
  if (table_id == ET_SHADOW) er_any_syndrome();
  er_go_wait(table_id, 1, e, 1'b1, w, busy);
  placed = e.from;
  if (busy)
    er_round_fail(race_log, $sformatf("injection still busy after %0d cycles", ER_GO_LIMIT));
  er.may_vanish(e);
endtask

task automatic race_scrub_passes(int passes);
  checks++;
  er_wait_passes(race_log, passes, 40000);
endtask

// Double-bit errors in the valid words of the rows and in one action word,
// rebuilt from the shadow records while lookups run. Lookups after the
// rebuild must give the model's answer. The action word of a free position
// is read by the scrubber alone.
task automatic race_rebuild(string what, int rows[$], int action_pos, acl_rule winner);
  acl_err_event flagged[$];
  acl_err_event e;
  foreach (rows[i]) begin
    er_inject($sformatf("%s: valid word of row %0d", what, rows[i]), ET_VALID, er_valid_addr(
              rows[i], 0), (1 + i) % SLOTS, (4 + i) % SLOTS, 2, e);
    er.reach_row(e, rows[i]);
    flagged.push_back(e);
  end
  er_inject($sformatf("%s: action word of position %0d", what, action_pos), ET_ACTION,
            24'(action_pos), 3, 41, 2, e);
  if (winner != null) begin
    er.reach_winner(e, action_pos / SLOTS, winner.rid);
    flagged.push_back(e);
  end
  foreach (flagged[i]) begin
    er_wait_flag(flagged[i]);
    er_wait_clean(flagged[i]);
  end
  race_scrub_passes(2);

  // no rebuild left open to write over the next step's words
  begin
    bit     [31:0] status;
    longint        start = sys.cycle;
    do begin
      er_read(REG_STATUS, status);
      if (status[STATUS_REPAIR]) env_idle(50);
    end while (status[STATUS_REPAIR] && sys.cycle - start < 4000);
    checks++;
    if (status[STATUS_REPAIR])
      er_round_fail(race_log, $sformatf("%s: STATUS.REPAIR still set", what));
  end
  env_idle(300);
endtask

// insert of a rule at the priority of a deleted one, which has its own key
function automatic cmd_beats_t race_insert(int rid, acl_rule like, bit same_key);
  bit [383:0] value;
  bit [383:0] mask;
  if (same_key) begin
    value = like.value;
    mask  = like.mask;
  end else er_rule_key($urandom(), value, mask);
  return rnd_rule_cmd(
      OP_INSERT,
      rid,
      ER_PROF_A,
      1'b0,
      like.prio,
      {
        32'hB0B0_0000 | 32'(rid), $urandom()
      },
      value,
      mask
  );
endfunction

// A deleted rule: READ answers RID_UNKNOWN, the rows are rebuilt, an INSERT
// of its rule ID answers OK, and inserts of its priority fill its gap until
// one takes its old position, which must answer OK. Then the row is rebuilt
// again with the new rule there.
task automatic race_after_delete(acl_rule rule, int old_pos);
  acl_cmd_item item;
  acl_rule     all               [$];
  acl_rule     at_old = null;
  int          above = -1;
  int          below = POSITIONS;
  int          gap;
  int          rows              [$];
  int          pos;

  race_command("READ of the deleted rule", rnd_simple_cmd(OP_READ, rule.rid), ST_RID_UNKNOWN, item);
  er_targets.delete();
  er_targets.push_back(rule);
  rows.push_back(old_pos / SLOTS);
  race_rebuild("after the delete", rows, old_pos, null);

  model.rules_of(ER_PROF_A, all);
  foreach (all[i]) begin
    if (all[i].prio > rule.prio && all[i].pos > above) above = all[i].pos;
    if (all[i].prio < rule.prio && all[i].pos < below) below = all[i].pos;
  end
  gap = below - above - 1;

  race_command($sformatf("INSERT of rule ID %0d", rule.rid), race_insert(rule.rid, rule, 1'b1),
               ST_OK, item);
  for (int n = 0; item.cpl_seen && n < gap; n++) begin
    if (item.cpl_beats[0][CPL_STATUS_LSB+:8] != ST_OK) break;
    pos = item.cpl_beats[0][CPL_POS_LSB+:16];
    if (pos == old_pos) begin
      at_old = model.rid_rule[item.cpl_beats[0][CPL_RID_LSB+:12]];
      break;
    end
    if (n == gap - 1) break;
    race_command($sformatf("INSERT of rule ID %0d in the gap", er_rid_next), race_insert(
                 er_rid_next, rule, 1'b0), ST_OK, item);
    er_rid_next++;
  end
  checks++;
  if (at_old == null) begin
    er_round_fail(race_log, $sformatf(
                  "no insert of priority %0d took position %0d", rule.prio, old_pos));
    return;
  end
  er_targets.push_back(at_old);
  race_rebuild("after the insert", rows, old_pos, at_old);
endtask

// One command with the GO write's later handshake lead cycles after the
// command is queued (before it when negative). Offset and span are
// counted from the first beat's handshake.
task automatic race_round(race_command_e command, bit [2:0] table_id, int word, int lead,
                          output int offset, output int span, output int errors);
  acl_rule              all          [$];
  acl_rule              rule;
  acl_rule              current;
  int                   pos;
  int                   new_pos;
  int                   bit_index;
  int                   rows         [$];
  int                   start_errors;
  bit           [ 23:0] addr;
  bit           [ 63:0] new_action;
  bit           [ 15:0] new_prio;
  bit           [383:0] value;
  bit           [383:0] mask;
  bit           [ 31:0] restored;
  cmd_beats_t           beats;
  acl_cmd_item          item;
  acl_cmd_item          race_item;
  acl_err_event         e;
  longint               placed;

  start_errors   = env.total_errors();
  race_log.fails = 0;
  er_begin(0);
  er_rid_next = 0;
  er_profile(ER_PROF_A, 0);
  er_fill(ER_PROF_A, RACE_RULES);
  model.rules_of(ER_PROF_A, all);
  rule = all[rnd_pick(all.size())];
  er_pos_of(rule.rid, pos);

  if (table_id == ET_RIDMAP) begin
    addr = 24'(rule.rid);
    bit_index = race_round_count % ($clog2(POSITIONS) + 1);
  end else begin
    addr = er_shadow_addr(pos / SLOTS, pos % SLOTS, word);
    bit_index = (word == 7) ? 8 + race_round_count % 8 : race_round_count % 4;
  end
  race_round_count++;
  er_inject_prep(addr, bit_index, bit_index);

  new_action = {32'hC0DE_0000 | 32'(rule.rid), $urandom()};
  case (command)
    RACE_DELETE: beats = rnd_simple_cmd(OP_DELETE, rule.rid);
    RACE_ACTION_ONLY: beats = rv_action_only(rule.rid, ER_PROF_A, new_action);
    default: begin
      // the new copy goes to the far end of the order
      new_prio = (rule.prio > 38000) ? 16'd1000 : 16'd65000;
      er_rule_key($urandom(), value, mask);
      beats = rnd_rule_cmd(OP_MODIFY, rule.rid, ER_PROF_A, 1'b0, new_prio, new_action, value, mask);
    end
  endcase

  er_targets.delete();
  er_targets.push_back(rule);
  er_read_pct = 50;
  env_set_lk_rate(50);
  er_stop = 1'b0;
  fork
    er_lookups();
    begin
      env_idle(200);

      // the race
      axil.max_delay = 0;
      fork
        begin
          if (lead > 0) env_idle(lead);
          race_go(race_log.label, table_id, addr, bit_index, e, placed);
        end
        begin
          if (lead < 0) env_idle(-lead);
          env_cmd_start(beats, race_item);
          env_cmd_done(race_item);
        end
      join
      axil.max_delay = 2;
      offset = int'(placed - race_item.first_beat);
      span = int'(race_item.cpl_first_valid - race_item.first_beat);
      $display(
          "RACE %s: rule %0d at position %0d, bit %0d, GO %0d cycles after the first beat, completion after %0d",
          race_log.label, rule.rid, pos, bit_index, offset, span);
      er_round_status(race_log, "raced command", race_item, ST_OK);

      // No scrub pass ran before this point, so that only the command met the
      // injection on the shadow port. Passes now run back to back.
      reg_wr(REG_SCRUB_IVL, 32'd1);

      // the outcome
      case (command)
        RACE_DELETE: race_after_delete(rule, pos);
        RACE_ACTION_ONLY: begin
          current = model.rid_rule[rule.rid];
          er_targets.delete();
          er_targets.push_back(current);
          race_command("READ after the MODIFY", rnd_simple_cmd(OP_READ, rule.rid), ST_OK, item);
          if (item.cpl_seen && item.cpl_beats[0][CPL_STATUS_LSB+:8] == ST_OK) begin
            er_round_expect(race_log, "action read after the MODIFY",
                            longint'(item.cpl_beats[0][CPL_ACT_LSB+:64]), longint'(new_action));
            er_round_expect(race_log, "position read after the MODIFY",
                            longint'(item.cpl_beats[0][CPL_POS_LSB+:16]), longint'(pos));
          end
          rows.push_back(pos / SLOTS);
          race_rebuild("after the MODIFY", rows, pos, current);
          race_command("DELETE after the MODIFY", rnd_simple_cmd(OP_DELETE, rule.rid), ST_OK, item);
          race_after_delete(current, pos);
        end
        default: begin
          new_pos = race_item.cpl_beats[0][CPL_POS_LSB+:16];
          current = model.rid_rule[rule.rid];
          er_targets.delete();
          er_targets.push_back(current);
          race_command("READ after the MODIFY", rnd_simple_cmd(OP_READ, rule.rid), ST_OK, item);
          if (item.cpl_seen && item.cpl_beats[0][CPL_STATUS_LSB+:8] == ST_OK) begin
            er_round_expect(race_log, "action read after the MODIFY",
                            longint'(item.cpl_beats[0][CPL_ACT_LSB+:64]), longint'(new_action));
            er_round_expect(race_log, "priority read after the MODIFY",
                            longint'(item.cpl_beats[0][CPL_PRIO_LSB+:16]), longint'(new_prio));
            er_read(REG_STAT_RESTORE, restored);
            if (restored == 0)
              er_round_expect(race_log, "position read after the MODIFY",
                              longint'(item.cpl_beats[0][CPL_POS_LSB+:16]), longint'(new_pos));
          end
          rows.push_back(pos / SLOTS);
          if (new_pos / SLOTS != pos / SLOTS) rows.push_back(new_pos / SLOTS);
          race_rebuild("after the MODIFY", rows, new_pos, current);
          race_command("DELETE after the MODIFY", rnd_simple_cmd(OP_DELETE, rule.rid), ST_OK, item);
          race_after_delete(current, new_pos);
        end
      endcase

      // the injected bit counted once at most, every rebuild counted once
      er_wait_counts(race_log.label, ER_REPAIR_WAIT);
      env_idle(300);
      er_check_counts(race_log.label);
      er_stop = 1'b1;
    end
  join
  env_drain();
  er_expect_idle_repair(race_log.label);
  foreach (er.events[i]) begin
    acl_err_event x = er.events[i];
    if (x.flips != 2 || x.reach == ER_READ_NONE) continue;
    checks++;
    if (x.fails == 0 || x.closed < 0)
      er_round_fail(race_log, $sformatf("%s: not flagged and repaired", x.name));
  end
  errors = env.total_errors() - start_errors;
endtask

// Rounds until every offset from the first beat to the completion has been
// hit once. The masters add no delay, so the offset follows the lead by a
// constant that each round measures again.
task automatic race_sweep(string name, race_command_e command, bit [2:0] table_id, int word = 7);
  string verdict            [int];
  int    lead_to_offset = 0;
  int    span_max = -1;
  int    rounds = 0;
  int    target = 0;
  string failing = "";
  string case_name;

  case (command)
    RACE_DELETE:      case_name = "DELETE";
    RACE_ACTION_ONLY: case_name = "action-only MODIFY";
    default:          case_name = "full MODIFY";
  endcase
  if (table_id == ET_RIDMAP) case_name = {case_name, ", map entry"};
  else if (word == 7) case_name = {case_name, ", record meta word"};
  else case_name = $sformatf("%s, record key word %0d", case_name, word);
  while (span_max < 0 || target <= span_max) begin
    int offset;
    int span;
    int errors;
    int lead;
    if (verdict.exists(target)) begin
      target++;
      continue;
    end
    if (span_max >= 0 && rounds >= 2 * (span_max + 1) + 4) break;
    lead = target - lead_to_offset;
    race_log.label = $sformatf("%s, %s, GO aimed at %0d", name, case_name, target);
    race_round(command, table_id, word, lead, offset, span, errors);
    lead_to_offset = offset - lead;
    if (span > span_max) span_max = span;
    rounds++;
    if (!verdict.exists(offset))
      verdict[offset] = (errors == 0) ? "pass" : $sformatf(
          "FAIL, %0d errors, first: %s",
          errors,
          (race_log.fails > 0) ? race_log.first : "scoreboard"
      );
    $display("RACE %s, %s: GO %0d cycles after the first beat: %s", name, case_name, offset,
             verdict[offset]);
  end

  foreach (verdict[o])
    if (verdict[o] != "pass" && o >= 0 && o <= span_max) failing = {failing, $sformatf(" %0d", o)};
  for (int o = 0; o <= span_max; o++) begin
    checks++;
    if (!verdict.exists(o))
      env_fail($sformatf(
               "%s, %s: GO never placed %0d cycles after the first beat", name, case_name, o));
  end
  $display("RACE SUMMARY %s, %s: %0d rounds, offsets 0 to %0d, failing:%s", name, case_name,
           rounds, span_max, (failing == "") ? " none" : failing);
endtask

task automatic race_test(string name);
  race_round_count = 0;
  case (name)
    "inj_race_delete": begin
      race_sweep(name, RACE_DELETE, ET_SHADOW, 7);
      race_sweep(name, RACE_DELETE, ET_SHADOW, 0);
    end
    "inj_race_modify": begin
      race_sweep(name, RACE_ACTION_ONLY, ET_SHADOW, 7);
      race_sweep(name, RACE_ACTION_ONLY, ET_SHADOW, 0);
    end
    default: begin
      race_sweep(name, RACE_DELETE, ET_RIDMAP);
      race_sweep(name, RACE_FULL_MODIFY, ET_RIDMAP);
    end
  endcase
endtask

# Reference model API

The reference model is the class `acl_model` in package `acl_model_pkg`
(dv/top/acl_model.sv). It imports `acl_tb_pkg` and uses its types
(`lk_beat_t`, `lk_user_t`, `rs_beat_t`, `cmd_beat_t`, `cmd_beats_t`) and
format constants. It is written from doc/interface.rst only and is
timing-free: the scoreboard tells it what happened and in which order, and
gives it the version windows of each lookup.

## 1. Versions

The model keeps two version counters, both 0 after `reset()`.

| Counter | Steps on | Meaning of version n |
|---|---|---|
| Command version (`cver`) | every `command()` or `command_cpl()` call, refused or not | table after the first n commands |
| Configuration version (`gver`) | every `reg_write()` call | registers after the first n writes |

Every command and every register write is a step, even when it changes
nothing, so the scoreboard can number them itself: the k-th command sent
after reset is command version k. `command()` and `reg_write()` return the
new version number, and after `command_cpl()` it is in `cver_now`.

A lookup is checked against a range of each: `[cver_lo, cver_hi]` and
`[gver_lo, gver_hi]`, computed by the scoreboard from the windows of
section 11.1 of the datasheet. The table is taken at one command version in
the range (commands take effect as a prefix). Each configuration register
used by the lookup (profile control, miss action, fail-safe action, damage
mark, each range checker) is taken independently at any version in the
range, because the datasheet only promises old-or-new per register. The
model enumerates the combinations that make a difference (at most 2^12; more
than that is reported as a check failure with a reason, never as a pass).

Commands and register writes must be given to the model in the order the
block takes them: commands in command order, register writes in the order of
their later handshake (address or data), and both merged by cycle with a
completion ahead of a write of the same cycle. The scoreboard gives a command
to the model with its completion (`command_cpl()`), because the block chooses
where a new rule goes among rules of equal priority and reports it there. A
BIND is given at the first valid cycle of its one-beat completion, even while
the stream holds it, because `BIND[p]` and the key type lock follow the new
binding from that cycle (datasheet 13.5); other commands are given when their
completion is taken. Before each `reg_write()` the scoreboard sets
`ktype_hold[f]` for every profile f named by a BIND (UNBIND clear, a pair of
the build, one beat) whose first beat came in or before the write's later
handshake and whose completion is not yet valid. A write that changes KTYPE of
a bound or held profile answers SLVERR and changes nothing. A version must have been
created before a lookup range refers to it, so the scoreboard holds each
result until every command that its window can include has completed, and
checks results in order. Stimulus that reads the model sees only completed
commands and keeps its own account of the commands in flight.

## 2. Calls

```systemverilog
import acl_tb_pkg::*;
import acl_model_pkg::*;

acl_model m = new();

m.reset();                                   // block reset: all state, versions 0

// commands with the block's completion: returns 1 when seen is allowed,
// else 0 with a reason; cpl is the completion the model takes
bit ok = m.command_cpl(beats, seen, cpl, reason);   // cver_now is the new version

// commands without a completion: returns the new cver; cpl holds the
// model's own completion. Changes the table only when the status is OK.
int unsigned v = m.command(beats, cpl);      // beats: cmd_beats_t, cpl: cmd_beats_t

// register writes and reads; returns the new gver, resp is the expected BRESP
int unsigned g = m.reg_write(addr, data, strb, resp);
bit ok = m.reg_read_check(addr, data, resp, settled, reason);
m.reg_read_expect(addr, settled, data, care, resp);   // care: bits that must match

// lookups
rs_beat_t r = m.expected(tdata, tuser, cver, gver);
bit ok = m.check(tdata, tuser, result, cver_lo, cver_hi, gver_lo, gver_hi, reason);

m.retire(cver_min, gver_min);                // history below is no longer needed
string f = m.position_order_fault(prof);     // empty when reported positions follow rule order
m.ktype_hold[prof] = 1;                      // a BIND of prof is between first beat and completion
m.chain_through(pos, rids);                  // rules a chain in flight moves through pos
bit [31:0] b = m.bind_value(pair);           // BIND[pair] after the completions given
m.placement_wait[pair] = 1;                  // a placement word of the pair is not yet past its bound
m.record_unknown(pos);                       // a lost record of a free position was rewritten
bit b = m.irq_expected();                    // level of irq when settled

// counters: every checked result, with the cycles it was accepted and valid
m.count_result(tuser, result, cver_lo, cver_hi, accept, result_valid);
bit ok = m.snap_check(rid, clear, t_from, t_to, pkt, bytes, err, reason);

// statistics the scoreboard feeds
m.lookup_accepted();                         // one per accepted lookup
m.lookups_idle = ...;                        // no lookup queued, in flight or unchecked
```

### 2.1 Completions

`command_cpl()` compares every beat of the completion exactly, except the
fields that the datasheet leaves to the block:

| Command | Field | Check |
|---|---|---|
| OK INSERT, OK full MODIFY | PRED, PREDV | PREDV 0 with PRED 0, or PRED names a rule of the profile other than the rule itself. The new rule is put right after it (first when PREDV is 0), and no rule of lower priority may then come ahead of it and none of higher priority after it. |
| OK INSERT, OK full MODIFY | POS | a position of a pair bound to the profile (the even row for a wide pair). It becomes the rule's known position. |
| OK INSERT, OK full MODIFY | MOVES | any value |
| OK action-only MODIFY, OK READ | POS | as above; it refreshes the rule's known position |
| INSERT, full MODIFY | STATUS | OK or TABLE_FULL while a bound pair of the profile may hold no rule and the profile has more than one pair; OK or LOST_RECORD while a shadow record of the profile's positions is lost (either row of a wide pair). Status 0x08 (MOVE_NEEDED) is no status of the datasheet any more and is never allowed: a placement that needs moves is made with them |
| BIND | STATUS | OK or PAIR_NOT_EMPTY unless the pair surely holds a rule (the profile's other pairs cannot take its rules) or surely holds none (the profile has no rule) |

Where a status may go either way, the model takes the one seen and changes
the table to match. Where a field is not allowed, the model keeps its own
answer and places a new rule after the last rule of its priority or higher,
so later checks stay meaningful. `command()` without a completion does the
same and fills PRED and PREDV to match, with POS and MOVES zero.

The known position of a rule is the last one the block reported. Moves and
restoration change positions without a report (section 10 of the
datasheet), so the model uses positions only for the choices in the table
above and for injection addresses, never for a lookup result.

### 2.2 Counters

`count_result()` is called by the scoreboard for every result that passed
`check()`, with the same command versions. A HIT whose action has COUNT set
is counted against its rule ID when the rule that gives the result counts
from the rule ID's latest INSERT; where only an earlier rule with the same ID
can give it, the hit was cleared by that INSERT; where both can, the hit may
or may not count. The counter took the hit between `accept` and
`result_valid`.

`snap_check()` checks a snapshot taken between `t_from` (the SNAP_CTRL
write) and `t_to` (the cycle DONE was read as 1). Hits that the counter took
before `t_from` must be in it, hits of lookups accepted after `t_to` must
not, and any hit in between may be. A clearing snapshot takes its own values
off the count, so every hit is counted once over the snapshots. Call it once
every lookup accepted by `t_to` has been checked (`sb.checked_through(t_to)`)
and before any later INSERT of the rule ID. After a double-bit error in a
counter word the value is not compared until the next INSERT (or clearing
snapshot) of the rule ID, and the sticky error bit must read 1; after that
INSERT the sticky bit is not compared.

SNAP_STATUS, SNAP_PKT and SNAP_BYTE are not compared by `reg_read_check()`
once a snapshot has been taken since reset, because they follow timing; the
tests compare them through `snap_check()`.

`check()` returns 1 when the result equals the answer for some allowed
choice of versions, and 0 otherwise with `reason` holding the lookup, the
result seen, and every allowed answer. `expected()` gives the one answer at
exact versions.

`reg_read_check()` with `settled = 1` assumes every command given to the
model has completed and every register write has had its response. With
`settled = 0` the fields that in-flight commands or injections can change
(STATUS, IRQ, ERR, LOG, STAT, BIND, INJ_CTRL.GO) are not compared. Fields the
model cannot know are never compared: STATUS.INIT_DONE and ENGINE_BUSY, the
log syndrome, STAT_UPD_MAX, STAT_BUBBLES, STAT_MOVES (restoration moves rules
with no command), SCRUB_PASSES, SNAP_CTRL.GO, CTRL.SCRUB_EN of a build
without the scrubber and reserved bits of RW registers. STAT_LOOKUPS is
compared while `lookups_idle` is set, unless STATS_CLEAR was written while
lookups were in flight. STAT_REBUILDS, STAT_RBD_MAX and STATUS.REPAIR are
compared (as zero) until an injection into the array, valid, action or
shadow table in a build with the scrubber.

`features` holds the FEATURES value the model expects (the datasheet's
figure for the current build), and the registers and tables of an absent
feature read zero.

## 3. What the model covers

- Rule order per profile as the block reports it through PRED, checked to
  keep priorities, and every lookup answered by a linear scan in that order.
  `position_order_fault()` compares that order with the last reported
  positions. Moves change positions without a report, so a test calls it
  only after reading every rule back while restoration is at rest
  (`STAT_RESTORE` steady).
- Key building for IPv4, IPv6 and L2 profiles with every optional field and
  the header-valid rules, and the 32 range checkers (section 4 and 6).
- Every command with every check of section 9.3 in order. TABLE_FULL when
  the profile has no free position by count (the old copy of a full MODIFY
  counted as occupied), and the statuses that depend on positions as in
  section 2.1. The completion fields of section 9.2: the header RID echoed
  by BIND and FENCE, READ beats with wildcard bits zero (in the proof build
  only the low 12 bits of each half are stored), and PRED, POS and MOVES as
  in section 2.1. No status 0x08 is taken (MOVE_NEEDED was removed from
  the datasheet and the register header).
- Counters per rule ID (section 2.2), cleared by INSERT and kept by MODIFY
  and moves, snapshots with and without clear, and single and double errors
  injected into counter words (ERR and log of table 6, COUNTER_ERROR and the
  sticky error bit).
- Every register of the map with its reset value and access type, SCRUB_IVL
  (360,000 cycles at reset when the scrubber is built), SNAP_CTRL, and the
  statistics STAT_CMDS, STAT_REFUSED and STAT_LOOKUPS.
- Registers: reset values, RW storage with byte strobes, the shared `_LO`
  staging register, SLVERR on KTYPE 3 or a KTYPE change of a bound profile
  (only KTYPE 3 while the control register is damaged), SLVERR on every
  `_HI` write while the staging register holds a double-bit error, BIND
  registers (all zero while unbound), absent features reading zero,
  ERR/LOG/IRQ for configuration injections. A damage mark is cleared only
  by a write of every byte (byte 0 for a control register, the `_HI` write
  for an action).
- Configuration injection at 0x0600 reaches the staging register. Injection
  addressed to anything but a range checker, a profile control register,
  the `_LO` offset of an action or 0x0600 does nothing, as section 13.7 of
  the datasheet says (BIND registers and `_HI` offsets included).
- Configuration injection (INJ_CTRL table 7): one bit changes nothing and is
  counted and logged as SEC; two bits mark the profile (or, for a range
  checker, every profile) damaged until the register is rewritten, so lookups
  give the fail-safe action with the error flag.
- Lost records: a double-bit injection into the rule ID map entry of a rule
  ID leaves the answers to INSERT, DELETE, MODIFY and READ of it unchanged,
  because the map scan rebuilds the entry before the command is answered.
  Only while a shadow record is lost, or once one has been lost while the
  entry was damaged, may the scan fail, and then LOST_RECORD (check 2) or
  the rebuilt answer is taken until the block gives the rebuilt one. One
  into a shadow record gives LOST_RECORD to READ and action-only
  MODIFY of its rule (check 5) and to an INSERT or full MODIFY placed on that
  slot (check 9). DELETE and full MODIFY of the rule are accepted and clear
  the loss. An INSERT or full MODIFY that answers OK writes a new record at
  its reported position and clears a loss there, because placement never
  takes a position whose record is lost (datasheet 9.3 check 9). A READ or
  action-only MODIFY that answers OK clears a loss at its reported position
  too, because it shows the rule's record whole (check 5), and a move puts a
  rule only on a whole record and writes it (sections 10.3 and 10.4). A rule
  whose known position the block has since reported for another rule has
  moved, so a loss at that position is not taken as its loss until the block
  reports the rule again. Lookups are not changed by any of these.
- A free bitmap word, row bound or index entry whose rebuild reads the lost
  record of a position that holds no valid rule is rebuilt within a bound
  that is a time, so the test holds it. While the test keeps
  `placement_wait[pair]` set, a BIND of that pair may answer PAIR_NOT_EMPTY
  although the pair holds no rule, and INSERT and full MODIFY of its profile
  may answer LOST_RECORD. Once the bound has passed the test clears it, and
  calls `record_unknown(pos)` once a read of the shadow side has rewritten
  the record with the unknown state, after which the position no longer
  counts as lost. Both are cleared by `reset()`.
- A move chain changes positions without a report, so a test that injects a
  double-bit error into the record at a position that a chain in flight
  passes through names the rules the chain can move there with
  `chain_through()` before the `INJ_CTRL` write. READ and action-only
  MODIFY of each rule named may answer LOST_RECORD or OK, and the first
  answer decides whether that rule's record is lost from then on. The
  position may also have held no valid rule, so its record may be lost
  without any rule's. INSERT and full MODIFY of the profile may answer
  LOST_RECORD while any rule named is undecided or lost, and while the
  position is open. The position closes when the block reports a rule placed
  on it, or, when the injection hit a key word, when the test calls
  `record_unknown(pos)` after two scrub passes have ended since the
  injection. A lost meta word is rewritten only while the occupancy bits of
  the position and of the even row of its pair are clear (datasheet 11.6),
  which unreported moves hide from the model, so such a position stays open
  until a rule is placed on it. The error's count, log
  entry and interrupt bits are left open until reset, because a stale copy
  that the next move writes over is never reported.
- Shadow record errors (table 3): shadow reports are never dropped between
  the shadow side and the pending table (datasheet section 11.3), so each
  error is counted once in ERR[3] and logged once, and a double-bit error
  sets SHADOW_LOST once. A lost record is marked and reports nothing more
  until a DELETE or full MODIFY rewrites it, so a further injection into a
  marked record adds nothing. The model counts and logs the error at the
  injection; the block does so at the first read. Until the test calls
  `m.shadow_read()` (every injected shadow word has since been read by a
  command on the rule, a rebuild of its row or a scrub pass) the SEC, DED,
  SHADOW_LOST and LOG_OVERFLOW interrupt bits, the log, LOG_STATUS and ERR
  of tables other than 7 are not compared; after it they are compared
  exactly.
- Counter error events that find their queue of four full are counted in
  ERR[6] and as dropped log entries instead of being logged (section 12.3).
  Only a run of five consecutive rule IDs with counter errors can fill a
  queue, so once the injected counter errors form such a run the model
  keeps ERR[6] exact but compares neither the log count, the head entries
  nor the dropped count, and leaves LOG_OVERFLOW open (`log_flex`).

The model ignores injections into tables other than the configuration
table and the counters (when `FEATURES.COUNTERS` is 1) unless the test
declares them present. A test sets `inject_present[table]` to 1 to
have injections into the rule ID map (table 4) or the rule shadow (table 3)
modelled; it survives `reset()`. Shadow injections are counted and logged
as above.

Array, valid and action errors are not modelled by `acl_model`. The error
tests (dv/top/tests_errors.sv, tests_errfill.sv) model them, and the counts
and log of every table, in `acl_err_model` (dv/top/acl_err_model.svh):

- `add()` records an injection that must be counted once and logged once.
- `refused(e, rmin, rmax)`: the word of `e` found the 8-entry pending table
  full (section 11.3). It is counted at once and as a dropped log entry,
  and sets LOG_OVERFLOW; a read of the word refused last is not counted
  again while the table stays full, but a word refused before another one
  may be counted again by each later read that finds the table full. So the
  word is counted `1 + k` times with `rmin <= k <= rmax` (the final 1 when a
  later read finds an entry free and logs it), and the dropped count grows
  by `k`. A test sets `rmin = rmax = 1` while it is the only refused word,
  and widens `rmax` with `refused_upto()` to the number of reads that could
  find the table full once other words are refused.
- `queue_may_fill(e)`: a counter event that may find its queue full is
  counted either way and is either logged or counted as dropped.
- `may_vanish(e)`: the word of `e` may have been written over before any
  read found the error (a priority index entry rewritten by a move), so it
  is counted and logged once or not at all, and its interrupt event is left
  open.
- `er_check_counts()` holds every ERR count to its range, every log entry
  that is not optional to be present, the dropped count since the last
  check to its range, LOG_OVERFLOW to be set exactly when entries were
  dropped, and, since every counted error is either logged or dropped
  (section 13.6), the sum of all ERR counts less the log entries to equal
  the new dropped entries.

The model takes no time, so a test holds the completion times: after a
double-bit error that a command's placement reads late (section 11.6), the
command must complete within the update limit plus one rebuild time (850 +
850 cycles, section 16), and rule order is checked by the model as for any
command.

## 4. Open points of the datasheet (the model's choice)

- Shadow word addresses follow the log format of the datasheet:
  `acl_model::shadow_addr(row, slot, word)` gives bank = row bit 0, pair x
  slots + slot in [15:3] and the word in [2:0] (7, the meta record, by
  default). The datasheet writes 256 for the slot count, and a reduced build
  uses its own (32 in the small build), as it does for positions. A
  double-bit error in any word of the record loses the rule.
- A single-bit injection is taken as corrected and written back before the
  next injection into the same word. Tests leave room for a read in between.
- A counter injection addresses the rule ID in [11:0]. The model logs it at
  once, so a test reads ERR and the log only after hits have read the word.
- The datasheet does not say whether an INSERT clears the sticky counter
  error of its rule ID, so it is not compared after one.
- The datasheet does not say whether a command on a map entry whose scan met
  a lost record, after that record has been rewritten, starts a new scan or
  answers LOST_RECORD. The model takes either answer there.

## 5. Hooks for the random and review tests

dv/top/tests_random.sv is included inside module `tb_acl_top` after the
environment is built. It defines

```systemverilog
task automatic random_test(input string name, output bit known);
```

which runs the test `name` (`rand_small_*`, `rand_full_*` and the first
review-case and load tests) and sets `known` to 1, or sets `known` to 0 for a
name it does not own. dv/top/tests_review.sv is included after it and
defines `review_test()` in the same way for `modify_rerank`, `pair_protect`,
`lost_record` and `lost_rid_map`, dv/top/tests_update.sv defines
`update_test()` for the update load, burst, restoration, meeting and
random update stress tests, and
dv/top/tests_counters.sv defines `counter_test()` for the counter and
register tests. The top testbench calls them in turn for any name it does
not know itself, and prints TEST PASSED or TEST FAILED from its own counters
as for every other test.

The random tests use these names in `tb_acl_top` scope, provided by the
environment:

| Name | Kind | Use |
|---|---|---|
| `model` | `acl_model` handle | the scoreboard's model, read for stimulus |
| `env_cmd_send(cmd_beats_t beats)` | task, blocking until the packet is sent | command master with scoreboard tracking |
| `env_lk_send(lk_beat_t d, lk_user_t u)` | task, returns when queued | lookup source queue |
| `env_reg_write(addr, data, strb, output resp)` | task, blocking | AXI4-Lite write |
| `env_reg_read(addr, output data, output resp)` | task, blocking | AXI4-Lite read, checked by the scoreboard |
| `env_drain()` | task | wait until every command is completed and every lookup answered |
| `env_set_lk_rate(int percent)` | function | share of cycles with a lookup offered |
| `env_set_rs_ready(int percent)` / `env_set_cpl_ready(int percent)` | function | sink ready share, 100 for none |
| `env_idle(int cycles)` | task | wait cycles |
| `env_fail(string msg)` | function | count an error in the test |
| `env_seed` | int | value of +seed= |

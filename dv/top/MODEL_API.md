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
| Command version (`cver`) | every `command()` call, refused or not | table after the first n commands |
| Configuration version (`gver`) | every `reg_write()` call | registers after the first n writes |

Every command and every register write is a step, even when it changes
nothing, so the scoreboard can number them itself: the k-th command sent
after reset is command version k. Both calls return the new version number.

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
block takes them: commands in command order (call `command()` when the whole
packet has been sent, before any later command), register writes in the
order of their data handshakes. A version must have been created before a
lookup range refers to it.

## 2. Calls

```systemverilog
import acl_tb_pkg::*;
import acl_model_pkg::*;

acl_model m = new();

m.reset();                                   // block reset: all state, versions 0

// commands: returns the new cver; cpl holds the expected completion beats
// (tlast on the last one). Changes the table only when the status is OK.
int unsigned v = m.command(beats, cpl);      // beats: cmd_beats_t, cpl: cmd_beats_t

// register writes and reads; returns the new gver, resp is the expected BRESP
int unsigned g = m.reg_write(addr, data, strb, resp);
bit ok = m.reg_read_check(addr, data, resp, settled, reason);
m.reg_read_expect(addr, settled, data, care, resp);   // care: bits that must match

// lookups
rs_beat_t r = m.expected(tdata, tuser, cver, gver);
bit ok = m.check(tdata, tuser, result, cver_lo, cver_hi, gver_lo, gver_hi, reason);

m.retire(cver_min, gver_min);                // history below is no longer needed
bit b = m.irq_expected();                    // level of irq when settled
```

`check()` returns 1 when the result equals the answer for some allowed
choice of versions, and 0 otherwise with `reason` holding the lookup, the
result seen, and every allowed answer. `expected()` gives the one answer at
exact versions.

`reg_read_check()` with `settled = 1` assumes every command given to the
model has completed and every register write has had its response. With
`settled = 0` the fields that in-flight commands or injections can change
(STATUS, IRQ, ERR, LOG, STAT, BIND, INJ_CTRL.GO) are not compared. Fields the
model cannot know are never compared: STATUS.INIT_DONE and ENGINE_BUSY, the
log syndrome, STAT_UPD_MAX, STAT_BUBBLES, STAT_LOOKUPS, CTRL.SCRUB_EN and
reserved bits of RW registers.

## 3. What the model covers

- Key building for IPv4, IPv6 and L2 profiles with every optional field and
  the header-valid rules, and the 32 range checkers (section 4 and 6).
- Rule order by priority and insert order, with the linear scan of the
  profile's rules (section 10.1). Positions are kept separately for
  placement only.
- Every command with every check of section 9.3 in order, placement at the
  gap middle (section 10.2), including a full MODIFY whose middle is its own
  old copy (the next index of the gap, else the previous one), and moves
  when the gap is closed (section 10.3): the side of fewer moves, down on a
  tie, the other side when a lost record blocks the chain or the free
  record, LOST_RECORD when both are blocked. The old copy of a full MODIFY
  moves with the chain. `moves_present` (from `FEATURES.MOVES`, 1 in this
  build) set to 0 gives MOVE_NEEDED instead. TABLE_FULL, MOVES (saturating
  at 255), `STAT_MOVES`, and the completion fields of
  section 9.2 (POS of the new copy or of the current place, the header RID
  echoed by BIND and FENCE, READ beats with wildcard bits zero; in the proof
  build only the low 12 bits of each half are stored).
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
  ID gives LOST_RECORD to every INSERT, DELETE, MODIFY and READ of it (check
  2). One into a shadow record gives LOST_RECORD to READ and action-only
  MODIFY of its rule (check 5) and to an INSERT or full MODIFY placed on that
  slot (check 9). DELETE and full MODIFY of the rule are accepted and clear
  the loss. Lookups are not changed by either.

`FEATURES.INJECT` is 0, so the model ignores injections into tables other
than the configuration table. A test sets `inject_present[table]` to 1 to
have injections into the rule ID map (table 4) or the rule shadow (table 3)
modelled; it survives `reset()`. After a shadow injection the SEC, DED and
SHADOW_LOST interrupt bits, the log and ERR of tables other than 7 are no
longer compared, because the datasheet both logs shadow errors and says only
the configuration table is reported.

Array, valid and action errors are not modelled.

## 4. Open points of the datasheet (the model's choice)

- Shadow word addresses: the datasheet gives the log format, [23] bank and
  [15:0] word address, but no layout. `acl_model::shadow_addr(row, slot)`
  assumes bank = row bit 0 and word = (row / 2) * SLOTS + slot for the meta
  record, and decoding uses the same rule.
- A single-bit injection is taken as corrected and written back before the
  next injection into the same word. Tests leave room for a read in between.
- A DED in the rule ID map is never cleared before reset, because every
  command that could rewrite the entry is refused.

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
`lost_record` and `lost_rid_map`. The top testbench calls `random_test()`
and then `review_test()` for any name it does not know itself, and prints
TEST PASSED or TEST FAILED from its own counters as for every other test.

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

# Failures and open questions

## Specification questions

The datasheet leaves the points below open. The reference model's choice is
given with each, and the tests named depend on it.

1. **Injection into the rule shadow and the rule ID map.** `FEATURES.INJECT`
   covers the array, the valid matrix and the action table, and injection
   into the configuration table is always present. No feature bit is named
   for tables 3 to 6. The model ignores injections into them unless a test
   declares them present. `lost_record` and `lost_rid_map` declare tables 3
   and 4 present.
2. **Shadow word addresses.** Table 3 is addressed as [23] bank and [15:0]
   word address, with no layout from row and slot to bank and word, and no
   rule for the key words of a slot. The tests assume bank = row bit 0 and
   word = (row / 2) * slots + slot for the meta record of a slot
   (`acl_model::shadow_addr`).
3. **Key type change of a damaged bound profile.** While a bound profile's
   control register is damaged, a rewrite is refused only for KTYPE 3, so it
   can change a narrow profile to IPv6 (or back) under a bound pair. The
   datasheet does not say what the pair's width and its lookups then do.
   The model accepts the write and keeps the pair's width. The tests rewrite
   the same key type.
4. **When a single-bit configuration error is counted.** Registers are
   "corrected on use". For a profile that no lookup uses, the datasheet does
   not say whether the error is counted and logged at injection or at first
   use. The model counts it at injection. The tests keep lookups of every
   injected profile running.
5. **Damage mark hold time.** The mark stays set for 128 cycles after the
   rewrite and the write response is held until it clears. `pair_protect`
   requires at least 128 cycles from the later of the address and data
   handshakes to the first cycle of the response.
6. **Clearing snapshot just after a counter injection.** Section 12.3 names
   a hit within 4 cycles of the injection as the only read that writes over
   the flipped word. A snapshot with CLEAR of the same rule ID issued in those
   4 cycles also restarts the count from zero over the flipped word, so that
   error is never reported either. Software meets this only when it writes
   `SNAP_CTRL` before `INJ_CTRL.GO` reads 0. No test does so. Settled in
   the datasheet: section 12.3 now names the clearing snapshot beside the
   hit and tells software to write `SNAP_CTRL` only after GO reads 0.

## Failing tests

### update_rate_small: updates over 850 cycles at the stated load

Stimulus: small build, seed 305. One narrow profile is bound to both pairs
(128 positions, eight blocks of 16) and filled to 116 rules without moves.
Then 1,500 INSERT, DELETE and full MODIFY commands with uniformly random
priorities and rule IDs are offered at spacings drawn uniformly from 0 to 850
cycles (0.992 M/s over the run), with lookups at 300 Mpps. Commands are
offered without waiting for the completion of the one ahead. The rule count,
counting commands on their way, is held from 114 to 116 (89.1% to 90.6%,
89.8% mean).

Expected: every completion within 850 cycles of the command's first beat,
waits for the command ahead and for restoration moves included (datasheet
sections 10.4 and 16). Restoration keeps a free position in every block of
16 as far as the fill allows, so that an insert needs at most about 15 moves
(section 10.4).

Seen: two commands over the limit, with every result and completion matching
the model and no assertion failing. A full MODIFY of rule ID 2356, offered
at cycle 59,055 with 114 rules held, is accepted at cycle 59,241, waits until
the command ahead completes at cycle 59,634, and needs 29 moves to reach
position 4. It completes at cycle 60,283, 1,042 cycles after its first beat
(`STAT_UPD_MAX` 1,042). The full MODIFY of rule ID 195 queued behind it
needs 15 moves and completes 854 cycles after its first beat. The run made
7,208 restoration moves. At 114 rules the profile has 14 free positions for
its 8 blocks, yet the chain to position 4 passes a whole block of 16 with no
free position.

On the testbench before the fill was held within one rule of 90%, the
same test gave the following.

Seen: 2,074 cycles worst from the first beat, 5 of 1,500 over 850, and 4,202
from the offer, with 8,270 restoration moves. Results and completions match
the model. A trace of the engine shows that the slow commands are one burst.
Six inserts and full modifies of random priority land within the first 28
positions, where restoration has not yet brought back the free positions
that the earlier ones took, so their chains grow to 31, 31, 39, 54, 45 and 56
moves. Each move costs its 18 tokens and one record read, about 19 cycles,
so each of these commands takes 600 to 1,100 cycles, and each waits for the
one before. The update engine's unit test, offered the same load with the
slot stream always ready, gives 912 cycles (narrow) and 1,379 cycles (wide)
worst over 1,500 commands with the seed of this test, from chains of up to
45 moves.

Two changes of the engine were measured against it and not kept. Taking no
restoration move ahead of a command that has waited 64 cycles, together with
a chain side choice that counts a side whose free position is the last of
its block as 8 moves longer, gave 794 and 1,359 cycles in the unit test with
this seed, but 940 and 1,004 cycles on the unit test's 400-command load,
where the engine without them gives 479 and 796. Neither result shows a
reliable gain. Moves cannot be made shorter in the engine alone, because a
column token writes one word address of one slot.

Before the fill was held to 90%, the test let the count range from 112 to
120 rules. That run gave 2,074 cycles worst, 5 of 1,500 commands over 850,
in a run of five commands offered within 1,072 cycles at 114 to 118 rules,
each waiting for the one ahead and needing 27 to 56 moves. The same RTL gave
809 cycles under the testbench of commit 5ff35bc, which offers the same load
code with a different random stream.

### err_random_stress_1: a counter single-bit error is lost

Fixed in the counter pipeline. A background read or a snapshot without clear
that took its count from an older operation of the same rule ID still wrote
that count back. With seed 623 the background read reached rule ID 28 within
4 cycles after injection 24, took the count in flight from the injection and
wrote it without the flipped bit over the injected word, so no read ever
found the error. Such reads now store nothing, and forwarding skips them, so
a hit behind them reads the memory word (`rtl/ct/dw_ct_pipe.v`). The `ct`
unit test injects at distances 0 to 9 ahead of the background read, with a
hit and a snapshot just behind, and four of those distances and both of
those cases failed before the fix. The counter pipeline checker asserts that
only a counted hit, a clearing snapshot or an injection writes over an
injected word in the next 4 cycles, and it fails on the old pipeline at cycle
19,809 of this test.

### equal_priority_fill: settled against the datasheet

The test held the update limit over all three phases. Its second phase sends
inserts of random priority back to back, four in flight, until the profile
is full. At 126 of 128 rules an insert makes 96 moves (1,865 cycles), and the
insert behind it waits, giving 1,990 cycles. Datasheet section 16 states the
limit at 1 M updates/s and 90% fill, so the test now holds it in the first and
last phases (336 cycles worst) and prints the second phase's worst time as a
measurement without a limit.

### rebuild_updates: flagged results after an unflagged read of the damaged word

Seen once on commit 30a21e8 and passing since. It is a fault of the test, not
of the design, and it can recur on the present commit with other timing.

Stimulus: small build, seed 615. Row 1 holds word 0 of stage 30, which every
lookup of the profile reads and every move or insert writes with a 1.
Injection 5 flips data bits 5 and 25 of that word while a move chain writes
the columns of the row. The flips reached the stage at cycle 14,608, and
lookups accepted from cycle 14,573 on read the damaged word.

Seen: lookups accepted from 14,573 to 14,607 were flagged by the stage's own
double-bit detection, as the datasheet requires (section 11.2). At cycle
14,644 the move chain's column write of slot 5 wrote a 1 into bit 5, which
the engine held as 1, so the check bits stayed and the word was left with bit
25 as its only error (section 11.4, a write in a later slot replaces the bits
it writes). The five lookups accepted from 14,609 to 14,615 read the word as
a single-bit error, were corrected and returned the fault-free answers,
which the scoreboard accepted. From 14,616 on every lookup of the row was
flagged by the reason that the rebuild's flag token had set (section 11.6,
step 1), until the rebuild ended. The stage's read, check bits and write
port were traced cycle by cycle around the injection and both writes, and
no result that read a word with two errors went unflagged.

Cause: the error model of the testbench (`acl_err_model.svh`, `judge`) takes
the first unflagged read after flagged ones as the end of the repair, and
then rejects the later results flagged by the open rebuild. The test
injects into two data bits of slots that the update load moves rules into,
which the test plan rules out for the other rebuild tests because a column
write turns the double-bit error into a single-bit one. A move that writes
one of the flipped bits before the first flagged read fails the same test
as an unflagged read of the word instead.

Fix, in the testbench: inject into two Hamming check bits (`er_check_bit`),
as `ded_move_chain` and `ded_restoration` do, or let the error model close an
event only once no rebuild of its row can be open. The RTL of the array and
of the repair unit is the same on the present commit, so only the timing of
the update load kept the test passing there. The test now injects into two
check bits.

The `bv_stage` unit test now moves a rule over one of two flipped data bits
at 0 to 3 slots after the injection. It checks that the lookup in the
write's own slot is flagged and that the next lookup reads one corrected
error, and it passes in all three builds.

### ktype_bind_race: a bound pair whose width disagrees with its profile

Fixed in the register block. The register block now keeps the BIND commands
that lie between their first beat's handshake and their completion becoming
valid (`rtl/rg/dw_rg_hold.v`), and a key type change of a profile that one of
them names, or whose pair an unbind among them releases, is refused as for a
bound profile. The engine takes the key type for the bind at least 4 cycles
after the first beat, so it always uses the value in force when the first
beat was taken. The register unit test writes the key type 3 cycles before
to 8 cycles after a BIND's first beat and between an unbind's clearing of the
pair and its completion, and these cases fail on the old register block. A
checker asserts at every BIND completion that the pair's binding has changed
with its profile's width. In the rerun of seeds 741 to 743 and 841 every
round leaves the pair's width agreeing with the profile, and the writes whose
later handshake comes at or after the first beat are refused. The tests still
fail on the reference model's order, below.

The record of the failure follows.

Stimulus: small build, seed 741, round 22 (also seed 742 round 9 and seed
743 round 22, with the key type changed the other way). Profile 5 is IPv4
and no pair is bound to it, pair 1 is empty, and lookups run at the line
rate. A BIND of pair 1 to profile 5 has its first beat at cycle 18,597. A
write of `PROF[5].CTRL` that changes KTYPE to IPv6 has its address
handshake at 18,599 and its data handshake at 18,601, four cycles after the
BIND's first beat.

Expected: the write and the BIND are done in one order or the other.
Either the write comes first, answers OKAY and the BIND binds the pair wide,
or the BIND comes first and the write answers SLVERR and changes nothing,
because the key type cannot change while a pair is bound to the profile
and the pair is wide exactly when its profile's key type is IPv6 (datasheet
sections 5 and 13.5).

Seen: the write answers OKAY at 18,603 and `PROF[5].CTRL` reads KTYPE 1,
the BIND completes OK at 18,607, and `BIND[1]` reads 0x105 (bound, narrow).
A narrow INSERT into the profile is then refused with WRONG_WIDTH, so the
bound narrow pair can take no rule that its profile's key type accepts. In
the three seeds, a write whose later handshake came up to 3 cycles after the
BIND's first beat was taken first and the pair got the new key type's width,
and one whose later handshake came 7 or more cycles after it was refused.
Each of the three writes whose later handshake came exactly 4 cycles after
the first beat gave this state. The update engine appears to take the key
type for the bind before the register block treats the pair as bound. The
proof build shows the same with pair 0: seed 843, rounds 19 and 22, where
the later handshake came 4 cycles after the BIND's first beat, left pair 0
bound narrow to an IPv6 profile (`ktype_bind_race_proof_3`). Seeds 841 and
842 of the proof build fail only on the order below.

### ktype_bind_race: order of a key type write and a BIND is not specified

The datasheet now gives the order (sections 13.5 and 14). A key type write
whose later handshake comes at or after the first beat of a BIND of the
profile is refused, and one whose later handshake comes before it takes
effect first. The reference model still applies a BIND when its completion
is taken, so it expects OKAY for writes the design refuses by this rule, and
`ktype_bind_race_1` to `_3` and `ktype_bind_race_proof_1` to `_3` fail on the
model alone (write responses, then the commands and statistics that follow).

The record of the question follows.

Stimulus: as above, seed 741 round 13. The BIND's first beat is at cycle
12,968 and its completion is valid at 12,978. The key type write has its
data handshake at 12,974.

Expected: the datasheet gives no order for a profile control write and a
BIND of the same profile (section 14 has no row for them). The reference
model applies a BIND when its completion is taken and a register write at
its data handshake, so it expects the write to answer OKAY and the BIND to
bind the pair to the new width.

Seen: the write answers SLVERR and the BIND binds the pair to the old width,
a consistent state. The scoreboard reports the response and then the
commands that follow (an INSERT answered OK where the model expects
WRONG_WIDTH, and its DELETE). The datasheet should state the order, for
example that a key type write whose data handshake comes after the first
beat of a BIND of the profile is refused. The model's choice also applies a
BIND only when its completion is taken, so with the completion stream held
it keeps a pair unbound after the BIND has taken effect.

### bind_read_after_cpl: BIND[p] read after the completion returns the old binding

Not a design fault. The test takes the first completion it sees valid after
sending the BIND as the BIND's own, but the completion of the command ahead
of it is often still on the stream. A probe of seed 781 showed, in round 0,
the DELETE taken by the engine at cycle 4,967 with its completion valid at
4,989 (the cycle the test reports), the BIND's first beat at 4,991, its
binding written at 4,996 and its own completion valid at 5,001, when
`BIND[1]` already read 0x104. Round 1 is the same with the second DELETE of
round 0 (completion valid at 5,465, BIND completion valid at 5,477). The
binding is always written in the cycle after the BIND's tokens are issued,
and its completion becomes valid one cycle later at the earliest, so
datasheet 13.5 is met. The test must wait for the BIND's own completion
(its tag) before it reads.

The record of the failure follows.

Stimulus: small build, seed 781 (also 782 and 783). Pair 0 holds profile 1
and lookups run at the line rate. The completion stream is held, a BIND of
the empty pair 1 to profile 4 (IPv4) is sent, and as soon as its completion
is valid (cycle 4,989, round 0) `BIND[1]` is read with no delay, then read
again until it changes. The same is done for 40 binds and unbinds of pair 1
to profiles 2 (IPv6), 3 (L2), 4 and none.

Expected: a read accepted after a BIND completion becomes valid returns the
new binding (datasheet section 13.5). The completion is valid only after
every token of the command has entered the pipeline (section 11.1).

Seen: the first read returns the old binding (0x000 in round 0, where 0x104
is expected) in every round that changes the binding, 23 of 40 rounds with
seed 781, 28 with 782 and 20 with 783. The completion is still held when
the new binding is first read, 10 to 14 cycles after the completion became
valid (a read takes 2 to 4 cycles), so `BIND[p]` follows the completion by
several cycles instead of coming with it. Lookups and completions match the
model throughout.

### ktype_after_bind: key type write accepted after the first BIND has completed

Not a design fault, for the same reason as `bind_read_after_cpl`. In round 0
the test waits for the first valid completion after sending the BIND, and
with seed 811 that is the completion of a MODIFY left over from the test's
set-up (valid at cycle 5,091, the BIND's first beat at 5,093). Its key type
write therefore comes before or just after the BIND's first beat and not
after the BIND's completion. With seeds 811 and 813 the write now comes at
or after the BIND's first beat and is refused by the order of datasheet
13.5, so the test's own check passes and the run fails only on the reference
model, which expects OKAY (one scoreboard error each). With seed 812 the
design and the model both accept the write, which under the hold places its
later handshake before the BIND's first beat, and only the test's own check
fails (this seed was not probed).

The record of the failure follows.

Stimulus: small build, seed 811 (also 812 and 813). Profile 5 is IPv4 and
has never been bound, pair 1 has never been bound since reset, and lookups
run at the line rate. A BIND of pair 1 to profile 5 is sent with the
completion stream always ready. 0 to 3 cycles after its completion is valid,
a write of `PROF[5].CTRL` changes KTYPE to IPv6. Then pair 1 is unbound and
the key type is written again right after that completion. This is repeated
30 times, the key type changing each time.

Expected: once the completion is valid the BIND has taken effect (datasheet
section 11.1), so the pair is bound and a write that changes the key type of
the profile answers SLVERR and changes nothing (sections 5 and 13.5).

Seen: in round 0 of each seed the write answers OKAY (1, 0 and 2 cycles after
the completion became valid with seeds 811, 812 and 813). In the 29 later
rounds of each seed, where pair 1 has been bound and unbound before, the same
write is refused, and the write after each unbind is accepted as it should
be. The reference model accepts the write too, most likely because it takes
a BIND only once its completion has been taken, so only the test's own check
fails. The proof build, where the test binds pair 0, refused the write in
every round of seeds 851 to 853 (`ktype_after_bind_proof_1` to `_3` pass).

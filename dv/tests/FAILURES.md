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

7. **STATUS.REPAIR while only reason 4 or 5 is set.** Section 13.3 defines
   `STATUS.REPAIR` as "A rebuild is open", and section 11.6 names reason 4
   (an error waiting for a place) and reason 5 (a row left with a lost
   record) beside the four rebuild reasons. The datasheet does not say
   whether a row flagged by reason 4 or 5 alone sets `STATUS.REPAIR`. The
   tests take the literal reading: a rebuild or a check pass that holds a
   place sets it, and reasons 4 and 5 alone do not. Reason 4 never stands
   alone, because four rebuilds are open while it is set. `stall_saturation`
   expects 0 while reason 5 alone holds the row, which the design gives.
   Software that wants to know whether any row is flagged cannot learn it
   from `STATUS` under this reading, so the datasheet should say so.
8. **Check passes in STAT_REBUILDS.** Section 11.6 does not say whether the
   check pass that clears reason 5 after a rewrite counts as a rebuild in
   `STAT_REBUILDS`. No test depends on it: `stall_saturation` reads the
   count before the DELETE that starts the check pass.

9. **When a completion is counted in STAT_CMDS.** Section 13.8 counts
   "completions sent" and counts an event in the cycle of the clear from
   zero, but does not say in which cycle a completion is sent: its first
   valid cycle, the handshake of its first beat or the handshake of its
   last beat. A READ that answers OK has three beats, so the three differ by
   two cycles even with `m_cpl_tready` high, and by any stall of the stream.
   Nor does it say which handshake of the `CTRL` write is the cycle of the
   clear. The tests take the handshake of the last beat, when the packet has
   been taken in full, which is also the cycle in which the scoreboard gives
   a completion to the model, and the later handshake of the write.
   `stats_clear_race` allows two cycles either side of the clear. The
   datasheet should state both cycles.

10. **A record found lost during a move chain.** Partly settled. Section
    10.3 now says that a record lost after the chain's checks stops the
    chain before its rule, that the moves already made stay and that the
    command answers LOST_RECORD with MOVES 0. The `lost_move_chain` tests
    still take OK or LOST_RECORD for the INSERT, so they do not yet check
    that sentence. They require rule order and, for OK, 15 moves and the
    far end position. Nor does the datasheet say whether a
    double-bit error in the stale copy that a move has just left, before
    the next move writes over it, stops the chain. The tests take either,
    and a stale copy written over unread may go uncounted. A lookup is
    taken with the fail-safe answer as well as with the old or new table's,
    although no section marks the row in this case.

## Weaknesses

1. **Commands on a damaged rule ID map entry.** Settled. Earlier, the
   reference model took LOST_RECORD or the rebuilt answer for any command on
   a rule ID whose map entry took a double-bit injection. It now takes
   LOST_RECORD only when a shadow record was lost while the entry was
   damaged (datasheet 9.3 check 2 and 11.6). Run on the small build with
   `lost_rid_map`, `err_inject_ridmap`, `dr19_map_scan`, `err_random_stress_1`
   to `_4`, `lost_record`, `restore_lost`, `err_inject_shadow` and the
   model's own test.
2. **A map scan that meets a lost record.** No top-level test damages a map
   entry while a shadow record is lost, so the LOST_RECORD of check 2 in
   section 9.3, the only LOST_RECORD a DELETE can give, is not reached.
3. **The scan's race with a move (case B8).** `dr19_map_scan` cannot see at
   the ports whether restoration moved the rule while its map entry was
   being rebuilt.
4. **Saturation of STAT_RBD_MAX.** A rebuild that meets a lost record now
   ends at once (section 11.6), and every other rebuild ends within 1,700
   cycles, so no top-level test can make a rebuild last 65,535 cycles.
   `stall_saturation` no longer checks that `STAT_RBD_MAX` saturates.
5. **A second rebuild of a row that lookups do not see.** In
   `second_rebuild_flag` every lookup of the profile reads both damaged
   words, so a lookup would be flagged by the damaged word itself even if
   the first rebuild cleared the second one's reason. The test shows that
   two rebuilds of one row were open and that every lookup was flagged, but
   not that the flag was held by the second rebuild's reason.
   The margin for the overlap is small. With seed 610 only the rounds
   with delays of 0 and 5 cycles had both rebuilds open at once. In the
   other eight the first rebuild had ended before the second word was
   flagged, and no round put both words in one rebuild.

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

### pending_table_fill and log_drop_saturation: settled, a fault of the tests

Stimulus: small build, seeds 632 and 771 to 773. With the scrubber off,
eight double-bit errors in word 0 of four stages of rows 0 and 1 fill the
pending table under lookups of profile A. The single-bit words to be refused
were placed in word 0 of stages 30 and 36 to 38 of rows 2 and 3, for lookups
of profile B to read once the table was full.

Seen: `ERR[0].DED` read 9 where 8 were expected in `pending_table_fill`, and
0x21e where 0x21d were expected in round 23 of `log_drop_saturation_1`.

Settled: a lookup reads the word its key selects in every row (datasheet
11.3). Key stages 26 to 39 are zero for both profiles, so lookups of A read
the words meant for B while the table filled. A single-bit word took an
entry, a double-bit word was refused in its place, and every count followed
section 11.3. Profile B now adds the ingress port to its key and its lookups
carry port 0xB5, so they read words 0xA, 6 and 1 of stages 33 to 35, where
lookups of A read word 0. The refused words are placed there. With that
change `pending_table_fill` passes. Its first refused word was counted once
and dropped once, the checks read the table full from cycle 7,104 to 7,115,
and it was still full at 7,127. `log_drop_saturation_1` to `_3`, which
before the move stopped at their first failure within a minute, ran for 25
minutes on a loaded machine without ending, because their rounds now go on
to a saturated dropped count. They stay listed until a run ends.

### stats_clear_race: settled, a fault of the test

Stimulus: small build, seeds 801 and 802. `CTRL.STATS_CLEAR` is written under
line-rate lookups and a stream of READ, FENCE and action-only MODIFY
commands, and `STAT_CMDS` is read at rest.

Seen: in round 6 of seed 801 `STAT_CMDS` read 35 where the test allowed 34.
The extra completion was a READ of a wide rule (5 beats) whose first beat
was valid at cycle 17,520 and whose last beat was taken at 17,524, with the
later handshake of the clear at 17,525. In round 11 of seed 802 it was a
3-beat READ valid at 28,159 and taken in full at 28,161, with the clear at
28,162. The test placed each completion at its first valid cycle, so such a
READ fell more than two cycles before the clear.

Reading: section 13.8 counts completions sent, and a packet is sent when its
last beat is taken (question 9). The test now places a completion at the
handshake of its last beat, keeps two cycles either side of the clear, and
prints both windows when the first-valid reading would have failed. With
that change seeds 801 to 803 pass on the current build.

### ridmap_sec_writeback: record single-bit error counts differ

Rewritten. Each round now sends a READ of the rule whose record holds the
single-bit error while the rebuild of its row runs, so the engine's read
reports and writes back the record within the round, and the map entry's
READ follows 0 to 44 cycles later. The earlier record follows.

Stimulus: small build, seed 635. In each round a single-bit error is
injected into the meta record of a rule of profile B in row 2 or 3, an array
word of that row takes a double-bit error so that its rebuild reads the
record, and the map entry of a rule of profile A takes a single-bit error 0
to 4 cycles later, read by a READ.

Expected by the test: the record's error counted once in `ERR[3].SEC` and
logged once in each round.

Seen: round 0 found no count within 20,000 cycles (`ERR[3].SEC` 0, two of
three log entries), round 1 counted it twice with a second log entry of
record address 0x00013f, and round 2 again found no count. Not analysed
further. Datasheet section 11.6 now neither reports nor writes back a
corrected record read by a rebuild that still asks for the bank, and leaves
it to a later read by the scrub or the engine, so the test's count may need
to wait for the scrub pass. The test was not run on this build before the
change of the reference model's map handling, which it does not use.

### dr18_deleted_lost: a lost record of a deleted rule holds its row

Passes on the build with the eight-bank rule shadow. With seed 903 the flag
of profile 1 cleared 89 cycles after the first flagged lookup
(`STAT_RBD_MAX` 51), `STATUS.REPAIR` read 0 at rest, and the INSERT whose gap
is the cleared slot answered OK there with no moves and matched its lookups.
The record of the failure on the earlier build follows.

Stimulus: small build, seed 903. Profile 1 on pair 0 holds 48 rules placed
without moves. Rule 17, whose neighbours on both sides lie in its row 0, is
deleted. Its meta record then takes a double-bit injection (table 3, bits 0
and 5), and 200 cycles later check bits 32 and 35 of word 0 of stage 30 of
row 0, which every lookup reads, are flipped.

Expected: the rebuild of row 0 writes the stale slot as 0, writes its record
as empty and clears its reason within 850 cycles of the first read that
found the error. An INSERT whose gap is that one slot then answers OK there
with no moves (datasheet 11.6).

Seen: every lookup of profile 1 flagged from the error on, 5,939 cycles to
the end of the test, with `STATUS.REPAIR` 1 at rest and `STAT_REBUILDS` 0.
The INSERT answered LOST_RECORD (0x07). Every result and count otherwise
matched the models. The rebuild waits for a DELETE or full MODIFY of a rule
that no longer exists, which is the behaviour of the earlier text.

### dr19_map_scan: a command on a damaged map entry is refused

Passes on the build with the eight-bank rule shadow. With seed 904 all four
rounds ran: each DELETE answered OK with restoration moves counted both
before and after it, the rule matched no later lookup, a READ answered
RID_UNKNOWN and the rule ID took a new rule. Whether restoration moved the
rule while its entry was being rebuilt cannot be seen at the ports, so the
test does not show that the race of the scan's write with a move was met.
The record of the failure on the earlier build follows.

Stimulus: small build, seed 904. Profile 1 on pair 0 holds 56 rules. An
insert fills an end block so that restoration moves every rule of the next
block. After three restoration moves, the map entry of rule 73, which
restoration has still to move, takes a double-bit injection, and a DELETE of
rule 73 follows at once.

Expected: the DELETE is held until the map scan ends, answers OK, and rule
73 matches no lookup accepted after its completion (datasheet 9.3 check 2
and 11.6).

Seen: the DELETE answered LOST_RECORD 31 cycles after its first beat, and
rule 73 kept matching. In the first run of the test, which went on after the
refusal, a READ of rule 73 about 1,200 cycles later answered OK (the entry
had been rebuilt) and an INSERT of rule ID 73 answered RID_IN_USE. The
test now stops its rounds after the first refused DELETE.

### lost_rid_map: settled, a fault of the test

Stimulus: small build, seed 309. Double-bit errors are injected into the
rule ID map entries of rule 302, which is in use, and of the free rule ID
333, and a READ of 302 and an INSERT of 333 follow 100 cycles later.

Seen: both answered OK, as the reference model expected, and the test
failed because it still expected LOST_RECORD. Datasheet sections 9.3 and
11.6 now hold a command on a damaged map entry until the map scan has
rebuilt it and answer LOST_RECORD only when the scan could not clear the
error. The test now expects OK for both and LOST_RECORD for none of the
commands on the rebuilt entry.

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

### ktype_bind_race: a key type write accepted while a BIND holds the key type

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
later handshake comes at or after the first beat are refused. The reference
model follows the same order.

The record of the failure follows.

Stimulus: small build, seed 741, round 22 (also seed 742 round 9 and seed
743 round 22, with the key type changed the other way). Profile 5 is IPv4
and no pair is bound to it, pair 1 is empty, and lookups run at the line
rate. A BIND of pair 1 to profile 5 has its first beat at cycle 18,597. A
write of `PROF[5].CTRL` that changes KTYPE to IPv6 has its address
handshake at 18,599 and its data handshake at 18,601, four cycles after the
BIND's first beat.

Expected: a BIND that binds a pair to profile f holds the key type of f from
the cycle of its first beat's handshake until its completion becomes valid,
and after that for as long as a pair is bound to f. A write that changes
KTYPE answers SLVERR and changes nothing when its later handshake (address or
data) comes in that cycle or after it while the hold lasts. A write whose
later handshake comes earlier takes effect first, and the BIND then uses the
new key type. This rule is to be stated in datasheet sections 13.5 and 14;
the model and the test follow it.

Seen: writes whose later handshake came 0 to 4 cycles after the BIND's first
beat answer OKAY. The first such round is round 15 of seed 741 (3 cycles),
round 5 of seed 742 (1 cycle), round 14 of seed 743 (0 cycles), and on the
proof build round 5 of seed 841 (2 cycles), round 7 of seed 842 (1 cycle) and
round 11 of seed 843 (3 cycles). Up to 3 cycles the BIND then binds the pair
with the new key type's width. At exactly 4 cycles the BIND keeps the old
width, so the bound pair disagrees with its profile: with seed 741 round 22
the write answered OKAY at 18,603, `PROF[5].CTRL` read KTYPE 1 and `BIND[1]`
read 0x105 (bound, narrow), and a narrow INSERT was refused with
WRONG_WIDTH. Writes 7 or more cycles after the first beat are refused. The
design is wrong by the rule. The test takes the old key type from the model,
so the errors of later rounds in a seed follow from the first.

### bind_read_after_cpl and ktype_after_bind: settled, a fault of the tests

Both tests waited for `m_cpl_tvalid` right after starting the BIND. In the
rounds that follow a wait for earlier commands, the completion of the
command ahead was still on the stream in that cycle, so the test took it for
the BIND's. `bind_read_after_cpl` then read `BIND[1]` before the BIND had
completed, and `ktype_after_bind` made its key type write in round 0 before
the BIND's first beat (seed 812: write at 4,716, first beat at 4,717), where
the write takes effect first and OKAY is right. The tests now wait for the
completion whose opcode and tag are the BIND's. With that change
`bind_read_after_cpl_1` to `_3` and `ktype_after_bind_1` to `_3` pass, with
the new binding read in the first read after the completion became valid
and the key type write refused in every round. Note that the time from the
last completion to the next command moves with the testbench's own
scheduling, so a change to the scoreboard can change which rounds the tests
reach.

### lost_free_bind_meta and lost_free_bind_key: a free bitmap word over a lost record is not rebuilt

The rebuild bound of a placement word over lost records of positions that
hold no valid rule is `LF_BOUND` in the tests (20,000 cycles in the proof
build) until the datasheet gives its figure.

Stimulus: proof build, seeds 941 and 942, lookups at 0.5 per cycle. Pair 0 is
bound to profile 3, and one INSERT (POS 7) and its DELETE leave it empty. The
meta word of the record of row 0 slot 7 (`INJ_ADDR` 0x00003F, bits 1 and 3,
table 3) takes a double-bit error, `SCRUB_IVL` is set to 1, and once the lost
record is logged the free bitmap word of row 0 (0x020000, bits 0 and 1,
table 5) takes one too. A BIND of pair 0 to profile 9 follows six scrub
passes later, again 20,000 cycles after the second injection, and again
100,000 cycles after that. `lost_free_bind_key` puts the first error in key
word 0 (0x000038) while the meta word reads clean and not valid.

Expected: the word is rebuilt within the bound and every BIND after it
answers OK, with `BIND[0]` reading 0x109 (datasheet 9.3 check 10 and 11.6).
The first BIND may answer PAIR_NOT_EMPTY, because it comes within the bound.

Seen: both later BINDs answered PAIR_NOT_EMPTY and `BIND[0]` read 0x103,
with the meta word and with the key word. The same holds in the rounds that
lose the record 0, 30 or 400 cycles before the word is damaged. Each error
was counted and logged once, as expected.

In the rounds that damage the word first, its rebuild reads the record before
the loss lands, and the BIND answers OK. The lost record of the free slot is
then left in place: after two further scrub passes at `SCRUB_IVL` 1 an INSERT
into the rebound pair answered LOST_RECORD, where the record scrub should
have rewritten the record with the unknown state, because its meta word
reads clean and not valid, or its occupancy bit reads 0 in a clean word
(datasheet 11.6).

Settled in the RTL: rebuilds of placement words use only the meta word, the
first rebuild or scrub read of a lost record of a free position rewrites it
with the unknown state, and a free bitmap word over a lost meta word is
rebuilt from the rule ID map (datasheet 11.6). Both tests pass, with
`LF_BOUND` still at 20,000 cycles, well above the times the datasheet gives.

### lost_free_order: no rebuild from the rule ID map

Stimulus: proof build, seed 943, no scrub pass due. Pair 0 holds the slot of
a deleted rule R in row 0 and, in half of the rounds, a valid rule V in row 1
(R at POS 6, V at POS 15). The free bitmap word of row 0 and the meta word of
R's record take double-bit errors 0 to 40 cycles apart, in both orders.

Expected: with the record lost first, the word's rebuild meets the lost meta
word and takes the word from the rule ID map. Past the bound a BIND answers
OK while the pair is empty and PAIR_NOT_EMPTY while V is held, and after two
scrub passes an INSERT of the profile answers OK in rule order (datasheet 9.3
and 11.6).

Seen: with the record lost first and the pair empty, the BIND 20,000 cycles
after the later injection answered PAIR_NOT_EMPTY. With V held, the BIND
answered PAIR_NOT_EMPTY as it should, and the INSERT answered LOST_RECORD.
With the word damaged first, the empty-pair rounds fail at the INSERT as in
`lost_free_bind_meta`, and the rounds with V held pass.

Settled in the RTL with `lost_free_bind_meta`: the test passes.

### lost_free_insert: settled, a fault of the reference model

Stimulus: proof build, seed 944. Profile 3 on pair 0 holds five rules, and a
rule placed among them has been deleted (row 1 slot 5). Its record loses the
meta word or key word 0, and the free bitmap word, the row bound of its row
or the index entry of its position is damaged, in either order. After the
bound and two scrub passes, INSERTs of the highest priorities follow one at a
time until `STAT_RESTORE` changes. The round without errors makes the same
INSERTs and counts 4 restoration moves after 7 of them.

Expected: every INSERT answers OK in rule order, and restoration moves rules
once a block is full (datasheet 10.4, 9.3 and 11.6).

Seen: with the meta word lost and the free bitmap word damaged, the first
INSERT past the bound answered LOST_RECORD. In the other five rounds all 8
INSERTs answered OK and `STAT_RESTORE` stayed 0. With the index entry damaged
the entry was logged again while the log was being read at the end.

Once placement words over lost records were rebuilt, every INSERT answered
OK and restoration made 4 or 6 moves in every round, but the READ of rule 3
in the final read-back answered OK with POS 13, where the model expected
LOST_RECORD. The model could expect that only because the last position
reported for rule 3, by its own INSERT, was POS 13. The INSERT of R,
reported at POS 13 and read there again before its DELETE, had since moved
rule 3 away, so the loss injected there belonged to no valid rule. The model
still charged the loss to rule 3, and for the same reason kept the record
lost after the scrub passes had rewritten it.

Settled: a position holds one valid rule, so the model now takes a rule's
known position as moved once the block reports another rule there, and no
longer charges a loss at that position to it. A READ or action-only MODIFY
answered OK clears a loss at its reported position, because it shows the
record whole (datasheet 9.3 check 5) and a move takes only a whole record
and writes it (10.3 and 10.4). An INSERT answered OK already cleared the loss
at its position (9.3 check 9). With that change `lost_free_insert` passes on
seed 944, as do `lost_free_bind_meta`, `lost_free_bind_key` and
`lost_free_order`, and the model's self-test has a case for each rule.

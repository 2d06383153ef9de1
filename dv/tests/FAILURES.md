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

## Failing tests

### equal_priority_fill: updates with moves over 850 cycles

Stimulus: small build. `equal_priority_fill` binds both pairs to one IPv4
profile and fills its 128 positions with rules of one priority. It deletes
every other rule, then sends 128 inserts with four commands in flight, half
at the run's priority and half at random priorities, until the profile is
full. Last, it runs delete and insert pairs at the run's priority near 90%.

Expected: every completion within 850 cycles of the command's first beat
(datasheet section 16).

Seen: every completion and result matches the model, but the longest update
takes 1,990 cycles, and two commands are over 850. Both come in the second
phase. The slower is an insert of random priority placed as the 127th rule:
its gap lies ahead of the run, no free position is left before the gap, and
the nearest one after it is 96 positions away, so the insert makes 96 moves
and takes 1,865 cycles from being started. The insert sent behind it waits
for it. The gap search is not at fault, since a rule of another priority
cannot take a free position inside the run without breaking the order, and
restoration cannot keep one free position in every block with two free
positions left. This phase offers back-to-back inserts up to a full table,
beyond the 90% fill and 1 M updates/s for which the limit is stated. The
first and third phases stay under the limit.

### update_rate_small: updates over 850 cycles at the stated load

Stimulus: small build, 1,500 updates at 1 M/s with random spacing, a table
about 90% full, lookups at the line rate.

Expected: every completion within 850 cycles of the command's first beat
(datasheet section 16). The previous release measured 809 cycles.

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

### err_random_stress_1: a counter error never counted

Stimulus: small build, random injections into every table under lookups and
updates. Injections 24 to 29 include a single-bit error in the byte counter of
rule ID 28 (log address 0x00101c).

Expected: ERR[6].SEC 2 and a log entry for table 6 at 0x00101c.

Seen: ERR[6].SEC 1 and 5 log entries, none for 0x00101c, within 28,000
cycles. The same RTL passed this test with the testbench from before its
tests were moved into a class and the error model was changed. Not analysed.

### ded_restoration: no restoration move while the errors go in

Stimulus: small build, double-bit errors injected into rows while
restoration moves rules through them.

Expected: restoration moves run while each round's errors are injected, so
the test reaches its case (review case C3).

Seen: rounds 3 to 5 report no restoration move in their injection window,
and the test fails on that condition. Flag times were within the limit (127
cycles). The same RTL passed with the earlier testbench. Not analysed.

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
profile, fills it with rules of one priority, runs delete and insert pairs at
that priority, and then fills the run to every position of the profile.

Expected: every completion within 850 cycles of the command's first beat
(datasheet section 16).

Seen: every completion and result matches the model, but the longest update
takes 1,990 cycles. Both slow commands come in the phase that fills the table
to 100%. With almost no free position left, an insert needs a chain of up to
about 79 moves at about 19 cycles each, and the command queued behind it waits
for it. The limit is stated for a table 90% full, where `update_rate_small`
and `update_rate_wide` stay under it.

### pending_table_fill: a word that finds the pending table full is not counted

Stimulus: small build, line-rate lookups on two profiles. A lost shadow record
in rows 0 and 1 holds the rebuilds of eight double-bit errors in array words
of those rows, so all 8 pending-table entries stay in use. Then a single-bit
error in word 0 of stage 34 of row 2, which every lookup of the other profile
reads; then a second array word and a single- and a double-bit error in two
action words.

Expected (datasheet 11.3, 13.6 as changed): the refused word is counted at
once in ERR[0].SEC and as a dropped log entry in LOG_STATUS, and sets
IRQ_RAW.LOG_OVERFLOW; it is not counted again while it is the word refused
last; nothing is logged while the table is full; once an entry is free each
refused word is logged and counted once more.

Seen: ERR[0].SEC 0, dropped 0 and LOG_OVERFLOW 0 while the table is full
(expected 1, 1 and 1), and after the table frees ERR[0].SEC 2, ERR[2].SEC 1,
ERR[2].DED 1 and 0 dropped (at least 4, 2, 2 and 4). Logging once the table
is free, the write-backs, the flag and rebuild of the action word and the
second flips are as expected.

### shadow_queue_fill: shadow reports lost when the queue is full

Stimulus: small build, line-rate lookups. Single-bit errors in 14 shadow
records of row 2 (meta and key words), then a double-bit error in word 0 of
stage 38 of row 2, whose rebuild reads every record of the row in one burst
while READ commands use the shadow port. The scrubber is stopped while the
errors go in and started after.

Expected (datasheet 11.3 as changed): no shadow report is lost between the
shadow side and the pending table, so ERR[3].SEC is 14 and each record is
logged once (15 log entries with the array error), nothing dropped.

Seen: ERR[3].SEC 11 and 12 log entries; the records at log addresses
0x0001c2, 0x0001f3 and 0x0001d0 are never counted or logged, and later reads
find no error in them (written back without a report). The first round (three
lost records, two map and two index errors read by READs while a rebuild of
row 3 shares the port) is counted and logged exactly.

### late_ded_placement: placement reads a late free bitmap error

Stimulus: small build, line-rate lookups. INSERTs next to a rule's priority,
each with a double-bit error in that rule's priority entry, the row bound or
the free bitmap word of its row, injected 0 to 33 cycles after the first
command beat.

Expected (datasheet 11.6, new paragraph, and 16): the read by placement finds
the error, the command stops before any token, waits for the rebuild and is
placed again: status OK, rule order kept, completion within 850 + 850 cycles.

Seen, in two runs: a free bitmap error injected 11 to 14 cycles after the
first beat (round 8 or 11) answers LOST_RECORD after 36 cycles with no lost
record in the table. In one run a free bitmap error injected 4 cycles after
the first beat of an INSERT that made 2 moves (round 2) is followed by an
INSERT of priority 43335 (rule 65) reported after rule 23 although rule 24 of
priority 43336 then comes after it. The model keeps its own placement, so the
later completions, lookups and the final position order differ from it
(follow-on errors). Every completion came within 307 cycles, and each error
was counted and logged once.

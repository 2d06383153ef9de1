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
3. **Reporting of shadow errors.** Section 11.2 says only the configuration
   registers, the staging register and the pair bindings report to the error
   counters and the log. Section 11.3 says a shadow double-bit error is
   logged with its row and slot and sets `IRQ_RAW.SHADOW_LOST`. After a
   shadow injection the model compares neither the log, `ERR[3]`, nor the
   SEC, DED and SHADOW_LOST bits.
4. **Recovery from a rule ID map error.** Check 2 refuses INSERT, DELETE,
   MODIFY and READ of a rule ID whose map entry holds a double-bit error, so
   no command can rewrite the entry or remove the rule, which keeps answering
   lookups. The model keeps the entry lost until reset. The datasheet should
   say what repairs it.
5. **The old slot of a lost rule.** After DELETE or full MODIFY of a rule
   whose shadow record was lost, check 9 refuses a later placement on that
   slot if its record still holds the error. The model takes the record as
   rewritten by the command, so the slot is usable again.
6. **Key type change of a damaged bound profile.** While a bound profile's
   control register is damaged, a rewrite is refused only for KTYPE 3, so it
   can change a narrow profile to IPv6 (or back) under a bound pair. The
   datasheet does not say what the pair's width and its lookups then do.
   The model accepts the write and keeps the pair's width. The tests rewrite
   the same key type.
7. **When a single-bit configuration error is counted.** Registers are
   "corrected on use". For a profile that no lookup uses, the datasheet does
   not say whether the error is counted and logged at injection or at first
   use. The model counts it at injection. The tests keep lookups of every
   injected profile running.
8. **Damage mark hold time.** The mark stays set for 128 cycles after the
   rewrite and the write response is held until it clears. `pair_protect`
   requires at least 128 cycles from the later of the address and data
   handshakes to the first cycle of the response.
9. **Injection into the pair binding copy.** The binding copy read by
   lookups carries check bits, but section 13.7 says an injection at a
   `BIND` offset does nothing and names no other address for it. Its
   correction and its damage mark (every profile fails safe until the pair
   is rebound) cannot be reached from the ports, so no top-level test
   covers them.

## Failing tests

### lost_record

Stimulus: small build, profile 1 (IPv4) on pair 0 with three rules. A
double-bit injection (`INJ_CTRL` table 3, bits 0 and 1) at the assumed
shadow address of rule 202 (row 1, slot 15), then READ of rule 202.

Expected: LOST_RECORD (check 5), and LOST_RECORD for an action-only MODIFY.

Seen: READ answers OK with the rule's fields, and the action-only MODIFY
is applied. Suspected cause: injection into the rule shadow is absent in
this build (`FEATURES.INJECT` is 0), or the assumed word layout is wrong
(specification questions 1 and 2). No unit is suspected until those are
settled.

### lost_rid_map

Stimulus: small build, profile 1 (IPv4) on pair 0 with two rules. A
double-bit injection (`INJ_CTRL` table 4, bits 1 and 7) at rule ID 302,
then READ, MODIFY, DELETE and INSERT of rule ID 302.

Expected: LOST_RECORD for each (check 2).

Seen: every command answers OK and changes the table. Suspected cause:
injection into the rule ID map is absent in this build (specification
question 1).

### reset_only, latency and most small and proof tests: state used before it is written

Resolved. The register block's inputs from the binding copy were left
unconnected at the top level, so their start values raised configuration
errors. With them connected, every test listed here passes at the random start
values of `make test`, and `latency`, `reset_only`, `key_types` and
`rate_line` also pass at `+verilator+seed+3`.

Stimulus: small build at commit eea59b1, test `reset_only` with
`+verilator+rand+reset+1` (every flop without a reset starts at all ones).
After reset, one write of `RANGE[3]`, then a lookup of profile 0 and a FENCE
held until init ends. No other register or command.

Expected: the lookup answers MISS with action 0. `IRQ_RAW`, `ERR[7].DED` and
`LOG_STATUS` read 0.

Seen: the lookup answers FAIL with ERR. About 800 cycles after init,
`ERR[7].DED` reads 0x131E, `IRQ_RAW` 0x0A (DED and LOG_OVERFLOW),
`LOG_STATUS` 0x13120010, `LOG_HEAD0` 0xFFFF and `LOG_HEAD1` 0xFFFFFF, an
entry made of all-ones state rather than a register offset. With
`+verilator+rand+reset+0` the same test passes. With the random initial
values that `make test` uses, about one seed in three fails (`latency` fails
at `+verilator+seed+3` and passes at 1 and 2), and every lookup of a bound
profile then returns the fail-safe action. The same tests passed at commit
39fd48d, and the failure is unchanged at commit b03ed1c.

Suspected unit: the configuration protection added since 39fd48d (the pair
binding copy at the array entry and the action staging register, reported
under the configuration table). Some check bits or error-report state are
read before they are reset or written.

### update_rate_small and equal_priority_fill: updates with moves over 850 cycles

Stimulus: small build at commit eea59b1, `+verilator+rand+reset+0` to keep
clear of the case above. `update_rate_small` binds both pairs to one IPv4
profile, fills 116 of its 128 positions, then sends 1,500 random inserts,
deletes, full modifies and action-only modifies at one command per 425
cycles on average (gaps drawn from 1 to 849 cycles) with lookups at 300 Mpps.
`equal_priority_fill` fills the same profile with rules of one priority and
then runs delete and insert pairs at that priority.

Expected: every completion within 850 cycles of the command's first beat
(datasheet section 16).

Seen: every completion and result matches the model, and no insert is
refused, but in `update_rate_small` 42 of 1,500 updates take longer than 850
cycles, the longest 2,508 cycles, with the table held between 100 and 116
rules. In `equal_priority_fill` 452 commands take longer, the longest 3,306
cycles. Suspected unit: the update engine, whose move chains take more cycles
than the limit allows, so later commands also wait behind them.

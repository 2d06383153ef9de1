.. ============================================================================
.. verification.rst: test plan of the classifier
.. ============================================================================

=================
Verification plan
=================

1. Reference model
==================

The block is verified at the top level against one transaction-level
reference model, ``acl_model`` (``dv/top/acl_model.sv``). The model and every
top-level test are written from the datasheet and the top-level port list,
without reference to the RTL.

The model keeps the rules of each profile as a list and answers a lookup by a
linear scan in rule order: higher priority first, then earlier insert, with a
full MODIFY counted as a new insert. It builds the key from the lookup beat
and the profile as the datasheet's key tables give it, and evaluates the 32
range checkers itself. Rule positions are kept apart from the rule list and
are used only to predict placement, rule moves, TABLE_FULL, LOST_RECORD at
the chosen slot and the POS and MOVES fields of completions, so a lookup
result is never derived from a position.

Every command and every register write is a version step. For each lookup
the scoreboard gives the model the range of command versions and register
versions that the update visibility windows allow. A result passes when it
equals the answer at one command version in its range, with each
configuration register the lookup uses taken at any version in its own range.
A result that matches no allowed answer fails, and the lookup, the result and
every allowed answer are printed. The calls are described in
``dv/top/MODEL_API.md``.

The model predicts completions with every check of the datasheet in its
order, and register reads, responses, error counters, the log and interrupts
for configuration injections. Injections into the rule shadow and the rule
ID map are modelled only when a test declares those tables present, because
``FEATURES.INJECT`` does not name them (section 7).

2. Testbench
============

The top-level testbench ``tb_acl_top`` drives bus-functional models on the
four interfaces of ``dw_acl_top``, binds SVA checkers on every stream and on
the AXI4-Lite port, and checks every result, completion and register read
against the model. A test is selected with ``+test=<name>`` and a seed with
``+seed=<n>``. The tests and the build each one runs on are listed in
``dv/tests/top_tests.txt``. A test prints TEST PASSED only when every check
held and at least one result or completion was checked, and a cycle watchdog
fails it. Tests named in ``dv/tests/known_issues.txt`` still run, and their
failures are reported apart.

3. Unit tests
=============

Each unit test lives in ``dv/unit/<name>`` and checks its unit against a
model of its own. The unit tests and their builds are listed below. A build
marked *default* has no configuration define.

=========  =======================  ==============================================
Test       Builds                   Checks
=========  =======================  ==============================================
acl_model  small                    The reference model against about 940
                                    hand-worked values: key layouts, range
                                    bounds, ternary matching, ties, gap-middle
                                    placement including a full MODIFY onto its
                                    own old copy, moves on either side and
                                    blocked by lost records, every refusal in
                                    check order, completion fields, READ beats,
                                    register resets, strobes, the staging
                                    register and its errors, configuration
                                    injection and repair writes. It also checks
                                    that wrong results are refused.
at         default, small, proof    Action table against a slot-order model, with
                                    hit and scrub reads, write tokens and
                                    single and double errors
bv         small, proof             Array top: token decode, initialization,
                                    sideband delay and error events
bv_row     proof                    One row pair with its valid matrix and event
                                    arbitration
bv_stage   default, proof, macro    One stage against a bit-level code word
                                    model: column writes, read-first collisions,
                                    injections and their quiet slot
ecc        default, wide            SECDED encoder and decoder against a
                                    reference code, every data value at narrow
                                    widths and random words at wide ones
fifo       default                  Synchronous FIFO against a queue model,
                                    register and RAM builds at several depths
kb         default                  Key builder and range encoder against the
                                    key model, with range rewrites under traffic
pr         default, small, proof    Priority resolver against a linear scan over
                                    narrow and wide pairs
ram        default, macro           RAM wrappers against an array model, and the
                                    mapping of each shape onto ASAP7 macros
rg         default                  Register block against a register model:
                                    access types, strobes, SLVERR cases, damage
                                    marks, injection, log and interrupts
ro         default                  Result output: order, credit and the input
                                    hold under result backpressure
sh_occ     default, small, proof    Occupancy bitmaps: correction, write-back and
                                    loss marks
ss         default, proof           Lookup front end and slot scheduler against
                                    a rule model, with the pair binding copy
ue         small, proof             Update engine and rule shadow against a
                                    rule-list model: placement, tokens,
                                    completions and wide token contents
=========  =======================  ==============================================

4. Top-level tests
==================

4.1 Directed tests
------------------

The directed tests are listed below. Each runs on the small build, and those
with a full-size entry in the test list also run at full size. Every result
and completion in them is also checked by the scoreboard.

===============  ==========  ===================================================
Test             Full size   Checks
===============  ==========  ===================================================
reset_only       yes         Ready levels before and after initialization,
                             register reset values, an access in the first
                             cycle after reset
key_types        yes         IPv4, IPv6 and L2 keys with each optional field on
                             and off
pair_mix         no          Narrow and wide pairs in one table, bind, unbind
                             and rebind
rule_order       no          All-wildcard rule, one rule hit on consecutive
                             cycles, ties, full and action-only MODIFY
delete_inflight  no          DELETE while lookups that hit the rule are in
                             flight
refusals         yes         Every refusal status, then reads and lookups that
                             show nothing changed
range_rewrite    no          Range checkers and profile actions rewritten under
                             traffic
reset_traffic    no          Reset in mid-traffic and in mid-command
backpressure     no          Random and long result stalls at line rate and in
                             bursts
cfg_protect      no          One and two bit errors in configuration registers
rate_line        yes         Sustained lookup rate at line rate with no lookup
                             lost
latency          yes         Fixed lookup latency against the 128-cycle limit
rid_range        no          Rule IDs at and past the build's count, on the
                             proof build
===============  ==========  ===================================================

4.2 Random tests
----------------

Each random seed sets up three profiles on the small build (five at full
size) with random key types and options, one of them IPv6 so that narrow and
wide pairs are mixed, and one left unbound at first. All 32 range checkers
get random bounds. A test then runs phases in which a command thread, a
lookup thread and a register thread work at the same time.

* Commands are INSERT, DELETE, full and action-only MODIFY, READ and FENCE,
  with priorities drawn so that ties are common, steered toward a fill
  target. About one command in twelve is refused on purpose, and up to eight
  are in flight.
* Lookups are offered at line rate (297.6 Mpps at 425 MHz). Most copy the
  cared key bits of a rule of the profile and pick a port inside any range
  the rule requires, and one in ten of these has one copied bit flipped.
* Register writes rewrite range checkers, miss and fail-safe actions and
  options, and try refused key type changes of bound profiles.

The result and completion streams get random or long backpressure per phase.
Between phases one pair is emptied and rebound or unbound, and at rest every
rule is read back. A test fails when fewer than one aimed lookup in five
hits. The random tests are listed below.

=================  =====  =================================================
Test               Build  Phases and fill target
=================  =====  =================================================
rand_small_mix     small  4 phases of 400 commands, fill target 90%
rand_small_fill    small  3 phases of 600 commands, fill target 100%
rand_small_light   small  3 phases of 200 commands, fill target 40%
rand_full_mix      full   1 phase of 800 commands, fill target 90%
=================  =====  =================================================

4.3 Review-case and load tests
------------------------------

The tests below show the cases of the design review and the update load.
All run on the small build.

====================  ==========================================================
Test                  Checks
====================  ==========================================================
bind_after_delete     DELETE of R, the only rule of a pair bound to profile A,
                      then BIND of the pair to profile B while B lookups that
                      match R run back to back. No B lookup may return R, and
                      no A lookup may return B's later rule. Twelve rounds at
                      different offsets, with completion backpressure.
cfg_inject_range      One bit, then two bits into range checkers 5 and 20 under
                      line-rate traffic. One bit changes no result and is
                      counted and logged once. Two bits make every lookup of
                      every profile fail-safe with the error flag until the
                      checker is rewritten.
cfg_inject_profile    The same for a profile's control register, miss action
                      and fail-safe action, where only that profile fails safe
equal_priority_fill   Fills a profile with rules of one priority, then runs
                      DELETE and INSERT pairs at that priority near 90% fill,
                      and measures MOVE_NEEDED refusals and the longest update
update_rate_small     Random INSERT, DELETE and MODIFY at one per 425 cycles
                      on average on a table near 90% full, with line-rate
                      lookups, against the 850-cycle update limit
modify_rerank         Rule X is changed by full MODIFY across the priority of
                      an overlapping rule Y, by full MODIFY to its own
                      priority (gap middle on its old copy) and by
                      action-only MODIFY, while lookups matching both rules
                      and X alone run back to back. Each result must be the
                      table before or after the command as the visibility
                      windows require, never neither, and never the old
                      table after a lookup already saw the new one.
pair_protect          One bit, then two bits into the control registers of a
                      narrow and a wide profile, a miss and a fail-safe action
                      and a source and a destination port checker, under
                      traffic on both pairs. While a register is damaged the
                      BIND registers must read unchanged and a bound control
                      register must refuse KTYPE 3, and the rewrite's response
                      must wait at least 128 cycles. Injections addressed to
                      BIND and ``_HI`` offsets must count, log and change
                      nothing. One bit in the staging register must change
                      nothing, and two bits must refuse every ``_HI`` write
                      until a ``_LO`` write of every byte. A staged low half
                      must survive the damage of another profile.
lost_record           Double-bit injection into the shadow records of two
                      rules under traffic. READ and action-only MODIFY of a
                      lost rule must answer LOST_RECORD, a full MODIFY must
                      rewrite it so that READ works again, and DELETE of a
                      lost rule must be accepted. Lookups keep their answers.
lost_rid_map          Double-bit injection into the rule ID map entries of a
                      rule in use and of a free rule ID. Every INSERT,
                      DELETE, MODIFY and READ of either must answer
                      LOST_RECORD while lookups keep hitting the rule. A
                      single-bit error changes nothing.
====================  ==========================================================

5. Review cases
===============

The cases of both design reviews are listed below with the test that covers
each. A test marked *not written* does not exist yet, because the part it
needs (the scrubber and repair engine, counters, or injection into the lookup
tables or the rule shadow) is not in the current build.

=====  ==================================================  ==========================
Case   Failing case, short                                 Test
=====  ==================================================  ==========================
1      Rebuild reads a stride while a move writes it       rebuild_during_moves, not
                                                           written
2      Valid matrix upsets give wrong or fail-safe         bv_row unit test,
       answers                                             inject_valid_priority not
                                                           written
3      Counter clear and hits of a new rule race           counter_clear_under_hits,
                                                           not written
4      Wide moves miss the update limit                    ue unit test,
                                                           update_latency not written
5      A move's valid swap overtakes its action write      ue unit test,
                                                           move_after_stall not
                                                           written
6      One upset floods the log, a DED waits for scrub     single_upset_hot_word and
                                                           two_ded_one_lookup, not
                                                           written
7      A rebuild needs a lost record that only a refused   shadow_ded_during_repair,
       command can supply                                  not written
8      Vacancy restoration falls behind equal-priority     restoration_sequence, not
       inserts                                             written
9      A rebuild starves a queued update                   rebuild_update_latency,
                                                           not written
10     Three DEDs together miss 2 us                       concurrent_ded_rebuild,
                                                           not written
R1     A rebuild opens between the column writes of an     rebuild_mid_insert, not
       insert                                              written
R2     Profiles, range checkers, bindings and free         cfg_inject_range,
       bitmaps lack protection                             cfg_inject_profile,
                                                           pair_protect
R3     Equal-priority inserts miss the update limit        equal_priority_fill
R4     An insert must move a rule whose record was lost    move_past_lost_record,
                                                           not written; lost_record
                                                           covers the refusals
                                                           and the model self-test
                                                           the blocked chains
R5     A bind after a delete lets a new profile see the    bind_after_delete
       deleted rule
R6     A second rebuild clears a flag still needed         second_rebuild_flag, not
                                                           written
=====  ==================================================  ==========================

For case R2, the datasheet gives check bits to the pair binding copy read by
lookups and to the action staging register, but not to the bindings held by
the update engine or to the free bitmaps. No injection address reaches the
binding copy, so ``pair_protect`` checks that BIND offsets take no injection
and that the bindings read and act unchanged around damaged registers, and
injects the staging register at its own offset (0x0600). For case R4,
``lost_record`` shows the refusals that a lost record causes. An insert whose
moves must pass a lost record needs injection into the rule shadow, which the
current build does not have.

6. Cover points
===============

The cover points below are counted from the printed output of the tests.
They are not collected as covergroups yet.

=================================================  =============================
Cover point                                        Where
=================================================  =============================
Every completion status on every opcode            Random tests, refusals,
                                                   lost_record, lost_rid_map
Every key type with each optional field            key_types, random setup
Narrow and wide pairs bound at the same time       Random tests, pair_mix,
                                                   pair_protect
A profile bound to two pairs                       Random tests,
                                                   equal_priority_fill
Lookup in the window of each command kind          Random tests,
                                                   delete_inflight,
                                                   modify_rerank
Full MODIFY whose gap middle is its old copy       modify_rerank
Equal priorities (ties) in one profile             Random tests, rule_order
Range checker hit, miss and rewrite under traffic  Random tests, range_rewrite
Result buffer full, input held off                 backpressure, random stalls
Completion stream stalled with commands queued     Random tests,
                                                   bind_after_delete
SLVERR on a key type change                        Random tests, refusals,
                                                   pair_protect
SLVERR on a high half while staging is damaged     pair_protect
SEC and DED in each kind of configuration word     cfg_inject_range,
                                                   cfg_inject_profile,
                                                   pair_protect
=================================================  =============================

Moves are made by the random and load tests and counted in the MOVES field,
but the side taken and the chain length are not yet reported. The following
cover points have no test yet: moves blocked by a lost record at the top
level, a MOVES count that saturates, forced maintenance bubbles, scrub
passes, rebuilds (one, two at once, a second rebuild of one row), array,
valid and action injections, counter hits, snapshots and counter errors, the
log overflow, and LOST_RECORD from a placement that no move can reach.

7. Open points
==============

The model's choices where the datasheet is open are listed in
``dv/tests/FAILURES.md`` under *Specification questions*. They concern which
feature bit governs injection into the rule shadow and the rule ID map, the
shadow word layout, the reporting of shadow errors, recovery from a rule ID
map error, the old slot of a lost rule, key type changes of a damaged bound
profile, when a single-bit configuration error is counted, the damage mark
hold time, and the unreachable pair binding copy.

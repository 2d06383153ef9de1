.. ============================================================================
.. verification.rst: test plan of the classifier
.. ============================================================================

=================
Verification plan
=================

1. Approach
===========

The block is verified at the top level against one transaction-level
reference model, ``acl_model`` (``dv/top/acl_model.sv``). The model and every
test are written from the datasheet (``doc/interface.rst``) and the top-level
port list, without reference to the RTL. A few units also have their own
testbenches under ``dv/unit``.

The model keeps the rules of each profile as a list and answers a lookup by a
linear scan in rule order: higher priority first, then earlier insert. It
builds the key from the lookup beat and the profile as section 4 of the
datasheet describes, and it evaluates the 32 range checkers itself. Rule
positions are kept apart from the rule list and are used only to predict
placement, TABLE_FULL and MOVE_NEEDED and the POS field of completions. The
placement rule of section 10.2 is therefore implemented independently of the
rule order, and a lookup result is never derived from a position.

Every command and every register write is a version step. The scoreboard
gives the model, for each lookup, the range of command versions and register
versions that the windows of section 11.1 allow. A result passes when it
equals the answer at one command version in its range, with each
configuration register the lookup uses taken at any version in its own range.
A result that matches no allowed answer fails with the lookup, the result and
every allowed answer printed. The interface of the model is described in
``dv/top/MODEL_API.md``.

The model is itself checked by ``tb_acl_model`` (``dv/unit/acl_model``), which
compares it with about 480 hand-worked values taken from the datasheet tables:
the three key layouts with every option and header-valid rule, range checker
bounds, ternary matching, ties, gap-middle placement, every refusal in check
order, READ beats, register reset values and strobes, the shared staging
register, and configuration injection. It also checks that a wrong result is
refused.

2. Testbench
============

The top-level testbench ``tb_acl_top`` drives bus-functional models on the
four interfaces of ``dw_acl_top``, binds SVA checkers on every stream and on
the AXI4-Lite port, and checks every result, completion and register read
against the model. It selects a test with ``+test=<name>`` and a seed with
``+seed=<n>``. Tests are listed in ``dv/tests/top_tests.txt`` with the build
they run on. A test prints TEST PASSED only when every check held and at
least one result or completion was checked, and a cycle watchdog fails it.

3. Tests
========

3.1 Directed tests
------------------

The directed tests are listed below. Each runs on the small build unless
stated, and every result and completion in it is also checked by the
scoreboard.

====================  ==========================================================
Test                  Checks
====================  ==========================================================
reset_only            Ready levels before and after initialization, register
                      reset values, access in the first cycle after reset
key_types             IPv4, IPv6 and L2 keys with each optional field on and off
pair_mix              Narrow and wide pairs in one table, bind, unbind, rebind
rule_order            All-wildcard rule, one rule hit on consecutive cycles, ties,
                      full and action-only modify
delete_inflight       Delete while lookups that hit the rule are in flight
refusals              Every refusal status, followed by reads and lookups
range_rewrite         Range checkers and profile actions rewritten under traffic
reset_traffic         Reset in mid-traffic and in mid-command
backpressure          Random and long result stalls at line rate and in bursts
cfg_protect           One and two bit errors in configuration registers
rate_line             Sustained lookup rate at line rate, zero lookups lost
latency               Fixed lookup latency against the 128-cycle limit
====================  ==========================================================

3.2 Random tests
----------------

The random tests run with fixed seeds. Each seed sets up three profiles on
the small build (five on the full build), with random key types and options,
one of them IPv6 so that narrow and wide pairs are mixed, and one left unbound
at first. All 32 range checkers get random bounds. A test then runs phases in
which a command thread, a lookup thread and a register thread work at the
same time:

* Commands: INSERT, DELETE, full and action-only MODIFY, READ and FENCE, with
  priorities drawn so that ties are common, steered toward a fill target.
  About one command in twelve is refused on purpose (rule ID in use or
  unknown, wrong width, another profile, wrong beat count, unknown opcode).
  Up to eight commands are in flight.
* Lookups: offered at line rate (297.6 Mpps at 425 MHz). Most are built from a
  rule of the profile, copying its cared key bits into the beat and choosing a
  port inside any range the rule requires, so that a good share hit. One in
  ten of these has one copied bit flipped.
* Registers: range checker rewrites, miss and fail-safe action rewrites,
  option changes, refused key type changes of bound profiles, and reads.

The result and completion streams get random or long backpressure per phase.
Between phases one pair is emptied and rebound, or unbound, and at rest every
rule is read back and the binding and statistics registers are compared.
Each test prints the count of each completion status and the share of aimed
lookups that hit, and fails when fewer than one in five hit.

The random tests are listed below.

=================  =====  ==========================================================
Test               Build  Phases and fill target
=================  =====  ==========================================================
rand_small_mix     small  4 phases of 400 commands, fill target 90%
rand_small_fill    small  3 phases of 600 commands, fill target 100%
rand_small_light   small  3 phases of 200 commands, fill target 40%
rand_full_mix      full   1 phase of 800 commands, fill target 90%
=================  =====  ==========================================================

A full MODIFY whose gap middle is the rule's own old position is never sent,
because the datasheet leaves its placement open (section 6).

4. Review cases
===============

The second design review raised six cases. The table below gives the test or
check that shows each one, and its state in the current build. Cases 1, 4
and 6 need the scrubber, repair engine and moves, which the current build does
not have (``FEATURES`` reads 0x10), so their tests are planned.

=====  =====================  =====  ====================================================
Case   Test                   Build  What the test does
=====  =====================  =====  ====================================================
R1     rebuild_mid_insert     small  Planned. Injects a double-bit error into a word of
                                     the row an insert is writing, timed between its
                                     column tokens over a sweep of offsets, then reads
                                     the whole row back by lookups and checks every
                                     answer and that no later column write corrupts
                                     the check bits.
R2     cfg_inject_range       small  Under line-rate traffic, injects one bit and then
                                     two bits into range checkers 5 and 20. One bit must
                                     change no result and be counted and logged once.
                                     Two bits must make every lookup of every profile
                                     fail-safe with the error flag until the checker is
                                     rewritten, with the DED counted, logged and raised.
R2     cfg_inject_profile     small  The same for a profile's control register, miss
                                     action and fail-safe action, where only that
                                     profile turns fail-safe. The action words are
                                     addressed by their ``_LO`` offset.
R3     equal_priority_fill    small  Fills a profile with rules of one priority and
                                     reports the share placed before the first
                                     MOVE_NEEDED, then runs delete and insert pairs at
                                     the priority of a long run near 90% fill and reports
                                     the share refused and the longest update.
R4     move_past_lost_record  small  Planned. Loses the shadow record of a rule by a
                                     double-bit injection, then inserts rules whose
                                     placement must move past it. The insert must
                                     complete with its own status within the limit and
                                     the lost rule must keep its answer or fail-safe.
R5     bind_after_delete      small  Deletes R, the only rule of a pair bound to profile
                                     A, and binds the pair to profile B in the next
                                     command while B lookups that match R run back to
                                     back. No B lookup may return R. B then gets a rule
                                     of its own in the pair, which no A lookup may
                                     return. Twelve rounds with the command placed at a
                                     different offset and with completion backpressure.
R6     second_rebuild_flag    small  Planned. Opens a rebuild that needs a lost record,
                                     then a second rebuild of the same row that
                                     completes. Every lookup of the row must stay
                                     fail-safe until the lost rule is deleted or
                                     rewritten.
=====  =====================  =====  ====================================================

Pair bindings and the free bitmaps have no error protection in the datasheet,
and no injection reaches them, so the part of case R2 that concerns them has
no test.

5. Cover points
===============

The cover points below are counted from the test output. They are not yet
collected as covergroups.

=================================================  ===================================
Cover point                                        Where
=================================================  ===================================
Every completion status, on every opcode           Status counts of the random tests
Every key type with each optional field            key_types, random profile setup
Narrow and wide pairs bound at the same time       Random tests, pair_mix
A profile bound to two pairs                       Random tests, equal_priority_fill
Lookup in the window of each command kind          Random tests, delete_inflight
Equal priorities (ties) in one profile             Random tests, rule_order
Range checker hit, miss and rewrite under traffic  Random tests, range_rewrite
Result buffer full, input held off                 backpressure, random long stalls
Completion stream stalled with commands queued     Random tests, bind_after_delete
SLVERR on a key type change                        Random tests, refusals
SEC and DED in each kind of configuration word     cfg_inject_range, cfg_inject_profile
=================================================  ===================================

6. Open points
==============

The model makes the following choices where the datasheet is open. Each is
listed so that the datasheet can settle it.

* A full MODIFY whose gap middle is the rule's own old position: the model
  takes the next free position above the middle, else below, and notes it.
  The random tests avoid the case.
* The RID field of BIND and FENCE completions: the model echoes the header's
  RID field. The tests send 0 there.
* A BIND register of an unbound pair: only BOUND is compared.
* An injection into a word that is already damaged, or with a bit position
  past the word, is not modelled. The tests do not make one.
* An injection whose address is the ``_HI`` offset of a 64-bit action: the
  datasheet gives the byte offset of the register as the address, but the
  action is one code word over two registers. The model and the tests use
  the ``_LO`` offset only.
* ``CTRL.SCRUB_EN`` is not compared while ``FEATURES.SCRUB`` is 0.

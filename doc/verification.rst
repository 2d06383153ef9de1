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

The model keeps the rules of each profile as a list in rule order and answers
a lookup by a linear scan of that list. The order among rules of equal
priority is chosen by the block, so the model takes each command together
with its completion and puts a new rule directly after the rule named by
PRED, or first when PREDV is 0. It then checks that the place is legal
against its own neighbours: no rule of lower priority may come ahead of the
new rule and none of higher priority after it. The model never predicts POS
or MOVES. A POS must be a position of the profile, and it is kept only as the
rule's last reported position, because moves and restoration change
positions without a report. Where a status depends on the positions that the
block chose (TABLE_FULL while a bound pair may be empty, LOST_RECORD while a
shadow record of the profile is lost, PAIR_NOT_EMPTY for a pair that may have
received a moved rule), the model accepts either answer the datasheet allows
and follows the one seen. The key is built from the lookup beat and the
profile as the datasheet's key tables give it, and the 32 range checkers are
evaluated by the model itself.

Every command and every register write is a version step. For each lookup
the scoreboard gives the model the range of command versions and register
versions that the update visibility windows allow. A result is held until
every command in its range has completed, and results are checked in
order. A result passes when it
equals the answer at one command version in its range, with each
configuration register the lookup uses taken at any version in its own range.
A result that matches no allowed answer fails, and the lookup, the result and
every allowed answer are printed. The calls are described in
``dv/top/MODEL_API.md``.

Completions and register writes reach the model in the order of their
cycles, a write counting from the later of its address and data handshakes
and a completion ahead of a write of the same cycle. A command is given to
the model with its completion when that is taken, except a BIND, which is
given at the first valid cycle of its one-beat completion even while the
stream holds it. ``BIND[p]`` reads and key type refusals follow the new
binding from that cycle. A BIND that binds a pair also holds the key type of
its profile from the handshake of its first beat, so a write to
``PROF[n].CTRL`` that changes KTYPE is expected to answer SLVERR when its
later handshake comes in or after that cycle while the BIND is in flight or
a pair is bound to the profile. The BIND is a command version like any
other, so lookups are judged with the same old-or-new window around it.
The scoreboard prints its first 20 errors, or as many as the plusarg
``+sb_messages=N`` asks for.

The model predicts completions with every check of the datasheet in its
order, and register reads, responses, error counters, the log and interrupts
for configuration and counter injections. It keeps a packet and a byte count
per rule ID from every checked hit whose action has COUNT set. Which rule
gave a hit is taken from the result seen, so a hit of a rule ID from before
its latest INSERT is known to have been cleared, and one that either rule
could have given may count or not. The scoreboard passes the cycles at which
each lookup was accepted and answered, and a snapshot is checked against the
hits that must lie before it and those that may. A clearing snapshot takes
the values it returned off the count, so every hit is counted exactly once
over the snapshots. Injections into the rule shadow and the rule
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
acl_model  small                    The reference model against about 1,100
                                    hand-worked values: key layouts, range
                                    bounds, ternary matching, rule order from
                                    PRED with equal priorities placed ahead of,
                                    between and after each other, PRED, POS and
                                    status answers that must be refused, the
                                    statuses that depend on positions, every
                                    refusal in check order, completion fields,
                                    READ beats, register resets, strobes, the
                                    staging register and its errors,
                                    configuration injection, repair writes, and
                                    counters with hits around snapshots, an
                                    INSERT clear and counter word errors. It
                                    also checks that wrong results are
                                    refused.
at         default, small, proof    Action table against a slot-order model, with
                                    hit and scrub reads, write tokens and
                                    single and double errors
bv         small, proof             Array top: token decode, initialization,
                                    sideband delay, round-robin error events,
                                    column writes with random strides in the
                                    rows they do not enable, inserts into
                                    slots that a rebuild cleared, read-verified
                                    writes after a column write, and
                                    injections followed at once by the column
                                    write of an insert in their row
bv_row     proof                    One row pair with its valid matrix and event
                                    arbitration
bv_stage   default, proof           One stage against a bit-level code word
                                    model: column writes into fresh, cleared
                                    and stale slots with every word read back
                                    clean, read-first collisions, injections
                                    and write-backs around column writes, and
                                    read-verified writes after a column write
ct         default                  Counters against a per-rule count model:
                                    hits at every spacing, clears under hits,
                                    snapshots, injections at distances 0 to 9
                                    ahead of the background read, and full
                                    error queues
ecc        default, wide            SECDED encoder and decoder against a
                                    reference code, every data value at narrow
                                    widths and random words at wide ones
fifo       default                  Synchronous FIFO against a queue model,
                                    register and RAM builds at several depths
kb         default                  Key builder and range encoder against the
                                    key model, with range rewrites under traffic
pr         default, small, proof    Priority resolver against a linear scan over
                                    narrow and wide pairs
ram        default, macro           RAM wrappers against an array model, the
                                    column array with reads beside column and
                                    word writes, and the mapping of each shape
                                    onto ASAP7 macros
rg         default                  Register block against a register model:
                                    access types, strobes, SLVERR cases, damage
                                    marks, injection, log and interrupts
ro         default                  Result output: order, credit and the input
                                    hold under result backpressure
sh_occ     default, small, proof    Occupancy bitmaps: correction, write-back and
                                    loss marks
ss         default, proof           Lookup front end and slot scheduler against
                                    a rule model, with the pair binding copy
ue         small, proof, occ_lost   Update engine and rule shadow against a
                                    rule-list model: placement, tokens,
                                    completions, wide token contents, chains
                                    stopped by a record lost before the move
                                    of its rule, BINDs over damaged free
                                    bitmap words of either row of the pair,
                                    an INSERT that meets a late double-bit
                                    error in one free bitmap word while the
                                    other waits on a lost record, and
                                    (occ_lost) an INSERT over a free bitmap
                                    word that waits on a lost record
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
netlist_ops      no          On the proof build, line-rate lookups, an insert
                             into a gap with no free position (at least one
                             move), a DELETE, then a single-bit and a
                             double-bit array error. It also runs on the
                             synthesized netlist (section 9)
reset_mid_op     no          Reset during a rebuild, a move chain, an
                             injection waiting for its slots, a clearing
                             snapshot under hits in every cycle and a rebuild
                             that waits on a lost record, in random order at a
                             random point. A read and a write in the first
                             cycles out of reset, a lookup and a command taken
                             as the inputs open, every register at its reset
                             value, nothing counted or logged, then a
                             single-bit and a double-bit error, moves and a
                             snapshot that work as before. Three seeds
cmd_boundaries   no          2,000 commands back to back at rule IDs 0 to 3
                             and 4,092 to 4,095 on a full wide profile and a
                             nearly full narrow one: every opcode, pairs past
                             the last, wrong widths, profiles other than the
                             rule's, unknown opcodes and beat counts one off,
                             with the completion stream throttled in turns.
                             Three seeds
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
equal_priority_fill   Fills a profile with rules of one priority, refills
                      half of it with back-to-back inserts of mixed priority
                      up to a full profile, then runs DELETE and INSERT pairs
                      at that priority near 90% fill. Refusals are checked
                      in every phase and the update limit in the first and
                      last. The burst to a full profile lies beyond the
                      stated load and is measured only
update_rate_small     INSERT, DELETE and full MODIFY with uniformly random
                      priorities and rule IDs, spaced uniformly from 0 to 850
                      cycles (1 M updates per second), 1,500 of them on a
                      narrow table kept within one rule of 90% full, with
                      lookups at line rate.
                      Worst and mean completion times are printed and held
                      to 850 cycles, every lookup must be answered, and the
                      accepted rate must reach 297.6 Mpps
update_rate_wide      The same on a wide profile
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
                      DELETE, MODIFY and READ of either must be answered
                      from the rebuilt entry as the model expects, none with
                      LOST_RECORD, while lookups keep hitting the rule. A
                      single-bit error changes nothing.
bind_under_traffic    Pair 1 bound in turn to an IPv6, an L2, an IPv4 profile,
                      to the profile of pair 0 and to none, 14 times, each
                      time emptied by DELETEs right ahead of the BIND and
                      refilled by inserts right behind it, while pair 0
                      takes random updates at 90% fill with restoration,
                      lookups of every profile run at the line rate and
                      range checkers, actions and options are rewritten.
                      Three seeds
ktype_bind_race       A write that changes the key type of a profile started
                      16 cycles before to 24 cycles after the BIND of an
                      empty pair to it, 24 rounds. Either order may win,
                      but a write answered OKAY must have changed the key
                      type, and the pair must be wide exactly when the
                      profile's key type is IPv6. Three seeds on the small
                      build and three on the proof build
bind_read_after_cpl   40 binds and unbinds of pair 1 to IPv4, IPv6 and L2
                      profiles with the completion stream held, so the
                      completion stays valid, and ``BIND[1]`` read at once.
                      The read must return the new binding. Each binding
                      takes two rules under line-rate lookups. Three seeds
ktype_after_bind      A key type write 0 to 3 cycles after a BIND completion
                      of the profile becomes valid must be refused, and one
                      after the unbind of its only pair must be accepted and
                      change the key type, 30 rounds. Three seeds on the
                      small build and three on the proof build
bound_bitmap_narrow   On the proof build, profile 0 fills pair 0 with 16
                      rules of falling priorities, row 1 is left with one
                      free position and a DELETE gives it a second, so
                      restoration moves the last rule of row 0 into row 1
                      with one move or two. A double-bit error goes into bits
                      0 and 1 of the free bitmap word of row 1 at each
                      offset from 0 to 199 cycles after the DELETE's first
                      beat, one reset and fill per offset. An INSERT of one
                      less than the moved rule's priority and with its key,
                      sent once the word is rebuilt or, in a third sweep,
                      waiting behind the DELETE, must then name it as PRED, READs must show it between
                      the moved rule and the next, lookups of the key must
                      hit the moved rule, every position must follow rule
                      order and the error must be counted and logged once
bound_bitmap_chain    As bound_bitmap_narrow, with the move made by an
                      INSERT whose chain carries the last rule of row 0 into
                      row 1, over offsets 0 to 299
bound_bitmap_wide     As bound_bitmap_narrow on the single wide pair of the
                      proof build, where an INSERT chain of five moves
                      shifts the rules after the first position. The error
                      goes into the free bitmap word of the even row and, in
                      a second sweep, of the odd row, and the INSERT of one
                      less than the first rule's priority must come right
                      after it
bound_bitmap_pairs    As bound_bitmap_narrow on the small build, with profile
                      0 bound wide to pairs 0 and 1, so restoration moves the
                      last rule of row 0 into row 2. The error goes into the
                      free bitmap word of row 2 and, in a second sweep, of
                      row 3, over offsets 25 to 74
bind_bitmap_rules     On the proof build, pair 0 of profile 3 holds two rules
                      in row 0, and a double-bit error flips both their bits
                      in the free bitmap word of row 0, so the word reads
                      empty. A BIND of pair 0 to profile 9 is sent at every
                      offset from 8 cycles before the injection to 8 cycles
                      after the word's rebuild, one reset per offset, with
                      lookups of both profiles at 0.5 per cycle. It must
                      answer PAIR_NOT_EMPTY, ``BIND[0]`` must still read
                      profile 3, READs must return PROF 3, lookups of profile
                      3 must hit the rules and those of profile 9 miss, none
                      flagged, and the error must be counted and logged once
bind_bitmap_empty     As bind_bitmap_rules on an empty pair with bits 3 and 4
                      flipped, so the word reads as holding two rules. The
                      BIND must answer OK and bind the pair, and an INSERT
                      into profile 9 must then be hit by its lookups
bind_bitmap_wide      Both cases above on a wide pair, with the error in the
                      even row's word and, in two more sweeps, in the odd
                      row's
bind_bitmap_lost      Pair 0 holds one rule R whose shadow record is lost,
                      and a double-bit error makes the free bitmap word of
                      its row read empty. BINDs right after the injection and
                      1,000, 5,000 and 45,000 cycles later must answer
                      PAIR_NOT_EMPTY and change nothing. After a DELETE of R,
                      sent 2,000 cycles ahead and in a second round right
                      ahead of the BIND, the BIND must answer OK and the new
                      binding must hold for lookups
bind_bitmap_mix       600 rounds of INSERT, DELETE, BIND and UNBIND on two
                      narrow profiles and one wide one, with double-bit
                      errors in free bitmap words of the pairs that BINDs
                      name, from 8 cycles before to 40 after the BIND, that
                      make the word read emptier, fuller or any two bits
                      wrong. Every BIND must answer as the pair's rules say
                      within 1,700 cycles. Three seeds
lost_free_bind_meta   On the proof build, pair 0 held one rule R, which has
                      been deleted. The meta word of R's record is lost and
                      the free bitmap word of its row takes a double-bit
                      error, in either order and 0 to 400 cycles apart, the
                      first round with ``SCRUB_IVL`` 1 and the word damaged
                      once the lost record is logged. A BIND of pair 0 to
                      profile 9 may answer PAIR_NOT_EMPTY only within the
                      rebuild bound (``LF_BOUND``) of the later injection.
                      BINDs past the bound, and 100,000 cycles later in the
                      first round, must answer OK and bind the pair. After
                      two scrub passes an INSERT into profile 9 must answer
                      OK and be hit by its lookups, and each error must be
                      counted and logged once
lost_free_bind_key    As lost_free_bind_meta with the error in key word 0
                      of the record, whose meta word reads clean and not
                      valid
lost_free_order       The free bitmap word of row 0 and the meta word of the
                      record of a deleted rule in that row take double-bit
                      errors 0 to 40 cycles apart, in both orders, with no
                      scrub pass due and the pair empty or holding a valid
                      rule in row 1. Past the bound a BIND must answer OK,
                      or PAIR_NOT_EMPTY while the rule is held, and after two
                      scrub passes an INSERT must answer OK in rule order
lost_free_insert      A profile of five rules with a deleted rule's slot
                      among them whose record loses its meta word or key word
                      0, with the free bitmap word, the row bound or the
                      index entry over it damaged, in either order. Past the
                      bound and two scrub passes, INSERTs at the highest
                      priorities must answer OK in rule order until
                      ``STAT_RESTORE`` changes, as it does in a first round
                      without errors
lost_place_index      On the proof build, rules L, H and X of priorities 126,
                      991 and 430 sit at positions 7, 3 and 5. The meta word
                      of X's record is lost and the index entry of position 5
                      is damaged to read 46. An INSERT of N at priority 294
                      with X's key, 170 cycles later and again 3,000 cycles
                      later, must answer LOST_RECORD or be placed after X,
                      and lookups of X's key must hit X throughout. After a
                      DELETE of X the INSERT must answer OK in rule order
lost_place_bound      As lost_place_index with priorities 84, 1,090 and 508
                      and the high bound of row 0 damaged to read 2. An
                      INSERT at priority 917 with H's key must answer
                      LOST_RECORD or be placed between H and X, and lookups
                      of H's key must hit H
lost_place_*_sweep    Both cases in 42 rounds from reset: the damaged word
                      before or after the loss, and the INSERT 0 to 400
                      cycles after the later injection in steps of 20
lost_place_refresh    16 rounds: nine random rules, the first or last rule of
                      row 0 lost with its index entry damaged, then twelve
                      INSERTs around it that move rules across row 0, so its
                      bound is refreshed. Every answer must be OK in rule
                      order or LOST_RECORD, and lookups of the lost rule's
                      key must hit it
lost_mix_*            Ten rounds (three on the small build) of random
                      INSERT, DELETE, MODIFY and READ on two narrow profiles
                      and a wide one at 40 to 90% fill, lookups at 0.5 to 1
                      per cycle, and double-bit errors in shadow records of
                      valid and deleted rules, index entries, row bounds and
                      free bitmap words around the commands. Every lookup
                      and completion is checked by the model. Each round
                      ends by rewriting the lost rules, waiting the rebuild
                      bound, and requiring every empty pair to accept a BIND
                      and every profile with a free position to accept an
                      INSERT, or to refuse it with LOST_RECORD while a record
                      at a free position may still be lost. Three proof
                      seeds and one small seed
====================  ==========================================================

4.4 Restoration and full-size load tests
----------------------------------------

The tests below cover restoration and the update load. Those marked *full*
run at full size under ``make test-full``.

=======================  =====  ================================================
Test                     Build  Checks
=======================  =====  ================================================
restoration_sequence     small  Three rounds of six inserts at the priority of
                                the middle rule of a table at 70%, each sent as
                                the one before completes, so that an insert
                                meets a block under restoration. Every rule is
                                read back between rounds
restore_preempt          small  The same with a READ and an action-only MODIFY
                                sent right after each insert, ahead of the
                                restoration moves
restore_delete           small  The same with DELETEs of rules next to the full
                                block, which restoration is moving
restore_lost             small  The same with the shadow record of a rule two
                                blocks away lost, so that restoration and
                                chains must pass it or refuse
empty_pair_rebind        small  Pair 1 of a two-pair profile is emptied by
                                DELETEs while inserts above the lowest rule of
                                pair 0 run, until a read shows it empty. Its
                                BIND to another profile must answer OK
equal_prio_restore       small  1,500 commands on four shared priorities at 90%
                                fill, up to three in flight, with completion
                                backpressure and line-rate lookups
update_rate_full_narrow  full   10,000 updates as in ``update_rate_small`` on
                                narrow pairs
update_rate_full_wide    full   10,000 updates on wide pairs
burst_one_priority_full  full   200 inserts at one priority into one place of a
                                table at 80%, times printed without a limit
=======================  =====  ================================================

The full-size runs ``update_rate_full_narrow_411`` to ``_413`` and
``update_rate_full_wide_421`` to ``_425`` make the same load for 1,000 updates
each (800 for ``_424`` and ``_425``), each from its own fill and seeds. The
full-size testbench simulates about 140 cycles per second on one thread, so
one 10,000-update run takes about eight hours, and these shorter runs give more
updates in the same time by running side by side.

4.5 Counter and register tests
------------------------------

The tests below cover the counters and the register map. All run on the
small build, and every snapshot is checked by the model.

========================  ======================================================
Test                      Checks
========================  ======================================================
counter_repeat            One rule hit on 4,000 consecutive cycles, then four
                          rules hit at every spacing up to 40 lookups, with
                          clearing snapshots
counter_snapshot          24 snapshots with and without clear under hits of
                          the same rule in nearly every cycle. The clearing
                          snapshots must add up to every hit
counter_clear_under_hits  A rule ID with 5,000 counts is deleted and inserted
                          again with a new action while a flow hits it in
                          every cycle, three times. The new rule counts only
                          its own hits
counter_inject            One and two flipped bits in packet and byte counter
                          words under hits, the error counters, log, interrupt
                          and sticky error bit, then a clearing snapshot and
                          an INSERT that count from zero
counter_reset             Reset in the middle of counted traffic, then counts
                          from zero
registers                 An access in the first cycle after reset, the reset
                          value of every register, random writes under random
                          strobes to every register and to unmapped offsets,
                          W1C of ``IRQ_RAW`` and the ``irq`` level, SLVERR on
                          key type 3, on a key type change of a bound profile
                          and on high halves while the staging register is
                          damaged, and the statistics at rest and after
                          ``STATS_CLEAR``
stall_saturation          Completions held for 70,000 cycles with lookups
                          running, so that ``STAT_UPD_MAX`` must saturate at
                          0xFFFF once a queued command waited that long. A
                          row left with reason 5 by a rebuild that met a lost
                          record, held for 70,000 cycles. Every lookup of the
                          profile must stay flagged until the DELETE of the
                          lost rule, while ``STATUS.REPAIR`` reads 0,
                          ``STAT_REBUILDS`` reads 1 and ``STAT_RBD_MAX`` lies
                          from 1 to 850. Results held with the
                          input at full rate while 16 commands each finish
                          within 850 cycles and a single-bit error is counted
                          once. Three seeds
busy_register_writes      30 rounds under lookups in every cycle: writes of
                          ``INJ_ADDR`` and ``INJ_BITS`` right after the GO of
                          an array injection, and a second ``SNAP_CTRL`` write
                          right after the GO of a snapshot, while two counting
                          rules are hit in nine cycles of ten. A write that
                          lands while GO reads 1 must be ignored, so only the
                          first word is injected and the snapshot is the
                          first one. Three seeds
stats_clear_race          12 writes of ``CTRL.STATS_CLEAR`` under line-rate
                          lookups and a stream of READ, FENCE and action-only
                          MODIFY commands. ``STAT_LOOKUPS``, ``STAT_CMDS`` and
                          ``STAT_REFUSED`` at rest must count the events from
                          the clear on, give or take the events within two
                          cycles of it. The clear is placed at the later
                          handshake of the write, a lookup at its acceptance
                          and a completion at the handshake of its last beat.
                          Three seeds
========================  ======================================================

4.6 Error, scrub and repair tests
---------------------------------

The tests below inject errors through the injection registers while lookups
run at the line rate, and check every result against the model together with
a second class, ``acl_err_model`` (``dv/top/acl_err_model.svh``), which holds
the expected effects of each injection. It knows which word a lookup reads
(the row key nibble at the damaged stage for an array word, every lookup of
the row for a valid word, the winning rule for an action word, every lookup
for a pair binding) and judges each fail-safe result before the model sees
it. A fail-safe result is accepted only from an error that is open for the
lookup's profile, accepted no earlier than the injection's data handshake,
and only with the profile's fail-safe action. A lookup accepted after
``INJ_CTRL.GO`` reads 0 that reads a word with a double-bit error must be
flagged until a later lookup that reads the word comes back clean, and no
flag may follow that clean result. Every other result goes to the model, so
a single-bit error that changed a result fails there.

Error counters, log entries and interrupt events are read directly and
compared with the error class: every counter exactly, every log entry with
its table, kind, address and syndrome in any order, and the SEC, DED and
SHADOW_LOST bits of ``IRQ_RAW``. The syndrome of one flipped bit is {1, *p*}
and of two is the XOR of their positions, with the Hamming width taken from
the data width of the table in the build. Single-bit write-back is checked by
flipping a second bit of the same word after the first was found, so a
missing write-back shows as a double-bit error. The time from the first
flagged lookup of an error to the last is printed as a measurement and
checked against the rebuild limit of 850 cycles. Tests that end with a full
readback READ every rule and aim a lookup at each at rest.

=====================  =========================================================
Test                   Checks
=====================  =========================================================
err_inject_array       Two single-bit errors in turn, then a double-bit error,
                       in an array word that a rule's lookups read, under
                       line-rate lookups and updates in the other pair
err_inject_valid       The same for the valid word of the rule's slot
err_inject_action      The same for the rule's action word
err_inject_shadow      The same for the rule's meta record, with READs between
                       the single-bit errors, then LOST_RECORD and a full
                       MODIFY that restores the rule
err_inject_ridmap      The same for the rule's rule ID map entry, with READs
                       between the single-bit errors and a READ that answers
                       OK once the entry has been rebuilt from the records
err_inject_prio        The same for the rule's priority entry, with inserts of
                       the neighbouring priorities after each error
err_inject_bounds      The same for the row bounds of the rule's row
err_inject_bitmap      The same for the free bitmap word of the rule's slot
err_inject_shadow_key  The same for a key word of the rule's shadow record
err_inject_counter     A counter injection while ``FEATURES.COUNTERS`` is 0 is
                       ignored at once, else the sequence above
every_lookup_upset     A single-bit error in word 0 of stage 30, which every
                       lookup reads, under back-to-back lookups: one count and
                       one log entry. Then double-bit errors at stages 30 and
                       38 of one row, read by every lookup
rebuild_mid_insert     Eight inserts, each with double-bit errors injected
                       into word 0 of stage 30 of both rows of the pair at a
                       varied delay after the command, so a rebuild opens
                       between the insert's column writes
second_rebuild_flag    Ten rounds of two double-bit errors in one row, the
                       second injected 0 to 45 cycles after the first, so
                       that it is found while the first rebuild reads the
                       row. The profile must stay flagged from 64 cycles
                       after its first flagged lookup until both words read
                       clean, and each round must end one or two rebuilds
                       (``STAT_REBUILDS``). At least one round must have had
                       two rebuilds of the row open at once, seen as no
                       rebuild ended when the second word was flagged
ded_move_chain         Inserts into a pair filled to its last free positions
                       next to a rule of equal priority, with a double-bit
                       error in that rule's row while the moves run
ded_restoration        Double-bit errors in both rows of the pair right after
                       an insert, while restoration moves run
                       (``STAT_RESTORE`` read around the injection, which
                       must rise in every round). Each insert takes the last
                       free position of an end block of 16 while the next
                       block holds one and the block after it two or more, so
                       restoration moves every rule of the middle block
lost_record_rewrite    A lost shadow record, then a rebuild of its row. The
                       row stays flagged until a DELETE of the rule, and for a
                       second rule until a full MODIFY, with no command hung
shadow_ded_rebuild     A double-bit error in a shadow record while a rebuild
                       of its row reads the shadow, then READ (LOST_RECORD)
                       and DELETE of the rule
rebuild_updates        Eight rebuilds under random updates of the same rows at
                       one per 425 cycles, each opened by two flipped check
                       bits of word 0. Updates must finish within the
                       update limit plus the rebuild limit
ded_two_rows           Double-bit errors injected back to back into every row
                       of both banks and a second stage of one row
lost_binding_repair    A double-bit error in the lookup copy of a pair
                       binding, repaired without deleting the pair's rules
err_inject_binding     Two single-bit errors each into the lookup copies of
                       both bindings and the engine copy of pair 1, then a
                       double-bit error into each copy of pair 1, while
                       updates run on pair 1. ``BIND[1]`` must read the
                       binding with the engine copy damaged and after each
                       rebuild
err_random_stress      Thirty single and double flips at random times into
                       random words of one pair's tables, in batches of six,
                       while updates run on the other pair. Shadow records
                       and configuration registers get single flips only.
                       Each batch is checked like the tests above, and the
                       counters of every injected rule ID are read by
                       snapshot at the end. Four seeds
full_scrub_pass        Back-to-back scrub passes (``SCRUB_IVL`` of 1) with
                       lookups at 297.6 Mpps and updates running. The longest
                       time that the ``SCRUB_PASSES`` reads allow for one pass
                       is checked against 65,000 cycles, the part of 425,000
                       that the reset value of ``SCRUB_IVL`` (360,000) leaves
                       for the pass. It also runs at full size
                       (``full_scrub_pass_full``, make test-full)
scrub_word_interval    Proof build with every register but ``IRQ_ENABLE`` at
                       its reset value and no pair bound. A single-bit error
                       in action position 15, the last word of a pass, is
                       counted by the first pass on an idle port. A second
                       one goes into the word 400 cycles later, and lookups
                       at 297.6 Mpps start 3,000 cycles before the next pass
                       is due. Each scrub read is timed by the rise of
                       ``irq`` with only SEC enabled, and the time between
                       the two reads is checked against 425,000 cycles. Both
                       errors are counted and logged once
scrub_array_interval   As ``scrub_word_interval`` for the last array word
                       address of the last row and stage, with lookups whose
                       key selects another word of that stage in both halves
pend_hold_upgrade      Proof build, one profile of 9 rules, lookups at 0.5 per
                       cycle. A single-bit error (bit 0) in the row bound or
                       the free bitmap word of row 0, then 0 to 40 cycles
                       later a double-bit error (bits 0 and 1) in the same
                       word, then an INSERT or a DELETE in the profile, 41
                       rounds. Both errors are counted and logged, the
                       command is answered as the model says, a third flip
                       in the word counts as one single-bit error, and no
                       checker fires
pending_table_fill     With the scrubber off, eight double-bit errors are
                       injected into words of rows 0 and 1 that every lookup
                       of profile A reads. Profile B adds the ingress port to
                       its key and its lookups carry one port, so the refused
                       words go into words of the port stages that only
                       lookups of profile B read. Lookups of A start
                       alone and fill the pending table, and lookups of B
                       join once ``ERR[0].DED`` reads 8, while the rebuilds
                       still hold every entry. In the first step one
                       single-bit array error of row 2 must be counted once,
                       counted once as dropped and set LOG_OVERFLOW, with the
                       log holding only the eight and no further count while
                       it is the word refused last. In the second step two
                       array words and an action word with one flip and an
                       action word with two are refused: nothing more is
                       logged while the table is full and every count is a
                       dropped entry. Once entries are free each refused word
                       is logged and counted once more, within the range the
                       reads allow, the double-bit action word is flagged and
                       rebuilt, and a second flip in each single-bit word
                       counts as single-bit again
shadow_queue_fill      Three lost records, two rule ID map and two index
                       single-bit errors read by READs while a rebuild of
                       row 3 shares the shadow port, then single-bit errors
                       in 14 records of row 2 (more than the pending table
                       and the queue of 4 hold) read in one burst by the
                       rebuild of row 2 under READs. Every error is counted
                       and logged exactly once, nothing is dropped, each lost
                       record is logged once and sets SHADOW_LOST, and no
                       record error is found again
late_ded_placement     36 INSERTs, each with a double-bit error in the
                       priority entry of a neighbouring rule, the row bound
                       or the free bitmap word of its row, injected 0 to 33
                       cycles after the first beat. Rule order and every
                       lookup are checked by the model, reported positions
                       follow rule order at the end, each error is counted
                       and logged once (an index entry that a move of the
                       insert or of restoration may have written over before
                       any read: at most once), and every completion comes
                       within the update limit plus one rebuild time (1,700
                       cycles)
ridmap_sec_writeback   Twelve rounds of a single-bit error in a rule ID map
                       entry read by a READ 0 to 44 cycles after a READ of a
                       rule whose shadow record holds a single-bit error,
                       while the rebuild of that rule's row reads the bank.
                       The rebuild's own reads do not report the record, so
                       the engine's read must count and log it once within
                       the round. The map error is counted once, READs more than
                       128 cycles later find nothing, and a second flip in the
                       entry is a single-bit error again
shadow_sec_moves       Single-bit errors in 4 to 10 shadow records of one row,
                       then a rebuild of a row of the pair, an insert that
                       moves rules and a full MODIFY started close together,
                       with scrub passes back to back. Each error is counted
                       and logged once or, when a write covered it first, not
                       at all. Every rule is read back, and both rows are
                       rebuilt again from the records before the aimed
                       lookups. Eight rounds, three seeds
writeback_race         A single-bit error in the action word, the valid word
                       or an array word of a rule under aimed lookups, and an
                       action-only MODIFY, a DELETE or an insert next to the
                       rule writing that word 0 to 40 cycles before or after
                       the injection. A late write-back must not bring back
                       the old action, the deleted rule or the old column.
                       Each error is counted once, twice for the one wrong
                       bit a late write-back may leave, or not at all. 60
                       rounds, three seeds
inj_race_delete        Proof build, one narrow profile with 8 rules, lookups
                       offered in half the cycles. A single-bit injection
                       into the shadow meta word, then key word 0, of rule R
                       has its ``INJ_CTRL`` GO write placed in each cycle from
                       the first beat of a DELETE of R to its completion, one
                       reset and one round per cycle. After each DELETE a
                       READ of R must answer RID_UNKNOWN, the valid word of
                       R's row and the action word of its position are
                       rebuilt under lookups, an INSERT of R's rule ID must
                       answer OK, and inserts of R's priority must take its
                       old position with OK. The row is rebuilt again, every
                       lookup is checked by the model, and the injected bit
                       is counted at most once. It fails on the current
                       build and is listed as a known issue
inj_race_modify        As ``inj_race_delete`` with an action-only MODIFY of
                       R against an injection into its meta word, then key
                       word 0. READ must return the new action at R's
                       position, and lookups after the rebuild of R's action
                       word must return it. R is then deleted and checked as
                       above. Listed as a known issue
inj_race_map           As ``inj_race_delete`` with the injection into the
                       rule ID map entry of R, first against a DELETE of R,
                       then against a full MODIFY of R to the far end of the
                       rule order. After the MODIFY a READ must return the
                       new copy at its reported position, and a DELETE of R
                       must remove it from lookups before the checks of a
                       deleted rule. Listed as a known issue
log_drop_saturation    Rounds of the fill of ``pending_table_fill``: eight
                       double-bit errors read by lookups of profile A fill
                       the table, then two single-bit words of the port
                       stages, which every lookup of profile B reads and no
                       lookup of A reads, are refused while lookups
                       of B alone run in every cycle, until the rebuilds end
                       and both are logged. The rounds go on until the
                       dropped count of ``LOG_STATUS`` has read 0xFFFF in
                       three of them. The count must never fall, the log must
                       hold only the eight while the table is full,
                       ``ERR[0].SEC`` must reach the count and LOG_OVERFLOW
                       must be set. Three seeds, listed as known issues
                       because they have not been run to their end
=====================  =========================================================

An error that finds all 8 pending-table entries in use is counted at once and
as a dropped log entry, and a word refused before another one can be counted
again by a later read (datasheet 11.3). The error tests therefore check each
count against a range: at least once per refusal that must happen, at most
once per read that could find the table full (each lookup of the profile reads
a word once, and a scrub read needs a slot of its own). Every check also holds
the sum of all ERR counts less the log entries to the new dropped entries, and
LOG_OVERFLOW to be set exactly when entries were dropped.

The pending-error table, the counter queues and the configuration registers
can each report a new error in the same cycle. The log then takes the
lowest-numbered table and counts the others as dropped (datasheet 13.6). The
pending-error table passes on one new word per cycle (datasheet 11.3), so
only a counter or configuration error can be lost this way. The testbench
does not know the cycle of each report, so a counter or configuration entry
may be missing from the log when a lower-numbered table counted an error in
the same step. Each entry missing for this reason must raise the dropped
count once on top of the refusals. Every other check stays exact: each error
raises its table's count once, every other entry must be logged, and the ERR
counts must equal the log entries plus the new dropped entries.

The rebuild tests use word 0 of stages 30 and 38 of a narrow profile with no
optional fields, whose key bits are always zero there, so that every lookup of
the profile reads the damaged word and every move or insert writes it. The
shadow word address follows the log format of the datasheet with the pair
counted in units of 256 slots, also in the small build.

A column write replaces the data bit it writes, so a move into an injected
slot turns a double-bit error into a single-bit one. ``ded_move_chain`` and
``ded_restoration`` therefore flip two Hamming check bits, which column writes
keep. The random stress injects only into the pair that no command writes for
the same reason, and a counter injection is made while no lookup aims at the
rule, because a hit within 4 cycles writes over the flipped word.

The tables of the datasheet's error protection are covered as listed below.
Every test runs lookups at the line rate. Every result is checked by the
scoreboard, so a single-bit error that changes a result fails the test. Count
and log are checked after each step as described above, a missing write-back
shows as a double-bit error when the second flip lands, and a double-bit error
read by a lookup is judged from its first read until a lookup reads the word
clean.

===================  ========================  ========================  ==========
Table                One bit                   Two bits                  Updates
===================  ========================  ========================  ==========
Array                err_inject_array,         err_inject_array,         Other pair,
                     every_lookup_upset,       every_lookup_upset,       same row in
                     pending_table_fill,       pending_table_fill,       the review
                     err_random_stress         rebuild_mid_insert,       cases
                                               ded_move_chain,
                                               ded_restoration,
                                               rebuild_updates,
                                               ded_two_rows,
                                               second_rebuild_flag,
                                               err_random_stress
Valid matrix         err_inject_valid,         err_inject_valid,         Other pair
                     err_random_stress         err_random_stress
Action table         err_inject_action,        err_inject_action,        Other pair
                     pending_table_fill,       pending_table_fill
                     err_random_stress         err_random_stress
Rule shadow, key     err_inject_shadow_key,    err_inject_shadow_key,    Other pair
                     shadow_queue_fill,        shadow_queue_fill
                     err_random_stress
Rule shadow, meta    err_inject_shadow,        err_inject_shadow,        Other pair,
                     shadow_queue_fill,        lost_record_rewrite,      same rule
                     ridmap_sec_writeback,     shadow_ded_rebuild,       after loss
                     err_random_stress         second_rebuild_flag,
                                               shadow_queue_fill
Rule ID map          err_inject_ridmap,        err_inject_ridmap,        Other pair
                     shadow_queue_fill,        err_random_stress
                     ridmap_sec_writeback,
                     err_random_stress
Priority index       err_inject_prio,          err_inject_prio,          Other pair,
                     shadow_queue_fill,        late_ded_placement,       neighbours,
                     err_random_stress         err_random_stress         same profile
Row bounds           err_inject_bounds,        err_inject_bounds,        Other pair,
                     err_random_stress         late_ded_placement,       neighbours,
                                               err_random_stress         same profile
Free bitmaps         err_inject_bitmap,        err_inject_bitmap,        Other pair,
                     err_random_stress         late_ded_placement,       neighbours,
                                               err_random_stress         same profile
Lookup binding copy  err_inject_binding        lost_binding_repair,      Same pair
                                               err_inject_binding
Engine binding copy  ue_bind (unit),           ue_bind (unit),           Same pair
                     err_inject_binding        err_inject_binding
Configuration        cfg_inject_range,         cfg_inject_range,         None
                     cfg_inject_profile,       cfg_inject_profile,
                     pair_protect,             pair_protect
                     err_random_stress
Action staging       pair_protect, registers   pair_protect, registers   None
Counters             err_inject_counter,       err_inject_counter,       Other pair
                     counter_inject,           counter_inject,
                     err_random_stress         err_random_stress
===================  ========================  ========================  ==========

Both copies of a pair binding can be injected through the ``BIND`` offsets
(datasheet 13.7). The engine's copy is also checked by the ``ue_bind`` unit
test, which injects single and double-bit errors and checks every report and
rebuild. At the top level ``err_inject_binding`` flips one bit and then two
in each copy, and ``lost_binding_repair`` flips two bits of the lookup copy
of the pair that holds the rules. The configuration and staging tests of
the table run no command while they inject, and ``err_inject_binding`` runs
updates on pair 1 meanwhile.

4.7 Column write, restoration and rebuild place tests
-----------------------------------------------------

The tests below check the whole-column writes, the restoration checks and
the rebuild places of datasheet sections 10.4, 11.1 and 11.6 with the error
class of section 4.6. As written, case B2 of the design review needs six
rows and case B3 five pairs, so ``b2_lost_fifth_full`` and
``b3_waiting_flag_full`` run only with ``make test-full``. The small build
has four rows in four banks, so its variants fill the four rebuild places
with two rebuilds in each row of pair 0. Rows *r* and *r* + 8 of one bank
are met only at full size. The tests are listed below.

=====================  =========================================================
Test                   Checks
=====================  =========================================================
dr16_fresh_slots       Inserts into never-used slots of two profiles after
                       reset, a rebuild of row 1 from two flipped check bits,
                       then inserts whose gaps hold never-used slots of row 1.
                       Error counts are read after each step and after two
                       scrub passes run back to back, and every count must be
                       zero apart from the injected error
dr17_restore_chain     Four rounds in which an insert fills an end block so
                       that restoration moves every rule of the next block.
                       Once a move is counted, an action-only MODIFY of the
                       rule that moves last and a DELETE of the one before it
                       are sent. Lookups aim at both, and a READ of both
                       follows at rest
dr18_deleted_lost      The record of a deleted rule whose neighbours are both
                       in its row is lost, then its row takes a double-bit
                       error. The flag must clear within 850 cycles, and an
                       insert whose gap is that one slot must answer OK there
                       with no moves and match
dr19_map_scan          Four rounds in which restoration starts, the map entry
                       of a rule it will move takes a double-bit error, and a
                       DELETE of the rule follows at once. The DELETE must
                       answer OK and remove the rule, and its rule ID must
                       take a new rule
back_to_back_blocks    One profile on both pairs at 90%. Two neighbouring
                       blocks are left with one free position each, then four
                       inserts go back to back: two fill those positions and
                       two land inside the now full blocks. The last two are
                       held to 850 cycles from their first beats
b2_lost_fifth_small    Small build. Rows 0 and 1 each lose the record of a
                       live rule. Word 0 of stage 30 then fails in both rows,
                       and after 850 cycles word 0 of stage 38, so four
                       rebuilds meet lost records. Row 2 then takes a
                       double-bit error whose rebuild must end within 850
                       cycles. Pair 0 stays flagged until the DELETEs
b3_waiting_flag_small  Small build, twelve rounds. Words 5 and 7 of stage 30
                       fail in row 0, words 6 and 8 in row 1 and word 5 in
                       row 2, and only lookups with a VLAN VID chosen for
                       them read these words. Two lookups find the first
                       words of rows 0 and 1, two more the second words after
                       a gap of 0 to 40 cycles, and one then finds row 2's
                       word. Profile 2 must be flagged from the result of its
                       finding lookup until row 2 is repaired and never
                       after, pair 0 must be repaired within 850 cycles and
                       row 2 within 1,700. Round 0 times row 2 alone, and at
                       least one round must take over 16 cycles longer
b2_lost_fifth_full     Full size. Rows 0 to 3 each lose the record of a live
                       rule and then an array word, and row 4 then takes a
                       double-bit error whose rebuild must end within 850
                       cycles. Rows 0 to 3 stay flagged until the DELETEs
b3_waiting_flag_full   Full size. Word 5 of stage 30 fails in one row of each
                       of five pairs, whose profiles add the VLAN tag to the
                       key. Only one lookup per profile carries a VLAN tag
                       (VID 20, nibble 5 at stage 30), and the five of them
                       find the errors together. Every other lookup of each
                       profile must be flagged from the result of its finding
                       lookup until its rebuild ends, and never again after
lost_move_chain_key    Proof build, one narrow pair. 15 rules with distinct
                       exact keys fill positions 0 to 14, and an INSERT of
                       the highest priority moves all 15. The ``INJ_CTRL``
                       write of a double-bit error into key word 0 of the
                       record at position 7 is swept, one run from reset
                       per cycle, from before the INSERT's first beat to past
                       its completion, while lookups of the rule at position
                       7 come at 0.7 per cycle, beside keys one stored bit
                       away from it. No lookup may be answered wrongly
                       without the flag. At most the rule at
                       position 7 or the one moved there may answer
                       LOST_RECORD to a READ, and the rule at position 7 only
                       when the INSERT did not answer OK. An OK INSERT must
                       report 15 moves and position 0, READ positions must
                       follow rule order, and the error is counted and logged
                       at most once
lost_move_chain_meta   As ``lost_move_chain_key`` with the meta word
lost_move_chain_back   As ``lost_move_chain_key`` with the free position at 0
                       and an INSERT of the lowest priority matching every
                       key, so the chain runs the other way. The record at
                       position 8 (row 1) is injected, in key word 0 and the
                       meta word on alternate runs
=====================  =========================================================

The small-build tests were run with ``make test`` on their fixed seeds, and
every one of them passes. Their results are given below. The full-size
tests are not part of these runs.

=====================  =========================================================
Test                   Result
=====================  =========================================================
dr16_fresh_slots       32 inserts into fresh slots after reset and 8 into fresh
                       slots of row 1 after its rebuild. Two scrub passes in
                       8,573 cycles counted no error beyond the injected one
dr17_restore_chain     Restoration moved rules both before the MODIFY and after
                       the DELETE in all 4 rounds
dr18_deleted_lost      Flag cleared 89 cycles after the first flagged lookup
                       (``STAT_RBD_MAX`` 51), and the insert was placed in the
                       cleared slot with no moves
dr19_map_scan          The DELETE answered OK in all 4 rounds, with restoration
                       moves before and after it
back_to_back_blocks    154 and 234 cycles from the first beat (8 and 11 moves)
b2_lost_fifth_small    Row 2 repaired 90 cycles after its first flagged lookup,
                       ``STAT_REBUILDS`` 5
b3_waiting_flag_small  Row 2 waited for a place in all 11 rounds with other
                       errors, 202 to 242 cycles from its finding lookup to
                       the first clean lookup of profile 2 against 88 cycles
                       alone. Pair 0 was repaired within 216 cycles
=====================  =========================================================

Whether restoration moved the rule of ``dr19_map_scan`` while its map entry
was being rebuilt cannot be seen at the ports, so the test does not show that
the race of case B8 was met.

The ``lost_move_chain`` tests fail on the current RTL and stand in the known
issues list. Without an injection the INSERT completes 134 cycles after its
first beat (126 with the chain running the other way). A GO handshake up to
37 cycles after the first beat (34 the other way) makes the INSERT answer
LOST_RECORD with no moves and the READ of the victim answer LOST_RECORD. From
38 to 83 cycles (35 to 75) the chain still moves the damaged record, and the
INSERT answers OK with 15 moves. With key word 0 the READ then returns the
damaged key, keys one bit away hit the rule without the flag and
``a_col_old_stride`` fires in some runs. With the meta word the READ answers
LOST_RECORD. From 84 cycles (76) on, the injection meets the stale copy or the
rule moved into the position, and every run passes.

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
3      Counter clear and hits of a new rule race           counter_clear_under_hits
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
8      Vacancy restoration falls behind equal-priority     restoration_sequence,
       inserts                                             update_rate_small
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
R6     A second rebuild clears a flag still needed         second_rebuild_flag
C1     Reported positions go stale after moves             equal_prio_restore, random
                                                           tests, acl_model unit test
C2     Restoration in idle time misses the update limit    update_rate_small,
                                                           update_rate_wide,
                                                           update_rate_full_narrow,
                                                           update_rate_full_wide,
                                                           burst_one_priority_full
C4     Restoration refills a pair that software emptied    empty_pair_rebind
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

6. Coverage
===========

6.1 Line and branch coverage
----------------------------

Every build of ``make test`` is compiled with Verilator's line and cover
property coverage (``--coverage-line``, ``--coverage-user``), and every test
writes ``coverage.dat`` in its own build folder. Line coverage of the
testbench and checkers is turned off by ``dv/coverage/coverage.vlt``. ``make
coverage`` merges the files of the last ``make test`` with
``verilator_coverage`` into ``build/coverage/merged.dat``, with an lcov file
and annotated sources beside it, and runs ``make test`` first when no data
exists. It prints the figures below for each unit folder of ``rtl/`` and
fails when a unit is under its target, a cover point was never hit, or the
data is missing.

==========  =========================================================  ======
Figure      Counted as                                                 Target
==========  =========================================================  ======
Lines       Source lines of the unit's statements, hit when any           90%
            instance in any build ran them
Branches    Arms of every if, case and conditional operator, merged       90%
            the same way
==========  =========================================================  ======

Verilator gives line points only to procedural statements, so a continuous
assignment has no line of its own, and a conditional operator in it counts
as a branch. Lines of the shared ``rtl/include`` folder belong to no unit and
are not reported. A test that fails ends with ``$fatal``, which writes no
coverage data, so only passing tests count.

Code that cannot be reached in the builds that ``make test`` runs is listed
in ``dv/coverage/exclusions.txt`` by file, line range and reason. Code that
is reachable but not reached is never excluded, and a unit under its target
is listed among the known issues of the README.

6.2 Cover properties
--------------------

The cover points of the requirements and the datasheet are cover properties
in bound checkers and are counted from the coverage data. Each must be hit at
least once by the top-level tests. They are listed below.

====================================================  ===========================================
Cover point                                           Checker and condition
====================================================  ===========================================
All-wildcard rule of lowest priority hit              ``dw_acl_top_cover``: a result hits a rule
                                                      whose mask is all zero and no live rule of
                                                      its profile has a lower priority
Delete of a rule hit by a lookup in flight            ``dw_acl_top_cover``: a result hits a rule
                                                      between the header and the completion of
                                                      its DELETE
INSERT into a full table                              ``dw_acl_top_cover``: TABLE_FULL completion
INSERT into a pair of the wrong width                 ``dw_acl_top_cover``: WRONG_WIDTH completion
Same rule hit on consecutive cycles                   ``dw_acl_top_cover``: two results in adjacent
                                                      cycles hit one rule ID
Range checker rewritten under traffic                 ``dw_acl_top_cover``: a ``RANGE[i]`` write
                                                      address taken with lookups in flight
Double-bit error in the shadow during repair          ``dw_rg_cover``: shadow DED reported while a
                                                      rebuild is open
Every opcode and every completion status              ``dw_acl_top_cover``: one point each at the
                                                      header handshake
SEC and DED in every table                            ``dw_rg_err_cover``: one point per table and
                                                      kind at the error counters
Every interrupt source                                ``dw_rg_err_cover`` (SEC, DED, LOG_OVERFLOW),
                                                      ``dw_rg_cover`` (SHADOW_LOST, CMD_REFUSED,
                                                      COUNTER_ERROR)
Every register read, every writable register written  ``dw_acl_top_cover``: covergroup bins, one
                                                      per register and array index
Reset in mid-traffic                                  ``dw_acl_top_cover``: reset asserted with a
                                                      lookup or command outstanding
AXI4-Lite access in the first cycle after reset       ``dw_acl_top_cover``: AR or AW valid in the
                                                      first cycle out of reset
====================================================  ===========================================

The register map is covered by covergroup bins because it holds 169
registers. Verilator's ``get_coverage()`` returns 0, so every count is taken
from the coverage data. The checkers sit in ``dv/checkers/top`` and
``dv/checkers/rg`` and are compiled only into the top-level testbench, so no
unit test can hit them. The cover properties of the other checkers are also
required to be hit.

6.3 Results
-----------

The figures below come from ``make coverage`` on the data of the tests
listed under them, all built with coverage. A full ``make test`` with
coverage did not fit in the time available on the shared machine.

The figures of each unit are listed below. The ``top`` unit holds only
instances and wiring, so it has no coverage point.

=======  ========  =========  ========  =========
Unit     Lines     Hit/total  Branches  Hit/total
=======  ========  =========  ========  =========
at         100.0%      76/76    100.0%      40/40
bv         100.0%    175/175    100.0%    151/151
common     100.0%      36/36    100.0%      78/78
ct         100.0%      68/68    100.0%      71/71
kb         100.0%      44/44    100.0%      22/22
pr         100.0%        9/9    100.0%        8/8
re         100.0%        4/4    100.0%      10/10
rg         100.0%    161/161     95.2%    197/207
ro         100.0%        5/5    100.0%        8/8
sh          97.7%    419/429     95.0%    320/337
sr         100.0%    418/418     99.0%    293/296
ss         100.0%      34/34    100.0%      51/51
top           n/a        0/0       n/a        0/0
ue          98.8%    757/766     97.5%    538/552
=======  ========  =========  ========  =========

The data came from 37 of the 39 unit test builds and 70 of the 79 small
and proof top-level tests. The unit test ``rg`` does not build at this
commit, because its header check still names the MOVE_NEEDED status that the
datasheet dropped, and ``sh_port`` was still running. The top-level tests
``update_rate_small``, ``update_rate_wide``, ``rand_small_fill_1``,
``rand_small_fill_2``, ``update_stress_1``, ``update_stress_3``,
``restore_meet`` and ``equal_prio_restore`` had not finished when the data
was taken, and ``equal_priority_fill`` fails as listed, so it writes no data.

Of the 385 cover points and bins, 384 were hit. The cover point of the
LOG_OVERFLOW interrupt (``c_irq_log_overflow``) was never hit, because none of
these tests overflowed the error log, so ``make coverage`` fails.

6.4 Further cover points
------------------------

The cover points below are counted from the printed output of the tests
and are not yet collected as cover properties.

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
cover points have no test yet: a MOVES count that saturates, forced
maintenance bubbles, scrub passes, rebuilds (one, two at once, a second
rebuild of one row), array, valid and action injections and the log
overflow.

7. Fault proofs
===============

The proofs run in SymbiYosys at the proof size (``DW_ACL_CFG_PROOF``: 2 rows
of 8 slots, 2-bit strides, a 12-bit key). Each proof directory in
``dv/formal`` holds its harnesses and ``.sby`` files. A proof passes only when
SymbiYosys reports PASS, and a bounded proof covers only its stated depth.

7.1 Single-bit and double-bit faults
------------------------------------

Two properties of the datasheet (section 7.2 and section 11.2) are proved
here. A single-bit fault in any word read by lookups never changes a result
(the ``fault_single_*`` jobs). A double-bit fault in one word never gives an
unflagged result, so every result is either the fault-free one or carries
FAIL, ERR, a zero rule ID and the profile's fail-safe action (the
``fault_double_*`` jobs). Both sets of jobs read one harness per table in
``dv/formal/fault`` (``fault_code.sv``, ``fault_array.sv``,
``fault_action.sv`` and ``fault_cfg.sv``), whose ``DOUBLE`` parameter is set
by each ``.sby`` file through ``read_slang -G DOUBLE=0`` or ``-G DOUBLE=1``.
Yosys ``chparam`` cannot be used, because ``read_slang`` elaborates the
design as it reads it. The miters and models shared by the harnesses are in
``dv/formal/fault_common``.

Each harness is a miter. Two copies of a part of the lookup path take the
same inputs, and the second copy also takes one fault event at a free cycle.
The assertions compare the two copies at every cycle. The lookup path is
proved in three parts, joined at ports through which every value a lookup
reads must pass, and a fourth proof covers the SECDED decoder on its own.

=============  ==========================  =================================
Proof          Copies                      Assertion
=============  ==========================  =================================
``_code``      ``dw_secded_dec``, data     One flip leaves the data and
               widths 8, 32, 64 and 68     raises no uncorrectable error,
                                           two flips raise one
``_array``     ``dw_bv`` and ``dw_pr``     Each lookup leaves the resolver
                                           with the fault-free hit, position
                                           and flag (single), or flagged
                                           (double)
``_action``    ``dw_at``                   Each result is the fault-free one
                                           (single), or the fault-free one
                                           or flagged (double). A lookup
                                           flagged by the resolver or a
                                           damaged profile always fails
``_cfg``       ``dw_rg_cfg``               Every profile and range value
                                           read by lookups, and every damage
                                           mark, is the fault-free one
                                           (single). A profile whose values
                                           differ is marked damaged in the
                                           same cycle (double)
=============  ==========================  =================================

The fault reaches each table as listed below. No fault port or switch is
added to the RTL.

=================  ===========================================================
Word               Fault
=================  ===========================================================
Array data bits    A proof model of ``dw_ram_col`` (``dv/formal/fault_common``)
                   replaces the storage wrapper and flips free stored bits at
                   any clock edge, after the writes of that edge
Array check bits   An injection token of the block (``TK_INJ``) in a slot with
                   no lookup, followed by a slot with no lookup and no token
                   (datasheet section 11.4). Its two bit positions are free
                   over the whole code word. In the ``_column`` jobs the
                   faulty copy's check registers are cut free instead and
                   driven by a harness register that applies free flips
                   after the write of the same edge
Valid words        An injection token in a slot with no lookup, any bits
Action words       The RAM model, data and check bits at any clock edge
Configuration      The register injection path of ``dw_rg_cfg`` at any cycle,
                   any register and bits (double: every register but the
                   staging register, which no lookup reads)
=================  ===========================================================

A single fault is one flipped bit. A double fault is two bits of one word in
one cycle, and the RAM model also allows one. At most one event is made in a
run, from step 0 on in the ``_array`` proofs and from step 1 on in the
others. The injection path reaches the array check
bits only in the slots named above, so an upset of those bits while a lookup
or a token sits in either slot is not covered.

The harnesses constrain the following and leave everything else free.

* Both copies start with the same free array, valid matrix and action table,
  after initialization and with no slot in flight.
* The fault-free copy's decoders find no error in any word a lookup reads.
  Its tables never change, so this is the same as a table of valid words. A
  separate encoder check would make the solver prove two XOR trees equal,
  which it does not finish in the time allowed.
* The slot stream carries lookups with free keys, profiles, lengths, row
  masks and pair modes, and no update, scrub, write-back, flag or repair
  token, apart from the column writes of the ``_column`` jobs. The action
  table takes free profile actions and damage marks.
* The configuration copies leave reset in the first cycle and take no
  register write, so every register holds its reset value. The event stall
  is held, so no error is reported or written back.
* In the ``_array``, ``_action`` and ``_cfg`` proofs, the faulty copy's
  decoder outputs are cut free (Yosys ``cutpoint``) and bound by the decoder
  lemma of ``dw_fault_dec_pair`` as an assumption. The ``_code`` proof shows
  that lemma for the real decoder at every width used, so each system proof
  needs no parity reasoning.
* In ``fault_double_array`` every uninitialized register takes a free
  initial value before the model is optimized, and every undefined bit left
  by mapping the shifts (Yosys ``setundef -anyseq``) and every undriven net
  is a free input at each step. The proof therefore does not depend on the
  value Yosys picks for an undefined bit. The other jobs leave undefined
  bits to Yosys.

The parts join as follows. A single fault in the array gives both copies the
same resolver output, and the action table then gives the same result. For a
double fault the resolver output is either the fault-free one or carries the
flag, and the ``_action`` proof shows that a flagged lookup fails whatever its
hit and position. The action table reads the configuration only through the
profile actions and damage marks, which the ``_cfg`` proof covers.

Every system proof is bounded, and no unbounded proof was tried. In the
``_array`` proofs a lookup that enters the array at step *k* leaves the
resolver at step *k* + 11, so depth 14 checks the lookups entering at steps 0
to 2. The fault may come from step 0 on and changes a table at the next clock
edge. The lookup of step 0 therefore meets the fault before or after each of
its reads (valid matrix at step 1, stage *s* at step *s* + 2), and the
lookups of steps 1 and 2 meet faults made before they enter, among them an
array injection at step 0 with its free slot at step 1. In the ``_action``
proofs the result follows the resolver output by 3 cycles, so depth 6 checks
lookups at the resolver output in steps 0 to 2 against a fault from step 1
on. In the ``_cfg`` proofs reset takes step 0 and no register is written, so
the registers stay constant until the fault. An injection at step 1 changes
the stored word at the next edge and the value and damage mark one cycle
later, so depth 4 sees both, and a later fault only shifts the same sequence.
The tables change only by the fault, so a longer run adds a case only if one
lookup could change the result of another, which these depths check for up
to three lookups in flight and not beyond. The ``_code`` proofs are
combinational and complete at depth 1.

The engines, depths and run times of these jobs are listed in section 8.3.
``fault_double_column`` is the exception to depth 14. It runs to depth 13,
so it checks the lookups entering at steps 0 and 1, with up to two lookups
in flight, because a run of depth 14 passed only after 1,776 seconds on the
shared machine, close to the CI timeout.

The ``_reach`` runs are cover runs of the same harnesses. They show a lookup
reading a changed data bit and a changed check bit, a flagged lookup, and a
changed or damaged register, so the assumptions leave the faults reachable.

The ``fault_single_column`` and ``fault_double_column`` jobs add the case of
a fault that meets a column write of its word in the same cycle. They read
``fault_array.sv`` with ``-G COLUMN=1``. Both copies take the same column
writes (``TK_COL``) in any slot, with or without a lookup, with a free pair,
row enables, slot, old-live bits and new and old strides in every stage.
The old stride of each write must describe the slot's bits as the
fault-free copy holds them (datasheet section 17), which the harness
assumes word by word from the token fields that reach each stage, expanded
by its own code. No injection token is sent. The fault is one free flip
(single) or up to two free flips in one code word (double), data or check
bits, at any clock edge from step 0 on, and each flip takes effect after
the writes of that edge. The assertions are those of the other ``_array``
jobs. Because the fault-free copy's words now change, its clean reads rest
on the column write keeping every word a code word, which these jobs assume
and do not prove. The concurrent checker ``dw_bv_col_code_chk`` checks in
simulation that a column write leaves the syndrome of every word as it was,
apart from an error on the written bit (section 7.2).

Their depths of 14 (single) and 13 (double) cover every stage. A column
write in the slot of step *k* reaches stage *s* at step *k* + 1 + *s* and
lands at the end of that step. A lookup that enters at a later step reads
stage *s* after the write, and from step 1 it leaves the resolver at step
12, so the write of step 0 meets a fault at every stage within either
depth. The cover runs show, to depth 14, a lookup reading a changed data
bit and a changed check bit after a fault that met a column write changing
that stage's check bits, a result leaving after such a read (single), and a
flagged result after both flips of a double fault met such a column write
(double). The double cover is reached at step 12, inside depth 13.

The following are not covered by these proofs. The pair bindings read by
lookups sit in the slot scheduler, which the harnesses leave out. The row
repair flags of the action table carry no code. The rebuild is not in the
harnesses, so the double-fault proofs show the flag for every lookup that
reads the word, for as long as the word stays damaged. SEC write-backs and
configuration write-backs are not made. The configuration proofs cover
registers at their reset values only, with no register write, so a fault
that meets a write of its register is not covered. The hold of a
configuration damage mark after a rewrite (section 11.5) is not proved, nor
is the path from the range checkers through the key builder. The result
buffer has no check bits (section 11.2).

7.2 Fault checker in simulation
-------------------------------

The same two properties are written as concurrent SVA in
``dv/checkers/top/dw_acl_top_fault_chk.sv``, bound into ``dw_acl_top`` by
``dv/top/sim.f``, so every small and proof top-level test runs them. The
checker decodes every word a lookup reads in the array, the valid matrix and
the action table with a reference SECDED code written from the datasheet
(``dv/checkers/top/dw_fault_code.svh``). It checks that each such read is
decoded as the reference decodes it, that a lookup which read an
uncorrectable word is answered with FAIL, ERR, a zero rule ID and its
profile's fail-safe action, and that a lookup with no uncorrectable read, no
row under repair and no damaged register is never answered with FAIL.

In scratch builds of the array, resolver and action table at the proof and
small sizes with this checker bound, array injections of one and two bits
passed it, a decoder with its correction removed failed the read check, and
an action table that ignores the resolver's flag failed the double-bit
check. The top-level tests have
not yet been run with the checker bound.

``dv/checkers/bv/dw_bv_col_code_chk.sv`` is bound into every ``dw_bv_stage``
of the stage unit test (``dv/unit/bv_stage/sim.f``). It encodes every stored
word of the stage with the same reference code around each column write,
and asserts that the write changes the syndrome of a word only by the
slot's code column, and only where the stored bit differs from the old bit
that the token names (``a_col_keeps_syndrome``). An error already in a word
therefore keeps its syndrome through the write, unless it sat on the
written bit, which the write removes. This is the step on which the
``_column`` proofs and their assumption of clean fault-free reads rest. In
simulation a fault reaches a word only through an injection token, so the
fault and the column write never land at the same edge there. Its cover
points show a column write over a word that holds an error and one over a
bit that differs from the token's old bit.

8. Update proofs
================

The proofs run under ``make formal``, which runs every SymbiYosys job in
``dv/formal`` except those of ``dv/formal/update_full`` and fails unless each
task ends in PASS. ``make formal-full`` runs those of
``dv/formal/update_full`` in the same way, outside CI. They use the proof
build, in which one pair of two rows holds the 16 positions of a profile and
rule IDs run from 0 to 15.

8.1 Update harness
------------------

Every update proof drives the real update engine, rule shadow, slot
scheduler, array with its valid matrix, priority resolver and action table
(``dv/formal/update_env``). The RTL is read through the units' ``.f`` lists,
so a file added to a unit is picked up without a change to the jobs. The key
builder and range encoder are replaced by a four-cycle delay line, so a
lookup reaches the scheduler at the time it would through them, and the key
is fed directly. The scrubber is absent, so no repair, scrub or injection
token is sent, and every profile is IPv4 with zero miss and fail-safe
actions. No fault is made, and the SECDED decoder is replaced by a model
that passes the data through and reports no error
(``dv/formal/update_env/dw_secded_dec.v``). Decoding words of free data
through the real parity trees made each step of the proofs several times
slower, and section 7 covers the code. Because no read reports an error,
the update proofs never reach a lost record or a damaged placement word, so
the placement refusals over them, bounds written as unknown and rebuilds
over lost records are left to the tests and bound checkers of the shadow
and the engine.

The command source binds pair 0 to profile 0 and then sends commands of that
profile, one at a time. Each command is offered a fixed number of cycles
after the previous completion. The gap is 16 cycles in the jobs of property
1, so that no watched lookup lies in the window of two commands, and 0 in the
jobs of the bound harness (``update_bound*``, ``update_full*`` and
``update_token``), so that a command waits behind the restoration moves of
the one before. In ``update_chain`` the commands before
the watch opens follow at once, which shortens the run, and the gap is 16
from there on. Lookups are offered in every cycle from the bind on, and the
completion stream is always ready. Every command is legal, so every
completion must answer OK. The source also counts the cycles from the first
beat of the command in flight, saturating at 511, and every job of property
4 reads that count. A command comes either from a fixed program or from the
free source, as listed below.

=============  ================================================================
Source         Commands
=============  ================================================================
Free           Any of INSERT, DELETE, full MODIFY and action-only MODIFY, with
               any rule ID from 0 to 15 (unused for INSERT, in use
               otherwise), priorities 0 to 31, a free 12-bit value and mask,
               and an action free in bits 3:0 and zero above. An INSERT or
               full MODIFY is sent only while fewer than 16 rules are in use.
               In the jobs of property 1 a new priority differs from that of
               every other rule in use, so the answer of a table never
               depends on the order the block gives to ties. The other jobs
               allow ties. The ``update_bound_full`` and ``update_full`` jobs
               send one command of a given kind, some with a given rule ID
Program 0      Ten INSERTs in falling priority (30 down to 12), so that each
               lands below the last and the later ones need chains of 3 to 7
               moves and start restoration, then a full MODIFY of the top
               rule to priority 1 (8 moves), an action-only MODIFY, a DELETE
               and an INSERT of an all-wildcard rule at priority 0 (3 moves)
Program 1      Sixteen INSERTs that fill the profile, rule *r* at priority
               27 - *r*, in an order in which each lands in its own gap
               without moves. A DELETE of the last rule then leaves the last
               position as the only free one, and an INSERT at priority 30
               must move all 15 rules. The new last rule is deleted, and the
               last rule left is raised to priority 31 by a full MODIFY,
               whose chain of 15 moves carries its old copy. A DELETE in the
               second row leaves that row two free positions and the first
               row none, so restoration moves follow, and an INSERT of an
               all-wildcard rule at priority 1 waits behind them
=============  ================================================================

In both programs each value repeats the rule ID in the nibble that the mask
selects, so a key can match up to three rules. The harness asserts that
every program command is legal, so a program that no longer suits the
block fails the proof instead of being assumed away.

Program 1 relies on no choice of placement, only on the following rules of
the datasheet (section 10).

* The rules of a profile are kept in priority order over its positions, so
  the last rule of a full profile holds the last position.
* A chain runs to the nearest free position and moves every rule in between.
* Restoration starts when one row of a pair has no free position while the
  other has two.

The move counts that the jobs test are read from the completions
(``MOVES``). Only the length of the run depends on placement. The fill lands
without moves because the block places a rule at the free position nearest
the middle of its gap. A fill that needed moves would push the later
commands past the depth, and the reach job would then fail.

8.2 Properties and jobs
-----------------------

Property 1 is checked on one watched lookup, whose cycle and 12-bit key are
free, while the other lookups carry key 0. Lookups change no table, so their
keys should not change the watched result, but this is not proved. The
harness keeps the rule list from
the commands themselves, never from the design, and records the answer of
the table before and after the command that the update visibility rules
(datasheet section 11.1) let the lookup see. A lookup accepted while a
command is in flight, or 15 cycles or less before its first beat, may see
that command. The watched result must equal one of the two answers, with
HIT, rule ID and action, or MISS. The highest matching priority gives the
answer, because priorities in use are distinct. The jobs also assert one
result per lookup and an OK status for every command.

Property 4 is checked as the datasheet states it: every command completes
within the update limit of the proof build (392 cycles, datasheet section
16) of its first beat, with a lookup offered in every cycle. The count starts
at the cycle of the first beat's handshake, and the completion must be valid
no more than 392 cycles later. ``update_bound`` and ``update_bound_moves``
check tighter limits (80 and 110 cycles), which imply the datasheet's and
are reached by the depth of the run, so that a command that stalled fails
the run instead of passing it unseen. The program jobs check 392 cycles on
every command. The ``update_bound_full`` and ``update_full`` jobs check the
insert time of a 15-move chain (50 + 19 x 15 = 335 cycles, datasheet
section 10.3), which also implies the datasheet's limit. Every update token
except a read-verified column write must take a slot within 4 slots
(datasheet section 11.3). The jobs of the bound harness check this to their
depths, and ``update_token`` proves it for any depth with ``abc pdr`` on the
same harness with the completion checks left out.

The jobs are listed below. The jobs of ``dv/formal/update_full`` run only
under ``make formal-full``, outside CI, and every other job runs under
``make formal``.

==========================  =======================  ============  ======  ========
Job                         Property                 Source        Engine  Depth
==========================  =======================  ============  ======  ========
update_atomic               1, and OK status         Free          bmc3    90
update_program              1 and 4, and OK status   Program 0     bmc3    1,215
update_program_reach        Cover of listed cases    Program 0     bmc3    1,215
update_chain                1 and 4, and OK status   Program 1     bmc3    1,480
update_chain_reach          Cover of listed cases    Program 1     bmc3    1,480
update_bound                4 (within 80 cycles),    Free          bmc3    120
                            token wait, OK status
update_bound_moves          4 (within 110 cycles),   Program 0     bmc3    410
                            token wait, OK status    and free
update_bound_full_insert    4 (within 335 cycles),   Program 1     bmc3    1,158
                            token wait, OK status    and free
update_bound_full_delete    As above                 As above      bmc3    1,158
update_bound_full_action    As above                 As above      bmc3    1,158
update_bound_full_modify14  As above                 As above      bmc3    1,158
update_full_modify0 to 13   As above                 As above      bmc3    1,158
update_token                Token wait               Free          pdr     any
==========================  =======================  ============  ======  ========

The depths cover the following. In every run the bind's first beat is taken
at cycle 18 and its completion comes at cycle 28, because initialization
takes the cycles before. An assertion in a clocked block is reported one
step after the values it reads, so a run of depth *d* checks the values of
cycles 0 to *d* - 2.

The cycles given in the list below were read from traces of the engine
that wrote a column in one token per word. They were not measured again
after moves became three tokens (an action write, one column write and a
valid swap), so they describe the runs only roughly. The program and chain
runs are still checked by their ``_reach`` jobs, and the bound jobs by the
reach check described after the list.

* ``update_atomic``: the source sends one free command after the bind. Its
  first beat is taken at cycle 30, and on the empty table it can only be an
  INSERT, with any rule ID, priority, value, mask and action. A result leaves
  20 cycles after its lookup. A scratch copy of the harness that accepts
  only the old table's answer first failed at step 90, so the result checked
  in step 90 is the first that can come from the new table, two steps
  earlier than on the engine before three-token moves. The query of that
  step, the first in which the design's answer must be matched against the
  model's answer with the new rule, did not finish in 33 minutes with
  ``abc bmc3``. The depth is therefore 90, which checks every
  lookup accepted up to cycle 68. Each of them must answer from the old
  table, so the run shows that no part of a free insert is visible before
  its valid set, and no more. The lookups that see a whole new rule are
  covered by ``update_program`` and ``update_chain`` with fixed rules and
  free keys.
* ``update_program``: the program completes at cycle 1,193 and the last
  result leaves 20 cycles later. Lookups are watched from the first beat of
  the eighth INSERT (cycle 553), so every watched lookup from there on is
  checked, through chains of 6 to 8 moves, restoration moves with a command
  waiting behind them, the full and action-only MODIFY, the DELETE and the
  last INSERT. Before cycle 553 the run checks the completion time and status
  of each command but watches no lookup. The commands are fixed, so only the
  watched lookup's cycle and key are free, and the completion times are those
  of one run (the longest is 113 cycles).
* ``update_chain``: the fill completes at cycle 870 without moves, and the
  watch opens with the first beat of the DELETE that follows, at cycle 872.
  The 15-move INSERT runs from its first beat at cycle 914 to its
  completion at 1,073 (159 cycles), and the 15-move MODIFY from 1,130 to
  1,295 (165 cycles). The DELETE in the second row completes at 1,334 and
  starts four restoration moves. The first two complete at 1,352 and 1,363
  ahead of the waiting INSERT, whose first beat is taken at 1,352 and which
  completes at 1,412 (60 cycles), and the last two complete at 1,420 and
  1,431. A depth of 1,480 checks the result of every lookup accepted up to
  cycle 1,458. Every watched lookup from the first DELETE to 27 cycles past
  the last restoration move is therefore checked, and every command of the
  program is checked against the limit of 392 cycles. The cycles given are
  those of one run on the present RTL.
* ``update_bound``: the source sends free commands back to back after the
  bind. The first one's first beat is taken at cycle 30, so a depth of 120
  reaches 80 cycles past it and checks that it completes within them,
  whatever it is. The second free command is checked for as long as the
  depth reaches.
* ``update_bound_moves``: the first five INSERTs of program 0 (priorities
  30 to 22), which leave rules in positions 7, 11, 13, 14 and 15, are
  followed by one free command, whose first beat is taken at cycle 289. An
  INSERT of a priority below 22 must then move three rules, and a full
  MODIFY can move rules as well. A depth of 410 reaches 120 cycles past the
  first beat, so the check of 110 cycles applies in full, and every free
  command on this table completes within 110 cycles.
* ``update_bound_full_*`` and ``update_full_modify*``: the first 15 INSERTs
  of program 1 fill the profile to 15 of its 16 positions, with the last
  one free, and one free command follows, whose first beat is taken at
  cycle 820. Each job sends one kind of command. The INSERT job inserts
  rule 15, the only unused rule ID, at a free priority with a free value,
  mask and action, and an INSERT above every rule must move all 15 of them.
  The DELETE job deletes any rule in use, and the action-only MODIFY job
  gives any rule in use a free action. Each full MODIFY job moves one rule
  to a free priority with a free value, mask and action, and a MODIFY to
  the top moves all 15 rules, the old copy among them. Rule 14 runs in ``make formal`` and rules
  0 to 13 in ``make formal-full``. These jobs set ``LATE_CHECK``, so the
  completion, the OK status and the token wait are checked once, 336
  cycles after the first beat (cycle 1,156), where a command that has not
  completed breaks the limit of 335 cycles. A depth of 1,158 reaches that
  check.

Each job of the bound harness that watches one command (``update_bound``,
``update_bound_moves``, ``update_bound_full_*`` and ``update_full_*``) also
asserts that its depth reaches that command's limit. ``WATCH_BEAT`` names
the command by its first beat, counted from the bind's, and at cycle
``CHECK_BY`` (the depth less two) the command must have run for its limit
plus one cycle or have been followed by the next command. A change in the
engine's timing that moves the command past the depth then fails the job,
instead of leaving its limit unchecked. The values set by each job are
listed below.

=============================  ==========  ========
Jobs                           WATCH_BEAT  CHECK_BY
=============================  ==========  ========
update_bound                   2           118
update_bound_moves             7           408
update_bound_full_*,           17          1,156
update_full_*
=============================  ==========  ========

``update_program_reach`` shows that the run of program 0 contains the cases
that matter. It asserts the negation of the following and must fail within
the depth (SymbiYosys ``expect fail``): an INSERT with 2 or more moves, a full
MODIFY with a move and a restoration move, all after the watch opens, a
watched lookup accepted during a command that moves rules, and a watched
lookup whose two tables give different answers. The proof job checks the
program's own legality as an assertion, so a failure of the cover run cannot
come from an illegal program.

``update_chain_reach`` does the same for program 1. Its cases are an INSERT
and a full MODIFY whose completions report 15 moves after the watch opens,
a watched lookup accepted during a command that reports 15 moves, whose two
tables give different answers and whose result leaves within the depth, and
a restoration move that completes while a command is offered or in flight.
On the earlier engine it failed at step 1,354 as required, with the watched lookup accepted at
cycle 1,133 during the 15-move MODIFY. Because the cases are taken from the
completions, the job still tells whether the run holds a 15-move chain when
placement changes.

Two runs by hand show that the new checks can fail. A copy of the RTL in
which a move clears the old copy's valid bit without setting the new one
failed ``update_chain`` at step 997, on a watched lookup accepted at cycle
976 during the 15-move INSERT. ``update_bound_full_insert`` with zero key
bits and the limit lowered to 158 cycles failed at step 980, and with 159
cycles it passed, so 159 cycles is the longest time of any INSERT on that
table. In the same way
``update_bound_full_modify14`` failed at 164 cycles and passed at 165, the
longest time of any full MODIFY of rule 14.

The checks of property 4 made at every step, as in ``update_bound``, were
tried first with free commands on the table of 15 rules. With ``abc bmc3``
each step past cycle 870 took 3 to 12 seconds and grew, so the run reached
step 995 in 12 minutes (INSERT only, fixed keys) and would have
needed hours to reach the check. Glucose in ``bmc3`` (``-g``) took about a
third less time per step, and ``smtbmc`` with bitwuzla reached step 26 in
2.5 minutes. With the single check, a run with every field free and one
with a full MODIFY of any rule (zero key bits) were stopped after 16 and 14
minutes without an answer to the final query, so the kinds and the rules of
the full MODIFY are split over separate jobs.

Property 1 under free commands is checked only to the depth of
``update_atomic``, and restoration under free commands only to the depths
of ``update_bound`` and ``update_bound_moves``. An unbounded proof of the
completion bound with ``abc pdr`` was tried on the free source and stopped
after 8 minutes without a result, as was one of the checker's token-level
form of property 1 (no column write into a valid slot, no action write of
another rule into a valid slot) after 30 minutes. These cases are left to
the top-level tests and the checker below.

8.3 Run times
-------------

The jobs of ``make formal`` were run on the present RTL through their
``make formal-<job>`` targets, three at once (as ``make formal JOBS=3``
runs them, in another order) with the default timeout of 1,800 seconds, on
the shared eight-core machine at a load average of about 14 to 20. The
results and wall times are listed below. A job that runs out of time before
its last step is answered counts as failed.

==========================  ===============  =====  =========  ========
Job                         Engine           Depth  Result     Time (s)
==========================  ===============  =====  =========  ========
fault_single_code           smtbmc bitwuzla  1      PASS       144
fault_single_array          smtbmc bitwuzla  14     PASS       156
fault_single_column         smtbmc bitwuzla  14     PASS       364
fault_single_action         smtbmc bitwuzla  6      PASS       195
fault_single_cfg            smtbmc yices     4      PASS       81
fault_double_code           smtbmc bitwuzla  1      PASS       77
fault_double_array          smtbmc bitwuzla  14     PASS       632
fault_double_column         smtbmc bitwuzla  13     PASS       1,113
fault_double_action         smtbmc yices     6      PASS       161
fault_double_cfg            smtbmc bitwuzla  4      PASS       96
fault_single_array_reach    smtbmc yices     8      PASS       58
fault_single_column_reach   smtbmc yices     14     PASS       206
fault_single_action_reach   smtbmc yices     6      PASS       148
fault_single_cfg_reach      smtbmc yices     6      PASS       72
fault_double_array_reach    smtbmc yices     12     PASS       77
fault_double_column_reach   smtbmc yices     14     PASS       189
fault_double_action_reach   smtbmc yices     6      PASS       54
fault_double_cfg_reach      smtbmc yices     6      PASS       75
update_atomic               abc bmc3         90     PASS       140
update_program              abc bmc3         1,215  PASS       299
update_program_reach        abc bmc3         1,215  PASS       139
update_chain                abc bmc3         1,480  PASS       344
update_chain_reach          abc bmc3         1,480  PASS       154
update_bound                abc bmc3         120    PASS       107
update_bound_moves          abc bmc3         410    PASS       747
update_bound_full_insert    abc bmc3         1,158  PASS       417
update_bound_full_delete    abc bmc3         1,158  PASS       211
update_bound_full_action    abc bmc3         1,158  PASS       108
update_bound_full_modify14  abc bmc3         1,158  PASS       138
update_token                abc pdr          any    PASS       53
==========================  ===============  =====  =========  ========

``fault_double_array`` passed depth 14 with bitwuzla, where ``abc bmc3``
had answered only to step 12 in 1,800 seconds. A run of
``fault_double_column`` to depth 14 passed only after 1,776 seconds, too
close to the CI timeout to be kept, so the job runs to depth 13.

``update_program_reach`` and ``update_chain_reach`` found their negated
cases, as required, at steps 942 and 1,287. ``update_bound_moves`` and the
``update_bound_full_*`` jobs passed with their harnesses unchanged.

``update_atomic`` answered every step up to 89 within about four minutes,
and its step 90 was stopped after 2,211 seconds without an answer. Its
depth is now 90 for the reason given in section 8.2.

The jobs of ``make formal-full`` took the wall times below in one run of
``make formal-full JOBS=1`` (2,274 seconds in all) on the same machine, with
one other proof job beside it for most of the run. Every job passed. That
run was made on the engine before three-token moves, and the jobs have not
been run on the present RTL.

======================  =================  =====  ========
Job                     Engine             Depth  Time (s)
======================  =================  =====  ========
update_full_modify0     abc bmc3           1,158  135
update_full_modify1     abc bmc3           1,158  113
update_full_modify2     abc bmc3           1,158  95
update_full_modify3     abc bmc3           1,158  155
update_full_modify4     abc bmc3           1,158  100
update_full_modify5     abc bmc3           1,158  118
update_full_modify6     abc bmc3           1,158  105
update_full_modify7     abc bmc3           1,158  555
update_full_modify8     abc bmc3           1,158  318
update_full_modify9     abc bmc3           1,158  161
update_full_modify10    abc bmc3           1,158  127
update_full_modify11    abc bmc3           1,158  104
update_full_modify12    abc bmc3           1,158  86
update_full_modify13    abc bmc3           1,158  102
======================  =================  =====  ========

``fault_double_array`` and ``fault_double_column`` run ``smtbmc`` with
bitwuzla on a model whose undefined bits are free inputs (section 7.1). The
script is the one written for ``abc bmc3``, which answered the last steps
of these jobs too slowly on the column storage. An
earlier trial of ``abc bmc3`` failed at step 11 because its script ran ``opt -fast`` before the
uninitialized registers were given free initial values. The optimizer then
folded every valid word of the fault-free copy, which takes no token and so
never changes, to the constant x, and ``setundef -anyseq`` turned each use
of it into a separate input that changes every cycle. In the trace the
fault-free copy's valid matrix read all zero while the faulty copy's read
held slots set, and the assumption that the fault-free valid decoder finds
no error had lost its condition to one such input. A lookup of step 0 was
then answered with HIT by the faulty copy and MISS by the fault-free one,
flagged by neither, after a single flipped array bit in row 1, stage 3. A
register of the block holds one value for every reader and changes only
when written, so the failure came from the model and not from the block.

8.4 Checkers in simulation
--------------------------

``dw_acl_top_update_chk`` is bound into ``dw_acl_top`` in every top-level
build. It holds the valid bit and rule ID of every position as the slot
stream sets them and asserts that no column write (including a
read-verified one) reaches a valid slot and that an action write to a valid
slot keeps its rule ID, so a lookup sees each slot either empty or holding a
whole rule. This is the token-level form of property 1. The answer-level form
is checked in simulation by the scoreboard of the top-level testbench, which
takes each result against the range of command versions that the update
visibility rules allow. The checker also asserts property 4 as the proofs
state it: a command whose first beat is taken while no other command is
outstanding completes within the update limit (850 cycles, 392 in the proof
build), counted from the cycle of the first beat's handshake, unless a
rebuild opens meanwhile. That assertion is turned on only in the tests that
offer the load of datasheet section 16.

9. Netlist checks
=================

9.1 Synthesized netlist
-----------------------

The netlist checks run on a reduced build, selected by ``NETLIST_CFG`` (the
proof build by default, ``DW_ACL_CFG_PROOF``). ``make netlist`` synthesizes it
with the ORFS synthesis step on ASAP7 and the settings of the block synthesis
(``syn/top/config.mk``, with ``DW_ASAP7_MACROS``), and keeps the hierarchical
netlist in ``build/netlist/<config>/dw_acl_top.v``. The macro mapping is needed
in the proof build as well: the result FIFO holds 128 words of 128 bits
(16,384 bits, over the flow's 4,096-bit limit for inferred memories) and
takes two ``fakeregfile_128x64``. Every other RAM of the build, the array
stage storage included, becomes flops.

Both checks read the platform's ASAP7 cell models
(``$FLOW_HOME/platforms/asap7/verilog/stdcell``) and the macro models of
``rtl/common/asap7/models`` where they lie, and no file of either is copied.
The ``specify`` blocks of the cell models are ignored, so the netlist is
simulated without delays.

9.2 Top-level test on the netlist
---------------------------------

``make netlist-sim`` builds ``tb_acl_top`` in Verilator on the netlist in
place of the RTL (``dv/netlist/sim.f``) and runs the tests named
``netlist_*`` of the test list, which is ``netlist_ops`` (section 4.1). The
same test runs on the RTL of the proof build in ``make test``. The
combinational cells use the platform models. The two flop types of the
netlist (``DFFHQx4`` and ``DFFASRHQNx1``) use the two-state models of
``dv/netlist/dw_asap7_seq_cells.v``, written from the ff groups of the
platform liberty. With the platform's UDP flop models the Verilator run
grew past 7 GB and was stopped by the out-of-memory killer. With these
models it took 5.0 GB on the netlist alone and 4.9 GB with the testbench,
where the DFG pass is also turned off. Verilator flattens the netlist into
about 500 MB of generated files, so the C++ is compiled without
optimization.

The bound checkers that look inside the RTL hierarchy (the update, fault
and cover checkers and those of the units) cannot bind to a netlist and are
left out of this build. The stream, AXI4-Lite and reset checkers see only the
ports and are bound to the netlist by
``dv/checkers/top/dw_acl_top_port_bind.sv``, the file that binds them in the
RTL testbench too.
Line coverage is not collected.

9.3 Reset from X
----------------

``make netlist-x`` runs ``dv/netlist/tb_netlist_x.sv`` on the netlist in
Icarus Verilog with the platform models of every cell, flops included. Every
flop and memory starts X, because nothing in the netlist, the cell models or
the macro models has an initial value (the define ``DW_X_START`` removes the
only initial block, of the collision check in the register file model). The
testbench drives every input to an idle value (valid low, ready high, data
zero) and holds ``rst_n`` low for 16 cycles with the clock running, then
releases it. The datasheet gives no shortest reset, so the 16 cycles are the
testbench's choice. It checks on every falling edge, from the second cycle of
reset on, that ``s_lk_tready``, ``s_cmd_tready``, ``m_rs_tvalid``,
``m_cpl_tvalid``, every AXI4-Lite ready and valid output and ``irq`` are
neither X nor Z, and that they are low until the logic leaves reset. It reads
``STATUS`` in the first cycle after the logic leaves reset, waits for both
input readies (at most 16,384 cycles), and then reads every register of the
map and checks that no bit of the data or the response is X. ID, VERSION and
``STATUS.INIT_DONE`` are also compared with the datasheet, and a write of
``IRQ_ENABLE`` is read back. Every failure prints the signal or register. The
target then runs the testbench again with ``+no_reset``, which never asserts
``rst_n``, and fails unless that run reports X on the outputs.

9.4 Results
-----------

The runs below were made once each on the proof build with the RTL of
commit 9b819e3, on a shared machine.

==================  ==========================================================
Run                 Result
==================  ==========================================================
make netlist        296,345 cells with 2 macros (two ``fakeregfile_128x64``),
                    39,399 µm², in 11 minutes at 0.5 GB
make netlist-sim    ``netlist_ops`` passed with 1,662 results and 49
                    completions checked, an insert with one move in 49
                    cycles and a flag time of 34 cycles, the same figures as
                    on the RTL. Verilator took 45 minutes and the C++ did not
                    compile within the one-hour build limit of that run, so
                    the build was finished with its own make command and the
                    test run with the arguments of ``scripts/run_tests.py``.
                    The run took 21 seconds
make netlist-x      Passed. No control output was X or high from the second
                    cycle of reset, and none was X up to the end of the run.
                    Initialization ended 17 cycles after the logic left
                    reset, and 171 register reads returned no X bit. The run
                    without reset reported 523 failures, all of them X
RTL                 ``netlist_ops`` passed with the same figures, run alone
                    with ``scripts/run_tests.py --filter netlist_ops``
Faulty netlist      Not run on this netlist. On the netlist of commit
                    6cff304, a copy with one inverter cell added on bit 64 of
                    the result data (the low bit of the rule ID) failed
                    ``netlist_ops`` on the first lookup results
==================  ==========================================================

Because no X was found, no control flop without reset was traced to the
RTL. The check drives idle inputs only, so it does not show that every
flop reached by traffic is reset.

10. RTL mutants
===============

Mutants measure how well the unit tests detect faults in the RTL. Each row
of the mutant set is a one-line fault, which ``make mutants`` applies to a
copy of the sources and runs against the row's unit test, or against its
equivalence proof where the row is marked equivalent. A row is killed when
its test fails on the copy while the unmutated build of the same test
passes. The drawn table holds 42 rows, drawn with ``shuf`` across the units,
half of them in control logic. A second table holds 32 faults picked by hand
in logic that no drawn row reached. The tables, their operators, the rules
for drawing and replacing rows, the equivalence proofs and the waivers are
kept in ``dv/mutants``.

The target fails unless every row it runs ends killed or proved. At most two
rows of the whole set may be waived, each with its written reason, and a
survivor without a waiver fails the run unless a new test for it is listed
as a known issue. A row whose file or line is gone, or that cannot be copied
or run, ends with its own outcome and fails the run without stopping the
other rows.

The results of the last run of both tables, by ``make mutants JOBS=8`` in
``.ci/run`` from a fresh clone of ``622456f``, are listed below.

==============  ====  ======  ======  ======
Table           Rows  Killed  Proved  Waived
==============  ====  ======  ======  ======
Drawn           42    34      6       2
Picked by hand  32    32      0       0
==============  ====  ======  ======  ======

Row 3 is waived because it needs a reset pulse that meets no clock edge, and
row 61 because only the order of the reads of a rebuild changes.

11. Open points
===============

The model's choices where the datasheet is open are listed in
``dv/tests/FAILURES.md`` under *Specification questions*. They concern which
feature bit governs injection into the rule shadow and the rule ID map, the
shadow word layout, the reporting of shadow errors, recovery from a rule ID
map error, the old slot of a lost rule, key type changes of a damaged bound
profile, when a single-bit configuration error is counted, the damage mark
hold time, and the unreachable pair binding copy.

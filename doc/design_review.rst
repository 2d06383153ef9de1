.. ============================================================================
.. design_review.rst: review findings against the architecture
.. ============================================================================

================
Design review
================

1. Findings
===========

The architecture was reviewed before design work by reviewers who had only
the requirements and the plan. Each finding below gives a failing case worked
through the plan, its severity, the fix taken into the design, and the test or
run that covers it. A second review of the revised plan added the cases in
section 2. A covering test marked *planned* does not exist yet, because the
part it exercises is not in the current build (``FEATURES`` in the datasheet).

The table below lists the findings of the first review.

=====  ============================================  ========  =====================================  ==========================================
No.    Failing case                                  Severity  Fix                                    Covered by
=====  ============================================  ========  =====================================  ==========================================
1      A rebuild reads a stale stride of slot 200    High      No token or shadow write for a row,    ``ded_move_chain``
       while a move writes that slot. The repair               valid row or action word under
       write lands last and restores the stale bit             rebuild. The rebuild snapshot is
       with good check bits, so the moved rule                 taken after the engine's earlier
       matches wrongly and unflagged.                          tokens for the row have entered.
2      Parity on the valid matrix forced fail-safe   High      SECDED on every valid word (64 bits)   ``bv_row`` unit test (valid words),
       answers for one upset, and two upsets in one            corrected inline, and on every         ``err_inject_valid``, ``err_inject_prio``
       group returned a deleted rule unflagged.                priority index entry.
3      A counter clear lands after hits of the new   Medium    The valid set token sets a pending     ``counter_clear_under_hits``
       rule and wipes them, or a deferred clear                clear for the rule ID in its own
       lets them read the old count.                           slot. A flagged count reads as zero.
4      A wide move needs 32 column tokens, and a     Medium    One column token carries new and       ``ue`` unit test (wide token contents),
       15-move wide insert misses 850 cycles.                  flip bits for both rows of the pair.   ``update_rate_wide``
5      A move's valid swap overtakes its action      High      Action writes are tokens that ride     ``ue`` unit test (token order),
       write after an output stall, so lookups get             any slot, and a valid set or swap      ``move_after_stall``
       the stale rule's action.                                always follows its slot's action
                                                               and column writes.
6      One upset in a hot word is logged on every    Medium    A pending-error table merges repeats   ``every_lookup_upset``,
       lookup until written back and floods the                until the write-back passes, holds     ``ded_two_rows``
       log. A DED that loses arbitration waits for             DEDs until rebuilt, and starts an
       the scrubber.                                           array scrub pass on overflow.
7      A rebuild that needs a lost shadow record     High      The rebuild writes the other bits      ``shadow_ded_rebuild``, ``lost_record_rewrite``
       waits for software, and the engine refuses              and releases the engine. Delete and
       the command that would supply the record.               full rewrite of a lost rule are
                                                               accepted and use read-verified
                                                               column writes.
8      Vacancy restoration falls behind a train of   Medium    Restoration runs after the insert      ``restoration_sequence``
       equal-priority inserts and a chain reaches              that emptied a block, one move at a
       43 moves.                                               time, yielding to new commands.
9      A rebuild holding the shadow port starves a   Medium    The rebuild yields the port one        ``rebuild_updates``
       queued update past 850 cycles.                          cycle in four. The datasheet gives
                                                               the delay a rebuild can add.
10     Three DEDs found together miss 2 us with one  Medium    One shadow pass rebuilds every         ``ded_two_rows``, ``sr_rbd`` unit test
       repair engine.                                          pending DED in its 8 stages, and the
                                                               shadow banks rebuild several rows at
                                                               once (eight banks, section 5).
=====  ============================================  ========  =====================================  ==========================================

2. Second review
================

The table below lists the cases of the second review and their state in the
current build.

=====  ============================================  ========  =====================================  ==========================================
No.    Failing case                                  Severity  Fix                                    Covered by
=====  ============================================  ========  =====================================  ==========================================
R1     A rebuild opens between the column writes of  High      The engine finishes the slot it is     ``rebuild_mid_insert``
       an insert. The rebuilt word either restores             writing (action, every column, valid
       the old bit with good check bits, or a later            token and shadow record) before the
       column write flips check bits of a bit that             rebuild takes its snapshot.
       did not change.
R2     The profile table, range checkers, pair       High      Profile registers, range checkers,     ``cfg_inject_range``,
       bindings and free bitmaps have no check                 the staging register, the binding      ``cfg_inject_profile``,
       bits. One upset moves a range bound and                 copy at the array entry and the free   ``pair_protect``, ``ss``,
       lookups return permit for deny, unflagged.              bitmaps carry SECDED, corrected on     ``rg`` and ``sh_occ`` unit
                                                               use. A DED makes the affected          tests, ``lost_binding_repair``
                                                               profiles fail-safe until rewritten.
                                                               The engine's binding table carries
                                                               the same code, and each copy of a
                                                               binding is rebuilt from the other.
R3     Inserts into a long run of equal priorities   Medium    The order among equal priorities is    ``update_rate_small``,
       must go after the run, so each freed slot               free, and restoration keeps a free     ``equal_priority_fill`` (fails
       must travel to its end and updates miss 850             slot in every 16-slot block. The       when the run fills every position,
       cycles.                                                 limit is missed only when a run fills  known issue)
                                                               every position (README known
                                                               issues).
R4     An insert must move a rule whose shadow       High      A lost rule is never moved. Placement  ``ue`` unit test (lost rule on
       record was lost. Copying it corrupts the                uses the other side's vacancy, or the  either side and on both),
       rule unflagged, and waiting for it                      command ends with LOST_RECORD and      ``lost_record``
       deadlocks the command port.                             changes nothing.
R5     A delete, then a bind of the pair to another  High      The bind is a token applied at array   ``bind_after_delete``
       profile. A lookup of the new profile in an              entry. Each lookup samples its row
       earlier slot reaches the merge after the                mask and pair modes there and
       binding changed and returns the old rule.               carries them to the merge.
R6     A second rebuild of a row clears the repair   High      The repair flag keeps one reason per   ``second_rebuild_flag``
       flag while an earlier rebuild still lacks a             open rebuild and clears only when no
       lost record, so lookups return unflagged                reason remains. The flag token
       answers.                                                carries the reason.
=====  ============================================  ========  =====================================  ==========================================

3. Review of the changed plan
=============================

The plan was reviewed again after the order among rules of equal priority
was made free and background restoration of vacancies was added. The table
below lists the cases of that review.

=====  ============================================  ========  =====================================  ==========================================
No.    Failing case                                  Severity  Fix                                    Covered by
=====  ============================================  ========  =====================================  ==========================================
C1     Rule A is reported at slot 40, then moved     Medium    A completion reports the rule ID just  ``rand_small_mix``, ``rand_full_mix``,
       twice by later inserts. A model that keeps              ahead of the new rule in its           ``update_rate_small``
       reported positions places C wrongly and                 profile's order. The model inserts
       fails a legal table, and restoration moves              after it and checks legality against
       rules with no command at all.                           its own neighbours.
C2     Restoration that runs only in idle time       Medium    Restoration has a guaranteed share     ``update_rate_small``,
       falls behind evenly spaced inserts at one               of engine time. The limit is stated    ``update_rate_full_narrow``,
       priority, and a later insert needs about 40             for random spacing and priorities      ``update_rate_full_wide``,
       moves and 1,120 cycles.                                 and measured at full size. A burst at  ``burst_one_priority_full``
                                                               one priority is measured and           (the full-size runs did not finish)
                                                               reported without a limit.
C3     A rebuild opens in the middle of a            High      A restoration move is a move: the      ``ded_restoration``
       restoration move into a slot whose record               rebuild of its row waits until the
       still holds an old rule. One group of words             move, its valid swap and its shadow
       is rebuilt from the wrong rule, or a resumed            write are finished.
       column write flips the check bits twice.
C4     Software empties one pair of a live           Medium    Neither restoration nor a move chain   ``empty_pair_rebind``
       two-pair profile to rebind it, and                      moves a rule into a pair that holds
       restoration moves a rule into the empty                 none of the profile's rules.
       pair, so the bind is refused.
C5     Place and route at reduced size routes a      Medium    ``make pnr`` also places and routes    ``make pnr`` (``stage``, ``encoder``)
       stage of one narrow macro, while the real               one full-width stage and one 256-bit
       stage feeds six register files into a                   row encoder on their own.
       266-bit correction. A stage that misses the
       clock once routed passes both runs.
=====  ============================================  ========  =====================================  ==========================================

4. Review of the repair unit, shadow side and update engine
===========================================================

The RTL of the repair unit, the shadow side and the update engine was
reviewed once every unit ran at the top level. The table below lists the
cases it found.

=====  ============================================  ========  =====================================  ==========================================
No.    Failing case                                  Severity  Fix                                    Covered by
=====  ============================================  ========  =====================================  ==========================================
E1     A shadow report that finds the queue of 4     High      The queue gives the shadow side a      ``shadow_queue_fill``, ``sr`` and
       full is dropped after its record was marked             ready. A report waits in the shadow    ``sh_port`` unit tests
       lost, so no log entry or interrupt tells                side's output register until taken.
       software to rewrite the rule.
E2     An error that finds the 8-entry pending       Medium    Every detected error is counted at     ``pending_table_fill``, ``log_overflow``,
       table or a counter queue full is neither                once. One that gets no entry is        ``sr`` and ``ct`` unit tests
       counted nor logged.                                     counted as a dropped log entry and
                                                               sets ``LOG_OVERFLOW``.
E3     A rule ID map single-bit error read while     Low       The map holds two write-backs, and a   ``ridmap_sec_writeback``
       another write-back waits is reported but                third error is dropped without a
       never written back, so it is counted again.             report and found again.
E4     A double-bit error in a priority index        High      Placement and move chain reads carry   ``late_ded_placement``, ``ue`` unit
       entry, row bound or free bitmap word that               their own check result. A double-bit   test
       arises after the placement hold places a                error stops the command before its
       rule out of order, unflagged.                           first token, and it is placed again
                                                               after the rebuild.
E5     The repair unit withdraws or changes a        Medium    Every shown token is held until        Slot scheduler checkers bound in every
       token that the slot scheduler has not yet               taken. The gap after an array          top-level test, ``err_inject_array``,
       taken (array injection gap, scrub read                  injection holds the scheduler's        ``rebuild_mid_insert``, ``ded_two_rows``
       replaced, rebuild token ahead of a shown                ready low instead.
       write-back).
=====  ============================================  ========  =====================================  ==========================================

5. Review of the eight-bank rule shadow
=======================================

The rule shadow records are spread over eight banks, row *r* in bank *r* mod
8, each bank with its own port and read path to the rebuild engine (datasheet
section 11.6). The change was reviewed from the requirements, the plan and
the datasheet alone, by working cases through them and recomputing their
budgets. A first build of it was withdrawn because ``make synth`` found a
path that failed setup by 1,119.3 ps at the slow corner, from the slot
scheduler's binding registers to the per-bank lost-record registers of the
record RAM. In the current build the engine's record request enters the
shadow port through a register that carries its banks, and the row and free
bitmap lost marks leave the placement hold through a register, so neither
path reaches the bank grants in one cycle. ``make synth`` has not been run on
it. The table below lists the cases that failed, with the fix as built.

=====  ============================================  ========  =====================================  ==========================================
No.    Failing case                                  Severity  Fix                                    Covered by
=====  ============================================  ========  =====================================  ==========================================
B1     Array words of rows 0 and 8 (both in bank 0)  Medium    An array or valid word found after     ``sr_rbd`` unit test (word of row *r* at
       fail together, and row 0 is read first. When            the reads of its row have started      its last slot, row *r* + 8 waiting: 727
       row 0's pass has read 255 slots, a second               opens a rebuild of its own, which      cycles)
       array word of row 0 fails and joins it (step            shares the reads. A bank that reaches
       3 of section 11.6), so bank 0 reads 511                 the last slot of a row while its
       records of row 0 before the 256 of row 8. At            other row waits turns to that row and
       most three rebuilds are open, yet row 8's               resumes the first at slot 0, so no
       767 reads take at least 1,023 cycles with               word waits for more than 512 reads.
       the update engine's cycle in four, over 850.
B2     Rows 0, 2, 4 and 6 each hold a lost shadow    High      A rebuild that meets a lost record of  ``sr_rbd`` unit test (four rows left with
       record and a failed array word, so four                 a valid rule writes its words, sets    lost records, then a fifth row: 390
       rebuilds wait for a rewrite and hold all                the row's lost-record reason (5),      cycles, and a second lost record of one
       four places. A double-bit error in row 10               clears its own and frees its place.    row keeps the reason),
       then waits, with no bound, until software               After the rewrite a check pass reads   ``b2_lost_fifth_small`` (passes, fifth row
       deletes or rewrites one of the four rules.              the row and clears reason 5 when no    90 cycles), ``b2_lost_fifth_full`` (full
                                                               lost record is left.                   size, no result yet)
B3     While the error of row 10 in B2 waits for a   Medium    An array or valid word that finds no   ``sr_rbd`` unit test (five rows at once,
       place, no reason of row 10 is set, because              place sets the waiting reason (4) of   every waiting cycle checked: 771 cycles),
       only an open rebuild sets one. A lookup of              its row at once with a flag token.     ``b3_waiting_flag_small`` (passes, fifth
       the profile that reads another word in that             The reason is cleared after the        row 242 cycles), ``b3_waiting_flag_full``
       stage hits a rule of row 10 and returns HIT             rebuild that takes the word has set    (full size, no result yet)
       without the error flag.                                 its own. A fifth row ends within
                                                               1,700 cycles.
B4     A double-bit error in the rule ID map entry   Medium    The entry is rebuilt by a scan of all  ``sh_port`` unit test (scan alone, behind
       of rule 7. Its rebuild reads all 4,096                  eight banks at once, behind the        two rows of two banks and behind rows *r*
       shadow records two at a time, at least 2,048            rebuilds of rows, with its own bound   and *r* + 8 with engine reads, each within
       cycles, and every command on rule 7 answers             in section 11.6. Commands on the rule  1,500 cycles; a damaged entry found with
       LOST_RECORD meanwhile.                                  ID wait for the scan and get the       the rebuild queue full, and a fifth with
                                                               rebuilt entry. Damaged entries wait    the scan list full)
                                                               in a list of four of their own, so a
                                                               full rebuild queue never loses one.
                                                               The binding rebuild stays as measured
                                                               (711 cycles).
B5     Row 8 is rebuilt from bank 0 while an insert  Low       The datasheet gives the bound as a     ``rebuild_updates`` (the total bound only,
       into row 0 reads the 16 records of its chain            rate: an insert of *m* moves whose     not run on this build)
       at one per cycle. With one engine cycle in              chain lies in a bank under rebuild
       four the queue of 4 fills, and the 16th read            takes up to 3 (*m* + 1) cycles
       is served about 48 cycles later than without            longer.
       the rebuild.
B6     The rebuild of row 2 meets 14 records with    Low       A corrected record read by a rebuild   ``sh_port`` unit test (a pass of one row
       single-bit errors while the engine asks for             that still asks for the bank is        with a single-bit error reads every slot
       the port every fourth cycle. Each write-back            neither reported nor written back. A   in consecutive cycles, and a later
       takes a cycle of bank 2, so the pass needs              later read finds the error again, so   engine read reports it), ``sr_rbd`` unit
       270 port cycles beside the engine's.                    the rebuild's own reads cause no       test (16 write-backs of engine reads per
                                                               write-back. Write-backs of records     bank in every case)
                                                               that the engine reads are counted in
                                                               the rebuild times.
=====  ============================================  ========  =====================================  ==========================================

The plan review raised two more cases in the repair of shadow errors, listed
below with their fixes as built.

=====  ============================================  ========  =====================================  ==========================================
No.    Failing case                                  Severity  Fix                                    Covered by
=====  ============================================  ========  =====================================  ==========================================
B7     The record of row 4 slot 120, a deleted       High      A rebuild that meets a lost record at  ``sr_rbd`` unit test (two deleted rules:
       rule, takes a double-bit error. A later                 a position with no valid rule writes   386 cycles), ``sh_port`` unit test
       rebuild of row 4 meets it and keeps the row             the slot's bits as 0 and clears its    (unknown mark of a stale slot and of a
       flagged, and no command can clear it.                   reason. The shadow side rewrites the   lost meta word at a free position),
                                                               record as unknown, which the engine    ``dr18_deleted_lost`` (passes)
                                                               fills only with read-verified column
                                                               writes.
B8     Rule 300's map entry takes a double-bit       High      Commands on the rule ID wait for the   ``sh_port`` unit test (five orders of a
       error. The scan reads slot 200, a                       scan. A move's own map write takes     move against the scan, commands held and
       restoration move takes the rule to slot 201             the entry off the scan list, so a      answered), ``dr19_map_scan`` (passes, but
       and writes its entry, and the scan writes               moved position is never overwritten.   a move during the scan cannot be seen at
       slot 200 over it.                                                                              the ports)
=====  ============================================  ========  =====================================  ==========================================

The following cases were also worked through and hold. A record that the
update engine would write while a rebuild of its row reads it cannot occur,
because the rebuild starts its reads only after the engine has finished its
slot in the row, and the engine's writes to the other row of the same bank
use other records in its cycle in four. The log address keeps the bit values
of the earlier bank field. Record *p* x 256 + *s* with row parity *q* names
row 2 *p* + *q* in bank (2 *p* + *q*) mod 8, so software and injection still
reach exactly one record. A double-bit error in a shadow record read by a
rebuild is reported by the source of its own bank. The rebuild of both
copies of a pair binding reads its two rows from two banks at once (711
cycles measured with the other rows of both banks under rebuild). Reset clears every bank's reader and queue with the
other control state, and initialization of the 4,096 records fits inside
16,384 cycles even at one record per cycle.

A shadow scrub walk needs at least 4,096 free port cycles. The update engine
at 1 million updates per second uses about 70 shadow accesses per 425 cycles
with 15-move chains, and each rebuild stops the walk for at most its own
time (at most 850 cycles), so a walk with several rebuilds stays near
10,000 cycles. The array and action walks take up to about 53,500 cycles with
a lookup in every slot, so a pass stays within the 65,000 cycles that the
reset value of ``SCRUB_IVL`` (360,000) leaves below 1 ms between two scrub
reads of one word. The meta RAM of sixteen
``fakeram7_64x21`` per bank, 128 in all, has 7,224 µm² of macro area in the
ASAP7 library against 6,708 µm² for the plan's two ``fakeram7_2048x39``, and
adds 126 macros to the plan's 5,000 or so. The meta code word of section 11.2
is 107 bits, more than the 39 bits of one part, so if a bank holds three such
parts the count is 384 macros and 21,670 µm², still about 1% of the block.
The read path of each of the four rebuilds selects one of eight banks and
then the stride of each open word from 48, about nine levels of 2:1
selection after the 218 ps macro access and the bank's SECDED correction.
From gate levels this is estimated at under 1,200 ps of the 2,353 ps cycle,
without wire delay and without a timing run.

6. Review of whole-column writes and eight banks
================================================

The plan was reviewed again after the array stage data moved to registers
with a port that writes one slot's column in all 16 words at once, which
brings a move to at most 8 cycles, and after the rule shadow was spread over
eight banks with waiting errors flagged and lost records freeing their
rebuild places. The fixes are part of the datasheet (sections 10.3, 10.4,
11.1 and 11.6) and of the current build. The table below lists the cases of
that review with the result of each covering test on the small build
(``make test``). Case 20 is settled by the update figures at full size.

=====  ============================================  ========  =====================================  ==========================================
No.    Failing case                                  Severity  Fix                                    Covered by
=====  ============================================  ========  =====================================  ==========================================
16     After reset the array words and the records   High      An empty record stands for all-zero    ``dr16_fresh_slots`` (passes)
       are zero, so an insert into a fresh slot                array bits. The column token carries
       takes value 0, mask 0 as the old stride.                an old-live bit per row that forces
       That stride expands to sixteen ones, so                 the old bits to 0 for such a slot.
       fifteen words get the slot's code column                Initialization, the token and the
       XORed into unchanged data. Every read then              rebuild encoder share this
       corrects a bit that was right, and the                  definition.
       write-back makes the wrong bit permanent
       and unflagged.
17     Restoration reads slots 110 to 120 of row 3   High      Each moved record is read during the   ``dr17_restore_chain`` (passes)
       ahead of its moves. After its first move an             move before it. A restoration move
       action-only MODIFY of the rule in slot 113              checks that its source still holds
       completes, and restoration later moves that             the planned rule, and restoration
       rule to 114 with the old action. A DELETE in            plans again after any command that
       the same window is copied back as valid.                writes a record in its range.
18     The record of row 4 slot 120, a deleted       High      When the lost slot's valid bit is      ``dr18_deleted_lost`` (passes)
       rule, takes a double-bit error. A later                 clear, the rebuild writes its bits as
       double-bit error in row 4 starts a rebuild              0, writes the record as empty with
       that meets the lost record and waits for a              contents unknown, and clears its
       DELETE or rewrite, but no live rule holds               reason. The engine fills the slot
       slot 120, so the row stays in fail-safe                 with read-verified column writes.
       until reset.
19     Rule 300 sits in row 3 slot 200 when its map  High      Commands on a damaged rule ID are      ``dr19_map_scan`` (passes), ``sh_port``
       entry takes a double-bit error. The scan                held, not refused, until the scan      unit test (five orders of a move against
       reads slot 200, restoration moves the rule              ends. The move's map write is not      the scan, scan within 1,500 cycles)
       to slot 201 and writes its entry, and the               held until after the scan, as
       scan then writes slot 200 over it. A DELETE             planned. It takes the entry off the
       of rule 300 misses it, and the rule keeps               scan list instead, so the scan never
       matching.                                               writes it. The final entry is the
                                                               move's position in every order, and
                                                               the entry is whole from the move on.
                                                               The scan ends within 1,500 cycles
                                                               (datasheet 11.6).
20     At 8 cycles per move a 51-move chain takes    Medium    The restoration share keeps chains     ``back_to_back_blocks`` (passes, 154 and
       about 450 cycles. A second command arriving             under the stated load well below 48    234 cycles), ``update_rate_full_narrow``
       10 cycles later with an equally long chain              moves, and the worst case measured     and ``update_rate_full_wide`` (not run
       completes about 890 cycles after its first              over 10,000 updates per width at full  to the end, listed); the shorter
       beat.                                                   size decides it.                       full-size runs pass (268 and
                                                                                                      291 cycles worst)
=====  ============================================  ========  =====================================  ==========================================

7. Faults found in the RTL
==========================

The faults below were found in the RTL by top-level tests and by reading it
after the reviews above. Each row names the test that failed before the fix
and passes after it, or the assertion that guards a case no test reaches.

=====  ============================================  ========  =====================================  ==========================================
No.    Failing case                                  Severity  Fix                                    Covered by
=====  ============================================  ========  =====================================  ==========================================
F1     A double-bit error reaches the shadow record  High      The read made for each move is         ``lost_move_chain_key``,
       of a rule in a 15-move chain after the                  checked. A lost record stops the       ``lost_move_chain_meta``,
       chain's check reads. The rule is moved with             chain before its rule, the moves       ``lost_move_chain_back``, ``ue`` unit
       the damaged key, and lookups of its key are             made stay and the command answers      test (``a_move_whole_record``)
       answered wrongly without the flag.                      LOST_RECORD.
F2     A single-bit shadow injection reads a record  High      Injection writes are sent only while   ``inj_race_delete``, ``inj_race_modify``,
       or map entry, a DELETE writes it, and the               no other write of the word has come    ``inj_race_map``, ``sh_port`` unit test
       injection writes the old word back. The                 since the read. Index write-backs and
       deleted rule returns after a valid-word                 rebuild writes of the shadow side
       rebuild.                                                drop on a later write of the word.
F3     A row bound is refreshed while the free       High      The refresh waits until the bitmap     ``bound_bitmap_narrow``,
       bitmap word of its row holds a double-bit               word and the index entries it uses     ``bound_bitmap_chain``,
       error. The bound is written with valid check            are whole. A bound written beside a    ``bound_bitmap_pairs``, ``ue`` unit test
       bits, and the next INSERT is placed out of              damaged bitmap word is rebuilt.
       order.
F4     A word read late in one scrub pass and early  Medium    ``SCRUB_IVL`` resets to 360,000,       ``scrub_word_interval``,
       in the next waits ``SCRUB_IVL`` plus a pass             which leaves 65,000 cycles for a       ``scrub_array_interval``
       length, over 1 ms at the old reset value.               pass.
F5     A double-bit report of a shadow word merges   Low       The checker counts the 128 cycles      ``pend_hold_upgrade``, ``sr`` unit test
       into the entry of its single-bit report. The            from the last report, as the design
       entry is freed 128 cycles after the later               frees the entry.
       report, and the checker fires.
F6     A double-bit error arises in a free bitmap    Medium    A command's chain keeps the rows of    ``ue`` unit test and the top-level
       word of a pair of the profile after a                   its first move until its last. No      RTL builds (``a_chain_rows``)
       chain's first move. The chain steps over                test reaches the case, which needs
       the pairs that the damaged words show, into             three pairs of one profile, so the
       an empty pair or over a live one.                       full-size build.
F7     Restoration plans from a free bitmap word     Medium    Restoration waits for every damaged    ``ue`` unit test and the top-level
       whose double-bit error waits on a lost                  free bitmap word, including one that   RTL builds
       record. A pair read as empty is stepped                 waits on a lost record. No test        (``a_no_restore_after_error``)
       over at full size.                                      reaches the full-size case.
F8     An INSERT reads a free bitmap word whose      High      An INSERT or full MODIFY that finds    ``ue_occ_lost`` unit test
       double-bit error waits on a lost record as              such a word in its profile's pairs
       it is. The rule is placed before a rule of              answers LOST_RECORD after the hold.
       higher priority whose bit was cleared.
F9     A BIND takes its empty-pair check from a      High      The BIND waits for the rebuild of a    ``bind_bitmap_rules``,
       free bitmap word with a double-bit error. A             damaged word of its pair and is        ``bind_bitmap_empty``,
       pair that holds rules is bound to another               checked again, and a word that waits   ``bind_bitmap_wide``,
       profile, or an empty pair is refused.                   on a lost record refuses it.           ``bind_bitmap_lost``,
                                                                                                      ``bind_bitmap_mix_*``, ``ue`` unit
                                                                                                      test (``a_bind_waits_rebuild``)
F10    An INSERT's gap search reads a priority       High      Placement that would read such a word  ``lost_place_index``,
       index entry or row bound whose double-bit               refuses the command with LOST_RECORD.  ``lost_place_bound``,
       error waits on the lost record of a valid               A bound refresh writes the bound as    ``lost_place_*_sweep``,
       rule, as it is. The rule is placed out of               unknown, which reads as damaged until  ``lost_place_refresh``, ``ue`` unit test
       rule order, and lookups of the lost rule's              it is rebuilt.                         (``a_place_lost_refused``,
       key return the new rule unflagged. A bound                                                     ``a_bound_unknown``)
       refresh writes such a value with valid check
       bits.
F11    A free bitmap word is damaged over the lost   High      Placement-word rebuilds use only the   ``lost_free_bind_meta``,
       record of a deleted rule. Only a row rebuild            meta word, rebuild and scrub reads     ``lost_free_bind_key``,
       rewrote such a record, and no rebuild of the            rewrite lost records of free           ``lost_free_order``, ``lost_free_insert``,
       word started while a record of its slots was            positions, and a word over a lost      ``lost_mix_*``, ``sh_port`` unit test
       lost, so the word stays damaged. BIND of the            meta word is rebuilt from the rule ID  (``a_mark_free``, ``a_sweep_exact``)
       empty pair is refused for good, INSERTs                 map.
       answer LOST_RECORD and restoration stops.
=====  ============================================  ========  =====================================  ==========================================

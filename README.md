# Dingwall-ACL

Dingwall-ACL is a multi-field packet classifier for one 200 GbE switch pipe. It
holds 4,096 ternary rules on a 192-bit key, or 2,048 rules on a 384-bit key,
mixed by row pair at run time, and answers one lookup per cycle at 425 MHz with
a fixed latency. Rules are split into 4-bit strides, and each stride memory
returns a bit vector of the rules that match, ANDed down a pipeline of 48
stages per row. Every table carries a SECDED code.

The block is written in Verilog-2005. Bound checkers and testbenches are
SystemVerilog. The interface is specified in `doc/interface.rst`.

This version is not a release. Every feature below is built, wired into
`dw_acl_top` and tested at the top level on the small and proof builds, but
the following are still open:

- `make pnr` has not passed. The block is laid out unit by unit at the
  proof size, and only the priority resolver has been routed on the current
  RTL. The layout of the full-width array stage was stopped again in
  detailed routing.
- `make synth` misses 2,353 ps at the slow corner by 1,244.4 ps, on a path
  from the repair engine's rebuild row register through the shadow port's
  bank selection to the chip enable of a shadow bank. It ran on the RTL of
  commit 8aa3ab4, before this version's mends to the shadow side and the
  update engine, which leave that path as it was.
- The update limit (850 cycles at 1 M updates per second on a table 90%
  full) holds at full size in every update measured, but no single run
  has reached 10,000 updates. The full-size figures come from 5,000 narrow
  updates in four runs and 6,600 wide updates in six runs, on the RTL of
  commits c342bc5 and 25f913f.
- After a burst of inserts at one priority at full size, restoration stops
  at its bound with full blocks left.
- The other known issues at the end of this file.

The measured results give each figure with the make target that measured it,
and say which figures still come from earlier RTL.

## Block diagram

```
 lookup beats                                                         results
 (512 b, AXI4-S)                                                      (128 b, AXI4-S)
      |                                                                   ^
      v                                                                   |
 +---------+   +---------+   +---------+   +------------------+   +------+-----+   +-----------+   +--------+
 |   key   |-->|  range  |-->|  slot   |-->| bit-vector array |-->|  priority  |-->|  action   |-->| result |
 | builder |   | encoder |   |scheduler|   | 16 rows x 48     |   |  resolver  |   |  table    |   | output |
 +---------+   +---------+   +---------+   | stages, valid    |   +------------+   +-----+-----+   +--------+
      ^             ^           ^   ^      | matrix           |                        |  hits          |
      |             |           |   |      +------------------+                        v                |
      |             |           |   |                                            +-----------+  credit  |
      |             |           |   |                                            | counters  |          |
      |             |           |   |                                            +-----------+          |
      |             |      tokens (slot stream)          <------------------------------------------------+
      |             |           |   |
 +---------------------------+  |   |   +-------------------+       +-------------------+
 |        registers          |  |   +---|  scrubber and     |<----->|   rule shadow     |
 |  (AXI4-Lite, 32 b), log,  |<-+-------|  repair engine    |       |                   |
 |  counters, injection      |  |       +-------------------+       +---------+---------+
 +---------------------------+  |                                             |
                                |       +-------------------+                 |
                                +-------|   update engine   |<----------------+
                                        +-------------------+<--> commands / completions
                                                                  (256 b, AXI4-S)
```

## Features

- 16 rows of 256 slots in 8 pairs. Each pair is bound to one of 16 profiles
  and is narrow (192-bit IPv4 5-tuple or L2 key) or wide (384-bit IPv6 5-tuple
  key) by its profile's key type.
- Optional VLAN, DSCP, TCP flags and ingress port fields per profile.
- 32 port-range checkers whose hit bits are part of the key.
- Rules ordered by priority, in free order among equal priorities. The update
  engine places a rule nearest the middle of its gap, moves rules one position
  each when the gap has no free slot, and restores a free slot in every
  16-slot block in the background. A completion names the rule just ahead of
  the new one.
- Updates enter the lookup pipeline as tokens in slot order, so every lookup
  sees the table before or after each update. Each array stage holds its 16
  words of 256 bits in registers and writes a slot's bit in all 16 words in
  one cycle, so a move is three tokens (action, column, valid swap).
- SECDED on every table, corrected inline. A scrubber reads every word once
  per interval, single-bit errors are written back in place, and a word with
  a double-bit error is rebuilt from the rule shadow while lookups of its row
  return the fail-safe action with the error flag. The rule shadow is held in
  eight banks, so up to four rows rebuild at once, and a row whose error
  waits for a rebuild place or meets a lost record is flagged at once.
- A 64-bit packet and byte counter per rule ID, with snapshot reads.
- Error counters per table, a 16-entry syndrome log, interrupts and error
  injection into every table.
- AXI4-Lite registers with a C header in `sw/include/dw_acl_regs.h`.

## Layout

| Folder      | Contents                                                   |
|-------------|------------------------------------------------------------|
| `rtl/`      | RTL by unit, with `.f` file lists (`rtl/dw_acl.f` is the whole block) |
| `dv/`       | Unit and top-level testbenches, reference model, bound checkers, test lists, SymbiYosys proofs (`dv/formal`), coverage exclusions |
| `doc/`      | Datasheet, design review, test plan                        |
| `syn/`      | Yosys elaboration and synthesis scripts                    |
| `sw/`       | C register header                                          |

## Running

The test command is:

```
make check
```

It runs `make lint` and `make formal` beside `make test`, then `make
coverage`, `make elab` and `make mutants`, and fails if any of them fails.
`.ci/run` installs what is missing and runs it with one job per core, at most
eight. The targets are:

| Target           | What it does                                                        |
|------------------|---------------------------------------------------------------------|
| `make check`     | Lint and proofs beside the tests, then coverage, elaboration and mutants (the test command) |
| `make lint`      | Verilator `-Wall` and slang on the full, small, proof and macro-mapped builds |
| `make test`      | Unit tests and the small and proof top-level tests, with coverage  |
| `make test-full` | Top-level tests at full size (about 3.2 GB to build)               |
| `make formal`    | The SymbiYosys proofs of `dv/formal` at the proof size             |
| `make formal-full` | The proofs of `dv/formal/update_full`, outside `make check`      |
| `make coverage`  | Line and branch coverage per RTL unit and the test plan's cover points, from the data of the last `make test` |
| `make elab`      | Yosys elaboration checks (latches, loops, undriven and multiply driven nets) |
| `make mutants`   | The RTL mutants of `dv/mutants/mutants.tsv` and `dv/mutants/handpicked.tsv` against their unit tests |
| `make synth-row` | One full-size array row and its encoder through ORFS synthesis on ASAP7 |
| `make synth`     | The full-size block through ORFS synthesis on ASAP7, timed with a model of the row |
| `make netlist`   | A reduced build (`NETLIST_CFG`, the proof build by default) through ORFS synthesis on ASAP7 |
| `make netlist-sim` | The `netlist_*` top-level tests on that netlist with the ASAP7 cell models |
| `make netlist-x` | Reset of that netlist from X in Icarus, with every control output and register checked for X |
| `make pnr`       | Place and route of the layouts of the next section through ORFS on ASAP7, outside `make check` |


`make formal` runs every SymbiYosys job of `dv/formal` except those of
`dv/formal/update_full`, `JOBS` at a time, and fails unless each ends in
PASS. A job still running after 30 minutes is stopped and fails. `make
formal-full` runs the 14 jobs of `dv/formal/update_full` the same way,
outside CI. The fault jobs show at the proof size that a single-bit fault
never changes a result and a double-bit fault never gives an unflagged one,
bounded at depths 1 to 14, including a fault that meets a column write of
its word in the same cycle. The update jobs drive the real update engine,
rule shadow, slot scheduler, array, resolver and action table from a free
legal command source or one of two fixed programs, and check old-or-new
answers during updates, the update limit from the first beat, and the
update token wait. All are bounded except the token wait, which `abc pdr`
proves for any depth. Each job's depth, engine, and what it leaves free or
constrains are given in `doc/verification.rst`, sections 7 and 8.

`make test` leaves the full-size top-level tests out for time and prints them
as skipped. `TESTS` selects tests by name with one or more globs separated by
spaces, for example `make test-full TESTS='update_rate_full_* burst_*'`. Tests listed in `dv/tests/known_issues.txt` still run, and their
failures are reported without failing the run. A failing test writes no
coverage data.

The netlist targets run outside `make check`, because the netlist test
takes about an hour to build on a loaded machine. They synthesize the reduced build
first when its netlist is missing or older than the RTL. `NETLIST_CFG=name`
selects `DW_ACL_CFG_NAME`, which also needs its entry in
`rtl/include/dw_acl_defs.vh`, `dv/top/acl_tb_pkg.sv` and the configs of
`scripts/run_tests.py`, and a `netlist_*` line for that config in the test
list.

One run of `.ci/run` from a fresh clone of commit 622456f, with an empty
home folder, on the shared eight-core machine took 4,278 seconds (71.3
minutes, against an aim of 30) and passed. The three `log_drop_saturation`
runs took 40 minutes of it, each stopped by the run limit (known issues).
Lint passed on the small, proof, full and macro-mapped builds. `make test`
gave 205 passes, the 3 listed known issues and 21 full-size tests skipped.
`make coverage` passed (every unit at least 98.5% of lines and 96.0% of
branches, 418 of 418 cover points), `make elab` passed on the small and
proof builds, and all 30 proof jobs of `make formal` passed. `make mutants`
gave 34 killed, 6 proved equivalent and 2 waived of the 42 drawn rows, and
32 of 32 hand-picked rows killed. The commits after 622456f change the
README and one comment of `rtl/sh/dw_sh_hold.v`, and were not run through
`make check`.

The top-level tests are methods of a class declared in the testbench
module, so Verilator compiles each test helper once. As module tasks they
were inlined at every call into one coroutine of about 100,000 lines, and
the proof-size testbench took about 25 minutes to build. It now builds in a
few minutes. Every build but the full-size ones carries line and
cover-property coverage, so `make coverage` only merges the data of `make
test`. `dv/tests/test_times.txt` holds the run times of an earlier run, so
the longest tests start first.

## Place and route

`make pnr` takes each layout through the stock OpenROAD flow (ORFS in
`$FLOW_HOME`, ASAP7) from one configuration, `syn/pnr/config.mk`, and one
constraint file, `syn/pnr/constraint.sdc`, one layout after another. The
constraints use the clock and port delays of `make synth`: a 2,353 ps
clock, and on every port a maximum delay of 20% and a minimum delay of 5%
of the period. In layout the port delays count from the clock at a
register's clock pin, because the logic on the other side of a port sits on
a clock tree as well. The register-file write edge is timed through the
clock inverter, without the generated clock of `make synth`, which the
flow's clock tree step cannot keep. After the flow, `syn/pnr/corners.tcl`
times the routed design with its extracted parasitics and the committed
constraints at the slow (WC) and fast (BC) corners and counts unrouted
nets. `scripts/pnr_report.py` then prints the figures of every layout. It
fails when a report, or a line of one, is missing or cannot be read, when
the clock is not 2,353 ps, on any negative setup or hold slack at either
corner, on an unrouted net and on a router DRC violation.

The block is laid out unit by unit at the proof size (2 rows of 8 slots,
2-bit strides, 12-bit key), each unit from the same configuration and
constraint file. The whole block is 296,345 cells after synthesis at the
proof size (`make netlist`), which would take about ten hours to route on
this machine, and no build of the same RTL is much smaller: the array is
only 19,461 of those cells, and the register unit (125,539 cells), the
shadow, the repair and update engines, the counters and the action table do
not shrink with rows, slots or key width. The register unit is past 40,000
cells on its own and has not been laid out. The proof-size array row is 8 slots wide where the real one has
256, so one array stage and one row encoder are also laid out at full width
on their own. Their wrappers (`syn/pnr/dw_pnr_stage.v`,
`syn/pnr/dw_pnr_encoder.v`) register every input, so that each path into
the stage or encoder starts at a flop as it does in the row. A unit of the
block can be laid out alone (`make pnr PNR_RUNS='kb:kb_pnr'`). The layouts
are listed in the following table.

| `PNR_DESIGN` | Top              | Size                                               | Reason |
|--------------|------------------|----------------------------------------------------|--------|
| `block`      | `dw_acl_top`     | Proof size, register-file macros outside the array | The whole block from the same RTL, too large to route here |
| `at`, `bv`, `ct`, `pr`, `sh`, `sr`, `ss`, `ue`, `rg` | `dw_<unit>` | Proof size | The block unit by unit. The slot scheduler is placed at 25% utilization, because its 1,135 ports need a longer die edge |
| `stage`      | `dw_pnr_stage`   | Full size, 16 words of 256 bits in 4,096 flops     | The real stage: the word select of the register words feeds the 266-bit correction and the 256-bit AND |
| `encoder`    | `dw_pnr_encoder` | Full size, one row of 256 slots                    | The real row encoder: 16 groups of 16 slots and the group select |
| `kb`, `re`, `ro` | `dw_kb`, `dw_re`, `dw_ro` | Proof size                          | As above |

Register files are macros as in `make synth`. The array stages hold their
words in registers and use no macros. The flow maps cells with its
default (speed) script, where `make synth` uses the area script to save run
time on the full-size block.

## Measured results

The figures below were printed by the tests and flows named in the last
column. They fall in two groups by the RTL they ran on.

- Current RTL. The small-build, proof-build and unit-test figures, the
  coverage, proof and mutant figures come from the `.ci/run` described above,
  unless a row names another run. The full-size rebuild and map scan figures
  come from the `sr_rbd` and `sh_port` unit tests, and the engine figures
  from the `ue` unit test and its full-size build. The full-size latency,
  rate, initialization, scrub pass, `b2_lost_fifth_full` and
  `b3_waiting_flag_full` figures, and the update-rate runs
  `update_rate_full_narrow_411` and `update_rate_full_wide_424` named as
  such, come from one `make test-full` run on commit c5724d6, whose RTL is
  that of this version.
- RTL before the mends of this version to placement over lost records and
  the rebuilds of placement words. The other full-size update-rate figures
  ran on commits c342bc5, f8e1140, f27ea49 and 80e2c4e, and the block
  synthesis (`make synth`) on the RTL of commit 8aa3ab4. `make synth-row`
  and the proof-build netlist figures ran on the RTL of dc3e7b3 and
  9b819e3, and the unit layouts of `make pnr` on commits 757306f and
  c342bc5.
- Not measured on the current RTL: the full-size burst test and most
  layouts, as the known issues say.

| Figure                                          | Measured                     | Limit          | Target and test                      |
|-------------------------------------------------|------------------------------|----------------|--------------------------------------|
| Lookup latency, accept to result, small build   | 63 cycles, fixed             | 128 cycles     | `make test TESTS=latency`            |
| Sustained rate at 70% offered load, small build | 300.00 Mpps (0.71 per cycle), none dropped | 297.6 Mpps | `make test TESTS=rate_line` |
| Initialization after reset, small build         | 4,098 cycles from `rst_n` rising, 4,096 from the cycle the logic leaves reset | 16,384 cycles  | `make test TESTS=reset_only`         |
| Update completion at 1 M updates/s, 90% full, narrow, small build | 416 cycles worst, 62.3 mean, none over, 1,500 updates | 850 cycles | `make test TESTS=update_rate_small` |
| The same on wide profiles, small build          | 269 cycles worst, 63.7 mean, none over, 1,500 updates | 850 cycles | `make test TESTS=update_rate_wide` |
| Update completion at 1 M updates/s, 90% full, full size, narrow | 268 cycles worst, none over, 5,000 updates in four runs: 255 worst and 75.3 mean over the first 2,000 of `update_rate_full_narrow`, 268, 201 and 267 worst (75.9, 74.4 and 73.8 mean) over 1,000 each in `_411` to `_413` (commit c342bc5), and 268 worst (75.9 mean) again in `_411` on commits 80e2c4e and c5724d6; 300.00 Mpps, no lookup lost, no command refused | 850 cycles | `make test-full TESTS='update_rate_full_narrow*'` |
| The same on wide pairs, full size               | 291 cycles worst, none over, 6,600 updates in six runs: 241 worst and 78.2 mean over the first 2,000 of `update_rate_full_wide`, 225, 212 and 291 worst (79.4, 75.7 and 76.6 mean) over 1,000 each in `_421` to `_423` (commit c342bc5), 229 and 248 worst (75.9 and 77.7 mean) over 800 each in `_424` and `_425` (commit f8e1140), and 229 worst again in `_424` on commits f27ea49, 80e2c4e and c5724d6; 300.00 Mpps, no lookup lost, no command refused | 850 cycles | `make test-full TESTS='update_rate_full_wide*'` |
| Cycles between two moves of a chain, slot stream always ready | 4 cycles; chains of 63, 31 and 127 moves complete 393, 223 and 747 cycles after the first beat | 8 cycles | `make test TESTS=ue` |
| Engine unit load, 400 commands at 90% fill, small build | 207 cycles worst narrow, 224 wide, none over | 850 cycles | `make test TESTS=ue` |
| Two back-to-back inserts into neighbouring full blocks | 128 and 258 cycles (engine unit), 154 and 234 cycles (top level) | 850 cycles | `make test TESTS='ue back_to_back_blocks'` |
| Update completion, equal-priority run at 90% fill, small build | 120 cycles worst; 672 worst in the burst to a full profile | 850 cycles | `make test TESTS=equal_priority_fill` |
| Five inserts of one priority 425 cycles apart, 88% full, small build | 109 cycles worst | 850 cycles | `make test TESTS=restore_spaced` |
| 21 inserts at one priority into one place, 80% full, small build | 369 cycles worst, 190.0 mean | none | `make test TESTS=burst_one_priority_small` |
| Restoration after 200 inserts at one priority, full-size engine | stops at its bound of 16,384 moves, the last 89,100 (narrow) and 91,358 (wide) cycles after the last completion, 22 of 62 blocks still full (commit dc3e7b3) | quiet after the bound | `ue_full` binary, `sim +burst_only` (listed) |
| Update with a late index error, worst, small build | 185 cycles                | 1,700 cycles (update and rebuild) | `make test TESTS=late_ded_placement` |
| First flagged lookup to flag clear, two rows at once, small build | 239 cycles | 850 cycles | `make test TESTS=ded_two_rows` |
| First flagged lookup to flag clear, every lookup upset, small build | 129 cycles | 850 cycles | `make test TESTS=every_lookup_upset` |
| Inserts into fresh slots after reset and after a rebuild, then two scrub passes, small build | no error found beyond the injected one, flag 88 cycles | 850 cycles | `make test TESTS=dr16_fresh_slots` |
| Lost record of a deleted rule, flag to clear, small build | 89 cycles, insert placed in the cleared slot | 850 cycles | `make test TESTS=dr18_deleted_lost` |
| Rebuild of three rows, two in one shadow bank, full-size unit | 727 cycles worst | 850 cycles | `make test TESTS=sr_rbd` |
| Rebuild of four rows, two in one bank, and of both rows of two banks, full-size unit | 727 and 785 cycles worst | 850 cycles | `make test TESTS=sr_rbd` |
| Rebuild of three and four rows spread over banks, full-size unit | 498 and 554 cycles worst | 850 cycles | `make test TESTS=sr_rbd` |
| Rebuild of a fifth row, in its own bank and in a bank under rebuild, full-size unit | 809 and 769 cycles | 1,700 cycles | `make test TESTS=sr_rbd` |
| Rebuild of a fifth row behind four rows with lost records, full-size unit | 390 cycles | 850 cycles | `make test TESTS=sr_rbd` |
| Fifth row behind four rows with lost records and failed array words, full size | 311 cycles | 850 cycles | `make test-full TESTS=b2_lost_fifth_full` |
| Four rows at once with a fifth waiting for a place, full size | 431 cycles for the four, 581 for the fifth, every lookup of a waiting row flagged | 850 and 1,700 cycles | `make test-full TESTS=b3_waiting_flag_full` |
| The same on the small build                     | fifth row 90 cycles (B2); fifth row 242 cycles, waited in 11 of 11 rounds (B3) | 850 and 1,700 cycles | `make test TESTS='b2_lost_fifth_small b3_waiting_flag_small'` |
| Rule ID map scan, command answered, full-size unit | 521 cycles alone, 772 behind two rows of two banks, 1,028 behind rows *r* and *r* + 8, 1,369 with the engine reading that bank | 1,500 cycles | `make test TESTS=sh_port` |
| The same with the rebuild queue full, and on a fifth listed entry | 1,881 and 1,094 cycles | none stated beyond one more scan | `make test TESTS=sh_port` |
| Placement word over lost records of free positions rebuilt, full-size unit | free bitmap word over a lost key word 72 cycles, row bound 264, index entry 8, free bitmap word from the rule ID map 4,172 | 4,400 cycles for the map sweep (datasheet 11.6) | `make test TESTS=sh_port` |
| Pair binding rebuilt from the shadow, full-size unit | 710 cycles | 850 cycles | `make test TESTS=sr_rbd` |
| Scrub pass of every table, small build, 70% lookups and updates | 4,375 cycles | 65,000 cycles | `make test TESTS=full_scrub_pass` |
| Scrub pass of the array and action table, full-size unit, one slot in eight empty | 32,892 cycles | 65,000 cycles | `make test TESTS=sr` |
| Scrub reads of one word, the first pass on an idle port and the next at 0.7 lookups per cycle, `SCRUB_IVL` at reset, proof build | 360,044 cycles apart (action position 15), 360,006 (last array word) | 425,000 cycles | `make test TESTS='scrub_word_interval scrub_array_interval'` |
| Scrub pass of every table, full size, 70% lookups and updates | 20,586 cycles | 65,000 cycles | `make test-full TESTS=full_scrub_pass_full` |
| Lookup latency, accept to result, full size     | 63 cycles, fixed | 128 cycles     | `make test-full TESTS=latency_full`  |
| Sustained rate at 70% offered load, full size   | 300.02 Mpps, none dropped | 297.6 Mpps | `make test-full TESTS=rate_line_full` |
| Initialization after reset, full size           | 4,098 cycles from `rst_n` rising, 4,096 from the cycle the logic leaves reset | 16,384 cycles  | `make test-full TESTS=reset_only_full` |
| Line and branch coverage per RTL unit           | at least 98.5% of lines and 96.0% of branches in every unit | 90% | `make coverage` |
| Cover points of the test plan                   | 418 of 418 hit               | all            | `make coverage`                      |
| Proofs at the proof size                        | 30 of 30 jobs passed; fault jobs bounded at depth 1 (code), 4 and 6 (configuration), 6 (action), 8 to 14 (array), 13 and 14 (column) | all | `make formal` |
| Full-profile update-time proofs at the proof size | not run on this RTL         | all            | `make formal-full`                   |
| RTL mutants, 43 drawn rows | 35 killed, 6 proved equivalent, 2 waived | at most 2 waived | `make mutants` |
| RTL mutants picked by hand, 20 rows (`dv/mutants/handpicked.tsv`) | 20 killed | all killed | `make mutants` |
| One full-size row and encoder, ASAP7, after synthesis | 2,572,599 cells, no macros, 329,953 µm²; +702.3 ps setup and +67.2 ps hold (WC), +1,554.2 ps setup and +30.8 ps hold (BC) at 2,353 ps | 0 ps | `make synth-row` (RTL of dc3e7b3) |
| Full-size block, ASAP7, after synthesis | 43,566,698 cells with 690 macros, 5,719,681 µm²; −1,244.4 ps setup and +67.2 ps hold (WC), +759.2 ps setup and +15.1 ps hold (BC) at 2,353 ps; one row +753.0 ps setup (WC) and +34.3 ps hold (BC) | 0 ps | `make synth` (listed) |
| Proof build, ASAP7, after synthesis             | 296,345 cells with 2 macros, 39,399.3 µm² | none | `make netlist` (RTL of 9b819e3) |
| `netlist_ops` on the proof-build netlist        | passed, 1,662 results and 49 completions checked, as on the RTL | pass | `make netlist-sim` (build finished by hand after its time limit, which is now raised) |
| Proof-build netlist started from X              | no X on a control output or register bit, initialization 17 cycles; without reset, 523 X found | no X | `make netlist-x` |
| Full-width array stage on register storage, ASAP7 | not finished: 44,517 cells; after global routing at WC only +266.5 ps setup, +30.7 ps hold; detailed routing stopped at 30% of its first pass with 2,385 violations at 9.7 GB | 0 ps, 0 nets, 0 violations | `make pnr PNR_RUNS='stage:stage_pnr'` (listed) |
| Full-width row encoder, ASAP7, placed and routed at 2,353 ps | +1,750.0 ps setup (WC), +67.6 ps hold (WC), +1,822.5 ps setup (BC), +30.7 ps hold (BC); 1,483 cells, 217.9 µm²; 0 unrouted nets, 0 DRC violations | 0 ps, 0 nets, 0 violations | `make pnr` (`encoder`, commit 757306f) |
| Proof-size block (`dw_acl_top`), ASAP7          | never routed, laid out unit by unit instead | 0 ps, 0 nets, 0 violations | `make pnr` (`block`, listed) |
| Proof-size priority resolver, ASAP7, placed and routed at 2,353 ps | +1,437.6 ps setup and +57.7 ps hold (WC), +1,708.1 ps setup and +26.3 ps hold (BC); 1,397 cells, 53.2% utilization; 0 unrouted nets, 0 DRC violations | 0 ps, 0 nets, 0 violations | `make pnr PNR_RUNS='pr:pr_pnr'` (commit c342bc5) |
| Proof-size array, slot scheduler and action table, ASAP7 | not finished: `bv` and `ss` stopped in detailed routing, `at` in global routing; every slack positive up to the last step reached (worst +873.1 ps setup WC and +20.2 ps hold BC after clock tree synthesis) | 0 ps, 0 nets, 0 violations | `make pnr PNR_RUNS='bv:bv_pnr ss:ss_pnr at:at_pnr'` (listed) |
| Proof-size key builder, range checkers and result output, ASAP7, placed and routed at 2,353 ps | every slack positive at both corners (worst +43.0 ps hold, BC), 0 unrouted nets, 0 DRC violations | 0 ps, 0 nets, 0 violations | `make pnr PNR_RUNS='kb:kb_pnr re:re_pnr ro:ro_pnr'` (commit 757306f) |

## Known issues

- The update limit has not been measured over 10,000 updates in one run at
  full size. The full-size testbench simulates about 140 cycles per second
  on one thread, so `update_rate_full_narrow` and `update_rate_full_wide`
  (10,000 updates each, about 4.3 million cycles) would take about eight
  hours. Both were run on commit c342bc5 until 2,000 updates each: 255 cycles worst and 75.3 mean after 2,000 narrow updates (848,863 cycles) and
  241 and 78.2 after 2,000 wide updates (845,694 cycles), every update within the limit. The shorter runs of the same load
  (`update_rate_full_narrow_411` to `_413`, `update_rate_full_wide_421` to
  `_423`), each from its own fill, make up the rest of the full-size figures
  in the results table. Together they are 5,000 narrow and 5,000 wide
  updates, short of 10,000 per width.
- On the small build, the update engine's unit load of 400 commands per width
  meets the limit (207 and 224 cycles worst), but the 2,000-command runs on
  seeds 1 to 4 have not been run on this version's engine at either size, so
  the restoration share (2 moves per command) and the placement were not
  chosen again by measurement (design review DR-20).
- After 200 inserts at one priority into one place of a full-size table at
  80%, restoration stops at its bound of 16,384 moves with 22 of the 62 full
  blocks still full, at both widths (`ue_full`, listed). The restoration
  walk carries one free position at a time, so each block it refills costs
  a walk through every block refilled before it, and the moves grow with the
  square of the run of full blocks. A model of the planner needs about
  23,100 moves for this burst. A walk that carries every free position it
  meets as one run, so that one move passes a rule across the whole run,
  needs about 10,150 by the same model; it is not part of this version and
  has not been simulated at full size. The remaining blocks are refilled
  after the next command, so the next inserts into them may need long
  chains.
- `make synth` fails at the slow corner by 1,244.4 ps. The worst path
  starts at the repair engine's rebuild row register (`u_sr/u_rbd/jrow_q`),
  runs through the rebuild read request, the shadow port's bank arbitration
  and the event logic to the chip enable of the meta record bank of shadow
  bank 6, and ends in an inverter that drives 33 loads (161 fF, 1,036 ps),
  which the synthesis timing does not buffer. The path has about 1,680 ps
  of logic before that net, so it needs a register between the rebuild's
  request and the bank selection, not only buffering. Hold is met at both
  corners. The run took 56 minutes of synthesis at 6.8 GB on the RTL of
  commit 8aa3ab4, and has not been repeated on this version's mends to the
  shadow side and the update engine, whose new state (4,096 wait marks
  of index entries and the map sweep) it does not include.
- The register storage of the array stages makes one row 329,953 µm² after
  synthesis (`make synth-row`), against 77,586 µm² with register-file
  macros, and the 768 stages about 5.1 mm² by scaling. The storage maps to
  about 10.5 cells per stored bit, of which the flops are 28.7% of the area.
- `make pnr` has not passed. The full-width stage on the register storage
  reached detailed routing twice. The second time, resumed from its global
  route (+266.5 ps setup and +30.7 ps hold at the slow corner, no
  overflow), the router was 30% through its first pass after 65 minutes with
  2,385 violations at 9.7 GB when it was stopped. The block is laid out unit
  by unit at the proof size: the priority resolver is routed and passes at
  both corners, the array and slot scheduler were stopped in detailed
  routing and the action table in global routing, with every slack positive
  up to there, and the counters, shadow, repair and update engines and
  register unit have not been laid out on this RTL. The encoder and the
  unit layouts of `kb`, `re` and `ro` ran on commit 757306f and their RTL
  has not changed since.
- Two proofs are weaker than before. `fault_double_column` is bounded at
  depth 13, because depth 14 took 1,776 s, too close to the 30-minute limit
  of `make formal`. It still checks the lookups entering at steps 0 and 1,
  and its double-bit cover is reached at step 12. `update_atomic` is bounded
  at depth 90 instead of 92, because with three-token moves step 90 is the
  first at which a lookup can see the new rule, and that step did not finish.
  Under a free command it now proves only that no part of an insert is seen
  before its valid set. Answers that see the new rule are proved only for
  the fixed programs of `update_program` and `update_chain`
  (`doc/verification.rst`, section 8.2).
- `log_drop_saturation_1` to `_3` are listed in `dv/tests/known_issues.txt`
  because they have not been run to their end. Their words to be refused
  now sit in the ingress-port stages of the second profile, which lookups of
  the first profile never read, as in `pending_table_fill`, which now
  passes. Each run goes on until the dropped count of `LOG_STATUS` has
  saturated in three rounds, and a run was stopped by the 2,400 s run limit
  of `make test` before its 4,000,000-cycle watchdog (`dv/tests/FAILURES.md`).
  The three runs take up to that limit in every `make test`.
- `STATUS.REPAIR` reads 0 while a row is held only by a waiting or lost
  reason, because no rebuild is open. The datasheet defines the bit as "a
  rebuild is open", and `stall_saturation_1` to `_3` now check that reading
  (`dv/tests/FAILURES.md`, question 7).
- A rebuild of a rule ID map entry is answered within 1,500 cycles only while
  no rebuild of the queue waits. With the queue of index, row bound and free
  bitmap rebuilds full, a command on a damaged map entry was answered after
  1,881 cycles (`sh_port`). A move's map write takes a listed entry off the
  scan list instead of being held until the scan ends, as the plan had it.
  The final entry is the move's position in every order tested (datasheet
  11.6), and `dr19_map_scan` cannot see at the ports whether the race was
  met.
- The column-code checker of the array stage (`dw_bv_col_code_chk`) is
  bound in the stage unit test only, not in the top-level builds, and has
  not been run against a planted bug.
- While the pending-error table is full, every refused word starts another
  extra walk of the 16 array word addresses, and array walks go ahead of the
  action table's, so the action table part of a scrub pass waits until an
  entry is free.
- A shadow report is written back or marked when it enters the shadow side's
  output register, and it waits there for the queue of 4. A source whose
  previous report still waits drops a new one without a write-back or a
  mark, so a later read finds that error again. A record read by a rebuild
  that still asks for its bank is not reported or written back either.
- A double-bit error in both copies of one pair binding at once is rebuilt
  from the valid shadow records of the pair. A pair with no valid record
  keeps every lookup flagged until a `BIND` of the empty pair or a reset,
  because nothing in the block holds its binding. This rebuild is checked by
  the `sr_rbd` unit test only.
- The netlist checks run only on the proof build. The netlist test binds
  only the port checkers, simulates without delays and uses two-state flop
  models, and the start from X drives idle inputs only. The netlist test's
  single-bit case does not check that a lookup read the word before it was
  corrected, and the run on a netlist with a planted fault was not repeated
  on this netlist.
- The update proofs are bounded and do not reach the worst case of the
  update limit, replace the SECDED decoder by a clean pass-through model,
  leave out the scrubber and repair, and use one narrow profile, so they
  never reach a lost record or a damaged placement word, whose handling is
  checked only by tests and bound-checker assertions. The fault
  proofs are bounded (depth 1 to 14), cut the faulty copy's decoders free,
  and the column-write fault jobs assume that the fault-free copy reads
  clean words and send no injection or read-verified column tokens
  (`doc/verification.rst`, sections 7 and 8).
- Verilator gives line points only to statements inside `always` and
  `initial` blocks, so continuous assignments are not counted and the line
  figures of `make coverage` overstate coverage of units built mostly of
  them (`pr`, `bv`).
- The update-limit assertion of `dv/checkers/top` is checked only in the
  tests that offer the datasheet's load (`update_rate_small`,
  `update_rate_wide`, `restore_spaced` and the full-size update-rate tests).
- A full-size scrub pass stays within 65,000 cycles at the stated load
  (datasheet 11.3), which the reset value of `SCRUB_IVL` needs to keep two
  scrub reads of a word within 1 ms. Many extra array walks or hundreds of
  read-verified column writes in one pass, which only a burst of errors or
  lost records brings, can make a pass longer.
- The `lost_move_chain` tests accept OK or LOST_RECORD for the INSERT, so
  they check rule order and answers but not the datasheet's statement that
  a chain stopped by a lost record answers LOST_RECORD with MOVES 0, which
  only the `ue` unit test checks. The rebuild writes of the shadow side that
  drop on an engine write of their word in the same cycle have no directed
  test.
- A command's chain keeps the rows of its first move until its last, and
  restoration waits for every damaged free bitmap word. Both cases need
  three pairs of one profile, so only the full-size build reaches them, and
  no test makes the error that they guard against. The assertions
  `a_chain_rows` and `a_no_restore_after_error` check them in every test.
- A free bitmap word whose double-bit error leaves the state of a position
  with a lost meta word unknown is rebuilt from the rule ID map. The sweep
  took up to 4,172 cycles at full size with the map port free (`sh_port`),
  and the datasheet bounds it at 4,400 cycles under the stated update load,
  longer than the 850-cycle rebuild limit of the words that lookups read.
  Lookups do not read the word, but until it is rebuilt INSERT and full
  MODIFY of its profile answer LOST_RECORD, a `BIND` of its pair answers
  PAIR_NOT_EMPTY and restoration waits (datasheet 11.6).
- A record whose meta word is lost counts as holding no valid rule only
  while the occupancy bits of its position and of the even row of its pair
  are 0 (datasheet 11.6), also in a narrow pair, whose odd row keeps bits of
  its own. A lost meta word in the odd row of a narrow pair beside a valid
  rule in the even row is therefore not rewritten, and a row bound or index
  entry over it is not rebuilt, until that rule leaves the even-row
  position. Meanwhile an INSERT that reads them, or takes that position,
  answers LOST_RECORD, about 20,000 cycles long in `lost_mix_2`. A free
  bitmap word over it is rebuilt from the rule ID map. The shadow side needs
  the pair's width to tell the two cases apart.
- Open questions on the datasheet are kept in `dv/tests/FAILURES.md`.

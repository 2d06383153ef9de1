# Dingwall-ACL

Dingwall-ACL is a multi-field packet classifier for one 200 GbE switch pipe. It
holds 4,096 ternary rules on a 192-bit key, or 2,048 rules on a 384-bit key,
mixed by row pair at run time, and answers one lookup per cycle at 425 MHz with
a fixed latency. Rules are split into 4-bit strides, and each stride memory
returns a bit vector of the rules that match, ANDed down a pipeline of 48
stages per row. Every table carries a SECDED code.

The block is written in Verilog-2005. Bound checkers and testbenches are
SystemVerilog. The interface is specified in `doc/interface.rst`.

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
  sees the table before or after each update.
- SECDED on every table, corrected inline. A scrubber reads every word once
  per interval, single-bit errors are written back in place, and a word with
  a double-bit error is rebuilt from the rule shadow while lookups of its row
  return the fail-safe action with the error flag.
- A 64-bit packet and byte counter per rule ID, with snapshot reads.
- Error counters per table, a 16-entry syndrome log, interrupts and error
  injection into every table.
- AXI4-Lite registers with a C header in `sw/include/dw_acl_regs.h`.

## Layout

| Folder      | Contents                                                   |
|-------------|------------------------------------------------------------|
| `rtl/`      | RTL by unit, with `.f` file lists (`rtl/dw_acl.f` is the whole block) |
| `dv/`       | Unit and top-level testbenches, reference model, bound checkers, test lists |
| `doc/`      | Datasheet, design review, test plan                        |
| `syn/`      | Yosys elaboration and synthesis scripts                    |
| `sw/`       | C register header                                          |

## Running

The test command is:

```
make check
```

It runs `make lint` beside `make test`, then `make elab` and `make mutants`,
and fails if any of the four fails. `.ci/run` installs what is missing and
runs it with one job per core, at most eight. The targets are:

| Target           | What it does                                                        |
|------------------|---------------------------------------------------------------------|
| `make check`     | Lint beside the tests, then elaboration and mutants (the test command) |
| `make lint`      | Verilator `-Wall` and slang on the full, small, proof and macro-mapped builds |
| `make test`      | Unit tests and the small and proof top-level tests                   |
| `make test-full` | Top-level tests at full size (about 6 GB and 40 CPU-minutes to build) |
| `make elab`      | Yosys elaboration checks (latches, loops, undriven and multiply driven nets) |
| `make coverage`  | Line and branch coverage per RTL unit and the test plan's cover points, from the data of the last `make test` |
| `make mutants`   | The RTL mutants of `dv/mutants/mutants.tsv` against their unit tests |
| `make formal`    | The SymbiYosys proofs of `dv/formal` at the proof size (not yet part of `make check`) |
| `make synth-row` | One full-size array row and its encoder through ORFS synthesis on ASAP7 |
| `make synth`     | The full-size block through ORFS synthesis on ASAP7, timed with a model of the row |

`make test` leaves the full-size top-level tests out for time and prints them
as skipped. Tests listed in `dv/tests/known_issues.txt` still run, and their
failures are reported without failing the run.

One run of `.ci/run` from a fresh clone of commit 7f38e1a, with an empty home
folder, on an eight-core machine (eight jobs) took 2,211 seconds (37 minutes)
against an aim of 30. Lint passed on the small, proof, full and macro-mapped
builds, `make test` gave 117 passes, the one listed known issue
(`equal_priority_fill`) and the 10 full-size tests skipped, and `make elab`
found no latch, loop, undriven or multiply driven net. `make mutants` gave 27
killed, 4 proved equivalent, 1 waived and 2 not proved, because the proof
harnesses of rows 13 and 29 still named the update engine's state from before
this release. With the harnesses brought up to date (commit 674d7ff), `make
mutants` was run again on its own and gave 27 killed, 6 proved equivalent, 1
waived and none surviving. The run is bounded by the full-size lint builds,
which run one after the other for memory (756 and 864 seconds), and by the
proof-size top-level testbench, which took about 25 minutes to build.
`dv/tests/test_times.txt` holds the run times of that run, so later runs start
the longest tests first.

Nearly all of that build time went to the testbench, not to the design, and
`rid_range` itself runs in under a second. The tests were tasks of the
testbench module, and Verilator inlines a module task at every call, so the
test dispatch became one coroutine of about 100,000 source lines. The tests
are now methods of a class declared in the testbench module, and each is
compiled once. On the development machine, shared with other jobs at a load
of 25 to 50, the proof-size build of the new testbench without coverage took
336 CPU-seconds (13 minutes with two compiler jobs), while the verilation
alone of the old testbench was stopped after more than 10.9 CPU-minutes
(about 30 minutes) without finishing. The profile of `update_rate_small` (1,445
samples over its first 90 seconds) puts 51% of the time in the design, 16% in
the bound checkers and interfaces and 8% in the model, scoreboard and
bus-functional models, so that test is bound by simulating the design.
`.ci/run` has not been timed since these changes.

Every test build now carries line and cover-property coverage, so that `make
coverage` only merges the data of `make test`. On the same loaded machine
the small top-level testbench verilated in 627 seconds with coverage and 647
without, with 56.1 MB of C++ against 50.1 MB, and its build with two compiler
jobs took 28 minutes. The proof-size top-level build took 475 CPU-seconds
with coverage and the new cover checkers, against 366 without them (30% more).
The unit test `kb` ran for 3.2 CPU-seconds with coverage against 2.5 without,
but `pr`, whose encoder trees are built of conditional operators that each
count as a branch, ran for 30.3 against 7.1 (4.3 times). The run time of a
top-level test with and without coverage has not been compared.

## Measured results

The figures below were printed by the tests and flows named in the last
column. The small-build figures come from the `.ci/run` described above. The
row figures come from `make synth-row` on the array before this release's
change to the stage's injection write. The block figures come from one run
of `make synth` on commit a028e83. Its summary printed the cell total in
floating point, so the count was summed from the same statistics report.

| Figure                                          | Measured                     | Limit          | Target and test                      |
|-------------------------------------------------|------------------------------|----------------|--------------------------------------|
| Lookup latency, accept to result, small build   | 63 cycles, fixed             | 128 cycles     | `make test TESTS=latency`            |
| Sustained rate at 70% offered load, small build | 300.00 Mpps (0.71 per cycle), none dropped | 297.6 Mpps | `make test TESTS=rate_line` |
| Initialization after reset, small build         | 4,098 cycles                 | 16,384 cycles  | `make test TESTS=reset_only`         |
| Update completion at 1 M updates/s, 90% full, narrow, small build | 809 cycles worst, 123.8 mean | 850 cycles | `make test TESTS=update_rate_small` |
| The same on wide profiles, small build          | 786 cycles worst, 120.4 mean, none refused | 850 cycles | `make test TESTS=update_rate_wide` |
| Update completion, equal-priority run filled to every position, small build | 1,990 cycles worst | 850 cycles | `make test TESTS=equal_priority_fill` (fails) |
| Five inserts of one priority 425 cycles apart, 88% full, small build | 295 cycles worst | 850 cycles | `make test TESTS=restore_spaced` |
| 21 inserts at one priority into one place, 80% full, small build | 1,288 cycles worst, 570.8 mean | none | `make test TESTS=burst_one_priority_small` |
| First flagged lookup to flag clear, two rows at once, small build | 139 cycles | 850 cycles | `make test TESTS=ded_two_rows` |
| First flagged lookup to flag clear, worst of the error tests, small build | 172 cycles | 850 cycles | `make test TESTS=ded_restoration` |
| Rebuild, two rows per shadow bank and two words of one row, full-size unit | 733 cycles worst | 850 cycles | `make test TESTS=sr_rbd` |
| Rebuild, three and four rows of one shadow bank, full-size unit | 1,055 and 1,401 cycles | 850 cycles | `make test TESTS=sr_rbd` (over the limit, listed) |
| Scrub pass of every table, small build, 70% lookups and updates | 4,248 cycles | 425,000 cycles | `make test TESTS=full_scrub_pass` |
| Scrub pass of the array and action table, full-size unit, one slot in eight empty | 32,891 cycles | 425,000 cycles | `make test TESTS=sr` |
| One full-size row and encoder, ASAP7, after synthesis | +709.8 ps setup (slow corner), +30.8 ps hold (fast corner) at 2,353 ps, 421,622 cells, 288 macros, 77,586 µm² | 0 ps | `make synth-row` |
| Full-size block, ASAP7, after synthesis | 10,821,945 cells with 5,048 macros, 1,829,647 µm² | none | `make synth` |
| Full-size block at 2,353 ps, rows as their extracted model | −75,211.8 ps setup (slow corner), +15.1 ps hold (fast corner), +252.3 ps on the half-cycle write path | 0 ps | `make synth` (fails setup) |
| One row inside the block synthesis, at 2,353 ps | +349.5 ps setup (slow corner), +35.5 ps hold (fast corner), +745.6 ps on the half-cycle write path | 0 ps | `make synth` |
| RTL mutants                                     | 27 killed, 6 proved equivalent (2 in a rerun of `make mutants` after CI), 1 waived, 0 survived | at most 2 waived | `make mutants` |

The full-size figures below come from the top-level tests `reset_only_full`,
`latency_full`, `rate_line_full`, `key_types_full` and `refusals_full`, run
with `make test-full TESTS='[lrk]*_full'` on commit 674d7ff, which has the RTL
and testbench of the CI run. All five passed, and the full-size build took
about 22 minutes with eight compiler jobs. The update-rate, burst, scrub and
random tests of `make test-full` were not run.

| Figure                                          | Measured                     | Limit          | Target and test                      |
|-------------------------------------------------|------------------------------|----------------|--------------------------------------|
| Lookup latency, accept to result, full size     | 63 cycles, fixed             | 128 cycles     | `make test-full TESTS=latency_full`  |
| Sustained rate at 70% offered load, full size   | 300.02 Mpps (0.71 per cycle), none dropped | 297.6 Mpps | `make test-full TESTS=rate_line_full` |
| Initialization after reset, full size           | 4,098 cycles                 | 16,384 cycles  | `make test-full TESTS=reset_only_full` |

## Known issues

- The 850-cycle update limit is missed when a run of equal priorities fills
  every position of its profile (`equal_priority_fill`, 1,990 cycles worst).
  An insert then needs a chain of up to about 79 moves at about 19 cycles
  each. The load tests at 90% fill stay under the limit in the small build.
  The full-size update-rate tests (`update_rate_full_narrow`,
  `update_rate_full_wide`) and the one-priority burst
  (`burst_one_priority_full`) are in `make test-full` but have not been run,
  so no full-size update figure exists.
- A double-bit error in both copies of one pair binding at once cannot be
  rebuilt. Lookups stay flagged until a `BIND` of the empty pair or a reset.
- Placement waits for the rebuild of a damaged priority index entry, row
  bound or free bitmap word that is found before the command starts. An
  error that arises after the hold and before placement reads the word is
  not covered.
- Rows of one shadow bank share its read port during rebuild. At full size
  two rows per bank are rebuilt within 733 cycles, but three rows of one bank
  take 1,055 cycles and four take 1,401, over the 850-cycle limit
  (`make test TESTS=sr_rbd`). The four valid words of a row report errors
  lowest word first.
- An error event that finds the 8-entry pending-error table full, or a
  counter error that finds its 4-entry queue full, is neither counted nor
  logged until a later read finds the word again. A shadow report that finds
  the 4-entry shadow queue full is dropped for good when the shadow side has
  already written the word back or marked it, because the queue gives the
  shadow side no ready signal. A rule ID map single-bit error read while
  another write-back waits is reported but not written back, so a read more
  than 128 cycles later counts it again.
- `make synth` completes on the whole block but fails setup. The run on
  commit a028e83 took 58 minutes on a shared eight-core machine with a load
  average of about 45. Yosys took 48 minutes of it (ABC 11) in at most 4.0
  GB, and the timing runs took at most 10.0 GB. Every module is kept and
  mapped once on its own, because ABC's choice pass grows far faster than
  the logic. Flattened, the occupancy bitmaps alone took 9.4 minutes in ABC,
  and an earlier run of the whole block was stopped after 3.0 hours in the
  mapping of the shadow unit. A further OpenSTA run of the same netlist, row
  models and constraints found 119,581 failing endpoints, all in the shadow
  unit except 167 in the rebuild engine. Most of them, and the worst slack
  of −75.2 ns, come from nets without a buffer tree. The priority index
  write data reaches the 4,096 entry modules on nets of fanout 4,096, the
  maintenance unit's index fix write has the same fanout (−27.9 ns), and
  nets of fanout 66 to 113 into kept submodules fail in the record banks
  (−4.7 ns) and the rule ID map (−2.1 ns). ABC buffers only inside one
  module and sees a submodule pin as one load, and the netlist is timed
  before placement, which would add that buffering, so the margin of these
  paths after buffering is not known. The other failures are logic depth
  that needs pipelining in the RTL. The path from a loaded index row through
  the maintenance unit into the event queue is 163 cells long (−1.45 ns),
  and the path from the occupancy bitmaps through the update engine's decode
  and move logic back into the occupancy words fails by 1.15 ns, and through
  the shadow port into the rebuild engine by 0.25 ns. The flow times one row
  on its own and the block with an extracted timing model of the row in
  place of the 16 rows, because timing the whole netlist at two corners
  needs about 30 GB.
- `make pnr`, coverage and formal proofs of the block's properties have not
  been built or run. The only SymbiYosys runs are the mutant equivalence
  proofs.
- `rtl/sr/dw_sr_rbd.v` holds about 620 lines of logic, over the 600-line
  guide. `rtl/ue/dw_ue_exec.v` holds about 340 lines of logic but 1,254 lines
  in all, most of them ports and connections, because its sequencer was not
  split further.
- Open questions on the datasheet are kept in `dv/tests/FAILURES.md`.

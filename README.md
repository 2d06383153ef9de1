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
make lint test elab mutants
```

`.ci/run` installs what is missing and runs it with one job per core, at most
eight. Other targets:

| Target           | What it does                                                        |
|------------------|---------------------------------------------------------------------|
| `make lint`      | Verilator `-Wall` and slang on the full, small, proof and macro-mapped builds |
| `make test`      | Unit tests and the small and proof top-level tests                   |
| `make test-full` | Top-level tests at full size (about 6 GB and 40 CPU-minutes to build) |
| `make elab`      | Yosys elaboration checks (latches, loops, undriven and multiply driven nets) |
| `make mutants`   | The RTL mutants of `dv/mutants/mutants.tsv` against their unit tests |
| `make synth-row` | One full-size array row and its encoder through ORFS synthesis on ASAP7 |
| `make synth`     | The full-size block through ORFS synthesis on ASAP7, timed with a model of the row |

`make test` leaves the full-size top-level tests out for time and prints them
as skipped. Tests listed in `dv/tests/known_issues.txt` still run, and their
failures are reported without failing the run.

One run of `.ci/run` from a fresh clone, with an empty home folder, on an
eight-core machine (eight jobs) took 46 minutes. Lint passed, the tests gave
83 passes, the 13 listed known issues and one failure, and the mutants gave
27 killed, 6 proved equivalent and 1 waived. The failure (`acl_model`, whose
own test still expected the old FEATURES value) and two elaboration warnings
(registers without a reset value in the shadow maintenance logic, loop
variables in reset blocks) were fixed after that run. `make elab`, the small
and proof lint and the tests of the changed units were run again on the fixed
tree and passed; the whole of `.ci/run` was not run again.

## Measured results

The figures below were printed by the tests and flows named in the last
column. The small-build figures come from one `make test` run on this tree
before the last RTL fixes, which changed only the reset values and loop
variables named above. The row figures come from `make synth-row` on the
array as it is now, before the scrubber and counters were added to the top.

| Figure                                          | Measured                     | Limit          | Target and test                      |
|-------------------------------------------------|------------------------------|----------------|--------------------------------------|
| Lookup latency, accept to result, small build   | 63 cycles, fixed             | 128 cycles     | `make test TESTS=latency`            |
| Sustained rate at 70% offered load, small build | 300.00 Mpps (0.71 per cycle), none dropped | 297.6 Mpps | `make test TESTS=rate_line` |
| Initialization after reset, small build         | 4,098 cycles                 | 16,384 cycles  | `make test TESTS=reset_only`         |
| Update completion at 1 M updates/s, 90% full, narrow, small build | 1,169 cycles worst, 117 mean (4 over the limit) | 850 cycles | `make test TESTS=update_rate_small` (fails) |
| The same on wide profiles, small build          | 1,031 cycles worst, 126 mean (4 over the limit) | 850 cycles | `make test TESTS=update_rate_wide` (fails) |
| Update completion, equal-priority fill, small build | 2,172 cycles worst       | 850 cycles     | `make test TESTS=equal_priority_fill` (fails) |
| First flagged lookup to flag clear, worst of the error tests, small build | 242 cycles (two rows at once) | 850 cycles | `make test TESTS=ded_two_rows` |
| Rebuild with two rows per shadow bank and two stages of one row open, full-size unit | 736 cycles worst | 850 cycles | `make test TESTS=sr_rbd` |
| Scrub pass of every table, small build, 70% lookups and updates | 4,240 cycles | 425,000 cycles | `make test TESTS=full_scrub_pass` |
| Scrub pass of the array and action table, full-size unit, one slot in eight empty | 32,894 cycles | 425,000 cycles | `make test TESTS=sr` |
| One full-size row and encoder, ASAP7, after synthesis | +709.8 ps setup (slow corner), +30.8 ps hold (fast corner) at 2,353 ps, 421,622 cells, 288 macros, 77,586 µm² | 0 ps | `make synth-row` |
| RTL mutants                                     | 27 killed, 6 proved equivalent, 1 waived, 0 survived | at most 2 waived | `make mutants` |

No full-size top-level figure is given for this tree. The first `make
test-full` run on it stopped when its build ran out of memory beside other
builds, and a second run had not finished its build when this README was
written. On the previous release tree the full-size build gave a latency of
63 cycles, 300.02 Mpps at 70% offered load and initialization in 4,098
cycles.

## Known issues

- The update limit of 850 cycles is missed. A move still costs about 21
  cycles against the planned 18, and restoration runs two moves after each
  command and in idle time, a share that was set without measurement. The
  full-size update-rate tests (`update_rate_full_narrow`,
  `update_rate_full_wide`) and the one-priority burst
  (`burst_one_priority_full`) are in `make test-full` but have not been run.
- The update engine has no read-verified column writes, so it never tells the
  rebuild engine that a lost shadow record was rewritten. A row whose rebuild
  waits on a lost record stays marked for repair, and every lookup of its
  profiles returns the fail-safe action, until reset (`lost_record_rewrite`).
- `ded_move_chain` and `ded_restoration` see lookups that read an array word
  with a double-bit error during moves through its row come back without the
  error flag. Whether a column write repaired the word first or an unflagged
  result is returned has not been analysed, so this is listed as possible
  data corruption.
- Double-bit errors injected into a shadow record or a priority index entry
  are neither counted nor logged (`err_inject_shadow`, `err_inject_prio`), and
  a single-bit error in a rule ID map entry is logged with an unexpected
  syndrome and address (`err_inject_ridmap`). `second_rebuild_flag` and
  `restore_lost` fail for causes not yet analysed.
- The update engine's own binding table has no check bits. No injection
  address reaches the binding copy at the array entry, so its repair by a
  resent bind token is untested (`lost_binding_repair`).
- The engine does not read the double-bit marks of the priority index, row
  bounds and free bitmaps, so placement can use a wrong value until their
  rebuild, a few hundred cycles later.
- With more than two rows of one shadow bank under rebuild at once, each
  further row adds about 350 cycles at full size and passes the 850-cycle
  limit. Array error events are arbitrated lowest stage first, so a row with
  two double-bit errors read by every lookup reports the higher stage only
  after the lower one is rebuilt.
- An array injection at full lookup load can land with a lookup or an update
  token in the next slot, because the slot scheduler cannot make two empty
  slots in a row (datasheet section 11.4).
- An error event that finds the 8-entry pending-error table full, or a
  counter error that finds its 4-entry queue full, is neither counted nor
  logged until a later read finds the word again. A shadow record read logs
  one damaged word per record.
- The random section of the update engine's unit test (`ue`) reaches its
  cycle watchdog. It has not been found whether restoration moves rules back
  and forth without end or the testbench is too slow.
- `make synth` has not completed on the whole block, so the block's cell
  count and timing are not known. It times one row on its own and the block
  with an extracted timing model of the row in place of the 16 rows, because
  timing the whole netlist at two corners needs about 30 GB. The priority
  index keeps every entry in flops with its own decoder.
- `make pnr`, coverage and formal proofs of the block's properties have not
  been built or run. The only SymbiYosys runs are the mutant equivalence
  proofs.
- `rtl/ct/dw_ct.v`, `rtl/sr/dw_sr_rbd.v`, `rtl/sh/dw_sh_mnt.v` and
  `rtl/ue/dw_ue_exec.v` are 630 to 730 lines, over the 600-line guide.
- The small top-level testbench takes about half an hour to compile, most of
  it in one C++ file, which sets the CI time.
- Open questions on the datasheet are kept in `dv/tests/FAILURES.md`.

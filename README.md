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
 +---------+   +---------+   +---------+   | stages, valid    |   +------------+   +-----------+   +--------+
      ^             ^           ^   ^      | matrix           |                        ^              |
      |             |           |   |      +------------------+                        |   credit     |
      |             |           |   +--------------------------------------------------+--------------+
      |             |      tokens (slot stream)
      |             |           |
 +---------------------------+  |   +-------------------+
 |        registers          |  +---|   update engine   |<--> commands / completions
 |  (AXI4-Lite, 32 b)        |      |   and rule shadow |     (256 b, AXI4-S)
 +---------------------------+      +-------------------+
```

## Features

- 16 rows of 256 slots in 8 pairs. Each pair is bound to one of 16 profiles
  and is narrow (192-bit IPv4 5-tuple or L2 key) or wide (384-bit IPv6 5-tuple
  key) by its profile's key type.
- Optional VLAN, DSCP, TCP flags and ingress port fields per profile.
- 32 port-range checkers whose hit bits are part of the key.
- Rules ordered by priority, ties by insertion order, placed by the update
  engine in the middle of the gap between their neighbours, with rules moved
  one position each when the gap has no free slot.
- Updates enter the lookup pipeline as tokens in slot order, so every lookup
  sees the table before or after each update.
- SECDED on the array words, valid matrix, action table, rule shadow, rule ID
  map, priority index, free bitmaps, configuration registers, the pair binding
  copy at the array entry and the action staging register.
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

`.ci/run` installs what is missing and runs it with two jobs. Other targets:

| Target           | What it does                                                        |
|------------------|---------------------------------------------------------------------|
| `make lint`      | Verilator `-Wall` and slang on the full, small, proof and macro-mapped builds |
| `make test`      | Unit tests and the small and proof top-level tests                   |
| `make test-full` | Top-level tests at full size (about 6 GB and 40 CPU-minutes to build) |
| `make elab`      | Yosys elaboration checks (latches, loops, undriven and multiply driven nets) |
| `make mutants`   | The RTL mutants of `dv/mutants/mutants.tsv` against their unit tests |
| `make synth-row` | One full-size array row and its encoder through ORFS synthesis on ASAP7 |

`make test` leaves the full-size top-level tests out because their build alone
would take most of the CI time on a two-core machine. It prints them as
skipped.

One run of `.ci/run` from a fresh clone, with an empty home folder and two
jobs, passed in 64 minutes: lint 7, test 42, elab 1 and mutants 15. The test
run reported 53 passes, the 4 listed known issues and 6 skipped full-size
tests.

## Measured results

The figures below were printed by the tests and flows named in the last
column, on the tree of this commit unless the note says otherwise.

| Figure                                          | Measured                     | Limit          | Target and test                      |
|-------------------------------------------------|------------------------------|----------------|--------------------------------------|
| Lookup latency, accept to result, small build   | 63 cycles, fixed             | 128 cycles     | `make test TESTS=latency`            |
| Lookup latency, full build                      | 63 cycles, fixed             | 128 cycles     | `make test-full TESTS=latency_full`  |
| Sustained rate at 70% offered load, full build  | 300.02 Mpps (0.71 per cycle), none dropped | 297.6 Mpps | `make test-full TESTS=rate_line_full` |
| Initialization after reset, full build          | 4,098 cycles                 | 16,384 cycles  | `make test-full TESTS=reset_only_full` |
| Update completion at 1 M updates/s, 90% full, small build | 2,508 cycles worst (42 of 1,500 over) | 850 cycles | `make test TESTS=update_rate_small` (fails) |
| Update completion, equal-priority fill, small build | 3,411 cycles worst       | 850 cycles     | `make test TESTS=equal_priority_fill` (fails) |
| Cost of one rule move                           | 21 cycles, plus about 52 per command | none     | `make test TESTS=ue`                 |
| One full-size row and encoder, ASAP7 slow corner, after synthesis | +748 ps setup slack at 2,353 ps, 452,058 cells, 288 macros, 86,036 µm² | 0 ps | `make synth-row` |
| RTL mutants                                     | 23 killed, 6 proved equivalent, 1 waived, 0 survived | at most 2 waived | `make mutants` |

The row figure is taken after synthesis with ideal clocks and no placement, so
wire delay is not in it. The update figures miss the limit because rule chains
are not yet kept short (known issues below).

## Known issues

- The scrubber and repair engine, the per-rule counters and injection into the
  array, rule shadow and rule ID map are not built (`FEATURES` reads 0x11,
  rule moves and the error log). An array double-bit error therefore stays
  flagged until reset, and the top-level tests `lost_record` and
  `lost_rid_map` fail because they cannot damage a shadow record.
- Vacancies are not kept in every 16-slot block, so a move chain can run to
  the far end of a profile. Updates then take up to 2,508 cycles at the
  required load and 3,411 cycles in an equal-priority fill, over the
  850-cycle limit (`update_rate_small` and `equal_priority_fill` fail).
- The update engine's own binding table has no check bits. A double-bit error
  in the binding copy at the array entry keeps every lookup fail-safe until
  the pair is emptied and bound again, because the engine does not resend the
  binding.
- Double-bit errors in the priority index, the row priority bounds and the
  free bitmaps are detected but nothing rebuilds them, and their single and
  double errors are neither counted nor logged. Shadow errors are not logged.
- An injection into an array word that the next slot writes loses its data
  flips, and the slot scheduler does not keep the slot after a bubble token
  empty. Neither can happen yet because nothing issues injection tokens.
- The priority index keeps every entry in flops with its own decoder, and the
  1R1W macro wrapper adds flops around every register file, so one row
  synthesizes to about 452,000 cells. Area has not been reduced.
- CI takes about an hour, twice its 30-minute aim. Most of it is the small
  top-level build, which a second worker waits for, and the unit builds.
- `make test` leaves the full-size top-level tests out for time. They passed
  under `make test-full` on this tree, where the build took 15 minutes with
  four compiler jobs.
- Coverage, formal proofs of the block's properties and place and route have
  not been run. The only SymbiYosys runs are the mutant equivalence proofs.
- `rtl/ue/dw_ue_exec.v` is about 1,160 lines and should be split, and the two
  ASAP7 RAM wrappers repeat their tiling code.
- Open questions on the datasheet are kept in `dv/tests/FAILURES.md`.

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
  engine in the middle of the gap between their neighbours.
- Updates enter the lookup pipeline as tokens in slot order, so every lookup
  sees the table before or after each update.
- SECDED on the array words, valid matrix, action table, rule shadow, rule ID
  map, priority index, free bitmaps and configuration registers.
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
make lint test elab
```

`.ci/run` installs what is missing and runs it.

## Measured results

The figures below were printed by the top-level tests at the small build
(`make test TESTS=latency`, `TESTS=rate_line`, `TESTS=reset_only`) on a tree
taken before the update engine was connected, so those runs also failed on
command completions. They are not yet repeated on the current tree.

| Figure                                   | Measured     | Limit          | Test          |
|------------------------------------------|--------------|----------------|---------------|
| Lookup latency, accept to result         | 63 cycles    | 128 cycles     | `latency`     |
| Results per cycle at 70% offered load    | 0.71         | 0.70           | `rate_line`   |
| Initialization, small build              | 130 cycles   | 16,384 cycles  | `reset_only`  |

Every unit test under `dv/unit` (21 builds) passed in one run of
`scripts/run_tests.py --unit-only`. `make lint`, `make elab` and the
top-level test list have not completed a run on the current tree.

## Known issues

- The scrubber and repair engine, the counters, rule moves and injection
  into the lookup tables are not built (`FEATURES` reads 0x10). An insert
  that needs moves answers MOVE_NEEDED, and array double-bit errors stay
  flagged until reset.
- The top-level tests have not passed on the integrated design. Their last
  complete run predates the update engine's connection.
- Pair bindings and the shared action staging register carry no ECC.
- Inserts into a long run of equal priorities need moves, so the update
  limit is not met for them.
- A full-size Verilator build of the top needs about 9 GB and over 20
  minutes, so `.ci/run` does not yet finish within its time aim.
- The full-size row synthesis (`make synth-row`) has not produced a timing
  figure.
- Formal proofs, coverage and place and route have not been run.

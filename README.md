# Ionia-EMB

Ionia-EMB is an embedding gather and pooling engine for recommendation
inference, written in SystemVerilog. It serves 64 live bfloat16 tables of 64 to
256 dimensions, pools bags of up to 4,096 rows in sum, weighted-sum or max mode
with Kahan-compensated binary32 arithmetic in a fixed order, and keeps 128 row
reads in flight on one 256-bit AXI4 manager port. Its results do not depend on
the order in which memory returns data. The host can swap table versions and
reconfigure rings while jobs run.

This repository holds build S, which reads bfloat16 tables.

```
             AXI4-Lite
                 |
        +--------v---------+      +------------------------+
        | control and rings|<---->| table directory and    |
        | registers, rings,|      | version manager        |
        | admission        |      +------------------------+
        +--------+---------+                 ^ version holds
                 | jobs                      |
        +--------v---------+   rows   +------+-----------+  beats  +-------------+  banks  +--------------+
        | index streamer   +--------->| read tracker and +-------->| accumulator +-------->| merge and    |
        | offsets, indices,|          | reorder buffer   |         | array       |         | output       |
        | weights, bounds  |          | 128 tags, 16 KB  |         | 16 lanes    |         | TwoSum tree  |
        +--------+---------+          +--------+---------+         +-------------+         +------+-------+
                 | metadata                    | row reads                                        | writes
        +--------v-----------------------------v--------------------------------------------------v-------+
        |                         memory port: one AXI4 manager, 256-bit data                               |
        +----------------------------------------------------------------------------------------------------+
```

## Features

- Eight descriptor rings with doorbells, weighted round-robin admission and
  per-ring pause, drain, abort, rebase, resize and reweight.
- Sum, weighted-sum and max pooling, binary32 or bfloat16 output rounded to
  nearest even.
- Row `i` of a bag goes to partial `i mod 8`, each partial runs Kahan's update
  in binary32, and the partials merge through a fixed three-level TwoSum tree,
  so a result is bit-exact and independent of memory return order.
- 128 row reads in flight on 16 AXI IDs, with every beat's buffer space
  reserved at issue, and in-order release at one beat per cycle.
- Versioned table descriptors: staged writes, atomic commit of a table mask,
  per-version hold tracking and retire events.
- Errors are contained to a bag, a job or a ring. A bad index or a failed row
  read poisons one bag, and no AXI error stops the engine.

The block's behaviour at its ports is specified in
[doc/interface.rst](doc/interface.rst). [doc/guide.rst](doc/guide.rst) is the
user guide, [doc/design_review.rst](doc/design_review.rst) lists the review
findings and the tests that cover them, and [doc/models.rst](doc/models.rst)
describes the Murphi models of the versioning and read-tracking protocols. The
C register header is [sw/ion_regs.h](sw/ion_regs.h).

## Building and testing

The test command is:

```
make ci
```

It runs `lint` (Verilator `-Wall` and slang on build S), `test` (every unit
and top-level test, directed and random on fixed seeds, with assertions on)
and `elab` (the synthesis front end's check for latches, combinational loops
and undriven or multiply driven nets). `.ci/run` installs what a fresh
machine lacks and calls it. Other targets:

| Target | What it does |
| --- | --- |
| `make model` | runs the Murphi models with rumur (outside CI) |
| `make synth` | synthesizes build S at full size for ASAP7 at 575 MHz (outside CI) |
| `make mutants` | runs the mutant table against the unit tests (outside CI) |

The simulator, synthesis and equivalence tools are named only in
[tools/](tools/README.rst), which says which tool runs each step.

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | the RTL, with `ion_s.f` listing build S |
| `rtl/lib/` | shared leaves: binary32 adder, bf16 multiplier, FIFO, RAM wrapper |
| `dv/unit/` | unit testbenches |
| `dv/top/` | the class-based top-level testbench |
| `dv/model/` | the transaction-level reference model and its binary32 steps in C |
| `dv/py/` | the NumPy replay and the error-bound check |
| `model/` | Murphi models |
| `syn/` | constraints and synthesis reports |
| `sw/` | the register header |
| `tools/` | everything that names the team's EDA tools |

## Measured results

Each figure below was measured by the make target named with it, on an
8-core machine.

| Figure | Result | Target | Measured by |
| --- | --- | --- | --- |
| Unit and top-level tests, directed and random, assertions on | all pass | all pass | `make test` |
| Row data share of read-channel cycles, 128 dimensions, bags of 20 to 200 rows and one-bag 20-row jobs, latency 150 to 300 cycles | 96.1% | at least 85% | `make test` (`top-util`) |
| The same load with a commit every 2,000 cycles | 97.1%, 16 commits posted and 16 applied | within two points of the run without commits | `make test` (`top-util`) |
| Worst binary32 error of the design's results over every top-level dump, bags of 1 to 4,096 rows, many built to cancel | 0.40 of the bound, over 471 checked bags | within 2^-22 of the sum of \|w*x\| | `make test` (`py-bound-top`) |
| Bit-exact agreement of the design with the reference model and with the independent NumPy replay | every element | every element | `make test` (top-level tests, `py-replay-*`) |
| Binary32 adder and bf16 multiplier against Berkeley SoftFloat | 404,794 vectors, no mismatch | no mismatch | `make test` (`fp32_add`) |
| Merge cycles per beat of a bag of n rows, steady state, n = 1 to 8 | 1.00, 2.00, 3.00, 4.00, 4.96, 6.00, 7.00, 8.00 | min(n, 8) | `make test` (`test-accmerge`) |
| Synthesis of build S at full size, ASAP7 slow corner, 1,739 ps with 100 ps setup uncertainty | met with 38 ps to spare by the synthesis tool's layout estimate | met | `make synth` |
| Cells, flops and register-file tiles | 434,774 cells, 103,595 flops, 62 tiles | | `make synth` |
| Mutants killed by the unit tests | 30 of 30, none waived | all but at most two | `make mutants` |
| Murphi models, states explored | versions 7,999,656, read tracker 3,183,232, no error or deadlock | no error | `make model` |

The synthesis figure is an estimate before placement. With ideal clocks and
no repair, the same run shows paths inside the binary32 adders of the
accumulator and merge lanes up to about 300 ps short, which the estimate
counts as closed by buffering. Place and route has not been run.

## Known issues

- Place and route (`make pnr`), equivalence of the routed netlist, gate-level
  simulation, line and branch coverage, and formal proofs have not been run.
- Build Q (row-wise 8-bit tables) is not built. Its rule for rows split at a
  4 KB page (release only when both reads have returned) is in the design
  review table but not in the RTL.
- The merge unit's result buffer of 16 entries of 512 bits is mapped to 8
  register-file tiles of 128 entries, of which 16 entries are used.
- The merge unit supports used-partial masks with gaps, but the accumulator
  never produces one for a merged bag, so that path is not exercised.
- Two host rules are not checked by the engine: the producer index must not
  lead the completion records read by more than the ring size, and a commit
  must not reuse the generation of a version whose retire event is unpopped.

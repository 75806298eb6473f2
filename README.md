# Ionia-EMB

Ionia-EMB is an embedding gather and pooling engine for recommendation
inference, written in SystemVerilog. It serves 64 live bfloat16 tables of 64 to
256 dimensions, pools bags of up to 4,096 rows in sum, weighted-sum or max mode
with Kahan-compensated binary32 arithmetic in a fixed order, and keeps 128 row
reads in flight on one 256-bit AXI4 manager port. Its results do not depend on
the order in which memory returns data. The host can swap table versions and
reconfigure rings while jobs run.

Two builds ship from the same sources. Build S reads bfloat16 tables. Build Q
also reads row-wise 8-bit (Q8) tables with a binary32 scale and bias per row,
and a bfloat16 table behaves in build Q exactly as in build S, bit for bit.
The build is a value of the configuration struct (`IonCfgS` or `IonCfgQ` in
`ion_pkg`), and the Q logic is generated only where it enables it.
Release 1.0 of the block was build S alone. Release 2.0 adds build Q. Both
builds and the PQ retrieval engine pass `make synth` and `make pnr` on the
current sources.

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
- Build Q: Q8 tables of 64 to 256 dimensions, mixed freely with bfloat16
  tables, with the format staged and committed like the rest of a descriptor.
  Each element is dequantized as `scale * q + bias` in binary32, and in
  weighted-sum mode the product with the weight is carried as an exact pair
  whose remainder enters the Kahan compensation, so the error bound of build S
  holds unchanged. A Q8 row is released only when all its beats have arrived,
  and the accumulator takes one group of 16 values per cycle for both formats.

The block's behaviour at its ports is specified in
[doc/interface.rst](doc/interface.rst). [doc/guide.rst](doc/guide.rst) is the
user guide, [doc/design_review.rst](doc/design_review.rst) lists the review
findings and the tests that cover them, [doc/testplan.rst](doc/testplan.rst)
maps each feature to its tests and cover points,
[doc/formal.rst](doc/formal.rst) describes the formal proofs, and
[doc/models.rst](doc/models.rst) describes the Murphi models of the versioning
and read-tracking protocols. The C register header is
[sw/ion_regs.h](sw/ion_regs.h).

## Building and testing

The test command is:

```
make ci
```

It runs, in this order:

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on build S, on build Q and on the PQ retrieval engine |
| `make test` | every unit and top-level test of both blocks, directed and random on fixed seeds, with assertions on, every top-level test from a random start state of the design, then the NumPy replays and the error-bound check of every top-level dump |
| `make elab` | the synthesis front end's check for latches, combinational loops and undriven or multiply driven nets, on both builds and on the PQ retrieval engine |
| `make formal` | SymbiYosys proofs of the FIFO, read tracker (build S and build Q), version manager, fetch, admission and memory port at reduced sizes, and of the PQ engine's sorted list, top-k unit and reader data buffer |
| `make coverage` | every test of the gather engine in `make test` again in Verilator builds that count line, branch and cover-point coverage, against the test plan's targets, for each build on its own data |
| `make mutants` | the gather engine's three mutant tables (deliberate one-line bugs, applied to copies) against the unit tests, the third over the build Q logic, then the PQ retrieval engine's table |

Tests run on the build that they name. Every unit test without a `-q`
suffix runs on build S, and `test-ctrl-q`, `test-vermgr-q`, `test-stream-q`,
`test-rob-q`, `test-accum-q` and `test-accmerge-q` run the same testbenches on
build Q, with their Q8 cases added. `test-dequant` and `test-fp32-bf16-mul`
test units that only build Q has. At the top level:

| Build | Tests |
| --- | --- |
| S | every `top-*` test without a `-q` suffix, among them `top-format-regs` (build S refuses Q8 staging), `top-bq3` and `top-rebase-cpl` |
| Q, bfloat16 tables | `top-smoke-q`, `top-random-1-q`, `top-corners-q`, `top-errors-q`, `top-commit-between-bags-q`, `top-format-regs-q`, `top-bq3-q`, `top-rebase-cpl-q`, `top-util-q`, `top-traffic-util-q`, `top-event-head-q` |
| Q, Q8 and mixed tables | `top-q8-dims-q`, `top-q8-mixed-q`, `top-q8-format-commit-q`, `top-q8-split-q`, `top-q8-errors-q`, `top-q8-abort-q`, `top-q8-directed-q`, `top-q8-cancel-q`, `top-q8-rate-q`, `top-random-q8-q`, `top-order-q8-q`, `top-errors-q8-q`, `top-abort-q8-q`, `top-commits-q8-q`, `top-reset-outstanding-q8-q`, `top-traffic-q8-q`, `top-short-reset-q8-q` |

The bfloat16 tests on build Q use the same seeds and stimulus as their build S
twins and check the same bits against the same model. Each top-level test's
dump is replayed by `py-replay-<run>` and checked by `py-bound-top`.

`.ci/run` installs what a fresh machine lacks and calls `make ci`. From a
clean checkout with an empty HOME it took 36 minutes on 8 cores. These run
outside CI:

| Target | What it does |
| --- | --- |
| `make model` | runs the Murphi models with rumur |
| `make synth` | synthesizes build S, build Q and the PQ retrieval engine (`ion_pq_top`) in turn, each at full size for ASAP7 at 575 MHz, times each by the synthesis tool's layout estimate and checks its storage plan; it goes on past a failed build and fails at the end if any failed, and `BUILD_CFG=s`, `q` or `pq` takes one build alone |
| `make pnr` | takes build S, build Q and the PQ retrieval engine in turn, as `make synth` does, and fails at the end if any failed; for each it synthesizes the whole block with its units kept apart, places and routes it and each of its units alone at full size, checks the sign-off reports, proves the block's routed netlist equal to the netlist that was laid out, each unit's routed netlist equal to its RTL and each unit of the block's netlist equal to its RTL, and runs one top-level test (`smoke` in build S and in the PQ retrieval engine, `q8_mixed` with bf16 and Q8 jobs in build Q) and a reset from unknown state on the block's synthesized netlist; build Q lays out alone `ion_dequant` and the units that its configuration changes (`ion_accum`, `ion_rob`, `ion_stream`, `ion_ctrl`, `ion_vermgr`), each with the configuration of build Q, and leaves `ion_merge` and `ion_memport`, which read no field that differs between the builds, to build S; `BUILD_CFG=s`, `q` or `pq` takes one build alone |

The random traffic test runs longer with
`make top-traffic-1 TRAFFIC_ARGS="+traffic_cycles=600000 +max_cycles=3000000"`.

The simulator, synthesis, place-and-route and equivalence tools are named only
in [tools/](tools/README.rst), which says which tool runs each step.

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | the RTL, with `ion_s.f` listing build S, `ion_q.f` listing build Q, whose top `ion_top_q` sets the configuration, and `ion_pq.f` listing the PQ retrieval engine |
| `rtl/lib/` | shared leaves: binary32 adder, bf16 and binary32 by bf16 multipliers, the package of their operand functions, FIFO, RAM wrapper |
| `dv/unit/` | unit testbenches |
| `dv/pq/` | the PQ retrieval engine's top-level testbench, reference model and NumPy replay |
| `dv/top/` | the class-based top-level testbench and its cover points |
| `dv/model/` | the transaction-level reference model, its binary32 steps in C, and the register-file models |
| `dv/py/` | the NumPy replay and the error-bound check |
| `dv/formal/` | proof wrappers and their SymbiYosys tasks |
| `dv/cov/` | the coverage run, its report and its exclusions |
| `dv/gate/` | the gate-level reset test and the file lists of each build's netlist runs |
| `dv/mutants/` | the mutant tables and their runner |
| `model/` | Murphi models |
| `syn/` | constraints, layout settings and report checks |
| `sw/` | the register headers of both blocks |
| `tools/` | everything that names the team's EDA tools |

## PQ retrieval engine

The PQ retrieval engine is the gather engine's first companion block, and it
can be used on its own. For one query vector it finds the k best items of a
product-quantized catalog in memory and writes back their scores and
identifiers, best first. Its arithmetic is fixed bit for bit, so the results do
not depend on the order in which memory returns data. It has its own top
(`ion_pq_top`), file list (`rtl/ion_pq.f`), AXI4-Lite register port, AXI4
manager port and interrupt, and it shares only the leaves of `rtl/lib/` with
the gather engine. [doc/pq_interface.rst](doc/pq_interface.rst) is its
specification, [doc/pq_guide.rst](doc/pq_guide.rst) its user guide with a block
diagram, and [sw/ion_pq_regs.h](sw/ion_pq_regs.h) its register header.

| Unit | Files in `rtl/` | Unit tests |
| --- | --- | --- |
| control and ring | `ion_pq_ctrl.sv`, `ion_pq_ctrl_regs.sv` | none |
| reader | `ion_pq_reader.sv`, `ion_pq_reader_seg.sv`, `ion_pq_reader_issue.sv`, `ion_pq_reader_release.sv`, `ion_pq_reader_pkg.sv` | `test-pq-reader`, `test-pq-reader-seed2`, `test-pq-reader-random-start` |
| memory port | `ion_pq_memport.sv` | the reader's tests, whose bench also drives the write channels |
| LUT builder | `ion_pq_lut_build.sv`, `ion_pq_lut_lane.sv`, `ion_pq_lut_tree.sv` | `test-pq-lut`, `test-pq-lut-random-start`, `test-pq-lut-macros` |
| scanner | `ion_pq_scan.sv`, `ion_pq_scan_tree.sv` | the LUT builder's tests, which run both units together; `test-pq-lut-macros` maps the LUT banks to RAM macros |
| top-k | `ion_pq_topk.sv`, `ion_pq_topk_filter.sv`, `ion_pq_topk_list.sv`, `ion_pq_topk_cell.sv` | `test-pq-topk`, `test-pq-topk-random-start` |
| output | `ion_pq_out.sv`, `ion_pq_out_write.sv` | none |

The top is `ion_pq_top.sv` and the types are in `ion_pq_pkg.sv`. Its
top-level testbench is in `dv/pq/`: a reference model whose binary32 steps are
C over DPI (`dv/pq/model/`), a scoreboard that follows every job from its
descriptor fetch to its completion record, the gather engine's AXI memory
model extended for the block's IDs and write strobes, and a NumPy replay
(`dv/pq/pq_replay.py`) that recomputes every job of every test from its dump.
[doc/pq_testplan.rst](doc/pq_testplan.rst) lists the tests and what each
checks, and [doc/pq_design_review.rst](doc/pq_design_review.rst) the review
findings and their tests.

`make lint` checks `ion_pq_top` with both front ends as a third build, `make
elab` checks it with the synthesis front end, and `make test` runs the unit
tests above, the top-level tests (`pq-*`, each from a random start state) and
their replays (`py-pq-replay-*`). The mutant table `dv/mutants/mutants_pq.tsv`
holds 30 rows over the units, 15 of them in control logic, and `make mutants`
runs it with its own waivers (`dv/mutants/waivers_pq.tsv`): the rows of the
control and output units are caught by `pq-random` but p029, which is waived,
and the others by the unit tests. The draw put no row in the memory port. `make synth` and `make pnr` take
the block as their third build (`BUILD_CFG=pq` alone), and `make pnr` lays
it out whole and each of its seven units alone. `make coverage` does not take
it yet.

## Measured results

Each figure below was measured by the make target named with it, on an
8-core machine, on the current sources. The rows that name `make pnr` come
from the layout runs that the Layout section below describes.

| Figure | Result | Target | Measured by |
| --- | --- | --- | --- |
| Unit and top-level tests of both builds of the gather engine and of the PQ retrieval engine, directed and random, assertions on, with the replay and bound check of every dump | 211 passed, 0 failed (133 tests, 78 replays and checks) | all pass | `make test` |
| Row data share of read-channel cycles in build S, 128 dimensions, bags of 20 to 200 rows and one-bag 20-row jobs, latency 150 to 300 cycles, 72 jobs | 96.87% (134,631 row-data cycles of 138,980) | at least 85% | `make test` (`top-util`) |
| The same stimulus and memory seed in build S with a commit every 2,000 cycles | 96.51% (134,631 of 139,499), 0.36 points below the run without commits, 87 commits posted and 87 applied, 70 of them in the window | within two points of the run without commits | `make test` (`top-util`) |
| Row data share of rings 0 to 6 in build S, 63 jobs, while ring 7 runs a steady stream of small jobs and is left alone, then paused, drained, rebased and resized over and over, same stimulus and memory seed | 94.29% and 94.84% over beats 13,832 to 124,488 of 138,320, 0.55 points higher with the changes, 10 changes of ring 7 in the window, each of which found jobs on the ring | within two points | `make test` (`top-traffic-util`) |
| Row data share of read-channel cycles in build Q, bfloat16 tables, with the stimulus, seeds and load of `top-util` | 96.63% (134,631 row-data cycles of 139,331) | at least 85% | `make test` (`top-util-q`) |
| The same stimulus and memory seed in build Q with a commit every 2,000 cycles | 96.90% (134,631 of 138,933), 0.27 points above the run without commits, 87 commits posted and 87 applied, 70 of them in the window | within two points of the run without commits | `make test` (`top-util-q`) |
| Row data share of rings 0 to 6 in build Q beside ring 7's stream, left alone and then paused, drained, rebased and resized over and over, with the stimulus and seeds of `top-traffic-util` | 93.95% and 94.61% over beats 13,832 to 124,488 of 138,320, 0.66 points higher with the changes, 10 changes of ring 7 in the window, each of which found jobs on the ring | within two points | `make test` (`top-traffic-util-q`) |
| Commits, ring changes, SLVERR and DECERR on every read and write kind, and bad indices at random under traffic on eight rings | no mismatch, no read of a retired region, every read retired once, every row read placed in its job, bag and row with one version for each bag and job (12,874, 11,355 and 13,925 reads), every ring drained and every version retired, on seeds 73, 79 and 139 | pass | `make test` (`top-traffic-1`, `-2`, `-139`) |
| Worst binary32 error of the design's results over every top-level dump, bags of 1 to 4,096 rows, many built to cancel | 0.43 of the bound, over 2,191 checked bags | within 2^-22 of the sum of \|w*x\| | `make test` (`py-bound-top`) |
| Bit-exact agreement of the design with the reference model and with the independent NumPy replay | every element | every element | `make test` (top-level tests, `py-replay-*`) |
| Binary32 adder and bf16 multiplier against Berkeley SoftFloat | 404,794 vectors, no mismatch | no mismatch | `make test` (`fp32_add`) |
| Merge cycles per beat of a bag of n rows, steady state, n = 1 to 8 | 1.00, 2.00, 3.00, 4.00, 4.96, 6.00, 7.00, 8.00 | min(n, 8) | `make test` (`test-accmerge`) |
| Formal proofs at reduced sizes | 33 of 33 pass, 19 unbounded, the read tracker's data, return and progress proofs bounded at 13, 12 and 20 cycles, build Q's Q8 arrival, data and progress proofs bounded at 14, 14 and 17 cycles, the PQ reader's order, data, reservation and progress proofs bounded at 9, 7, 6 and 10 cycles from any idle state at full size, and four cover tasks | all pass | `make formal` |
| Line and branch coverage of `rtl/` in build S, on the data of the build S runs | 100.0% of lines, 99.4% of branches | 90%, 90% | `make coverage` |
| Line and branch coverage of `rtl/` in build Q, on the data of the build Q runs | 100.0% of lines, 99.5% of branches | 90%, 90% | `make coverage` |
| Cover points of both builds, the Q8 points of build Q included | 236 of 236 hit | every point | `make coverage` |
| Mutants of the gather engine killed | 50 of 51 killed, 30 of the first table, 11 of the second (h001, the streamer bug that skips the rows after an index past the row count, by `top-errors`'s read order check) and 9 of the build Q table, the others by the unit tests; q002 survives and is waived as equivalent (its extra write lands past the end of an array) | all but at most two | `make mutants` |
| PQ retrieval engine tests: unit tests of the reader with the memory port, the LUT builder with the scanner and the top-k unit, and 14 tests of the whole block, each from a random start state (smoke also from the simulator's own), bit-exact against the reference model and replayed in NumPy | every test and replay passes; the 14 tests of the whole block make 336,401 checks with 0 errors | all pass | `make test` (`test-pq-*`, `pq-*`, `py-pq-*`) |
| PQ retrieval engine: share of read-channel cycles that carry code beats during a job's scan, 65,536 items in 8 segments, k = 100, codes at random, latency 150 to 300 cycles with backpressure | 91.1% at M = 8, 93.0% at M = 16, 94.0% at M = 32 | at least 85% each | `make test` (`pq-rate`) |
| PQ retrieval engine: share of read-channel cycles that carry data beats over 32 back-to-back jobs of 4,096 items at D = 128 (query, codebook and codes counted) | 91.6% | none stated | `make test` (`pq-rate`) |
| Mutants of the PQ retrieval engine killed | 29 of 30 killed, the rows of the control and output units by `pq-random`, the others by the unit tests; p029 survives and is waived as equivalent (see the known issues) | all but at most two | `make mutants` (the PQ table's run) |
| Synthesis of build S at full size, ASAP7 slow corner, 1,739 ps with 100 ps setup uncertainty | met with 21.0 ps to spare by the synthesis tool's layout estimate, whose worst path runs from the memory port's write spill register to the AXI write data; with ideal clocks and no repair, no endpoint below zero, worst 6.1 ps on the streamer's read row count; the thinnest margin of the arithmetic 78.8 ps | met | `make synth` |
| Cells, flops, register-file tiles and area of build S after synthesis | 557,447 cells, 108,501 flops, 54 tiles of 128 × 64 and 12 of 32 × 46, 92,767 µm², storage as planned | storage as planned | `make synth` |
| Synthesis of build Q at full size, same corner and constraints | met with 58.0 ps to spare by the layout estimate, whose worst path runs from a binary32 by bf16 multiplier's product into an accumulator lane's operand register (45.7 ps); with ideal clocks and no repair, worst slack -60.2 ps over 4 endpoints, all in the streamer's read row count (see the known issues); 709,136 cells, 142,434 flops, the same 66 tiles as build S, 114,750 µm², storage as planned | met | `make synth` |
| Synthesis of the PQ retrieval engine at full size, same corner and constraints (`syn/ion_pq.sdc`) | met with 83.0 ps to spare by the layout estimate, whose worst path runs from an identifier rule read into the output unit's identifier sum; with ideal clocks and no repair, worst slack -29.8 ps over 5 endpoints (see the known issues); the top-k list cell's compare and select 28.3 ps | met | `make synth` |
| Cells, flops, macros and area of the PQ retrieval engine after synthesis | 410,944 cells, 84,847 flops, 32 macros of 256 × 32 (LUT) and 23 tiles of 128 × 64 (16 data buffer, 2 result buffer, 4 identifier rules, 1 release queue), 75,170 µm², of which the stores take 25,160 µm²; the output unit's window of 32 identifier reads is 2,048 flops | storage as planned | `make synth` |
| Share of cycles in which the accumulator takes a group, Q8 tables, bags of 20 to 200 rows, latency 150 to 300 cycles | 99.64% at 64, 99.75% at 80, 99.84% at 128 and 99.92% at 256 dimensions | one group per cycle, at least 85% | `make test` (`top-q8-rate-q`) |
| Worst binary32 error over the Q8 bags of every top-level dump, and over the Q8 bags of up to 4,096 rows built to cancel, weighted and unweighted | 0.37 of the bound over 466 Q8 bags; 0.20 of the bound over the cancelling stimulus | within 2^-22 of the sum of \|w*x\| | `make test` (`py-bound-top`, `py-bound-stim`) |
| Binary32 by bf16 multiplier and its remainder against SoftFloat and exact products | 164,480 vectors, no mismatch | no mismatch | `make test` (`test-fp32-bf16-mul`) |
| The build S block's synthesized netlist against the RTL, unit by unit | `ion_accum` 50 s, `ion_stream` 30 s, `ion_ctrl` 31 s, `ion_rob` 7 s, `ion_vermgr` 9 s, `ion_memport` 4 s, `ion_merge` (from its own synthesis run) 93 s, the top level with the units as black boxes under 1 s, each equivalent | equivalent | `make pnr` (`pnr-rtl-ion_top`) |
| The build Q block's synthesized netlist against the RTL, unit by unit | `ion_accum` 73 s, `ion_stream` 38 s, `ion_ctrl` 73 s, `ion_rob` 18 s, `ion_vermgr` 30 s, `ion_memport` 15 s, `ion_dequant` 94 s, `ion_merge` (from its own synthesis run) 228 s, the top level with the units as black boxes 1 s, each equivalent | equivalent | `make pnr` (`pnr-rtl-ion_top_q`) |
| The PQ retrieval engine's synthesized netlist against the RTL, unit by unit | `ion_pq_ctrl` 14 s, `ion_pq_reader` 34 s, `ion_pq_lut_build` 100 s, `ion_pq_scan` 44 s, `ion_pq_topk` 118 s, `ion_pq_out` 16 s, `ion_pq_memport` 11 s, the top level with the units as black boxes 1 s, each equivalent | equivalent | `make pnr` (`pnr-rtl-ion_pq_top`) |
| The build S block's synthesized netlist in the simulator | `smoke` (seed 1) passes (206 checks); from unknown state, reset leaves the 11 control outputs known and inactive (2,981 checks) | pass | `make pnr` (`pnr-gate-smoke`, `pnr-gate-reset`) |
| The build Q block's synthesized netlist in the simulator | `q8_mixed` (bf16 and Q8 jobs back to back on one ring and across rings, seed 131) passes (27,415 checks); from unknown state, reset leaves the 11 control outputs known and inactive (2,981 checks) | pass | `make pnr` (`pnr-gate-smoke`, `pnr-gate-reset`) |
| The PQ retrieval engine's synthesized netlist in the simulator | `smoke` (seed 1) passes (1,426 checks, 0 errors), with the block's own port structs mapped to the bench's; from unknown state, reset leaves the 11 control outputs known and inactive (3,236 checks) | pass | `make pnr` (`pnr-gate-smoke`, `pnr-gate-reset`) |
| Murphi models, states explored | versions 7,999,656, read tracker 3,183,232, read tracker with Q8 rows 2,925,024, no error or deadlock | no error | `make model` |

### Layout

`make pnr` lays out build S, build Q and the PQ retrieval engine in turn. Each
build's whole block is laid out at full size, and then each of its units
alone, from one config (`syn/config.mk`) and one SDC (`syn/ion_layout.sdc`).
The figures below come from one run of plain `make synth` and then plain
`make pnr` from a clean checkout of the current sources, on an 8-core machine
with the defaults `PNR_JOBS=2` and `PNR_CORES=4` (1,545 s for build S, 1,957 s for
build Q and 1,873 s for the PQ retrieval engine, 5,375 s in all, part of it
beside a CI run). Every step of the three builds passed. Every net of every
layout is routed, and the router reports no DRC violation in its report, its
log or the flow's metrics. Slack is taken after 50 ps of setup and 10 ps of
hold uncertainty, which the SDC holds back for clock jitter and on-chip
variation that the flow does not model. Layout repair also aims at 20 ps of
setup slack, because detailed routing took up to 13 ps from paths that repair
had left at zero. The repair after global routing times hold at the memory
macros with 40 ps more uncertainty than the SDC, because global-route
estimates read hold at the register-file tiles' pins up to 34 ps better than
the routed layout. The routed layout is timed with the SDC's figures alone.
The target is no negative setup or hold slack at either corner.

| Design | Build | Cells | Macros | Cell area | Utilization | WC setup | WC hold | BC setup | BC hold | Routed netlist equal to | Measured by |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| whole block | S | 620,452 | 67 | 97,672 µm² | 47.2% | 202.0 ps | 25.1 ps | 656.6 ps | 5.4 ps | the laid-out netlist (18 s) | `make pnr` (`pnr-ion_top`) |
| whole block | Q | 793,755 | 67 | 121,047 µm² | 47.4% | 169.3 ps | 25.7 ps | 651.7 ps | 10.0 ps | the laid-out netlist (25 s) | `make pnr` (`pnr-ion_top_q`) |
| whole block | PQ | 462,770 | 55 | 78,916 µm² | 46.9% | 111.8 ps | 38.3 ps | 637.7 ps | 11.4 ps | the laid-out netlist (30 s) | `make pnr` (`pnr-ion_pq_top`) |
| `ion_merge` | S | 288,121 | 12 | 37,313 µm² | 49.3% | 59.5 ps | 31.2 ps | 311.6 ps | 0.7 ps | the RTL (121 s) | `make pnr` (`pnr-ion_merge`) |
| `ion_accum` | S | 189,118 | 32 | 31,768 µm² | 47.9% | 100.5 ps | 21.2 ps | 577.3 ps | 9.3 ps | the RTL (62 s) | `make pnr` (`pnr-ion_accum`) |
| `ion_accum` | Q | 270,122 | 32 | 42,554 µm² | 48.1% | 47.2 ps | 17.8 ps | 574.9 ps | 8.6 ps | the RTL (74 s) | `make pnr` (`pnr-ion_accum`) |
| `ion_stream` | S | 86,593 | 0 | 11,464 µm² | 52.5% | 108.3 ps | 59.0 ps | 629.1 ps | 18.4 ps | the RTL (31 s) | `make pnr` (`pnr-ion_stream`) |
| `ion_stream` | Q | 85,064 | 0 | 11,387 µm² | 52.0% | 106.0 ps | 61.5 ps | 626.9 ps | 19.8 ps | the RTL (32 s) | `make pnr` (`pnr-ion_stream`) |
| `ion_ctrl` | S | 71,192 | 0 | 9,826 µm² | 54.0% | 23.6 ps | 65.2 ps | 617.8 ps | 24.2 ps | the RTL (46 s) | `make pnr` (`pnr-ion_ctrl`) |
| `ion_ctrl` | Q | 71,145 | 0 | 9,814 µm² | 53.8% | 31.2 ps | 64.7 ps | 619.0 ps | 23.9 ps | the RTL (47 s) | `make pnr` (`pnr-ion_ctrl`) |
| `ion_dequant` | Q | 94,251 | 0 | 12,584 µm² | 48.6% | 173.3 ps | 29.9 ps | 627.2 ps | 3.0 ps | the RTL (34 s) | `make pnr` (`pnr-ion_dequant`) |
| `ion_vermgr` | S | 24,881 | 3 | 4,115 µm² | 50.2% | 53.3 ps | 66.3 ps | 268.8 ps | 24.3 ps | the RTL (10 s) | `make pnr` (`pnr-ion_vermgr`) |
| `ion_vermgr` | Q | 25,477 | 3 | 4,223 µm² | 50.0% | 63.5 ps | 64.9 ps | 266.8 ps | 24.1 ps | the RTL (13 s) | `make pnr` (`pnr-ion_vermgr`) |
| `ion_rob` | S | 24,993 | 20 | 8,309 µm² | 50.8% | 88.9 ps | 66.2 ps | 293.3 ps | 22.6 ps | the RTL (5 s) | `make pnr` (`pnr-ion_rob`) |
| `ion_rob` | Q | 25,651 | 20 | 8,438 µm² | 50.4% | 85.7 ps | 65.0 ps | 304.2 ps | 22.7 ps | the RTL (4 s) | `make pnr` (`pnr-ion_rob`) |
| `ion_memport` | S | 10,571 | 0 | 1,137 µm² | 67.9% | 348.9 ps | 31.2 ps | 411.6 ps | 10.5 ps | the RTL (2 s) | `make pnr` (`pnr-ion_memport`) |
| `ion_pq_ctrl` | PQ | 17,175 | 0 | 2,259 µm² | 51.8% | 100.4 ps | 58.9 ps | 601.0 ps | 14.3 ps | the RTL (10 s) | `make pnr` (`pnr-ion_pq_ctrl`) |
| `ion_pq_reader` | PQ | 40,493 | 17 | 9,890 µm² | 50.9% | 38.4 ps | 16.6 ps | 273.9 ps | 13.1 ps | the RTL (13 s) | `make pnr` (`pnr-ion_pq_reader`) |
| `ion_pq_lut_build` | PQ | 118,912 | 0 | 14,916 µm² | 47.8% | 226.4 ps | 31.7 ps | 395.9 ps | 9.8 ps | the RTL (41 s) | `make pnr` (`pnr-ion_pq_lut_build`) |
| `ion_pq_scan` | PQ | 95,266 | 32 | 21,802 µm² | 51.6% | 56.3 ps | 31.1 ps | 605.3 ps | 8.1 ps | the RTL (38 s) | `make pnr` (`pnr-ion_pq_scan`) |
| `ion_pq_topk` | PQ | 202,971 | 0 | 28,266 µm² | 47.6% | 17.1 ps | 46.9 ps | 575.5 ps | 14.7 ps | the RTL (92 s) | `make pnr` (`pnr-ion_pq_topk`) |
| `ion_pq_out` | PQ | 26,552 | 6 | 5,062 µm² | 51.8% | 61.0 ps | 58.5 ps | 280.0 ps | 24.2 ps | the RTL (12 s) | `make pnr` (`pnr-ion_pq_out`) |
| `ion_pq_memport` | PQ | 9,067 | 0 | 985 µm² | 67.7% | 347.1 ps | 44.7 ps | 410.3 ps | 11.0 ps | the RTL (3 s) | `make pnr` (`pnr-ion_pq_memport`) |

Build Q lays out alone `ion_dequant` and the units that its configuration
changes, each synthesized and proved with the configuration of build Q
(`Cfg = ion_pkg::IonCfgQ`) rather than its default, which is that of build S.
`ion_merge` and `ion_memport` read no field that differs between the builds,
so their layouts are those of build S. The PQ retrieval engine lays out each
of its seven units, and its LUT's one-port RAMs (`fakeram7_256x32`) sit in the
layouts of the whole block and of `ion_pq_scan`. The whole block's routed
netlist is proved equal to the netlist that was laid out, gate to gate, and
that netlist, whose units synthesis keeps apart, is proved equal to the RTL
unit by unit, then the top level with the units as black boxes (the rows of
the measured results). `ion_merge` enters each gather block's netlist from its
own synthesis run, because its proof inside the block's own synthesis ended
undecided three times (after 1,991 s, 3,052 s and 3,098 s), so that unit is
built to the SDC's port budgets and is not optimized across its boundary. The
layouts use copies of the memory abstracts whose M4 rails and obstruction are
moved back from the pin column (`syn/regfile_lef.py`), because the platform's
abstracts leave no room for the router to reach the pins. The macros are
placeholders, so this changes no real layout.

## Known issues

- `make synth` meets the clock in build Q by the layout estimate with 58.0 ps
  to spare, but with ideal clocks and no repair 4 endpoints are below zero,
  four bits of the streamer's read row count behind its offsets slot (worst
  -60.2 ps). In build S the same count is the worst ideal-clock endpoint,
  with 6.1 ps to spare. The layouts meet both corners (`make pnr`, the Layout
  section). The synthesis tool spends the time that the RTL frees on area,
  and builds ripple chains and unbuffered wide fan-outs wherever its layout
  estimate leaves time, so its failing paths move between runs, also where
  their own unit did not change. The copies and the sums that must stay apart
  in the RTL for timing are kept with `keep` attributes, without which
  synthesis merges them again.
- The tile hold margin is 40 ps because routing read hold at the tiles of
  `ion_merge` up to 34 ps worse than the global-route estimate, over three
  layouts of that unit. A layout whose routing moves a tile path further fails
  sign-off on BC hold. The margin acts only in the repair after global
  routing, so a run that skips that repair (`SKIP_INCREMENTAL_REPAIR`) gets
  none. In the current run, `ion_merge` of build S laid out alone meets BC
  hold with 0.7 ps to spare.
- The memory macros are the platform's placeholders, whose one timing model
  is typical (0.7 V, 25 °C). The layout reads it at both corners, so the
  paths into and out of the register files and the LUT RAMs are timed with
  typical macro delays at WC and BC. The synthesis run reads the same model
  at the slow corner.
- In trial layouts of `ion_accum` and `ion_rob` of build Q, routing took up
  to 28 ps of WC setup slack from paths after global routing, more than the
  20 ps that repair keeps in hand, so a path that repair leaves at that
  margin can still fail setup.
- The gate-level smoke test runs on the block's synthesized netlist with no
  delays, not on a routed netlist. The equivalence proofs let unknown values of
  the reference match anything (`golden_x: dont_care`), because the reference
  reports an unknown constant.
- The read tracker's data, return and progress proofs are bounded (13, 12 and
  20 cycles). Its return rules are also proved by induction in a run of about
  four and a half minutes, outside CI
  (`make formal FORMAL_PROOFS=ion_rob-return_induction FORMAL_TIMEOUT=600`). The
  fetch progress bound is stated in turns, not cycles, and the memory port's
  completion proof allows 4 write bursts in flight where the port accepts 32.
  In build Q the release order of Q8 rows and the slot of each beat are proved
  by induction, but arrival, data and progress only to 14, 14 and 17 cycles.
- The PQ reader's data buffer is proved only to 6 to 10 cycles, at its full
  sizes, because its tags, slots and queue entries are package constants and
  cannot be reduced. No proof run fills the buffer. The PQ sorted list is
  proved at 4 and 8 cells with distinct keys, and the top-k unit with queues
  of 2 entries and the list cut out. Formal proofs, section Limits of the PQ
  proofs, lists what each proof leaves out.
- In the traffic test, a job whose outcome fits two versions and that issued no
  row read has no version to compare (16 of 24 such jobs on seed 73), and the
  read order check shows that each job read an allowed version no older than
  that of an earlier job, not the version active in its admission cycle. In
  the utilization figure, every ring 7 change in the window finds jobs on the
  ring, but no pause in the window holds back a descriptor that was posted and
  not yet fetched, rebases and resizes are counted without being required to
  find work, and one seed is run in each build. A retired region is flagged by
  the memory model, not overwritten.
- The read order check requires every row of a poisoned bag but its indices
  past the row count, and places each read in the job that issued it. It
  takes the bags that an aborted job wrote from the job's output writes, so it
  lets a job aborted at admission, which must read no row, read the first rows
  of its first bag. It does not compare the ID of a row read with its place in
  the issue order. The scoreboard's count of reads per row beat still counts
  the rows of a poisoned bag as optional, so only the read order check
  requires them.
- Coverage excludes a few function branches that end in `return`, which
  Verilator 5.052 never counts, two assertion bookkeeping branches, and the
  bf16 multiplier in build Q, which lists it but does not use it
  (`dv/cov/exclusions.txt` gives each). Four branches that `make coverage`
  reports missed in both builds are assertion bookkeeping in the admission
  stage and the memory port, taken only when the design breaks the order that
  those assertions check. In build S it also misses a branch of the read
  tracker's check-only state that only Q8 rows take. In build Q it also misses
  a `STAGE_DIM` write whose byte 1 strobe is low, which only the build S tests
  make.
- `make synth` meets the clock in the PQ retrieval engine by the layout
  estimate with 83.0 ps to spare, but with ideal clocks and no repair 5
  endpoints are below zero: the reader's free beat count behind its issue
  pointer (-29.8 ps), a top-k candidate queue's fill behind the end token
  queue (-26.6 ps, and -22.1 and -21.0 ps on two more bits) and the reader's
  next segment register behind its look-ahead pop (-7.9 ps). The paths of the
  earlier runs were fixed in the RTL: the top-k cell copies its select per 16
  register bits behind the one compare, the filter compares each key with the
  threshold as the key is registered (so the threshold lags the list by three
  cycles), the reader gives the data buffer's tiles their own read address
  register, and the LUT builder gives the -2qc multipliers their own centroid
  register. The top-k cell's path moved between -23.8 and +58.6 ps over the
  runs, as synthesis spends freed time on area.
- When a bfloat16 row is followed by a Q8 row whose dimension is a multiple
  of 32, the dequantizer can lose one group cycle at the boundary, because a
  bfloat16 row leaves its input queue no lead to hide the scale beat in
  (`test-dequant` allows and counts it).
- Two host rules are not checked by the engine: the producer index must not
  lead the completion records read by more than the ring size, and a commit
  must not reuse the generation of a version whose retire event is unpopped.
  The specification and the user guide tell software how to keep them, and the
  traffic test keeps them as a host would.
- The PQ retrieval engine's top-level bench runs the block with the gather
  engine's AXI structs, whose IDs and register addresses are wider, so the
  block's own default structs are not exercised by a test. Its memory model
  returns real data on a failed beat, and the interrupt is checked after each
  completion rather than in every cycle.
- The PQ mutant table's p029 (the control unit's abort limit left out of its
  asynchronous reset) survives `pq-random` and is waived as equivalent, with
  its reason in `dv/mutants/waivers_pq.tsv`. No formal or eqy proof backs the
  waiver.
- `make coverage` measures the gather engine only. The PQ retrieval engine's
  line and branch coverage is not measured, and its test plan's cover points
  are not counted.

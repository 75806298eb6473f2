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
Release 1.0 of the block was build S alone.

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
| `make lint` | Verilator `-Wall` and slang on build S and on build Q |
| `make test` | every unit and top-level test, directed and random on fixed seeds, with assertions on, then the NumPy replay and the error-bound check of every top-level dump |
| `make elab` | the synthesis front end's check for latches, combinational loops and undriven or multiply driven nets, on both builds |
| `make formal` | SymbiYosys proofs of the FIFO, read tracker (build S and build Q), version manager, fetch, admission and memory port at reduced sizes, and of the PQ engine's sorted list, top-k unit and reader data buffer |
| `make coverage` | every test of `make test` again in Verilator builds that count line, branch and cover-point coverage, against the test plan's targets, for each build on its own data |
| `make mutants` | the three mutant tables (deliberate one-line bugs, applied to copies) against the unit tests, the third over the build Q logic |

Tests run on the build that they name. Every unit test without a `-q`
suffix runs on build S, and `test-ctrl-q`, `test-vermgr-q`, `test-stream-q`,
`test-rob-q`, `test-accum-q` and `test-accmerge-q` run the same testbenches on
build Q, with their Q8 cases added. `test-dequant` and `test-fp32-bf16-mul`
test units that only build Q has. At the top level:

| Build | Tests |
| --- | --- |
| S | every `top-*` test without a `-q` suffix, among them `top-format-regs` (build S refuses Q8 staging) and `top-bq3` |
| Q, bfloat16 tables | `top-smoke-q`, `top-random-1-q`, `top-corners-q`, `top-errors-q`, `top-commit-between-bags-q`, `top-format-regs-q`, `top-bq3-q` |
| Q, Q8 and mixed tables | `top-q8-dims-q`, `top-q8-mixed-q`, `top-q8-format-commit-q`, `top-q8-split-q`, `top-q8-errors-q`, `top-q8-abort-q`, `top-q8-directed-q`, `top-q8-cancel-q`, `top-q8-rate-q`, `top-random-q8-q`, `top-order-q8-q`, `top-errors-q8-q`, `top-abort-q8-q`, `top-commits-q8-q`, `top-reset-outstanding-q8-q`, `top-traffic-q8-q` |

The bfloat16 tests on build Q use the same seeds and stimulus as their build S
twins and check the same bits against the same model. Each top-level test's
dump is replayed by `py-replay-<run>` and checked by `py-bound-top`.

`.ci/run` installs what a fresh machine lacks and calls `make ci`. These run
outside CI:

| Target | What it does |
| --- | --- |
| `make model` | runs the Murphi models with rumur |
| `make synth` | synthesizes one build at full size for ASAP7 at 575 MHz and checks the storage plan; `BUILD_CFG=s` (the default) or `BUILD_CFG=q` picks the build |
| `make pnr` | for the build that `BUILD_CFG` picks, synthesizes the whole block with its units kept apart, places and routes it and each of its units alone at full size, checks the sign-off reports, proves each routed netlist equal to its synthesized netlist and each unit of the block's netlist equal to its RTL, and runs one top-level test (`smoke` in build S, `q8_mixed` with bf16 and Q8 jobs in build Q) and a reset from unknown state on the block's synthesized netlist; build Q lays out alone `ion_dequant` and the units that its configuration changes (`ion_accum`, `ion_rob`, `ion_stream`, `ion_ctrl`, `ion_vermgr`), each with the configuration of build Q, and leaves `ion_merge` and `ion_memport`, which read no field that differs between the builds, to build S |

The random traffic test runs longer with
`make top-traffic-1 TRAFFIC_ARGS="+traffic_cycles=600000 +max_cycles=3000000"`.

The simulator, synthesis, place-and-route and equivalence tools are named only
in [tools/](tools/README.rst), which says which tool runs each step.

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | the RTL, with `ion_s.f` listing build S and `ion_q.f` listing build Q, whose top `ion_top_q` sets the configuration |
| `rtl/lib/` | shared leaves: binary32 adder, bf16 multiplier, FIFO, RAM wrapper |
| `dv/unit/` | unit testbenches |
| `dv/top/` | the class-based top-level testbench and its cover points |
| `dv/model/` | the transaction-level reference model, its binary32 steps in C, and the register-file models |
| `dv/py/` | the NumPy replay and the error-bound check |
| `dv/formal/` | proof wrappers and their SymbiYosys tasks |
| `dv/cov/` | the coverage run, its report and its exclusions |
| `dv/gate/` | the gate-level reset test |
| `dv/mutants/` | the mutant tables and their runner |
| `model/` | Murphi models |
| `syn/` | constraints, layout settings and report checks |
| `sw/` | the register header |
| `tools/` | everything that names the team's EDA tools |

## Measured results

Each figure below was measured by the make target named with it, on an
8-core machine, on the current sources.

| Figure | Result | Target | Measured by |
| --- | --- | --- | --- |
| Unit and top-level tests of both builds, directed and random, assertions on, with the replay and bound check of every dump | 155 passed, 0 failed | all pass | `make test` |
| Row data share of read-channel cycles, 128 dimensions, bags of 20 to 200 rows and one-bag 20-row jobs, latency 150 to 300 cycles, 72 jobs | 96.87% (134,631 row-data cycles of 138,980) | at least 85% | `make test` (`top-util`) |
| The same stimulus and memory seed with a commit every 2,000 cycles | 96.51% (134,631 of 139,499), 87 commits posted and 87 applied, 70 of them in the window | within two points of the run without commits | `make test` (`top-util`) |
| Row data share of rings 0 to 6, 63 jobs, while ring 7 runs a steady stream of small jobs and is left alone, then paused, drained, rebased and resized over and over, same stimulus and memory seed | 94.29% and 94.84% over beats 13,832 to 124,488 of 138,320, 10 changes of ring 7 in the window, each of which found jobs on the ring | within two points | `make test` (`top-traffic-util`) |
| Commits, ring changes, SLVERR and DECERR on every read and write kind, and bad indices at random under traffic on eight rings | no mismatch, no read of a retired region, every read retired once, every row read placed in its job, bag and row with one version for each bag and job (12,874, 11,355 and 13,925 reads), every ring drained and every version retired, on seeds 73, 79 and 139 | pass | `make test` (`top-traffic-1`, `-2`, `-139`) |
| Worst binary32 error of the design's results over every top-level dump, bags of 1 to 4,096 rows, many built to cancel | 0.40 of the bound, over 1,071 checked bags | within 2^-22 of the sum of \|w*x\| | `make test` (`py-bound-top`) |
| Bit-exact agreement of the design with the reference model and with the independent NumPy replay | every element | every element | `make test` (top-level tests, `py-replay-*`) |
| Binary32 adder and bf16 multiplier against Berkeley SoftFloat | 404,794 vectors, no mismatch | no mismatch | `make test` (`fp32_add`) |
| Merge cycles per beat of a bag of n rows, steady state, n = 1 to 8 | 1.00, 2.00, 3.00, 4.00, 4.96, 6.00, 7.00, 8.00 | min(n, 8) | `make test` (`test-accmerge`) |
| Formal proofs at reduced sizes | 33 of 33 pass in 6 min 0 s, 19 unbounded, the read tracker's data, return and progress proofs bounded at 13, 12 and 20 cycles, build Q's Q8 arrival, data and progress proofs bounded at 14, 14 and 17 cycles, the PQ reader's order, data, reservation and progress proofs bounded at 9, 7, 6 and 10 cycles from any idle state at full size, and four cover tasks | all pass | `make formal` |
| Line and branch coverage of `rtl/` in build S, on the data of the build S runs | 100.0% of lines, 99.4% of branches | 90%, 90% | `make coverage` |
| Line and branch coverage of `rtl/` in build Q, on the data of the build Q runs | 99.6% of lines, 98.9% of branches | 90%, 90% | `make coverage` |
| Cover points of both builds, the Q8 points of build Q included | 236 of 236 hit | every point | `make coverage` |
| Mutants killed by the unit tests | 49 of 50 killed, 30 of the first table, 10 of the second and 9 of the build Q table; q002 survives and is waived as equivalent (its extra write lands past the end of an array) | all but at most two | `make mutants` |
| Synthesis of build S at full size, ASAP7 slow corner, 1,739 ps with 100 ps setup uncertainty | met with 47.0 ps to spare by the synthesis tool's layout estimate; with ideal clocks and no repair, worst slack -49.2 ps over 44 endpoints (see the known issues) | met | `make synth` |
| Cells, flops, register-file tiles and area of build S after synthesis | 529,354 cells, 108,125 flops, 54 tiles of 128 × 64 and 12 of 32 × 46, 90,195 µm² | | `make synth` |
| Synthesis of build Q at full size, same corner and constraints | met with 91.0 ps to spare by the layout estimate; with ideal clocks and no repair, worst slack -62.7 ps over 152 endpoints (see the known issues); 680,336 cells, 141,572 flops, the same 66 tiles as build S, 111,582 µm², storage as planned | met | `make synth BUILD_CFG=q` |
| Share of cycles in which the accumulator takes a group, Q8 tables, bags of 20 to 200 rows, latency 150 to 300 cycles | 99.64% at 64, 99.75% at 80, 99.84% at 128 and 99.92% at 256 dimensions | one group per cycle, at least 85% | `make test` (`top-q8-rate-q`) |
| Worst binary32 error over the Q8 bags of every top-level dump, and over the Q8 bags of up to 4,096 rows built to cancel, weighted and unweighted | 0.37 of the bound over 431 Q8 bags; 0.20 of the bound over the cancelling stimulus | within 2^-22 of the sum of \|w*x\| | `make test` (`py-bound-top`, `py-bound-stim`) |
| Binary32 by bf16 multiplier and its remainder against SoftFloat and exact products | 164,480 vectors, no mismatch | no mismatch | `make test` (`test-fp32-bf16-mul`) |
| The build S block's synthesized netlist against the RTL, unit by unit | `ion_accum` 174 s, `ion_stream` 116 s, `ion_ctrl` 117 s, `ion_rob` 18 s, `ion_vermgr` 26 s, `ion_memport` 10 s, `ion_merge` (from its own synthesis run) 251 s, the top level with the units as black boxes 2 s, each equivalent | equivalent | `make pnr` (`pnr-rtl-ion_top`) |
| The build Q block's synthesized netlist against the RTL, unit by unit | `ion_accum` 243 s, `ion_stream` 124 s, `ion_ctrl` 83 s, `ion_rob` 25 s, `ion_vermgr` 26 s, `ion_memport` 14 s, `ion_dequant` 118 s, `ion_merge` (from its own synthesis run) 161 s, the top level with the units as black boxes 1 s, each equivalent | equivalent | `make pnr BUILD_CFG=q` (`pnr-rtl-ion_top_q`) |
| The build S block's synthesized netlist in the simulator | `smoke` (seed 1) passes (206 checks); from unknown state, reset leaves the 11 control outputs known and inactive (2,981 checks) | pass | `make pnr` (`pnr-gate-smoke`, `pnr-gate-reset`) |
| The build Q block's synthesized netlist in the simulator | `q8_mixed` (bf16 and Q8 jobs back to back on one ring and across rings, seed 131) passes (27,401 checks); from unknown state, reset leaves the 11 control outputs known and inactive (2,981 checks) | pass | `make pnr BUILD_CFG=q` (`pnr-gate-smoke`, `pnr-gate-reset`) |
| Murphi models, states explored | versions 7,999,656, read tracker 3,183,232, read tracker with Q8 rows 2,925,024, no error or deadlock | no error | `make model` |

### Layout

`make pnr` and `make pnr BUILD_CFG=q` lay out each build's whole block at full
size and then its units alone, from one config (`syn/config.mk`) and one SDC
(`syn/ion_layout.sdc`). The figures below come from one run of each, with
`PNR_JOBS=2` and `PNR_CORES=4`, on the current sources. Every net of
every layout is routed, and the router reports no DRC violation in its
report, its log or the flow's metrics. Slack is taken after 50 ps of setup and
10 ps of hold uncertainty, which the SDC holds back for clock jitter and
on-chip variation that the flow does not model. Layout repair also aims at
20 ps of setup slack, because detailed routing took up to 13 ps from
paths that repair had left at zero. The target is no negative setup or hold
slack at either corner.

| Design | Build | Cells | Macros | Cell area | Utilization | WC setup | WC hold | BC setup | BC hold | Routed netlist equal to | Measured by |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| whole block | S | 598,253 | 67 | 95,572 µm² | 47.2% | 113.7 ps | 28.1 ps | 616.2 ps | 1.6 ps | the laid-out netlist (35 s) | `make pnr` (`pnr-ion_top`) |
| whole block | Q | 767,234 | 67 | 118,213 µm² | 47.2% | 74.5 ps | 35.8 ps | 608.2 ps | 2.4 ps | the laid-out netlist (67 s) | `make pnr BUILD_CFG=q` (`pnr-ion_top_q`) |
| `ion_merge` | S | 272,686 | 12 | 35,994 µm² | 49.2% | 44.3 ps | 33.5 ps | 274.9 ps | -2.0 ps | the RTL (254 s) | `make pnr` (`pnr-ion_merge`), fails on BC hold |
| `ion_accum` | S | 177,879 | 32 | 30,751 µm² | 47.9% | 45.0 ps | 21.9 ps | 584.1 ps | 11.0 ps | the RTL (118 s) | `make pnr` (`pnr-ion_accum`) |
| `ion_accum` | Q | 256,627 | 32 | 41,344 µm² | 48.2% | 45.6 ps | 29.1 ps | 567.1 ps | 8.7 ps | the RTL (170 s) | `make pnr BUILD_CFG=q` (`pnr-ion_accum`) |
| `ion_stream` | S | 82,326 | 0 | 11,103 µm² | 51.5% | 83.0 ps | 59.9 ps | 623.8 ps | 16.1 ps | the RTL (72 s) | `make pnr` (`pnr-ion_stream`) |
| `ion_stream` | Q | 81,476 | 0 | 11,039 µm² | 51.1% | 130.6 ps | 60.3 ps | 631.1 ps | 19.8 ps | the RTL (72 s) | `make pnr BUILD_CFG=q` (`pnr-ion_stream`) |
| `ion_ctrl` | S | 70,154 | 0 | 9,623 µm² | 54.0% | 140.7 ps | 66.3 ps | 645.1 ps | 24.6 ps | the RTL (122 s) | `make pnr` (`pnr-ion_ctrl`) |
| `ion_ctrl` | Q | 70,442 | 0 | 9,644 µm² | 53.9% | 126.5 ps | 66.5 ps | 646.8 ps | 25.0 ps | the RTL (93 s) | `make pnr BUILD_CFG=q` (`pnr-ion_ctrl`) |
| `ion_dequant` | Q | 89,358 | 0 | 12,094 µm² | 48.9% | 179.6 ps | 36.4 ps | 639.5 ps | 8.4 ps | the RTL (83 s) | `make pnr BUILD_CFG=q` (`pnr-ion_dequant`) |
| `ion_vermgr` | S | 25,534 | 3 | 4,147 µm² | 50.9% | 63.3 ps | 65.4 ps | 265.5 ps | 24.1 ps | the RTL (50 s) | `make pnr` (`pnr-ion_vermgr`) |
| `ion_vermgr` | Q | 25,246 | 3 | 4,203 µm² | 50.3% | 44.9 ps | 63.9 ps | 262.3 ps | 23.5 ps | the RTL (14 s) | `make pnr BUILD_CFG=q` (`pnr-ion_vermgr`) |
| `ion_rob` | S | 22,990 | 20 | 8,153 µm² | 50.3% | 123.0 ps | 63.2 ps | 331.8 ps | 15.2 ps | the RTL (13 s) | `make pnr` (`pnr-ion_rob`) |
| `ion_rob` | Q | 26,109 | 20 | 8,462 µm² | 50.7% | 11.1 ps | 65.6 ps | 293.4 ps | 6.9 ps | the RTL (7 s) | `make pnr BUILD_CFG=q` (`pnr-ion_rob`) |
| `ion_memport` | S | 10,571 | 0 | 1,137 µm² | 67.9% | 348.9 ps | 31.2 ps | 411.6 ps | 10.5 ps | the RTL (2 s) | `make pnr` (`pnr-ion_memport`) |

Build Q lays out alone `ion_dequant` and the units that its configuration
changes, each synthesized and proved with the configuration of build Q
(`Cfg = ion_pkg::IonCfgQ`) rather than its default, which is that of build S.
`ion_merge` and `ion_memport` read no field that differs between the builds,
so their layouts are those of build S. The whole block's routed netlist is
proved equal to the netlist that was laid out, gate to gate, and that
netlist, whose units synthesis keeps apart, is proved equal to the RTL unit
by unit, then the top level with the units as black boxes (the rows above).
`ion_merge` enters each block's netlist from its own synthesis run, because
its proof inside the block's own synthesis ended undecided three times (after
1,991 s, 3,052 s and 3,098 s), so that unit is built to the SDC's port budgets
and is not optimized across its boundary. The layouts use copies of the
register-file abstracts whose M4 rails and obstruction are moved back from the
pin column (`syn/regfile_lef.py`), because the platform's abstracts leave no
room for the router to reach the pins. The macros are placeholders, so this
changes no real layout.

## Known issues

- `make synth` of build S meets the clock by the synthesis tool's layout
  estimate, but with ideal clocks and no repair 44 endpoints are below zero,
  worst -49.2 ps, from a merge node's error sum into its compensation adder's
  alignment, then the fetch unit's completion address (-36.4 ps) and the
  streamer's bag limit (-15.8 ps). The paths of the previous synthesis runs
  were fixed in the RTL: each accumulator lane loads its own copy of the row
  weight, the merge tree decodes its operand selects a cycle early and
  compares magnitudes in a tree, the version manager encodes the drained
  table from its one-hot pick, and the fetch unit limits each ring's read
  before the ring select. Those copies are kept apart with `keep` attributes,
  without which synthesis merges them again. The adder's alignment stage was
  shortened earlier for the accumulator lanes, and the merge node path above
  runs through that stage. The synthesis tool spends the time that the RTL
  frees on area, so its failing paths move by up to some 50 ps between runs.
- `make pnr` of build S fails on one step: `ion_merge` laid out alone is
  2.0 ps short of hold at BC, on the path from a final adder's sum register
  through one inverter into a result buffer tile's write data, whose
  placeholder macro asks 50 ps of hold. Every other step of both builds
  passes, the whole block of build S included, and the same unit laid out
  on the build S sources before the build Q integration met hold with
  1.8 ps. Hold repair works to zero slack, and routing then moves such paths
  by a few ps. A layout of that unit alone from the same netlist with a
  10 ps hold margin for repair (`HOLD_SLACK_MARGIN`), run outside
  `make pnr`, reached a hold slack that rounds to -0.0 ps, so that margin
  alone does not fix it. Until `make pnr` passes for both builds, no release
  adding build Q is stated.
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
  find work, and one seed is run. A retired region is flagged by
  the memory model, not overwritten.
- The read order check of the traffic tests lets a job leave unread the rows
  of a bag after an index past the row count or a failed row read, which the
  specification does not allow, so it would miss an engine that skipped them.
  It also places each read in the current job where it can, so a next job
  whose first row has the same version and index as a row that the current
  job left unread could be reported as a fault that is not one.
- `top-traffic-q8-q` passes in the simulator, but its Verilator build in the
  coverage run fails at its end check: ring 2, which was rebased during the
  run, shows completion index 0 while the memory model answered 6 of its
  completion writes. The run's random start state, and so its traffic,
  differ from the simulator's. Whether the engine or the check is wrong is
  not yet known, so a fault in the completion index after a rebase is not
  ruled out. The coverage run leaves the test out (`COV_SKIP`).
- Coverage excludes a few function branches that end in `return`, which
  Verilator 5.052 never counts, two assertion bookkeeping branches, and the
  bf16 multiplier in build Q, which lists it but does not use it
  (`dv/cov/exclusions.txt` gives each). Four branches that `make coverage`
  reports missed in both builds are assertion bookkeeping in the admission
  stage and the memory port, taken only when the design breaks the order that
  those assertions check. In build S it also misses a branch of the read
  tracker's check-only state that only Q8 rows take. In build Q it misses a
  job aborted while its walk waits for the next bag and three register writes
  (a `STAGE_DIM` write without its second byte, and refused rebases of an
  enabled ring's upper addresses), because the tests that make them run on
  build S only.
  It also misses the two branches of the binary32 by bf16 multiplier that
  take a rounding carry out of an all-ones significand, which no build Q test
  of the coverage run reaches.
- `make synth BUILD_CFG=q` meets
  1,739 ps by the tool's layout estimate with 91.0 ps to spare, but with ideal
  clocks and no repair 152 endpoints are below zero, worst -62.7 ps, from a
  merge node's error sum into its compensation adder's alignment, then the
  read tracker's prefetch pointer into a buffer tile's read address
  (-58.9 ps), a dequantizer adder's last stage (-17.5 ps), the read tracker's
  release slot (-9.4 ps) and the version manager's pick (-5.3 ps). The binary32
  by bf16 multiplier takes four stages for this, and its thinnest margin is
  6.4 ps, from the rounding decision into the remainder in the accumulator
  lanes.
- The dequantizer takes its output ready from the accumulator in the same
  cycle, into its credit count and input queue, so the accumulator's input
  decision and the dequantizer's issue form one combinational path. It is not
  among the worst paths of the synthesis above.
- When a bfloat16 row is followed by a Q8 row whose dimension is a multiple
  of 32, the dequantizer can lose one group cycle at the boundary, because a
  bfloat16 row leaves its input queue no lead to hide the scale beat in
  (`test-dequant` allows and counts it).
- Two host rules are not checked by the engine: the producer index must not
  lead the completion records read by more than the ring size, and a commit
  must not reuse the generation of a version whose retire event is unpopped.
  The specification and the user guide tell software how to keep them, and the
  traffic test keeps them as a host would.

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
| `make formal` | SymbiYosys proofs of the FIFO, read tracker (build S and build Q), version manager, fetch, admission and memory port at reduced sizes |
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
| Formal proofs at reduced sizes | 22 of 22 pass, 15 unbounded, the read tracker's data, return and progress proofs bounded at 13, 12 and 20 cycles, build Q's Q8 arrival, data and progress proofs bounded at 14, 14 and 17 cycles, and one cover task | all pass | `make formal` |
| Line and branch coverage of `rtl/` in build S, on the data of the build S runs | 100.0% of lines, 99.4% of branches | 90%, 90% | `make coverage` |
| Line and branch coverage of `rtl/` in build Q, on the data of the build Q runs | 99.6% of lines, 99.1% of branches | 90%, 90% | `make coverage` |
| Cover points of both builds, the Q8 points of build Q included | 236 of 236 hit | every point | `make coverage` |
| Mutants killed by the unit tests | 49 of 50 killed, 30 of the first table, 10 of the second and 9 of the build Q table; q002 survives and is waived as equivalent (its extra write lands past the end of an array) | all but at most two | `make mutants` |
| Synthesis of build S at full size, ASAP7 slow corner, 1,739 ps with 100 ps setup uncertainty | met with 47.0 ps to spare by the synthesis tool's layout estimate; with ideal clocks and no repair, worst slack -49.2 ps over 44 endpoints (see the known issues) | met | `make synth` |
| Cells, flops, register-file tiles and area of build S after synthesis | 529,354 cells, 108,125 flops, 54 tiles of 128 × 64 and 12 of 32 × 46, 90,195 µm² | | `make synth` |
| Synthesis of build Q at full size, same corner and constraints | met with 91.0 ps to spare by the layout estimate; with ideal clocks and no repair, worst slack -62.7 ps over 152 endpoints (see the known issues); 680,336 cells, 141,572 flops, the same 66 tiles as build S, 111,582 µm², storage as planned | met | `make synth BUILD_CFG=q` |
| Share of cycles in which the accumulator takes a group, Q8 tables, bags of 20 to 200 rows, latency 150 to 300 cycles | 99.64% at 64, 99.75% at 80, 99.84% at 128 and 99.92% at 256 dimensions | one group per cycle, at least 85% | `make test` (`top-q8-rate-q`) |
| Worst binary32 error over the Q8 bags of every top-level dump, and over the Q8 bags of up to 4,096 rows built to cancel, weighted and unweighted | 0.37 of the bound over 431 Q8 bags; 0.20 of the bound over the cancelling stimulus | within 2^-22 of the sum of \|w*x\| | `make test` (`py-bound-top`, `py-bound-stim`) |
| Binary32 by bf16 multiplier and its remainder against SoftFloat and exact products | 164,480 vectors, no mismatch | no mismatch | `make test` (`test-fp32-bf16-mul`) |
| Layout of the whole block at full size, WC and BC corners, after 50 ps of setup and 10 ps of hold uncertainty | 599,014 cells and 67 register-file macros, 95,497 µm² of cells at 47.3% utilization; setup slack 73.5 ps (WC) and 610.4 ps (BC), hold slack 35.5 ps (WC) and 1.9 ps (BC); every net routed, no router DRC violation; the routed netlist is equivalent to the netlist that was laid out (17 s) | no negative slack, no DRC violation, equivalent | `make pnr` on build S before the build Q units were integrated (`pnr-ion_top`) |
| The block's netlist against the RTL, unit by unit | `ion_merge` (from its own synthesis run) 133 s, `ion_accum` 119 s, `ion_ctrl` 107 s, `ion_stream` 77 s, `ion_rob` 19 s, `ion_vermgr` 16 s, `ion_memport` 8 s, and the top level with the units as black boxes under 1 s, each equivalent | equivalent | `make pnr` on build S before the build Q units were integrated (`pnr-rtl-ion_top`) |
| Layout of `ion_merge` at full size, WC and BC corners | 272,637 cells and 12 register-file macros, 35,960 µm² of cells at 49.3% utilization; setup slack 75.0 ps (WC) and 289.2 ps (BC), hold slack 27.3 ps (WC) and 1.8 ps (BC); every net routed, no router DRC violation; the routed netlist is equivalent to the RTL (168 s) | no negative slack, no DRC violation, equivalent | `make pnr` on build S before the build Q units were integrated (`pnr-ion_merge`) |
| Layout of `ion_accum` at full size, WC and BC corners | 175,900 cells and 32 register-file macros, 30,513 µm² of cells at 47.7% utilization; setup slack 36.7 ps (WC) and 578.0 ps (BC), hold slack 29.3 ps (WC) and 7.8 ps (BC); every net routed, no router DRC violation; the routed netlist is equivalent to the RTL (64 s) | no negative slack, no DRC violation, equivalent | `make pnr` on build S before the build Q units were integrated (`pnr-ion_accum`) |
| Layout of `ion_stream` at full size, WC and BC corners | 81,272 cells and no macro, 11,051 µm² of cells at 51.2% utilization; setup slack 84.5 ps (WC) and 631.8 ps (BC), hold slack 56.2 ps (WC) and 17.5 ps (BC); every net routed, no router DRC violation; the routed netlist is equivalent to the RTL (28 s) | no negative slack, no DRC violation, equivalent | `make pnr` on build S before the build Q units were integrated (`pnr-ion_stream`) |
| Layout of `ion_ctrl` at full size, WC and BC corners | 69,231 cells and no macro, 9,549 µm² of cells at 54.2% utilization; setup slack 153.6 ps (WC) and 641.4 ps (BC), hold slack 64.1 ps (WC) and 23.6 ps (BC); every net routed, no router DRC violation; the routed netlist is equivalent to the RTL (54 s) | no negative slack, no DRC violation, equivalent | `make pnr` on build S before the build Q units were integrated (`pnr-ion_ctrl`) |
| Layout of `ion_vermgr` at full size, WC and BC corners | 25,028 cells and 3 register-file macros, 4,114 µm² of cells at 50.4% utilization; setup slack 67.6 ps (WC) and 268.6 ps (BC), hold slack 65.0 ps (WC) and 24.0 ps (BC); every net routed, no router DRC violation; the routed netlist is equivalent to the RTL (10 s) | no negative slack, no DRC violation, equivalent | `make pnr` on build S before the build Q units were integrated (`pnr-ion_vermgr`) |
| Layout of `ion_rob` at full size, WC and BC corners | 24,399 cells and 20 register-file macros, 8,214 µm² of cells at 50.7% utilization; setup slack 128.8 ps (WC) and 330.8 ps (BC), hold slack 64.3 ps (WC) and 16.7 ps (BC); every net routed, no router DRC violation; the routed netlist is equivalent to the RTL (5 s) | no negative slack, no DRC violation, equivalent | `make pnr` on build S before the build Q units were integrated (`pnr-ion_rob`) |
| Layout of `ion_memport` at full size, WC and BC corners | 10,571 cells and no macro, 1,137 µm² of cells at 67.9% utilization; setup slack 348.9 ps (WC) and 411.6 ps (BC), hold slack 31.2 ps (WC) and 10.5 ps (BC); every net routed, no router DRC violation; the routed netlist is equivalent to the RTL (2 s) | no negative slack, no DRC violation, equivalent | `make pnr` on build S before the build Q units were integrated (`pnr-ion_memport`) |
| The block's netlist in the simulator | `top-smoke` passes (206 checks); from unknown state, reset leaves the 11 control outputs known and inactive (2,981 checks) | pass | `make pnr` on build S before the build Q units were integrated (`pnr-gate-smoke`, `pnr-gate-reset`) |
| Layout of the whole build Q block at full size, WC and BC corners, after 50 ps of setup and 10 ps of hold uncertainty | 751,811 cells and 67 register-file macros, 115,966 µm² of cells at 47.3% utilization; setup slack 72.8 ps (WC) and 608.0 ps (BC), hold slack 25.6 ps (WC) and 3.1 ps (BC); every net routed, no router DRC violation; the routed netlist is equivalent to the netlist that was laid out (52 s) | no negative slack, no DRC violation, equivalent | `make pnr BUILD_CFG=q` (`pnr-ion_top_q`) |
| Layout of `ion_dequant` at full size, WC and BC corners | 80,300 cells and no macro, 10,580 µm² of cells at 48.9% utilization; setup slack 169.2 ps (WC) and 628.0 ps (BC), hold slack 36.2 ps (WC) and 8.4 ps (BC); every net routed, no router DRC violation; the routed netlist is equivalent to the RTL (194 s) | no negative slack, no DRC violation, equivalent | `make pnr BUILD_CFG=q` (`pnr-ion_dequant`) |
| Layout of `ion_accum` of build Q at full size, WC and BC corners | 255,218 cells and 32 register-file macros, 40,930 µm² of cells at 48.3% utilization; setup slack -12.8 ps (WC) and 561.2 ps (BC), hold slack 15.4 ps (WC) and 5.5 ps (BC); every net routed, no router DRC violation; the routed netlist is equivalent to the RTL (169 s) | no negative slack, no DRC violation, equivalent | `make pnr BUILD_CFG=q` (`pnr-ion_accum`), fails (see the known issues) |
| Layout of `ion_stream` of build Q at full size, WC and BC corners | 81,341 cells and no macro, 11,047 µm² of cells at 51.1% utilization; setup slack 86.9 ps (WC) and 608.8 ps (BC), hold slack 60.9 ps (WC) and 22.1 ps (BC); every net routed, no router DRC violation; the routed netlist is equivalent to the RTL (36 s) | no negative slack, no DRC violation, equivalent | `make pnr BUILD_CFG=q` (`pnr-ion_stream`) |
| Layout of `ion_rob` of build Q at full size, WC and BC corners | 23,801 cells and 20 register-file macros, 8,297 µm² of cells at 49.7% utilization; setup slack 85.6 ps (WC) and 293.4 ps (BC), hold slack 64.4 ps (WC) and 8.2 ps (BC); every net routed, no router DRC violation; the routed netlist is equivalent to the RTL (11 s) | no negative slack, no DRC violation, equivalent | `make pnr BUILD_CFG=q` (`pnr-ion_rob`) |
| Layout of `ion_ctrl` of build Q at full size, WC and BC corners | 69,773 cells and no macro, 9,604 µm² of cells at 54.3% utilization; setup slack 168.9 ps (WC) and 679.7 ps (BC), hold slack 65.9 ps (WC) and 24.6 ps (BC); every net routed, no router DRC violation; the routed netlist is equivalent to the RTL (114 s) | no negative slack, no DRC violation, equivalent | `make pnr BUILD_CFG=q` (`pnr-ion_ctrl`) |
| Layout of `ion_vermgr` of build Q at full size, WC and BC corners | 25,158 cells and 3 register-file macros, 4,192 µm² of cells at 49.9% utilization; setup slack 57.4 ps (WC) and 263.6 ps (BC), hold slack 65.0 ps (WC) and 23.9 ps (BC); every net routed, no router DRC violation; the routed netlist is equivalent to the RTL (18 s) | no negative slack, no DRC violation, equivalent | `make pnr BUILD_CFG=q` (`pnr-ion_vermgr`) |
| The build Q block's netlist against the RTL, unit by unit | `ion_merge` (from its own synthesis run) 116 s, `ion_accum` 95 s, `ion_stream` 49 s, `ion_dequant` 43 s, `ion_ctrl` 32 s, `ion_vermgr` 13 s, `ion_rob` 11 s, `ion_memport` 6 s, and the top level with the units as black boxes 1 s, each equivalent | equivalent | `make pnr BUILD_CFG=q` (`pnr-rtl-ion_top_q`) |
| The build Q block's netlist in the simulator | `q8_mixed` (bf16 and Q8 jobs back to back on one ring and across rings, seed 131) passes (27,352 checks); from unknown state, reset leaves the 11 control outputs known and inactive (2,981 checks) | pass | `make pnr BUILD_CFG=q` (`pnr-gate-smoke`, `pnr-gate-reset`) |
| Murphi models, states explored | versions 7,999,656, read tracker 3,183,232, read tracker with Q8 rows 2,925,024, no error or deadlock | no error | `make model` |

The layout and proof rows above were measured by `make pnr` on the build S
sources just before the build Q units were integrated (the adder's shortened
alignment stage and the layout SDC with its clock uncertainty included), with
the layout steps run one at a time with `PNR_CORES=4`. The build Q
integration changed build S's accumulator input, streamer, registers and
version manager since, so these figures are not those of the final sources.
`make pnr` lays out the whole block at full size, and then each of its units
alone, from one config and one SDC. The SDC holds back 50 ps of setup and
10 ps of hold as clock uncertainty, for clock jitter and on-chip variation,
which the flow does not model. The whole block's routed netlist is proved
equal to the netlist that was laid out, and that netlist, whose units
synthesis keeps apart, is proved equal to the RTL unit by unit. `ion_merge`
enters the block's netlist from its own synthesis run, because its proof
inside the block's own synthesis ended undecided three times (after 1,991 s,
3,052 s and 3,098 s), so that unit is built to the SDC's port budgets and is
not optimized across its boundary. Build Q takes `ion_merge` the same way. The
layouts use copies of the register-file abstracts whose M4 rails and
obstruction are moved back from the pin column (`syn/regfile_lef.py`), because
the platform's abstracts leave no room for the router to reach the pins. The
macros are placeholders, so this changes no real layout.

The build Q rows were measured by `make pnr BUILD_CFG=q` with `PNR_JOBS=2`
and `PNR_CORES=4` on the sources to which the build Q layout was added. Each
unit of build Q laid out alone is synthesized and proved with the
configuration of build Q (`Cfg = ion_pkg::IonCfgQ`) rather than its
default, which is that of build S.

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
  by a few ps. A hold margin for layout repair like the setup margin
  (`HOLD_SLACK_MARGIN`) is the likely fix, but it has not been run through
  `make pnr`. Until it passes, no release adding build Q is stated.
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

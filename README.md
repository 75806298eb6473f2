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
| `make synth` | synthesizes build S at full size for ASAP7 at 575 MHz and checks the storage plan |
| `make pnr` | synthesizes, places and routes the whole block and then each unit at full size, checks the sign-off reports, proves each unit's routed netlist equal to its RTL, and runs the smoke test and a reset from unknown state on the block's synthesized netlist (about 25 minutes on 8 cores) |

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
8-core machine, on the sources of this release.

| Figure | Result | Target | Measured by |
| --- | --- | --- | --- |
| Unit and top-level tests, directed and random, assertions on | 93 passed, 0 failed | all pass | `make test` |
| Row data share of read-channel cycles, 128 dimensions, bags of 20 to 200 rows and one-bag 20-row jobs, latency 150 to 300 cycles, 72 jobs | 96.87% (134,631 row-data cycles of 138,980) | at least 85% | `make test` (`top-util`) |
| The same stimulus and memory seed with a commit every 2,000 cycles | 96.51% (134,631 of 139,499), 87 commits posted and 87 applied, 70 of them in the window | within two points of the run without commits | `make test` (`top-util`) |
| Row data share of rings 0 to 6, 63 jobs, while ring 7 runs a steady stream of small jobs and is left alone, then paused, drained, rebased and resized over and over, same stimulus and memory seed | 94.29% and 94.84% over beats 13,832 to 124,488 of 138,320, 10 changes of ring 7 in the window, each of which found jobs on the ring | within two points | `make test` (`top-traffic-util`) |
| Commits, ring changes, SLVERR and DECERR on every read and write kind, and bad indices at random under traffic on eight rings | no mismatch, no read of a retired region, every read retired once, every row read placed in its job, bag and row with one version for each bag and job (12,874, 11,355 and 13,925 reads), every ring drained and every version retired, on seeds 73, 79 and 139 | pass | `make test` (`top-traffic-1`, `-2`, `-139`) |
| Worst binary32 error of the design's results over every top-level dump, bags of 1 to 4,096 rows, many built to cancel | 0.40 of the bound, over 1,071 checked bags | within 2^-22 of the sum of \|w*x\| | `make test` (`py-bound-top`) |
| Bit-exact agreement of the design with the reference model and with the independent NumPy replay | every element | every element | `make test` (top-level tests, `py-replay-*`) |
| Binary32 adder and bf16 multiplier against Berkeley SoftFloat | 404,794 vectors, no mismatch | no mismatch | `make test` (`fp32_add`) |
| Merge cycles per beat of a bag of n rows, steady state, n = 1 to 8 | 1.00, 2.00, 3.00, 4.00, 4.96, 6.00, 7.00, 8.00 | min(n, 8) | `make test` (`test-accmerge`) |
| Formal proofs at reduced sizes | 22 of 22 pass, 15 unbounded, the read tracker's data, return and progress proofs bounded at 13, 12 and 20 cycles, build Q's Q8 arrival, data and progress proofs bounded at 14, 14 and 17 cycles, and one cover task | all pass | `make formal` |
| Line and branch coverage of `rtl/`, and cover points | 100.0% of lines (1,231 of 1,231), 99.5% of branches (786 of 790), 161 of 161 cover points | 90%, 90%, every point | `make coverage` |
| Mutants killed by the unit tests | 40 of 40 killed, 30 of the first table and 10 of the second | all but at most two | `make mutants` |
| Synthesis of build S at full size, ASAP7 slow corner, 1,739 ps with 100 ps setup uncertainty | met with 80 ps to spare by the synthesis tool's layout estimate; with ideal clocks and no repair, worst slack -58.2 ps over 186 endpoints | met | `make synth` |
| Cells, flops, register-file tiles and area after synthesis | 511,203 cells, 107,657 flops, 54 tiles of 128 × 64 and 12 of 32 × 46, 88,599 µm² | | `make synth` |
| Layout of the whole block at full size, WC and BC corners | 575,992 cells and 67 register-file macros, 93,577 µm² of cells at 47.2% utilization; setup slack 151.1 ps (WC) and 652.7 ps (BC), hold slack 41.3 ps (WC) and 11.1 ps (BC); every net routed, no router DRC violation; not proved (see the known issues) | no negative slack, no DRC violation, equivalent | `make pnr` |
| Layout of `ion_merge` at full size, WC and BC corners | 263,664 cells and 12 register-file macros, 35,103 µm² of cells at 49.4% utilization; setup slack 130.0 ps (WC) and 338.7 ps (BC), hold slack 42.7 ps (WC) and 11.3 ps (BC); every net routed, no router DRC violation; the routed netlist is equivalent to the RTL | no negative slack, no DRC violation, equivalent | `make pnr` |
| Layout of `ion_accum` at full size, WC and BC corners | 170,237 cells and 32 register-file macros, 29,944 µm² of cells at 47.7% utilization; setup slack 39.3 ps (WC) and 617.3 ps (BC), hold slack 35.0 ps (WC) and 14.5 ps (BC); every net routed, no router DRC violation; the routed netlist is equivalent to the RTL | no negative slack, no DRC violation, equivalent | `make pnr` |
| Layout of `ion_stream` at full size, WC and BC corners | 81,108 cells and no macro, 11,012 µm² of cells at 51.1% utilization; setup slack 173.5 ps (WC) and 682.9 ps (BC), hold slack 68.4 ps (WC) and 28.8 ps (BC); every net routed, no router DRC violation; the routed netlist is equivalent to the RTL | no negative slack, no DRC violation, equivalent | `make pnr` |
| Layout of `ion_ctrl` at full size, WC and BC corners | 69,327 cells and no macro, 9,520 µm² of cells at 54.0% utilization; setup slack 292.9 ps (WC) and 739.3 ps (BC), hold slack 75.4 ps (WC) and 34.2 ps (BC); every net routed, no router DRC violation; the routed netlist is equivalent to the RTL | no negative slack, no DRC violation, equivalent | `make pnr` |
| Layout of `ion_vermgr` at full size, WC and BC corners | 24,963 cells and 3 register-file macros, 4,093 µm² of cells at 50.2% utilization; setup slack 61.4 ps (WC) and 300.1 ps (BC), hold slack 75.3 ps (WC) and 34.1 ps (BC); every net routed, no router DRC violation; the routed netlist is equivalent to the RTL | no negative slack, no DRC violation, equivalent | `make pnr` |
| Layout of `ion_rob` at full size, WC and BC corners | 22,339 cells and 20 register-file macros, 8,067 µm² of cells at 49.8% utilization; setup slack 150.6 ps (WC) and 388.3 ps (BC), hold slack 75.4 ps (WC) and 15.5 ps (BC); every net routed, no router DRC violation; the routed netlist is equivalent to the RTL | no negative slack, no DRC violation, equivalent | `make pnr` |
| Layout of `ion_memport` at full size, WC and BC corners | 9,696 cells and no macro, 1,080 µm² of cells at 64.5% utilization; setup slack 399.4 ps (WC) and 462.0 ps (BC), hold slack 34.9 ps (WC) and 11.4 ps (BC); every net routed, no router DRC violation; the routed netlist is equivalent to the RTL | no negative slack, no DRC violation, equivalent | `make pnr` |
| The block's synthesized netlist in the simulator | `top-smoke` passes (206 checks); from unknown state, reset leaves the 11 control outputs known and inactive (2,981 checks) | pass | `make pnr` |
| Murphi models, states explored | versions 7,999,656, read tracker 3,183,232, no error or deadlock | no error | `make model` |

`make pnr` lays out the whole block at full size, and then each of its units
alone, from one config and one SDC. The whole block's layout checks timing
between the units. Its routed netlist is not proved equal to the RTL, because
that proof ended undecided after an hour, so the logic is proved equal unit by
unit on the routed netlists of the unit layouts (see the known issues). The
layouts use copies of the register-file abstracts whose M4 rails and
obstruction are moved back from the pin column (`syn/regfile_lef.py`), because
the platform's abstracts leave no room for the router to reach the pins. The
macros are placeholders, so this changes no real layout.

## Known issues

- With ideal clocks and no repair, `make synth` shows 186 endpoints below zero,
  worst -58.2 ps, all in stage 1 of the accumulator lanes' adders (the
  operand register into `u_add_y`'s alignment, and `u_add_y`'s sum into
  `u_add_t`'s alignment). Every other path has at least 24.9 ps to spare. The
  synthesis tool spends the time that the RTL frees on area, so the failing
  paths move between runs of the tool when the RTL changes. The paths closed
  in the RTL before these (the streamer's drop counter and walker, the fetch
  turn counter and the merge nodes' third adder) no longer appear. The layout
  of the whole block and of each unit meets timing after repair, and the
  synthesis tool's estimate meets the clock.
- The routed netlist of the whole block is not proved equal to the RTL. A run of
  that proof (`make pnr-ion_top`, before the merge node's tied inputs were
  removed) ended undecided after 3,478 s of its 3,600 s budget, with no
  difference found, so `make pnr` skips it (`PNR_EQUIV_SKIP`) and proves each
  unit's routed netlist instead. The layout SDC holds back no clock
  uncertainty, and the thinnest margins are 39.3 ps of setup slack at WC
  (`ion_accum`) and 11.1 ps of hold slack at BC (the whole block).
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
- Coverage excludes a few function branches that end in `return`, which
  Verilator 5.052 never counts, and two assertion bookkeeping branches
  (`dv/cov/exclusions.txt` gives each). The four branches that `make coverage`
  reports missed are assertion bookkeeping in the admission stage and the
  memory port, taken only when the design breaks the order that those
  assertions check. The accumulator's hazard wait is reached only in its own
  testbench.
- Build Q is synthesized at full size but not laid out: `make pnr` lays out
  build S only, and build Q has no place-and-route, equivalence or gate-level
  run yet. A synthesis of build Q at full size (the synthesis script on
  `rtl/ion_q.f` with top `ion_top_q` and the synthesis SDC, run by hand, not by
  a make target) gives 648,419 cells, 136,664 flops, 66 register-file tiles and
  107,754 µm². It meets 1,739 ps by the tool's layout estimate with 59 ps to
  spare, but with ideal clocks and no repair it is 147.3 ps short, in the
  three stages of the binary32 by bf16 multiplier of the dequantizer and the
  accumulator lanes (the worst path runs from the dequantizer's group select
  into a multiplier's partial products). Two restructurings of the multiplier
  were tried and were worse, so the three-stage version stands.
- `make synth` synthesizes build S alone. The figures of build Q above come
  from a run of the same script by hand.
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

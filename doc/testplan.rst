Ionia-EMB test plan
===================

The block is verified by self-checking simulation against one transaction-level
model. The top-level testbench (``dv/top``) drives the register port through an
AXI4-Lite driver, serves the manager port from an AXI4 memory model that
reorders responses across IDs, adds random latency and backpressure, injects
SLVERR and DECERR on chosen ranges and keeps every table version in its own
region. Its scoreboard computes every job's outcome with the reference model
(``dv/model``), whose binary32 steps are C ``float`` over DPI, and compares each
output beat and completion record with it. The hardest units also have
testbenches of their own under ``dv/unit``.

Both builds are verified. A build S test runs on ``ion_top`` with the build S
configuration, from ``dv/top/files.f`` or a unit's ``files.f``. A build Q test
runs on the build Q configuration, from ``dv/top/files_q.f`` or a unit's
``files_q.f``, which define ``ION_BUILD_Q``, or on a unit that only build Q
holds (the dequantizer and the binary32 by bfloat16 multiplier).

``make test`` runs every test in the simulator on its fixed seed. ``make
coverage`` runs the same tests, on the same seeds and plusargs, in Verilator
builds that count line, branch and user coverage, and checks the result
against the targets below.

Coverage
--------

``make coverage`` builds the top-level testbench and each unit testbench of
both builds once with ``--coverage-line --coverage-user``, then runs the tests
``TEST_JOBS`` at a time through their own make targets. A test that the
simulator starts from a random two-state value of the design starts here from
``+verilator+rand+reset+2``, seeded with the test's seed, which randomizes the
testbench's variables as well as the design's.

The two builds are measured apart, because build S carries none of the Q8
logic and build Q changes the logic of several units. Each run writes its data
as ``coverage_s.dat`` or ``coverage_q.dat``, by the build of its testbench.
The data of the build S runs is merged into ``build/cov/merged_s.dat`` and
that of the build Q runs into ``build/cov/merged_q.dat``, with annotated
sources in ``build/cov/annotated_s`` and ``build/cov/annotated_q``.
``dv/cov/cov_report.py`` writes both builds' figures to
``build/cov/report.txt``.

The run fails when any of these holds:

- a testbench does not build, a test fails or leaves no coverage data, or a
  build has fewer data files than tests;
- fewer than 90% of the lines, or of the branches, of ``rtl/`` are covered in
  either build, counted from that build's data alone;
- a module of a build's file list (``rtl/ion_s.f``, ``rtl/ion_q.f``) that
  holds an always block, an initial block or a function has no point in that
  build's data, and no exclusion says why;
- a cover point was never hit, or a build's data holds no cover point;
- a line of the data or of the exclusions file is not parsed, or an exclusion
  has no reason or matches no point.

A line counts as covered when every statement block that Verilator places on
it ran. Each arm of an ``if`` and each case item is one branch. Within a
build, counts are summed over every instance of a module and every testbench,
so a line of a unit is covered when either its own testbench or the top-level
one reaches it. A line of build S is never credited with a build Q run, or the
other way round. A cover point counts over every testbench of both builds
that holds it, and the report gives its count in each build.

Exclusions are listed in ``dv/cov/exclusions.txt``, one line each with the
file, the lines, the kind, the build where it holds in one build only, and the
reason. An exclusion that names a build must match a point of that build's
data. One that names none applies to both and must match a point in at least
one of them, because code generated only where ``Cfg.quant`` is set has no
point in build S. Only points that Verilator cannot count, or that only a
design fault reaches, are excluded. Code that no legal stimulus reaches is not
excluded. It is reported as missed and removed from the RTL instead.

``COV_SKIP`` names top-level tests that the coverage run leaves out. By
default it names 13 build Q tests whose lines, branches and cover points other
tests reach too. A run without them gave the same figures, the same misses and
every cover point, and it saves about a fifth of the test phase. Set
``COV_SKIP=`` to run every test of ``make test`` that runs the whole block or a
unit.

Cover points
------------

The cover points of the top-level environment are in three files.
``dv/top/ion_cov_pkg.sv`` holds the covergroups that the scoreboard samples
when it accepts a completion record, and those that the memory model samples
on an error response. ``dv/top/ion_cov.sv`` is a passive monitor of both ports,
instantiated in ``tb_ion_top``, with covergroups on register traffic and cover
properties on the AXI channels. ``dv/top/ion_cov_q.sv`` holds the Q8 points,
which watch signals inside the design by hierarchical reference, and is
instantiated only in build Q. Every cross is a plain cross of two
coverpoints.

.. list-table::
   :header-rows: 1
   :widths: 24 46 30

   * - Covergroup or property
     - Sampled on
     - Bins
   * - ``ion_cg_job``
     - every completed job that was admitted with bags
     - mode (sum, weighted, max) by format (fp32, bf16)
   * - ``ion_cg_bag``
     - every written bag that is not poisoned
     - rows (empty, one, 2 to 7, eight, 9 to 4,096) by table dimension (64,
       128, 192, 256), and rows by mode
   * - ``ion_cg_status``
     - every status bit of every completion record
     - the ten status bits
   * - ``ion_cg_error``
     - every read beat and write response given an error
     - access (descriptor, offsets, indices, weights, rows, output,
       completion) by response (SLVERR, DECERR)
   * - ``ion_cg_page``
     - every completed job
     - a row, the offsets, the indices or the weights across a 4 KB page
   * - ``ion_cg_special``
     - bags in sum and weighted-sum mode
     - NaN input, lone infinity, infinities of both signs, overflow in a
       Kahan step, overflow in a merge node, by weighting
   * - ``ion_cg_max_special``
     - bags in max mode
     - NaN input, infinite input
   * - ``ion_cg_tie``
     - elements of bfloat16 bags of up to 16 rows
     - binary32 result halfway between two bfloat16 values, rounded down
       or up to even
   * - ``ion_cg_commit``
     - every applied commit
     - no job of a masked table streaming, or one between two of its bags
   * - ``ion_cg_ring_op``
     - ring register writes while a row read is outstanding
     - pause, drain, abort, resume, reweight, rebase and resize of an
       enabled and of a disabled ring, doorbell while paused, draining or
       aborting
   * - ``ion_cg_reg``
     - register reads and write responses
     - staging write refused by a pending commit, or as malformed, commit
       refused, ring write refused, commit pending with a full event queue,
       pop of an empty queue, read and write of an unmapped address
   * - ``ion_reset_all_reads_out``
     - each clock edge in reset
     - reset asserted with 128 row reads outstanding
   * - ``ion_all_reads_out``
     - each clock edge out of reset
     - 128 row reads outstanding
   * - ``ion_first_cycle_read``
     - the first edge after reset
     - register read presented in the first cycle
   * - ``ion_row_read_error``, ``ion_desc_read_error``,
       ``ion_meta_read_error``, ``ion_write_error``
     - each clock edge
     - error response on row, descriptor and metadata IDs and on B
   * - ``ion_row_ar_stall``, ``ion_w_stall``, ``ion_burst_16_beats``,
       ``ion_irq_rise``
     - each clock edge
     - row read held by ``ARREADY``, write beat held by ``WREADY``, a
       16-beat read, interrupt rising
   * - ``ion_cg_q8``
     - every completed job of a Q8 table
     - table dimension (64 to 256 in steps of 16) by mode
   * - ``ion_cg_q8_bag``
     - every bag of a Q8 table that took a row, as the accumulator hands it
       to the merge
     - mode (sum, weighted, max) by format (fp32, bf16)
   * - ``ion_q8_row_mod32_0``, ``ion_q8_row_mod32_16``
     - the first released beat of each Q8 row, at the dequantizer's input
     - a Q8 row of D mod 32 = 0, and of D mod 32 = 16
   * - ``ion_q8_split_first_ends_first``, ``ion_q8_split_second_ends_first``
     - the last beat of the first read of a split Q8 row, at the reorder
       buffer's read data input
     - that beat arriving before, and after, the last beat of the second read
   * - ``ion_q8_split_first_part_error``, ``ion_q8_split_second_part_error``
     - each row read beat at the reorder buffer's read data input
     - SLVERR or DECERR on a beat of the first, and of the second, read of a
       split Q8 row
   * - ``ion_q8_remainder_nonzero``
     - each product of the accumulator lanes' multipliers
     - a Q8 weighted-sum product whose remainder (p_lo) is not zero
   * - ``ion_q_accum_hazard_wait``
     - each clock edge
     - the accumulator's entry waiting on its hazard check, at the top level
   * - ``ion_q_dequant_in_full``
     - each clock edge
     - the dequantizer's input queue full

The non-finite classes are found by walking the bag's partials and merge tree
with the model's own binary32 steps, and only for bags that hold a non-finite
input or a product of 2^115 or more, because smaller products cannot overflow
in 4,096 rows. Ties are looked for only in bags of up to 16 rows, whose
binary32 results the model computes again. The cover points of the accumulator
(``ion_accum_*_cover``) are in the RTL.

Features and tests
------------------

Each feature and corner case of :doc:`interface` is listed with the tests that
exercise it and its cover points. The top-level tests are make targets named
``top-*``, and the unit tests ``test-*``.

.. list-table::
   :header-rows: 1
   :widths: 34 33 33

   * - Feature or corner case
     - Tests
     - Cover points
   * - Sum, weighted sum and max, each in binary32 and bfloat16 output
     - ``top-random-1``, ``top-random-2``, ``top-random-clean``,
       ``top-corners``, ``top-nonfinite``
     - ``ion_cg_job.x_mode_fmt``
   * - Bag size classes by table dimension, and by mode
     - ``top-shapes`` (each class on 64, 128, 192 and 256 dimensions, one
       bag of 4,096 rows), random tests
     - ``ion_cg_bag.x_rows_dim``, ``ion_cg_bag.x_rows_mode``
   * - Empty bag gives +0.0
     - ``top-corners``, ``top-shapes``
     - ``ion_cg_bag.cp_rows.empty``
   * - Rows across a 4 KB page, and offsets, index and weight arrays across
       a page
     - ``top-shapes`` (an offsets and an index array across a page),
       ``top-corners`` (80-dimension rows at a page end), random tests
     - ``ion_cg_page``
   * - Result independent of memory return order
     - ``top-order``
     - none
   * - Commit between two bags of one job
     - ``top-commit-between-bags``, ``top-commits``, ``top-util``
     - ``ion_cg_commit.cp_commit.between_bags``
   * - Commit waiting for event queue room, released by a pop
     - ``top-reg-events``
     - ``ion_cg_reg.cp_event.commit_waits_room``
   * - Staging write refused by a pending commit, commit refused while one
       is pending, malformed staging write
     - ``top-reg-events``, ``test-vermgr``
     - ``ion_cg_reg`` (``stage_refused_pending``, ``commit_refused``,
       ``stage_refused_malformed``)
   * - Row reads in admission, bag and row order, every row of a written
       bag read, in a poisoned bag all but its indices past the row count,
       each row in one burst or in two at a 4 KB page, every bag and job
       read from one version that its outcome allows, and no later
       admission on an older version
     - ``top-traffic-1``, ``top-traffic-2``, ``top-traffic-139`` (commits
       at random while jobs run), every top-level test that ends with the
       scoreboard's final checks, ``top-read-order`` (the check itself on
       legal and faulty read streams)
     - none, the scoreboard places every row read in its job, bag and row
   * - Retire events, one per version, after the last read
     - ``top-commits``, ``top-commit-between-bags``, ``top-abort-commit``,
       ``top-reg-events``
     - none, the scoreboard checks every event
   * - SLVERR and DECERR on descriptor, offsets, index, weight and row reads,
       and on output and completion writes
     - ``top-error-kinds``, ``top-errors``, ``top-write-errs``,
       ``top-desc-err``
     - ``ion_cg_error.x_access_resp``, ``ion_*_read_error``,
       ``ion_write_error``
   * - Every status bit of the completion record
     - ``top-random-1``, ``top-random-2``, ``top-order``, ``top-errors``,
       ``top-error-kinds``, ``top-abort``, ``top-invalid-behind-long``,
       ``top-desc-err``
     - ``ion_cg_status``
   * - Failed index and weight beats that no bag uses, after bad offsets,
       after a failed offsets read and past the last bag
     - ``top-meta-err-unused``, ``top-ref-model``
     - ``ion_cg_error.x_access_resp``
   * - Ring halt on descriptor and completion errors, and its clearing
     - ``top-desc-err``, ``top-write-errs``, ``top-error-kinds``
     - ``ion_cg_error`` (``desc``, ``completion``)
   * - Pause, drain, abort, resume, reweight, rebase and resize under
       traffic on other rings
     - ``top-ring-ops``, ``top-abort``, ``top-abort-commit``,
       ``test-ctrl``
     - ``ion_cg_ring_op.x_op_traffic``
   * - Doorbell during and after a drain, and during an abort of an idle
       ring, with the drained bit and the drain cause held
     - ``top-drain-doorbell``, ``top-ref-model``
     - ``ion_cg_ring_op.cp_op.doorbell_held``
   * - Rebase or resize of an enabled ring refused
     - ``top-ring-ops``, ``top-reg-events``
     - ``ion_cg_reg.cp_event.ring_write_refused``
   * - Rebase and resize of a disabled ring refused while its last
       completion write is unanswered, its completion index kept, and a
       read of that index answered after an accepted rebase
     - ``top-rebase-cpl``, ``top-rebase-cpl-q``, ``test-ctrl``
     - ``ion_cg_reg.cp_event.ring_write_refused``
   * - Reset with 128 row reads outstanding, then a register read in the
       first cycle
     - ``top-reset-outstanding``
     - ``ion_reset_all_reads_out``, ``ion_all_reads_out``,
       ``ion_first_cycle_read``
   * - Reset in mid-traffic, and ready outputs in the first cycle after reset
     - ``top-reset-mid``, ``top-reset-ready``
     - ``ion_first_cycle_read``
   * - Resets of one, two and three cycles, falling with a clock edge and
       between edges, while weighted-sum jobs stream rows, each followed by a
       register read in the first cycle and by jobs checked against the model
     - ``top-short-reset``, ``top-short-reset-q8-q`` (build Q)
     - ``ion_first_cycle_read``
   * - ``EVENT_HEAD`` reads zero with the event queue empty: in the first
       cycle after reset, after the last pop, after a pop of the empty queue
       and after a reset with events queued
     - ``top-event-head``, ``top-event-head-q`` (build Q)
     - ``ion_first_cycle_read``, ``ion_cg_reg.cp_event.event_pop_empty``
   * - NaN input, lone infinity, infinities of both signs, overflow in a
       Kahan step and in a merge node
     - ``top-nonfinite``, ``top-corners`` (products that overflow)
     - ``ion_cg_special.x_special_weighted``, ``ion_cg_max_special``
   * - Products that overflow from finite inputs, subnormal inputs
     - ``top-nonfinite``
     - ``ion_cg_special.cp_special.lone_inf``
   * - Zeros of both signs and mixed signs in a max-mode node
     - ``top-nonfinite``
     - none
   * - bfloat16 rounding ties to even, down and up
     - ``top-nonfinite``, ``top-shapes``, ``top-random-clean``
     - ``ion_cg_tie``
   * - Large opposite values and cancelling bags within the error bound
     - ``top-corners``, ``top-cancel``
     - none
   * - Index past the row count, bag over 4,096 rows, bad offsets
     - ``top-random-1``, ``top-random-2``, ``top-errors``, ``top-order``
       (the only bag over 4,096 rows)
     - ``ion_cg_status`` (``index_range``, ``bag_too_long``,
       ``bad_offsets``)
   * - Invalid descriptor and invalid table, behind a long job
     - ``top-invalid-behind-long``, ``top-random-2``, ``top-reset-mid``
     - ``ion_cg_status`` (``invalid_desc``, ``invalid_table``)
   * - Unmapped register address answered SLVERR, pop of an empty event
       queue
     - ``top-reg-events``, ``test-ctrl``
     - ``ion_cg_reg`` (``unmapped_read``, ``unmapped_write``,
       ``event_pop_empty``)
   * - Read data utilization and the cost of commits
     - ``top-util``
     - none
   * - Read data share of rings 0 to 6 while ring 7, fed with small jobs,
       is paused, drained, rebased and resized, and doorbells during a drain
     - ``top-traffic-util``
     - none
   * - AXI4 burst rules, handshakes and quiet ports in reset
     - every top-level test (assertions in ``tb_ion_top``)
     - ``ion_w_stall``, ``ion_row_ar_stall``
   * - Interrupt follows the enabled causes
     - every top-level test that runs the host service
     - ``ion_irq_rise``

Build Q
-------

Build Q adds Q8 tables to everything above. Its top-level tests are the make
targets that end in ``-q``, listed in ``TESTS_Q`` of ``dv/top/test.mk``. Those
named ``*-q8-q``, and ``top-q8-*-q``, run on Q8 tables, or on a mix of Q8 and
bfloat16 tables where ``+q8_pct`` sets the share of Q8 tables. The other
``-q`` tests run the bfloat16 tests of build S on build Q. The unit tests of
build Q are ``test-ctrl-q``, ``test-vermgr-q``, ``test-stream-q``,
``test-rob-q``, ``test-rob-q-random-start``, ``test-accum-q``,
``test-accum-q-random-start``, ``test-accmerge-q``,
``test-accmerge-q-random-start``, ``test-dequant``,
``test-dequant-random-start`` and ``test-fp32-bf16-mul``. Every Q8 row is
checked against the reference model, whose dequantization and remainder steps
are C ``float`` and ``double`` over DPI.

.. list-table::
   :header-rows: 1
   :widths: 34 33 33

   * - Feature or corner case
     - Tests
     - Cover points
   * - Format bit of the staged and active descriptor, capability bit, the
       stride rule of each format, and every Q8 staging write refused in
       build S
     - ``top-format-regs-q``, ``top-format-regs`` (build S),
       ``test-ctrl-q``, ``test-vermgr-q``
     - ``ion_cg_reg.cp_event.stage_refused_malformed``
   * - Q8 tables of every dimension from 64 to 256, in every mode and output
       format
     - ``top-q8-dims-q``, ``top-q8-split-q``, ``top-bq3-q``,
       ``test-stream-q``, ``test-rob-q``
     - ``ion_cg_q8.x_q8_dim_mode``, ``ion_cg_q8_bag.x_mode_fmt``,
       ``ion_q8_row_mod32_0``, ``ion_q8_row_mod32_16``
   * - Dequantization of each code with its row's scale and bias, bit-exact,
       with non-finite, subnormal and huge scales and biases
     - ``test-dequant``, ``test-dequant-random-start``,
       ``test-fp32-bf16-mul``, ``top-q8-directed-q``, ``top-q8-dims-q``
     - none
   * - Weighted sum of Q8 rows with the product's remainder, the fifth
       addition and a first row that starts its compensation from it
     - ``test-accum-q``, ``test-accmerge-q``, ``test-fp32-bf16-mul``,
       ``top-q8-directed-q`` (the weighted pair of the design review and
       rows like it), ``top-q8-dims-q``
     - ``ion_q8_remainder_nonzero``
   * - Sum and max of Q8 rows, which never take the fifth addition, and
       signed zeros
     - ``test-accum-q``, ``test-accmerge-q``, ``top-q8-directed-q``
     - ``ion_cg_q8_bag.x_mode_fmt``
   * - Bfloat16 tables in build Q, bit for bit as in build S
     - ``top-smoke-q``, ``top-random-1-q``, ``top-corners-q``,
       ``top-errors-q``, ``top-commit-between-bags-q``, ``top-bq3-q``, the
       bfloat16 phases of ``test-accum-q`` and ``test-accmerge-q``
     - the build S points, counted in build Q
   * - Bfloat16 and Q8 jobs back to back on one ring and across rings
     - ``top-q8-mixed-q``, ``top-random-q8-q``, ``top-order-q8-q``,
       ``top-commits-q8-q``, ``top-traffic-q8-q``
     - ``ion_cg_job.x_mode_fmt``
   * - A commit that turns a table from bfloat16 to Q8 and back, between
       jobs and between two bags of one job
     - ``top-q8-format-commit-q``, ``top-commits-q8-q``,
       ``top-traffic-q8-q``
     - ``ion_cg_commit.cp_commit.between_bags``
   * - Q8 rows split at 4 KB, both reads always issued, returned in either
       order
     - ``top-q8-split-q``, ``top-q8-abort-q``, ``test-stream-q``,
       ``test-rob-q``
     - ``ion_q8_split_first_ends_first``,
       ``ion_q8_split_second_ends_first``, ``ion_cg_page.cp_page.row``
   * - A Q8 row released when all its beats have arrived, its last beat
       first, then the others in order, each exactly once
     - ``test-rob-q``, ``test-rob-q-random-start``, ``top-q8-split-q``,
       ``top-order-q8-q`` (assertions in ``ion_dequant`` check the order at
       the top level)
     - ``ion_q8_row_mod32_0``, ``ion_q8_row_mod32_16``
   * - SLVERR or DECERR on either read of a split Q8 row, and a row's error
       on every group of that row
     - ``top-q8-split-q``, ``top-q8-errors-q``, ``top-errors-q8-q``,
       ``test-rob-q``, ``test-dequant``
     - ``ion_q8_split_first_part_error``,
       ``ion_q8_split_second_part_error``, ``ion_cg_error.x_access_resp``
   * - Index past the row count, empty bags and bags over 4,096 rows on Q8
       tables
     - ``top-q8-errors-q``, ``top-errors-q8-q``
     - ``ion_cg_status``
   * - Abort of a ring streaming Q8 rows, between the two reads of a split
       row among others
     - ``top-q8-abort-q``, ``top-abort-q8-q``, ``test-stream-q``
     - ``ion_cg_status.cp_status.aborted``
   * - Reset with 128 Q8 row reads outstanding, and reset of the
       dequantizer in mid-traffic
     - ``top-reset-outstanding-q8-q``, ``test-dequant``,
       ``test-dequant-random-start``
     - ``ion_reset_all_reads_out``, ``ion_all_reads_out``
   * - Resets of one, two and three cycles while weighted-sum jobs stream Q8
       rows through the dequantizer and the accumulator lanes, and bfloat16
       rows through the accumulator lanes
     - ``top-short-reset-q8-q``
     - ``ion_first_cycle_read``
   * - One group per cycle through the dequantizer, its queues filling
       under backpressure
     - ``test-dequant`` (rate and stall phases), ``top-q8-rate-q``, which
       fails where the share of cycles in which the accumulator takes a
       group is below 85% at any of its four dimensions
     - ``ion_q_dequant_in_full``
   * - Read data utilization of bfloat16 tables and the cost of commits in
       build Q, on the stimulus, seeds and limits of ``top-util``
     - ``top-util-q``
     - none
   * - Read data share of rings 0 to 6 in build Q while ring 7 is paused,
       drained, rebased and resized, as in ``top-traffic-util``
     - ``top-traffic-util-q``
     - none
   * - The accumulator's hazard wait, reached by rows of a poisoned bag
     - ``top-bq3-q``, ``top-bq3`` (build S), ``test-accum-q``
     - ``ion_q_accum_hazard_wait``, ``ion_accum_hazard_wait_cover``
   * - Q8 bags built to cancel, within the error bound
     - ``top-q8-cancel-q``
     - none

Deliberate test bugs
--------------------

A deliberate test bug is a one-line fault planted in a copy of the design
under the build folder, never in the sources, to show that a check fails when
the design breaks the rule that it checks. The mutant tables in
``dv/mutants`` hold each one with the test that must fail, and ``make
mutants`` runs them all. Most rows are drawn at random by
``dv/mutants/draw.py``. The rows below were placed by hand.

.. list-table::
   :header-rows: 1

   * - Row
     - Fault
     - Test that fails
   * - ``h001`` of ``dv/mutants/mutants_focus.tsv``
     - The index streamer's address stage issues no read for the rows of a
       bag that follow an index past the row count.
     - ``top-errors``, by its read order check alone, which reports each
       skipped row. ``top-traffic-1`` fails in the same way.

To run one row, give its table and id:

.. code-block:: sh

   python3 dv/mutants/run.py --table dv/mutants/mutants_focus.tsv --only h001 \
       --jobs 1 --venv build/venv --build build/mutants

Known gaps
----------

The replay of ``dv/py`` does not read the dump of ``top-reg-events``, which
writes no bag. The non-finite and tie classifications look only at
the bags described above, so they can miss an event in a larger bag.

Some branches and lines are reported missed by ``make coverage``, and none of
them is excluded:

- In both builds, the arms of the order checks in ``ion_ctrl_admit`` and
  ``ion_memport`` that only a broken order takes.
- In build S, the arm of the reorder buffer's shadow tag state that frees
  the tag of a joined Q8 read, because only a Q8 row has one.
- In build Q, the abort of a job whose walk waits for its next bag. Only
  ``top-reset-mid``, a build S test, reaches it.
- In build Q, a rebase of the upper descriptor or completion address of an
  enabled ring, refused, and a ``STAGE_DIM`` write without its second byte.
  Only ``top-reg-events``, ``test-ctrl-seed2`` and
  ``test-ctrl-random-start`` make these writes, and they run in build S
  only.

The check of the row read order takes the rows that each job must read from
the reference model's outcome and walks the reads on AR through them in issue
order. It lets a job stop early only where the specification does: an aborted
job within the first bag that it did not write, and a job stopped by a failed
metadata beat within the rows of its discarded bag that come before the failed
entry. It takes the bags that an aborted job wrote from the job's output
writes, because the testbench does not see when the abort reached the job, so
it cannot tell a job aborted at admission, which reads no row, from one aborted
while it streamed its first bag. Where a job may stop and the next job begins
with the same row, the check follows both ways of splitting the reads until a
later read rules one out. It reports how often two ways met in one state,
which leaves open the job of the reads before that point. It does not compare
the ID of each row read with its place in the issue order. It checks that a job
reads a version that its outcome allows, and never an older one than a job
admitted before it, but not that it is the version active in the cycle of its
admission, which the testbench does not see.

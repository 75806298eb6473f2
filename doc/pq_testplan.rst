PQ retrieval engine test plan
=============================

The PQ retrieval engine is verified by self-checking simulation of its top
level against one transaction-level model, and by an independent NumPy replay
of every job that the tests run. Both are written from the interface
specification. You run each test as its own make target, and ``make test``
runs them all.

Reference model
---------------

The model (``dv/pq/model/ion_pq_ref_pkg.sv``) takes a job as its query,
codebook, segments, codes and identifier rules, and computes the lookup table,
every item's score, the order key and the ``min(k, items)`` best results with
their identifiers, as the specification's arithmetic and ranking sections
give them. Its binary32 steps (``add``, ``mul``, ``mul2``, the element term
and the pairwise tree) are C functions in ``dv/pq/model/ion_pq_fp.c``, called
over DPI. The C file is built with ``-O2`` and refuses extended evaluation of
``float``.

The replay (``dv/pq/pq_replay.py``) reads a test's dump and recomputes the
same results with NumPy: bfloat16 through ml-dtypes, exact products in
float64 rounded once to float32, float32 sums in the fixed tree, and its own
order key and sort. It shares no code with the model.

Top-level testbench
-------------------

``tb_ion_pq_top`` instantiates ``ion_pq_top`` with the gather engine's AXI4
and AXI4-Lite structs, so that it reuses that bench's memory model, register
driver and interfaces. The block's 4-bit IDs sit in the low bits of the
5-bit ID field, and its 12-bit register addresses in the low bits of the
16-bit address. The memory model (``ion_pq_axi_mem``) extends the gather
engine's model. It answers every read after 150 to 300 cycles by default,
returns reads of one ID in order and of different IDs in any order, stalls
AR, AW and W at random, leaves gaps on R, delays write responses, and answers
SLVERR or DECERR on the beats that a test names. Write data lands in memory
under its strobes.

The scoreboard (``dv/pq/ion_pq_tb_pkg.sv``) follows each job from its
descriptor fetch to its completion record and checks:

- every descriptor read (ARID 8, the next ring slot, at most four
  descriptors, never past the ring's end);
- every segment table read (ARID 9) and data read (ARIDs 0 to 7 in turn)
  against the in-order stream of the fetched jobs: query, codebook, then the
  code beats of each segment, each beat read once, a job's stream cut short
  only after its read error or an abort;
- every identifier read (ARIDs 10 to 15 in turn, one beat) against the beats
  that the job's results need, one read per result with an identifier array;
- at most 512 data beats outstanding, every burst INCR of 32-byte beats
  within one 4 KB page, and the burst lengths of each kind;
- every result byte, bit for bit against the model, with no byte written past
  the last result and none after the job's completion record;
- every completion record (cookie, status, count, ring index and zero bytes)
  in ring order at its slot, written only after every read of its job
  retired and every result write was answered;
- the interrupt within 8 cycles of each answered completion while bit 0 is
  enabled, and at rest ``CPL_IDX``, ``CONS``, ``PROD``, ``JOBS``, ``ERROR``,
  ``ITEMS``, ``INSERTED``, ``BUSY``, ``IRQ_CAUSE`` and ``irq_o``.

Each read of ``CPL_IDX`` is checked against the completion writes answered so
far. Assertions in the testbench check that ``RREADY`` is high in every cycle
out of reset, that AR, AW and W hold until accepted, that register responses
hold until accepted, and that every valid and ready output and ``irq_o`` are
low in reset. A cycle watchdog ends a hung test as a failure.

A job fetched before an abort may end normally or aborted. The scoreboard
requires the aborted outcome when the job had not issued all its data reads
when the abort was answered, and the normal one when its results had started.
An aborted record must have status ``aborted``, optionally with the job's own
read error or ``invalid_desc``, a count of zero and no result bytes.

Tests
-----

Every test of the whole block runs from a random two-state start of
``ion_pq_top``. ``pq-smoke-plain`` runs the smoke test from the simulator's
own start. Each writes ``build/pq/<name>/<test>.dump``, which its
``py-pq-replay-<name>`` target replays after all tests ran.

.. list-table::
   :header-rows: 1

   * - Target
     - What it checks
   * - ``pq-fp-steps``
     - the C steps against hand cases: products below and past the normal
       range (including the design review's PQ-6 cases), NaN, infinities,
       both zeros, ties to even and the pairwise tree
   * - ``pq-model``
     - the model over DPI against hand-ranked jobs (ties, NaN last, −0 and +0
       equal, identifier wrap and arrays, k past the items), with no design
   * - ``py-pq-selftest``
     - the replay's steps and a hand-ranked job
   * - ``pq-scoreboard``
     - the scoreboard on legal traffic of whole jobs, with no design, and on
       17 faults planted one at a time (a skipped, repeated or overlong read,
       a page crossing, a wrong ID, a wrong result bit or a byte past the
       last result, a wrong record count or cookie, an early or out-of-order
       completion, a read still in flight, a stray or missing identifier read,
       a stray write and a fetch past ``PROD``), each of which it must flag
   * - ``py-pq-model-cross``
     - the replay against 48 random jobs of the model alone, special values
       in every third
   * - ``pq-smoke``
     - reset values, the register port rules (unmapped addresses, read-only
       registers, byte strobes, refused ring writes), one small job of each
       metric, and a doorbell while paused
   * - ``pq-shapes``
     - the nine shapes in both metrics
   * - ``pq-k``
     - k of 1, 7, 100 and 256, and k past the job's items
   * - ``pq-segments``
     - 1, 2 and 64 segments, empty segments, jobs of only empty segments
       between full jobs, partial last beats, code, identifier and result
       arrays across 4 KB pages, identifier arrays and bases mixed at a
       latency of 290 to 300 cycles, a ring write refused while the ring is
       disabled but busy, and rings of 4, 1 and 8 that wrap, the ring of 4
       across a page
   * - ``pq-order``
     - twelve random jobs, run again under another memory seed and timing,
       with the same bytes
   * - ``pq-lut-race``
     - first code beats of codes 250 to 255 in every shape and metric, all
       shapes in turn with jobs of only empty segments between, and items in
       improving order
   * - ``pq-special``
     - NaN, infinities, both zeros, subnormal elements, products below and
       past the normal range, and ties, in every dimension and both metrics
   * - ``pq-errors``
     - SLVERR and DECERR on a descriptor, segment table, query, codebook, the
       first, a middle and the last code beat, an identifier read, a result
       write and a completion write, each followed at once by two jobs;
       every kind of invalid descriptor; an invalid descriptor and a failed
       descriptor read behind a job of 16,384 items; an abort of a halted
       ring
   * - ``pq-abort``
     - abort in the segment table, query, codebook, codes, drain and write
       phases, and while paused, each followed by jobs checked bit for bit
   * - ``pq-held-writes``
     - write responses held 2,000 to 4,000 cycles while ten short jobs follow
       one of k = 256 with identifier arrays
   * - ``pq-reset``
     - reset in the segment table, codebook, code and write phases with reads
       or writes outstanding, a register read in the first cycle after each
       reset, the reset values, and jobs after it
   * - ``pq-random``
     - 48 random jobs in batches, with read and write errors, invalid
       descriptors, halts and aborts at random times
   * - ``pq-rate``
     - the read channel figures below

Read channel figures
--------------------

``pq-rate`` runs three jobs of 65,536 items in 8 segments at D = 128, M of 8,
16 and 32, k = 100 and random codes, under latencies of 150 to 300 cycles with
the memory's usual stalls and gaps. For each it prints the share of read data
cycles that carry code beats, from the job's first code beat to its last, and
fails below the specification's 85%. It then runs 32 back-to-back jobs of
4,096 items at D = 128 and M = 16 and prints the share of read data cycles
that carry their query, codebook and code beats. The specification gives no
target for that figure, so it is printed only.

.. list-table::
   :header-rows: 1

   * - Figure
     - Measured
     - Target
     - Make target
   * - code beats in the scan's read data cycles, M = 8
     - 92.5%
     - at least 85%
     - ``pq-rate``
   * - the same, M = 16
     - 93.4%
     - at least 85%
     - ``pq-rate``
   * - the same, M = 32
     - 93.6%
     - at least 85%
     - ``pq-rate``
   * - data beats over 32 back-to-back jobs of 4,096 items
     - 92.0%
     - none given
     - ``pq-rate``

The memory model leaves 5% of the read data cycles empty at random, so no
figure can exceed about 95%.

Known weaknesses
----------------

- The bench runs the block on the gather engine's structs. The block's own
  default structs are exercised only by lint.
- The memory returns a failed beat's own data. A design that used it is
  caught only where that changes a read or a result.
- The cookie of a job whose descriptor read failed is not checked, because
  the specification does not say what that record holds.
- ``ITEMS`` is checked exactly, and ``INSERTED`` between the results' count
  and the items, only where no job since reset failed a read or was aborted.
- The interrupt is checked after each answered completion and at rest, not
  in every cycle against ``IRQ_CAUSE``.
- The scoreboard takes the specification to mean one identifier read per
  result with an identifier array. An engine that shared one read between
  results in the same beat would fail it.
- Each job is given at most one read or write error, so the order in which a
  job's first failure is chosen among several is not tested.

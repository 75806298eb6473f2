PQ retrieval engine design review
=================================

The plan of the PQ retrieval engine was reviewed before its design work by two
reviewers who had only the requirements and the plan. One worked ordinary
operation, errors, abort and job changes, the other recomputed the budgets and
limits. Each finding was worked through a concrete case, and the architecture
and :doc:`pq_interface` carry its fix. The last column names the tests and
assertions that cover the case.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - PQ-1
     - Job n+1's first code beat is released the cycle after its last
       codebook beat, while the builder still holds 8 to 21 cycles of
       entries. Codes 251 to 255 in the first code beats read job n's
       entries, and the one-port banks see a read and a write in one cycle.
     - high
     - Job n+1's first code beat, or its end token, is released only after
       the builder's last table write of that job has retired. The builder
       writes job n+1's table only after job n's end token has passed the
       scanner's lookup stage.
     - ``pq-lut-race`` (back-to-back jobs whose first code beats hold codes
       250 to 255, every shape and metric), ``test-pq-reader`` (late table
       completion holds code beats), ``test-pq-lut`` (first codebook beat held
       behind an end token); assertions that no bank is read and written in
       one cycle (scanner and one-port wrapper)
   * - PQ-2
     - A job whose segments are all empty has no last code beat, so the next
       job's codebook waits at the buffer's head for ever. A code read error
       near the end of a job leaves the rest discarded with the same hang,
       or, if the list is cleared when the error arrives, later beats of the
       failed job land in the next job's list. Abort is the same.
     - high
     - Every job, empty, invalid, failed and aborted included, ends with an
       end token in the in-order stream that carries its final status. Beats
       of a failed job after the error are released as bubbles. The builder
       gate, the list's drain or discard and the completion act on the token
       only.
     - ``pq-segments`` (jobs of only empty segments between full jobs),
       ``pq-errors`` (SLVERR and DECERR on the segment table, query,
       codebook, first, a middle and the last code beat, each with the next
       job's reads in flight and followed by a job checked bit for bit),
       ``pq-abort`` (abort in each phase), ``test-pq-reader``
   * - PQ-3
     - Job 0 has k = 256 and identifier arrays and its write responses are
       held back for 3,000 cycles, so job 1 (k = 1) cannot drain into the
       result buffer, and job 2's candidates reach the filter while the list
       still holds job 1's entry.
     - high
     - Job n+1's candidates enter the list only after job n's drain or
       discard has finished. They wait in the queues, and the queue credits
       stall release.
     - ``pq-held-writes`` (write responses held back for thousands of cycles
       while short jobs follow a long one), ``test-pq-topk`` (held drains,
       credit accounting)
   * - PQ-4
     - The output unit held one table of identifier rules while the reader
       runs ahead up to about four jobs, so job A's winners were resolved
       with job B's rules.
     - high
     - The output unit keeps the rules of four jobs in flight in job slots,
       and the reader's segment table fetch waits for a free slot.
     - ``pq-segments`` (identifier arrays and bases mixed across back-to-back
       jobs at the largest latency), ``pq-random``
   * - PQ-5
     - A job of k = 0 queued behind a 65,536-item job completed at once, so
       the completion index moved past the long job before its results were
       written, and two units wrote completion records.
     - medium
     - Invalid jobs, and jobs whose descriptor read failed, travel down the
       pipeline as jobs with no reads, and the output unit writes every
       completion in ring order.
     - ``pq-errors`` (an invalid descriptor and a failed descriptor read
       behind a long job, with completion order and the long job's results
       checked)
   * - PQ-6
     - q = 1.5·2^-75 and c = 2^-74 give q·c = 1.5·2^-149, which rounds, so
       −2 times the rounded product differs from rounding −2qc once, and
       q = c = 2^64 overflows. A rule that products are exact lets the RTL
       and the replay disagree.
     - medium
     - Each product is one round-to-nearest-even of the exact value, with
       subnormals kept and overflow to infinity, and the L2 term's −2qc is
       one rounding of the exact value.
     - ``pq-fp-steps``, ``test-pq-lut`` (these operands and products below
       and past the normal range, in both metrics), ``pq-special``
   * - PQ-7
     - An L2 job with d = 16 and empty segments is followed by an
       inner-product job with d = 2, whose shorter builder path catches up
       with the previous job's last writes, so two writes meet on one bank.
     - medium
     - Every builder path takes the same number of cycles whatever the metric
       and shape, padded with registers, never by adding +0. With the PQ-1
       gate, the two builds can only overlap after a job whose codebook
       stopped on a read error or abort before its last beat.
     - ``pq-lut-race`` (jobs cycling through the nine shapes and both metrics
       with empty segments between), ``test-pq-lut`` (jobs stopped part way
       through the codebook, followed by other shapes); assertions of one
       write per bank per cycle and of the builder's constant latency
   * - PQ-8
     - 256 results of 8 bytes written from an address ending 0x1F00 make one
       burst across a 4 KB page.
     - low
     - The output unit splits result writes at 4 KB.
     - ``pq-segments`` (result, code and identifier arrays across 4 KB
       pages, with the memory model failing any burst that crosses one);
       page assertions in the memory port and the output unit

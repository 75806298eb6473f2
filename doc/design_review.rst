Design review
=============

The plan of the block was reviewed before any design work by reviewers who had
only the requirements and the plan. Each finding was worked through a concrete
case, and the architecture and this specification carry its fix. A second
reading of the plan added the R rows. The M rows come from the Murphi models
described in :doc:`models`. The V rows come from the tests and reviews of
the RTL. The BQ rows come from a review of the build Q plan by one reviewer who
had only the requirements, the plan and the build S specification.

The last column names the test or run that covers the case. A case whose test
is not yet in the suite says so.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - A ring of weight 4 fills the shared descriptor queue and is then
       paused. Admission takes only the queue head, so every ring stops, and a
       drain reports done with four descriptors stranded.
     - high
     - Pause, drain and abort act on fetch only. Fetched and in-flight
       descriptors are always admitted, an aborting ring's as aborted. Drained
       means no fetch outstanding, nothing queued and no job uncompleted.
     - ``test-ctrl`` (pause, drain and abort with descriptors queued),
       ``top-ring-ops``
   * - DR-2
     - A job with an invalid table behind a long job completes at once and
       advances the completion index early. An aborted job that never streamed
       sends no job-end token, so its version never retires.
     - high
     - Every admitted job sends a job-end token through the streamer and the
       reorder buffer and completes in order through the merge unit. The
       job-end release drops the version hold.
     - ``test-stream`` (failed and aborted jobs), ``top-invalid-behind-long``,
       ``top-abort-commit``
   * - DR-3
     - A 9-row bag at D = 64: the merge reads partial 0 before row 8's Kahan
       write lands and uses a stale pair.
     - high
     - The bag-end token travels down the accumulator pipeline and the bank
       passes to the merge unit only when it leaves the write stage.
     - ``test-accum`` and ``test-accmerge`` (bags of 1, 7, 8, 9 and 17 rows
       at D = 64 and 256)
   * - DR-4
     - A bf16 output row, an index array or a descriptor fetch crosses a 4 KB
       page or the ring's end in one burst.
     - high
     - Every requester keeps each burst within a page, descriptor fetches end
       at the ring's end, and the memory port asserts the rule.
     - memory port assertion, the top-level memory model in every top-level
       test, ``test-stream`` (arrays across pages), ``test-ctrl`` (fetch split
       at the page and the ring's end)
   * - DR-5
     - Two rows of 0x7F7F in sum mode overflow at a leaf node, and the TwoSum
       error inf - inf turns the result into NaN instead of +inf.
     - medium
     - At every node and the final addition an infinite sum whose inputs hold
       no NaN and no opposite infinities forces the compensation to +0.
     - ``test-accmerge`` (overflow at each tree level)
   * - DR-6
     - After reset a table's staged slot has never been active, so its first
       commit waits forever for that slot to retire.
     - medium
     - Reset leaves both slots free, versions are tracked by generation, and a
       version that never existed raises no event.
     - ``test-vermgr`` (first commit for one and for all 64 tables)
   * - DR-7
     - A busy table with 15 jobs holding its active version: a commit waits
       about 24,000 cycles, and a deferred mask blocks commits to idle tables.
     - high
     - Job slots record the version they hold. A commit waits only for event
       queue room, never for an older version to retire.
     - ``test-vermgr``, ``top-commits``, ``top-util`` (commits every 2,000
       cycles)
   * - DR-8
     - One-bag 20-row jobs at 128 dimensions: a streamer that looks one job
       ahead exposes the metadata latency and reaches only 53% to 61%
       utilization.
     - high
     - Metadata fetch runs ahead across admitted jobs, and the three arrays
       are fetched at once.
     - ``test-stream`` (one-bag 20-row jobs at full rate), ``top-util``
   * - DR-9
     - The job table and the per-tag data have more readers than a 1R1W tile
       allows.
     - medium
     - The per-tag buffer base and the job table stay in flops, and the
       release-only fields go in issue order into 1R1W tiles.
     - ``make synth`` (storage against the plan; the release queue takes 4
       tiles because tokens take entries of their own)
   * - R-1
     - A staging write lands while a commit of that table waits for event
       room, so the commit activates a torn or unreviewed descriptor.
     - high
     - Staging writes to a table in a pending commit's mask are refused with
       ``ERROR[0]``, up to and including the applying cycle, and a staging
       write copies the whole descriptor in one step.
     - ``test-vermgr`` (staging refused while pending)
   * - R-2
     - A job stopped in mid-bag by an abort or a metadata error leaves an open
       bag whose poison and partial state leak into the next job's first bag.
     - high
     - A stopped bag ends with a bag-end token marked discard, which frees the
       bank and writes nothing.
     - ``test-stream`` (abort and metadata error in mid-bag),
       ``test-accmerge`` (jobs stopped in mid-bag), ``top-abort``,
       ``top-errors``
   * - R-3
     - A descriptor read error on one of two descriptors in a burst: the
       failed descriptor never becomes a job, so the next job's completion
       takes its place.
     - high
     - An unreadable descriptor is admitted in its place with
       ``desc_read_err`` and no bags, and the ring halts.
     - ``test-ctrl`` (descriptor read error on one ring), ``top-desc-err``
   * - R-4
     - A ring of size 4 whose host reads completions slowly: records of jobs 4
       to 7 overwrite those of jobs 0 to 3 before they are read.
     - medium
     - The specification binds the host: the producer index must not lead the
       completion records read by more than the ring size.
     - no test: a rule for software
   * - R-5
     - A build Q row split at 4 KB has its scale and bias in the second read,
       which may not have returned when the first is released.
     - medium
     - A Q8 row is released only when every beat of it has arrived, both
       reads of a split row included, and its last beat, which holds the scale
       and bias, leaves first. Both reads of a split row are always issued.
     - ``test-rob-q`` (every split point at every width, out-of-order returns
       and errors on either part), ``test-stream-q`` (abort between the two
       reads), ``top-q8-split-q``, ``top-q8-abort-q`` and the Q8 proof of
       ``make formal``
   * - R-6
     - The job gave no index count, so index prefetch either overruns the
       array into an unmapped page or waits for the offsets.
     - high
     - The descriptor carries ``num_indices``. Index and weight fetches stop at
       it, and an offset past it fails the job with ``bad_offsets``.
     - ``test-stream`` (offsets past the index count, arrays at a page end)
   * - M-1
     - A table is committed twice without a staging write in between. The
       first version retires, then a third commit makes its descriptor active
       again as a new generation, and jobs read retired memory.
     - high
     - A commit marks the old active slot not valid, so a commit with no new
       staging write removes the table.
     - ``versions`` model, ``test-vermgr``
   * - M-2
     - The generation counter wraps onto a version whose retire event is still
       queued, so two events name the same version.
     - low
     - The specification forbids a commit whose new generation equals that of
       an unpopped version. The engine does not check it.
     - ``versions`` model, no test: a rule for software
   * - M-3
     - A released hold pushes its event into room that an applied commit has
       reserved, and the commit's events no longer fit.
     - high
     - A released hold needs an entry that is neither in use nor reserved.
     - ``versions`` model, ``test-vermgr`` (event queue full)
   * - M-4
     - A job-end release drops the last hold of a table's active version in
       the cycle in which a commit of that table applies. The commit sees the
       version held and the release sees it active, so it never retires.
     - high
     - A commit never applies in a cycle in which a hold is dropped.
     - ``versions`` model, ``test-vermgr`` (commit and drop together)
   * - M-5
     - The engine is reset alone with a read outstanding, and the old beat
       returns for a tag that is not outstanding.
     - medium
     - The memory subsystem must be reset with the engine, as the
       specification states.
     - ``rob`` model, ``test-rob`` (one-beat read across reset),
       ``top-reset-outstanding``
   * - M-6
     - Three bf16 reads take tags 0 to 2 and are released, then a Q8 row
       split after its first beat takes tag 3 and returns. Its second read has
       not been issued yet, but tag 0's done flag is still set from the
       earlier read, so the row would be released without its last beat.
     - high
     - A split row is complete only once its second read has been issued and
       has returned. The read tracker looks at the second tag's done flag only
       after the allocator has moved past it.
     - ``rob_q`` model, ``test-rob-q`` (second reads issued long after their
       first reads have returned, with tags reused)
   * - M-7
     - A Q8 row split before its last beat takes slots 0 to 1 and 2, and a
       bf16 read takes slots 3 to 4. Freeing each read when its own beats have
       left frees the second read first, because the last beat leaves first,
       and a later read can then take slot 0 over an unreleased beat.
     - high
     - Where the second read holds only the last beat, it takes no release
       entry, and both reads' tags and beats are freed together with the
       first read. Otherwise the second read still frees after the first.
     - ``rob_q`` model, ``test-rob-q`` (rows whose second read is the last
       beat alone, and the buffer full of Q8 rows)
   * - V-1
     - A bag of rows [1, -1, six zeros, 1.5 x 2^-24]: the first text of the
       Kahan step kept the compensation as the negated error, while the merge
       node adds compensations as errors, so every partial's correction was
       applied with the wrong sign and roughly doubled its rounding error.
     - high
     - The Kahan step keeps the compensation with the sign of a node's error
       (``y = add(p, c)``, ``c = sub(y, z)``), so a pair's value is ``s + c``
       everywhere.
     - ``top-fp-steps``, ``py-selftest`` (compensation sign), ``py-bound-top``
   * - V-2
     - A merged bag whose used partials have a gap, such as partials 0 and 2
       without 1. Row ``i`` goes to partial ``i mod 8``, so only a poisoned
       bag, which is not merged, can leave a gap, and the merge logic for
       absent inputs below present ones could never run.
     - low
     - The merge unit takes the used partials as 0 up to the bag size less
       one and asserts it at its input (``ion_merge_used_contiguous``), and
       the merge node has no inputs for absent operands. The specification
       states it under the merge tree.
     - ``test-accum`` (used partials of every bag record), ``test-accmerge``
       and the top-level tests (the assertion)
   * - V-3
     - The merge result buffer of 16 entries of 512 bits is mapped to eight
       register-file tiles of 128 entries, so 112 rows of every tile are
       never used.
     - low
     - The RAM wrapper picks the tile shape by depth. An array of up to 32
       entries is tiled with the 32-entry register file of 46 bits, and a
       deeper one with the 128-entry tile. The buffer keeps its 512-bit word,
       because single-row bags write and read one result a cycle. A beat of
       three partials holds room for its result for at least 35 cycles from
       its start, and such beats start every 3 cycles, so at least 12 results
       must fit. Those 6,144 bits are over the 4,096-bit limit for flops. The
       buffer now takes 12 tiles of 32 entries, with 16 of their 32 rows
       used, and the 40 bits of padding are masked off on write.
       ``make synth`` counts 989 µm² for the 12 tiles, against 2,202 µm² for
       the eight large tiles.
     - ``test-ram-macros`` (16 × 512 and 32 × 140 arrays on the small tile,
       33 × 130 on the large one), ``make synth`` (storage against the plan,
       12 ``fakeregfile_32x46`` tiles), ``test-accmerge`` (merge rate of bags
       of 1 to 8 rows)
   * - V-4
     - A job of bags of 10, 4,100 and 10 rows with a failed index beat inside
       the long bag. The error table gave two outcomes, a poisoned long bag
       with the rest of the job running, or a metadata read error that stops
       the job, because the index entries of a long bag are fetched ahead of
       row issue like any other.
     - medium
     - The specification states that the index and weight entries of every
       bag are read, a long bag's included, so a failed beat among them is a
       metadata read error. The long bag is discarded when the failed entry
       lies in it, and written as poisoned when the entry lies in a later bag.
       The reference model follows it.
     - ``top-long-bag-meta-err``, ``top-long-bag-meta-cases``,
       ``top-traffic-139`` and the model's own checks in ``top-ref-model``
   * - V-5
     - A job whose offsets decrease at bag 2, with a failed index beat that
       holds only entries after bag 1. The error table said that an error on
       an index read fails the job, but the streamer fetches index beats ahead
       up to the index count and drops those of a job that has ended, so the
       beat is read or not depending on how far the fetch ran ahead, and no
       bag ever uses it. The same holds for the entries past the last bag when
       the index count exceeds the offsets' span.
     - low
     - A failed metadata beat is reported only when the engine reaches one of
       its entries in streaming order. A beat wholly past the last entry that
       the job uses sets no status bit and discards no bag, whether or not it
       was read. The RTL already behaved so and the reference model already
       followed it, and the specification now states it.
     - ``top-meta-err-unused`` and the model's own checks in
       ``top-ref-model``
   * - BQ-1
     - Q8 rows of 128 dimensions released at one beat per two cycles. The
       beat of scale and bias takes a slot and gives no group, so the
       accumulator gets 8 groups in 10 cycles (80%), 67% at 64 dimensions.
     - medium
     - Release is paced by the dequantizer's group slots through a short
       credited queue. A beat costs as many cycles as it has groups, so a
       beat without codes costs none.
     - ``test-dequant`` (one group per cycle at every width), ``top-q8-rate-q``
       (the accumulator's share of cycles with a group at 64, 80, 128 and 256
       dimensions)
   * - BQ-2
     - Weighted sum, one row, code 1, scale 0x3F800001, bias -1.0 and weight
       0x3F81. Folding the weight into scale and bias before dequantizing
       gives 2^-23 where the exact product is 2^-23 + 2^-30.
     - medium
     - Each element is dequantized first, independent of the weight. In
       weighted mode the product is carried as a pair, and its rounding
       remainder is added into the new compensation by a fifth addition.
     - ``top-fp-steps``, ``top-ref-model``, ``top-q8-directed-q`` (this case
       and others like it), ``test-accum-q``, ``py-bound-stim`` and
       ``py-bound-top`` over Q8 bags built to cancel
   * - BQ-3
     - Sixty-four dimensions and a 9-row bag whose rows 1 to 7 are out of
       range. The poison tokens carry no groups, so row 8 reaches partial 0
       before row 0's Kahan write has landed.
     - low
     - The accumulator's hazard wait holds such a read in both builds. The
       revisit bound is stated for rows that carry groups.
     - ``top-bq3`` and ``top-bq3-q`` (bit-exact, with a cover point on the
       hazard wait)
   * - BQ-4
     - An 80-dimension Q8 row releases its last beat, which holds 16 codes
       beside the scale and bias, first. A dequantizer that took only the
       scale and bias from it would never write elements 64 to 79.
     - low
     - The codes of the first released beat leave as the row's last group
       when the dimension is an odd multiple of 16.
     - ``test-dequant`` and ``top-q8-dims-q`` (every width from 64 to 256 in
       steps of 16)

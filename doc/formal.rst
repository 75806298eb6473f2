Formal proofs
=============

SymbiYosys proves the ordering, ownership and progress rules of the read
tracker, the version manager, the control unit, the memory port and the
shared FIFO of Ionia-EMB on their RTL at reduced sizes. The PQ retrieval
engine's sorted list, top-k unit and reader data buffer are proved the same
way, as the section `PQ retrieval engine`_ describes. Each proof is a wrapper in
``dv/formal`` that instantiates one unit with a reduced value of the
configuration struct ``ion_cfg_t``, drives its inputs by the rules of the
units around it, keeps the shadow state that a property needs, and states
each property as an immediate assertion. The same properties are written as
concurrent assertions with the prefix ``ion_`` at the end of the unit's RTL,
or in its unit testbench where they need a model of memory, so the unit and
top-level tests check them in simulation too.

Run every proof with::

    make formal

The target runs each proof as one task of a ``.sby`` file, two at a time,
with a limit of 240 s each (``FORMAL_JOBS`` and ``FORMAL_TIMEOUT`` change
them). A proof passes only where sby exits with status 0 and its status file
reads ``PASS``. A counterexample, an undecided induction, a time-out or a tool
that does not run fails the target. Logs and traces go to ``build/formal``.

The proof front end reads immediate assertions and one-expression clocked
assertions only, so the proofs read the RTL with ``SYNTHESIS`` defined. The
concurrent assertions of each unit sit inside an ``ifndef SYNTHESIS`` block
for that reason, and synthesis skips them in the same way.

Modes
-----

Three modes are used:

- PDR (``abc pdr``) finds an inductive invariant by itself. Its pass holds
  for every reachable state, without a depth.
- k-induction (``smtbmc`` with bitwuzla) checks the properties from reset to
  the stated depth, then shows that any run of that length through states
  that meet every assertion, started from an unconstrained state, meets them
  in the next cycle. The wrappers add the invariants that make this step
  hold (fill levels and pointers of FIFOs, holder counts, the order of
  entries in flight). Its pass is unbounded.
- BMC (``abc bmc3``) checks every run from reset up to the stated number of
  cycles and proves nothing beyond it.

Every proof starts from reset, with ``rst_n`` low in the first cycle and high
after it, except the PQ reader's, which start from any idle state. A run of
the gather engine's proofs with ``make formal`` took 6 min 48 s with two
proofs at a time on the 8-core build machine. The PQ engine's proofs are
timed in their own section.

Results
-------

.. list-table::
   :header-rows: 1

   * - Proof
     - Unit
     - Sizes
     - Mode
     - Depth
     - Result
   * - ``ion_fifo-depth4``, ``ion_fifo-depth3``
     - ``ion_fifo``
     - 4 and 3 entries of 8 bits
     - PDR
     - unbounded
     - pass
   * - ``ion_rob-order``
     - ``ion_rob``
     - 4 tags on 2 IDs, 16 buffer beats, 4 release entries
     - k-induction
     - 2, unbounded
     - pass
   * - ``ion_rob-data``
     - ``ion_rob``
     - as above
     - BMC
     - 13 cycles
     - pass
   * - ``ion_rob-return``
     - ``ion_rob``
     - as above
     - BMC
     - 12 cycles
     - pass
   * - ``ion_rob-return_induction`` (on request)
     - ``ion_rob``
     - as above
     - k-induction
     - 2, unbounded
     - pass
   * - ``ion_rob-tags``
     - ``ion_rob``
     - as above
     - k-induction
     - 2, unbounded
     - pass
   * - ``ion_rob-progress``
     - ``ion_rob``
     - as above
     - BMC
     - 20 cycles
     - pass
   * - ``ion_rob_q-stream``
     - ``ion_rob`` (build Q)
     - 4 tags on 2 IDs, 16 buffer beats, 4 release entries, Q8 rows of 4 to 7
       groups
     - k-induction
     - 2, unbounded
     - pass
   * - ``ion_rob_q-slots``
     - ``ion_rob`` (build Q)
     - as above
     - k-induction
     - 2, unbounded
     - pass
   * - ``ion_rob_q-order``
     - ``ion_rob`` (build Q)
     - as above
     - BMC
     - 14 cycles
     - pass
   * - ``ion_rob_q-data``
     - ``ion_rob`` (build Q)
     - as above
     - BMC
     - 14 cycles
     - pass
   * - ``ion_rob_q-progress``
     - ``ion_rob`` (build Q)
     - as above
     - BMC
     - 17 cycles
     - pass
   * - ``ion_rob_q-reach``
     - ``ion_rob`` (build Q)
     - as above
     - cover
     - 16 cycles
     - every cover reached
   * - ``ion_vermgr-hold``, ``-commit``, ``-queue``
     - ``ion_vermgr``
     - 4 tables, 4 job slots, 4 events
     - PDR
     - unbounded
     - pass
   * - ``ion_vermgr-events``
     - ``ion_vermgr``
     - as above
     - k-induction
     - 2, unbounded
     - pass
   * - ``ion_ctrl_fetch-progress``
     - ``ion_ctrl_fetch``
     - build S (8 rings, 4 queue entries)
     - PDR
     - unbounded
     - pass
   * - ``ion_ctrl_fetch-once``
     - ``ion_ctrl_fetch``
     - build S
     - k-induction
     - 2, unbounded
     - pass
   * - ``ion_ctrl_admit``
     - ``ion_ctrl_admit``
     - 2 rings, 4 job slots
     - k-induction
     - 2, unbounded
     - pass
   * - ``ion_memport-page``
     - ``ion_memport``
     - build S
     - PDR
     - unbounded
     - pass
   * - ``ion_memport-completion``
     - ``ion_memport``
     - build S, at most 4 write bursts in flight
     - k-induction
     - 4, unbounded
     - pass

FIFO
----

The wrapper follows one entry, chosen by the solver at its push, and counts
the entries ahead of it. The proof shows that the fill level stays within the
depth and matches ``in_ready`` and ``out_valid``, that the followed entry
stays inside the FIFO, and that it leaves with its own data when no entry is
ahead of it. Because the entry is arbitrary, no entry is lost, duplicated or
reordered. The simulation form is ``ion_fifo_fill_flags`` and
``ion_fifo_fill_range`` in the RTL and ``ion_fifo_order`` in the FIFO
testbench.

Read tracker and reorder buffer
-------------------------------

The wrapper feeds the read tracker requests that hold until taken, with reads
of 1 to 16 beats and tokens in any mix. It models memory as a queue of reads
per ID that returns beats in order within an ID and in any order across IDs,
with any response code and any gap. For ``data``, ``return`` and
``progress`` it follows one request, chosen by the solver, through issue,
return and release.

.. list-table::
   :header-rows: 1

   * - Task
     - Properties
     - Simulation form
   * - ``order``
     - Every released unit was issued, and units leave in issue order. Each
       carries the kind, job and bag of the oldest request not yet wholly
       released, and the beats of a read are numbered from its own first
       beat.
     - ``ion_rob_release_order``, ``ion_rob_release_done``, and
       ``ion_rob_release_data`` in the unit testbench
   * - ``data``
     - Each released beat of the followed read carries the data that memory
       returned for that beat, and the error flag of its own read.
     - ``ion_rob_release_data`` in the unit testbench
   * - ``return``
     - Reads leave on AR in issue order with their own ID, address and
       length, no ID has more than its share of reads out, and each returning
       beat is written to the slot reserved for its own tag and beat.
     - ``ion_rob_r_outstanding``, ``ion_rob_r_reserved``,
       ``ion_rob_r_unwritten``
   * - ``tags``
     - A tag is issued only while free and freed only while outstanding, and
       the free tag and beat counts plus the outstanding ones equal the sizes.
     - ``ion_rob_issue_free_tag``, ``ion_rob_retire_live_tag``,
       ``ion_rob_tags_accounted``, ``ion_rob_beats_accounted``
   * - ``progress``
     - Once the followed entry is the oldest and all its beats have returned,
       it releases a unit at least every 6 cycles while the consumer is
       ready, with the buffer full or not.
     - ``ion_rob_release_progress`` (no release gap of 4 cycles or more while
       a complete entry waits)

For ``order`` and ``tags`` the wrapper numbers every request it hands over
and maps each place where a request can wait onto that numbering: the words
of the release queue, the word being read from it, the read-ahead FIFO and
the output register, with the tag, length and buffer base of each read. With
that map the induction step holds for any start state.

The same map, extended to the AR register, the per-ID return counters, the
tag table and the done flags, also proves the ``return`` properties by
induction, as the task ``ion_rob-return_induction``. That proof took 4 min
25 s, which is past the time budget, so ``make formal`` runs ``return`` as
BMC and the induction runs on request::

    make formal FORMAL_PROOFS=ion_rob-return_induction FORMAL_TIMEOUT=600

The ``data`` and ``progress`` tasks are bounded. They would need the map to
cover the data buffer and the release of beats against their return, which
has not been written, and PDR had not converged after two to six minutes on
any of the read tracker tasks. Their depths are those that finish within the
time budget of ``make formal``. A 16-beat read fills the buffer within the
depth of ``progress``, but no run within these depths returns and releases
more than a few reads.

Reorder buffer in build Q
-------------------------

In build Q the reorder buffer holds a Q8 row back until every beat of it has
arrived, releases its last beat first and then the other beats in order. The
wrapper ``ion_rob_q_fv`` instantiates ``ion_rob`` with ``quant`` set and the
sizes of the build S proofs. It feeds requests that hold until taken, in any
mix of tokens, bfloat16 reads of 1 to 16 beats and Q8 rows of 4 to 7 groups
(3 or 4 read beats, with ``D mod 32`` either 0 or 16). A Q8 row is one read or
is split after any of its beats, and the second read is the next request,
whenever it comes, with the same token fields and the rest of the row's beats.
Memory returns beats in order within an ID and in any order across IDs, with
any response code on either read of a split row.

For the bounded tasks the wrapper follows one request chosen by the solver, a
whole Q8 row when it picks the first read of one. It counts the units released
ahead of it, the beats that memory returned for both of its reads and the
error of each read, and keeps a mask of the row beats released so far, so a
beat that leaves twice or not at all fails a check.

.. list-table::
   :header-rows: 1

   * - Task
     - Properties
     - Simulation form
   * - ``stream``
     - Every Q8 row leaves as beat ``G >> 1`` first, then beats 0 to
       ``(G >> 1) - 1`` in order, each once, with no other unit between them
       and with the token fields of its own row.
     - ``ion_rob_q8_last_first``, ``ion_rob_q8_beat_order``, and
       ``ion_rob_release_data`` in the unit testbench for the token fields
   * - ``slots``
     - The first release of a Q8 row reads the slot of its last beat, every
       later release reads the slot of its own beat in its own read, no beat
       stays reserved once every tag is free, and the tail tag of a joined
       row is outstanding when it is freed. The ``stream`` properties hold as
       well.
     - ``ion_rob_q8_lead_slot``, ``ion_rob_q8_beats_idle``,
       ``ion_rob_q8_joined_live``, and ``ion_rob_release_data`` in the unit
       testbench for the slot of each later beat
   * - ``order``
     - Nothing leaves that was not requested. The followed request leaves
       with its own token fields, and a Q8 row leaves only after every beat of
       both its reads has returned, with beat ``G >> 1`` first and then beats
       0 to ``(G >> 1) - 1``, each exactly once. On every row, the first
       release finds every slot of the row written.
     - ``ion_rob_q8_row_arrived``, and ``ion_rob_release_data`` in the unit
       testbench for the followed row
   * - ``data``
     - Each released beat of the followed request carries the data that
       memory returned for that beat of its own read, and the error flag of
       that read, so the two reads of a split row can differ.
     - ``ion_rob_release_data`` in the unit testbench
   * - ``progress``
     - Once the followed request is the oldest and all its beats have
       returned, it releases a unit at least every 4 cycles while the
       consumer is ready. A wait of 3 cycles is reached, so the bound is
       tight.
     - ``ion_rob_release_progress`` (no release gap of 4 cycles or more while
       a complete entry waits)
   * - ``reach``
     - Covers that the depths above release a whole unsplit row, a row split
       before its last beat with an error on the second read only, a row
       whose second read holds only the last beat with an error on the first
       read only, a whole 4-beat row, a first release with the buffer full,
       and a wait of 3 cycles.
     - none

The RTL states its Q8 checks as single expressions, but they sit with the
other concurrent assertions inside the ``ifndef SYNTHESIS`` block and read
shadow state declared there, so the proof front end cannot read them. The
wrapper keeps the same shadow state and restates each check under the same
name as an immediate assertion. The unit testbench runs the RTL's own form in
the build Q tests, and its scoreboard checks every released Q8 beat against
the reads that memory returned, which raises ``ion_rob_release_data`` on a
beat that is early, out of order, repeated, missing or read from another
slot.

For ``stream`` the wrapper lists the queue words still to be released in
order (the read-ahead, the word being read and the release queue) and states
the invariants that carry the induction step: the queue and read-ahead
pointers agree with their fill levels, every word has the shape of its kind,
the first part of a split row is followed by its second part or by the open
request pair, and the head word continues the row that the output register
and the released units leave open. ``slots`` adds the tags and buffer slots
to that list. The tags held run in issue order from the oldest, each tag's
slots start where the previous tag's end, the output register and the queued
reads hold these tags in order, a joined first part waits with its row not
complete until its tail is issued, and the release slot is the first queued
read's base plus the beats it has released. With these invariants both tasks
hold for any run.

``order``, ``data`` and ``progress`` are bounded. At 14 cycles a whole row of
3 read beats is released, split or not. A whole row of 4 read beats needs 16
cycles, which ``reach`` shows but ``order`` and ``data`` do not check within
the time budget. Each further cycle of depth costs about three times as long.

Version manager
---------------

The wrapper looks up only free slots, holds a lookup until it is taken, drops
a slot at most once, and keeps the host rule of the specification that a
table is never committed onto the generation of a version that is still held.

.. list-table::
   :header-rows: 1

   * - Task
     - Properties
     - Simulation form
   * - ``hold``
     - A held slot keeps its table and generation until its hold is dropped,
       and a lookup answers with the generation that the slot holds.
     - ``ion_vermgr_hold_stable``, ``ion_vermgr_holders_match``
   * - ``events``
     - A retire event names a version that is no longer active and that no
       other slot holds. One replaced version of one table, both chosen by
       the solver, is pushed at most once, and until then it is either
       pending in the commit's drain or held by a slot.
     - ``ion_vermgr_event_inactive``, ``ion_vermgr_event_unheld``,
       ``ion_vermgr_event_once``, ``ion_vermgr_event_existed``
   * - ``commit``
     - A commit flips the active slot and adds one to the generation of every
       table of its mask in one cycle, and of no other table in any cycle.
       The pending mask is the one the host wrote. A staging write is refused
       exactly when it meets a pending commit's mask, and a refused write
       changes no valid bit.
     - ``ion_vermgr_commit_flip``, ``ion_vermgr_flip_only_at_commit``,
       ``ion_vermgr_stage_refused``
   * - ``queue``
     - No event is pushed into a full queue, and the count never passes the
       depth.
     - ``ion_vermgr_event_fits``, ``ion_vermgr_reserved_fits``

Control and rings
-----------------

``ion_ctrl_fetch`` is proved at build S sizes, with ring bases and sizes held
and memory answering each descriptor read in order, two beats a descriptor,
with any response code. ``ion_ctrl_admit`` is proved with 2 rings and 4 job
slots. Its wrapper presents queue heads that hold until taken and number each
ring's descriptors in order, answers lookups in the next cycle as the version
manager does, and completes jobs in the order they were handed on, as the
merge unit does.

.. list-table::
   :header-rows: 1

   * - Task
     - Properties
     - Simulation form
   * - ``ion_ctrl_fetch-progress``
     - A ring that stays enabled, not paused and with posted descriptors is
       picked before other rings take eight turns, a ring is picked as soon
       as one may fetch and the descriptor queue has room, and a turn that
       starts with room in the queue requests its read two cycles later.
     - ``ion_ctrl_fetch_turn_bound``, ``ion_ctrl_fetch_pick``,
       ``ion_ctrl_fetch_turn_read``
   * - ``ion_ctrl_fetch-once``
     - Descriptors enter the queue once each, in the order of their ring
       index, and each ring's consumer index is the end of its reads.
     - ``ion_ctrl_fetch_seq_order``
   * - ``ion_ctrl_admit``
     - Every job taken from the queue is handed to the streamer once, in the
       order taken, with its own ring and index, and every ring completes its
       descriptors in ring order.
     - ``ion_ctrl_admit_order``, ``ion_ctrl_admit_cpl_order``

The progress bound is given in turns rather than cycles. A turn can start
only once the descriptor queue has room, which depends on how fast admission
takes the queue's head, so a bound in cycles holds only for a stated
environment.

Memory port
-----------

The memory port is proved at build S sizes. Its requesters hold requests until
taken and keep every burst inside one 4 KB page, memory answers each write in
order, and the merge unit offers a completion only while the job's
``wr_busy_o`` flag is low and not in the cycle after one of the job's output
bursts was taken. The wrapper limits the write bursts between acceptance and
response to 4.

.. list-table::
   :header-rows: 1

   * - Task
     - Properties
     - Simulation form
   * - ``page``
     - Every AR and AW burst on the manager port is beat aligned, at most 16
       beats long and inside one 4 KB page.
     - ``ion_memport_ar_page``, ``ion_memport_aw_page``
   * - ``completion``
     - A completion write leaves on AW only after every earlier output burst
       of its job has its B response, and each completion response names its
       own job.
     - ``ion_memport_cpl_after_writes``

Limits
------

- The read tracker's ``data`` and ``progress`` proofs are bounded, and its
  ``return`` proof is unbounded only when run on request, as stated above.
- Of the build Q reorder buffer proofs, the order of release and the slot
  that each beat is read from are unbounded. Arrival, data and progress are
  bounded at 14 to 17 cycles and check whole Q8 rows of 3 read beats only, as
  stated above. An unbounded arrival or progress proof needs the return map
  of the build S ``return_induction`` task extended to Q8 rows, which has
  not been written.
- The read tracker is proved with 4 tags on 2 IDs and 16 buffer beats, the
  smallest buffer that holds one 16-beat read. Larger sizes (8 tags on 4 IDs,
  32 beats) left the bounded tasks at about 11 cycles within the budget.
- The memory port completion proof allows at most 4 write bursts in flight,
  where the port accepts 32.
- The version manager events proof leaves out the wrap of generations, which
  the specification makes a host rule.
- The fetch progress bound counts turns, not cycles.

PQ retrieval engine
-------------------

The PQ engine's proofs use the same wrappers, modes and pass rule. Most of
its sizes are constants of ``ion_pq_pkg`` and ``ion_pq_reader_pkg`` rather
than fields of ``ion_pq_cfg_t``, and that decides how far each unit can be
reduced:

- The sorted list ``ion_pq_topk_list`` takes its cell count and order width
  as parameters, so it is proved with 4 and 8 cells.
- ``ion_pq_topk`` requires the package's 256 list cells, so its proof keeps
  the unit's own logic whole with candidate queues of 2 entries
  (``queue_depth``) and replaces the list by a stand-in whose outputs are
  free.
- ``ion_pq_reader_release`` has no parameter, so it is proved at its full
  sizes (128 tags on 8 IDs, 512 buffer beats, 128 queue entries), and only
  up to a depth.

Run the PQ proofs alone with::

    make formal FORMAL_PROOFS="ion_pq_topk_list-cells4 ion_pq_topk_list-cells8 ion_pq_topk_list-reach ion_pq_topk-order ion_pq_topk-filter ion_pq_topk-reach ion_pq_reader_release-order ion_pq_reader_release-data ion_pq_reader_release-reserve ion_pq_reader_release-progress ion_pq_reader_release-reach"

That run took 2 min 54 s with two proofs at a time on the 8-core build
machine, and every proof passed.

.. list-table::
   :header-rows: 1

   * - Proof
     - Unit
     - Sizes
     - Mode
     - Depth
     - Result
   * - ``ion_pq_topk_list-cells4``
     - ``ion_pq_topk_list``
     - 4 cells, 4-bit order keys
     - k-induction
     - 3, unbounded
     - pass, 3 s
   * - ``ion_pq_topk_list-cells8``
     - ``ion_pq_topk_list``
     - 8 cells, 5-bit order keys
     - k-induction
     - 3, unbounded
     - pass, 8 s
   * - ``ion_pq_topk_list-reach``
     - ``ion_pq_topk_list``
     - 4 cells
     - cover
     - 24 cycles
     - every cover reached
   * - ``ion_pq_topk-order``
     - ``ion_pq_topk``
     - queues of 2 entries, list cut out
     - k-induction
     - 4, unbounded
     - pass, 22 s
   * - ``ion_pq_topk-filter``
     - ``ion_pq_topk``
     - as above
     - k-induction
     - 6, unbounded
     - pass, 34 s
   * - ``ion_pq_topk-reach``
     - ``ion_pq_topk``
     - as above
     - cover
     - 20 cycles
     - every cover reached
   * - ``ion_pq_reader_release-order``
     - ``ion_pq_reader_release``
     - full sizes
     - BMC
     - 9 cycles
     - pass, 43 s
   * - ``ion_pq_reader_release-data``
     - ``ion_pq_reader_release``
     - full sizes
     - BMC
     - 7 cycles
     - pass, 22 s
   * - ``ion_pq_reader_release-reserve``
     - ``ion_pq_reader_release``
     - full sizes
     - BMC
     - 6 cycles
     - pass, 36 s
   * - ``ion_pq_reader_release-progress``
     - ``ion_pq_reader_release``
     - full sizes
     - BMC
     - 10 cycles
     - pass, 69 s
   * - ``ion_pq_reader_release-reach``
     - ``ion_pq_reader_release``
     - full sizes
     - cover
     - 10 cycles
     - every cover reached

Sorted list
~~~~~~~~~~~

The wrapper ``ion_pq_topk_list_fv`` drives the list as ``ion_pq_topk`` does,
and these rules are the list's assumptions:

- clear and shift never come in one cycle, and k is 1 to the cell count;
- k holds from a job's first insertion to its clear;
- a drain step (shift) comes only when no insertion came in the last k
  cycles, and a job drains at most min(k, inserted) entries;
- nothing is inserted from a job's first drain step to its clear;
- order keys are distinct within a job, which the proof needs only for the
  watched key.

The solver picks one order key during reset. Since the last clear, the
wrapper counts the insertions, the insertions whose key ranks ahead of the
watched one, and the drain steps, and it records the payload that came with
the watched key. Because the key is arbitrary, a check about it holds for
every entry.

.. list-table::
   :header-rows: 1

   * - Property
     - Simulation form
   * - Valid entries form a prefix of the chain in rank order, and a cell
       passes on only what ranks after its own entry.
     - ``ion_pq_topk_list_sorted``, ``ion_pq_topk_cell_pass_worse``
   * - Before the drain, once no insertion came for k cycles, cell i of the
       first k is valid exactly when i is below the insertions, and the
       watched key sits in
       the cell of its rank with its own payload, or in no cell of the first
       k when k or more keys of the job rank ahead of it. So the first k
       cells hold the job's best min(k, inserted) entries in order, none lost
       or held twice.
     - ``ion_pq_topk_list_best``, against a sorted reference of the job's
       entries kept beside the list
   * - Every drain step takes the best entry left, the watched one exactly at
       its rank and with its own payload, and never takes it twice.
     - ``ion_pq_topk_list_drain_best``
   * - A clear empties every cell and every entry in flight.
     - ``ion_pq_topk_cell_clear``
   * - From two cycles after a clear until the drain, a valid threshold has k
       entries of the job at or ahead of it: if it ranks ahead of the watched
       key, k inserted keys rank ahead of that key, and if it is the watched
       key, k - 1 do.
     - ``ion_pq_topk_list_worst``, ``ion_pq_topk_list_threshold``

For the induction step the wrapper states what the chain holds at every
cycle: the entries and the entries in flight are what was inserted, less
what left the last cell once every cell held a better entry; an entry in the
pass register of cell i left cell 0 i + 1 cycles ago; during a drain no
entry is in flight and the entries still to leave are the next best of the
job; and the threshold registers hold the k-th cell of the cycle before.

Top-k unit
~~~~~~~~~~

``dv/formal/ion_pq_topk_list_free.sv`` stands in for the list in this proof.
Its outputs are free inputs of the wrapper ``ion_pq_topk_fv``, so the head
and the threshold take any value in every cycle. The ``filter`` task assumes
of them only the list's threshold property above, restated over the
insertions that the unit makes. The ``order`` task assumes nothing about
them.

The wrapper sends jobs in slot order, one beat or end token a cycle, reuses
a slot only after its done was taken, gives every beat and token of a job
the job's k, and sends a beat only with a reader credit for each live item
slot. Order keys are distinct within a job. The solver picks one order key
during reset and one candidate that carries it, when the filter sees it, and
the wrapper follows that candidate into its queue and counts the entries
ahead of it.

.. list-table::
   :header-rows: 1

   * - Task
     - Properties
     - Simulation form
   * - ``order``
     - The list gets what its proof assumes (the rules above). Every
       insertion is of the job that owns the list, and the owner changes only
       at the clear that ends the drain or discard, so a later job's
       candidates wait in the queues. The watched candidate leaves its queue
       once, with its own key and job, into a list that its job owns or that
       is free, and is inserted before its job's clear. The done count is
       min(k, inserted) for an ok token and 0 otherwise, and the drain sends
       that many results in rank order. Credits are accounted, and no queue
       or token entry is pushed while full.
     - ``ion_pq_topk_drain_quiet``, ``ion_pq_topk_insert_fill``,
       ``ion_pq_topk_k_held``, ``ion_pq_topk_one_job``,
       ``ion_pq_topk_job_inserted``, ``ion_pq_topk_job_count``,
       ``ion_pq_topk_done_count``, ``ion_pq_topk_result_order``,
       ``ion_pq_topk_credits_accounted``, ``ion_pq_topk_queue_room``,
       ``ion_pq_topk_token_room``
   * - ``filter``
     - A valid candidate is filtered out only while its own job owns the
       list, and only once k inserted entries of that job rank ahead of it,
       so the filter never drops one of the job's best k.
     - ``ion_pq_topk_threshold_owner`` with the list's
       ``ion_pq_topk_list_threshold``, and the top-k testbench's ranking
       model

The induction step rests on a map of the unit's queues: every queue entry
belongs to the job of the first queued end token whose mark is past it, the
tokens run in slot order from the oldest job, the owner of the list is the
oldest job, the watched key is held at most once per job, and the drain,
result and done registers agree with the insertions counted.

Reader data buffer
~~~~~~~~~~~~~~~~~~

The wrapper ``ion_pq_reader_release_fv`` plays the issuer and the memory. It
pushes bursts of 1 to 16 beats only when ``free_beats``, ``tag_free`` and
``entry_free`` allow, end tokens whenever an entry is free, and any tag
fields. Memory returns each ID's bursts in order, beat by beat, with any
data and response code and any gap, and any ID first. ``lut_done`` comes
only while a codebook's last beat waits for it, credits come back only for
the live item slots of code beats sent, and the shapes, the job status,
``lut_in_ready`` and the credit returns are otherwise free.

A run starts from any idle state rather than from reset: nothing reserved,
issued or queued, each ID's lane at the next tag that will use it, and every
pointer, the tag table, the buffer and the queue holding anything. Reset is
one such state, so a run also covers the wrap of every pointer, with stale
data in the buffer. The solver picks one unit when it is pushed, a beat of a
burst or an end token, and the wrapper counts the units pushed ahead of it
and records its data when memory returns it.

.. list-table::
   :header-rows: 1

   * - Task
     - Properties
     - Simulation form
   * - ``order``
     - The release at which no unit is left ahead of the watched one is that
       unit, with its own slot, kind, job, beat and burst length, and no
       earlier release frees its slot. So units leave in issue order, each
       once, whatever order the IDs return in.
     - ``ion_pq_reader_release_order``, ``ion_pq_reader_release_one``, and
       the reader testbench's check of every released beat
   * - ``data``
     - A beat leaves only after memory returned it, lands in the slot
       reserved for it, and leaves with the data that memory returned and
       the tag of its own burst.
     - ``ion_pq_reader_release_arrived``, and the reader testbench's check
       of every released beat's data and tag
   * - ``reserve``
     - The free slot and tag counts equal the sizes less what is reserved, so
       neither is over-reserved, no slot is freed that was not reserved, and
       a returning beat lands in a reserved slot that holds no beat.
     - ``ion_pq_reader_release_beats_accounted``,
       ``ion_pq_reader_release_tags_accounted``,
       ``ion_pq_reader_release_beats_free``,
       ``ion_pq_reader_release_r_reserved``,
       ``ion_pq_reader_release_r_unwritten``
   * - ``progress``
     - Once the watched unit heads the issue order, the builder is ready,
       the LUT interlock is clear and every candidate queue has a credit, a
       beat that memory has returned leaves within 2 cycles and an end token
       within 3.
     - ``ion_pq_reader_release_progress`` (the oldest read's beat in the
       buffer leaves within 8 cycles while the same conditions hold),
       ``ion_pq_reader_release_head_progress``
   * - ``reach``
     - Covers that the depths release a beat that came back after a later
       burst's beat, a beat of a burst that wraps past the buffer's last
       slot, an end token, a beat of a failed job as a bubble, and a beat and
       a token that wait the whole of their bound.
     - none

The depths are those that finish within the time budget: each further cycle
of depth costs three to five times as long. In 9 cycles a burst is pushed,
returned out of order behind a later burst and released, but the buffer
never fills. An unbounded form needs a map of every tag, slot and queue entry
like the read tracker's ``return_induction``. At the full sizes such a map
did not give a result within 15 minutes, and the sizes cannot be reduced
until the reader takes them as parameters.

Planted faults
~~~~~~~~~~~~~~

Each proof was run on a copy of the RTL with one line changed, to show that
it fails. These are deliberate test bugs and never enter the sources.

.. list-table::
   :header-rows: 1

   * - File
     - Old text
     - New text
     - Proof
     - Result
   * - ``ion_pq_topk_cell.sv``
     - ``pass_valid_q <= in_valid && (!better || entry_valid_q);``
     - ``pass_valid_q <= in_valid && !better;``
     - ``ion_pq_topk_list-cells4``
     - induction fails, and as BMC the settled list check fails in 5 cycles
   * - ``ion_pq_topk_cell.sv``
     - ``(in_order < entry_order_q)``
     - ``(in_order > entry_order_q)``
     - ``ion_pq_topk_list-cells4``
     - induction fails, and as BMC the order check fails in 4 cycles
   * - ``ion_pq_topk_list.sv``
     - ``(32'(k) == index + 1)``
     - ``(32'(k) == index + 2)``
     - ``ion_pq_topk_list-cells4``
     - induction fails, and as BMC the threshold check fails in 4 cycles
   * - ``ion_pq_topk.sv``
     - ``(popped_q[queue] == token_head.mark[queue])``
     - ``(popped_q[queue] == token_head.mark[queue] + mark_t'(1))``
     - ``ion_pq_topk-order``
     - induction fails, and as BMC a later job's candidate enters the list
       in 6 cycles
   * - ``ion_pq_topk.sv``
     - ``threshold_slot_q <= owner_slot_q;``
     - ``threshold_slot_q <= '0;``
     - ``ion_pq_topk-filter``
     - induction fails, and as BMC a candidate is filtered against another
       job's list in 10 cycles
   * - ``ion_pq_topk.sv``
     - ``since_q >= token_head.tok.shape.k``
     - ``since_q >= 9'd1``
     - ``ion_pq_topk-order``
     - induction fails, and as BMC the list drains before it settles in 7
       cycles
   * - ``ion_pq_topk.sv``
     - ``job_count = (inserted_q < token_head.tok.shape.k) ? inserted_q : token_head.tok.shape.k``
     - ``job_count = inserted_q``
     - ``ion_pq_topk-order``
     - induction fails, and as BMC the drain takes more than k entries in 9
       cycles
   * - ``ion_pq_reader_release.sv``
     - ``head_pop = go_token || (free_slot && burst_end);``
     - ``head_pop = go_token || free_slot;``
     - ``ion_pq_reader_release-order``
     - a beat leaves with another burst's tag, in 5 cycles
   * - ``ion_pq_reader_release.sv``
     - ``arrived_q <= (free_slot ? written_q[read_next_q] : written_q[read_addr_q])``
     - ``arrived_q <= (written_q[read_addr_q])``
     - ``ion_pq_reader_release-data``
     - a beat leaves before it arrived, in 5 cycles
   * - ``ion_pq_reader_release.sv``
     - ``+ beat_count_t'(free_slot);``
     - ``+ beat_count_t'(free_slot) + beat_count_t'(go_token);``
     - ``ion_pq_reader_release-reserve``
     - the free slot count drifts from the reservations, in 5 cycles
   * - ``ion_pq_reader_release.sv``
     - ``|| (write_valid_q && write_addr_q == next_read_addr);``
     - ``;``
     - ``ion_pq_reader_release-progress``
     - a returned beat waits 2 cycles, in 5 cycles

For an induction proof, the BMC run uses the same wrapper without its
induction helpers (``ION_FV_INVARIANTS``), so the check that fails is one of
the properties in the tables above.

Limits of the PQ proofs
~~~~~~~~~~~~~~~~~~~~~~~

- The list is proved at 4 and 8 cells with keys of 4 and 5 bits, and the
  unit uses 256 cells of 62-bit keys. Its cells are alike and each compares
  only with its neighbour, but the full size is not proved.
- Keys are assumed distinct within a job. The specification makes them so,
  and ties between keys are not proved.
- The top-k proof cuts the list out and assumes of it only its threshold
  property, proved at 4 and 8 cells. That the drained results are the list's
  head entries with their scores rebuilt is checked only in simulation, by
  the top-k testbench.
- The top-k proof runs with candidate queues of 2 entries, where the unit has
  32.
- The reader proofs are bounded at 6 to 10 cycles from an idle state, and no
  run fills the buffer or holds more than a few reads. The order, arrival and
  reservation rules over long runs, a full buffer and every tag in use rest
  on the unit's concurrent assertions and the reader testbench.
- The issuer ``ion_pq_reader_issue`` is not part of the proof. The wrapper
  assumes its rule that a burst is pushed only when every beat has a slot,
  which its own assertion ``ion_pq_reader_issue_room`` checks in simulation.

Protocol models
===============

Three Murphi models check the protocols of Ionia-EMB that other units depend
on. ``model/versions.m`` follows table versions from staging write to retire
event as a set of messages. ``model/rob.m`` follows the read tracker and
reorder buffer cycle by cycle, and ``model/rob_q.m`` adds the release of Q8
rows in build Q. All are checked with rumur at the smallest sizes at which
requests collide.

Run them with::

    make model

or, without the top-level Makefile, ``make -f model/model.mk model``. The
target generates each checker with rumur, compiles it with ``cc -O2 -mcx16``,
runs it and fails on any error, deadlock, cover that is never reached or run
past five minutes. Logs and binaries go to ``build/model``. To check one
model, name it, as in ``make model MODEL_NAMES=rob_q``. The target runs outside CI. If rumur is
missing, it installs the Debian package ``rumur`` with apt-get, which needs
root.

``make model-faults`` sets each rule switch of the models to its faulty value
in turn and checks that the expected counterexample appears. It prints the
rules of each trace, so you can turn them into directed tests.

Version model
-------------

The model holds the table directory, the job slots, the event queue and the
host. Each table has two descriptor slots, an active-slot bit and a
generation counter. A descriptor names a memory region, and the model tracks
what the host knows of every region: free, staged, active, old, retired (its
event was raised) or returned (its event was popped). The host stages
descriptors, requests commits, pops events and reuses returned regions. Jobs
are admitted, issue and receive row reads, end normally or by abort, and
release their job-end token once every read has returned, as in-order release
guarantees. A job that fails at admission or names an invalid table holds
nothing. Every step is one atomic message, so a commit always applies between
two admissions.

.. list-table::
   :header-rows: 1

   * - Size
     - Value
   * - Tables
     - 2
   * - Job slots
     - 3
   * - Generations
     - modulo 4
   * - Event queue entries
     - 2
   * - Memory regions
     - 3
   * - Outstanding reads per job
     - 1
   * - Tables per commit
     - 1 or 2

The model checks that:

- every read reaches the region of the version that its job holds, so no job
  reads two versions;
- no read touches a region after its retire event, nor after the host has
  reused it;
- a held version is never retired;
- every retire event names exactly one retiring version, so no version
  retires twice and a version that never existed raises none;
- queued and reserved events never exceed the queue;
- from every state, the engine can drain to a quiescent state in which every
  old version has raised its event and been returned, including when the
  event queue is full.

The last check uses a drain flag. From any state, the model can stop the host
from starting new work (staging writes, commits, admissions and read issue).
Every remaining rule makes progress, so a drain that cannot finish ends in a
state with no move, which rumur reports as a deadlock. rumur's own liveness
check gave the same property but took over five minutes at these sizes.

Reorder buffer model
--------------------

The model holds the tag table, the per-ID head and beat counters, the
circular data buffer, the release queue and the held streamer request. Each
rule is one clock cycle, in which the streamer may offer a read of 1 to 3
beats or a token, memory may return the next beat of any ID with reads
outstanding, and the consumer of release may stall. Every decision in a cycle
reads the state at the start of that cycle, so a tag or buffer beat freed by
release is allocated one cycle later at the earliest, and a read completed by
its last beat is released one cycle later at the earliest. Memory keeps its
own queue of bursts per ID and returns them in order within an ID, in any
order across IDs and with any delay. A reset rule clears the engine and the
memory in any cycle.

.. list-table::
   :header-rows: 1

   * - Size
     - Value
   * - Tags
     - 4, on 2 AXI IDs
   * - Data buffer
     - 8 beats
   * - Read length
     - 1 to 3 beats
   * - Release queue entries
     - 4

The model checks that:

- every beat that memory returns finds its tag outstanding and a buffer slot
  reserved for that tag and not yet written, so R is always accepted;
- no buffer slot is reserved twice or written before the read that used it
  is released;
- every beat released is the beat that memory returned for that read, and
  reads are released in issue order whatever the return order;
- the tracked length agrees with RLAST;
- the free-beat count matches the reserved slots, and every outstanding tag
  has exactly one release queue entry;
- from every state, including a full buffer, a full release queue and a job
  cut short by abort, the engine can drain until no read is outstanding,
  which checks both no deadlock and that every read retires.

Q8 reorder buffer model
-----------------------

The Q8 model keeps the cycle rule, tag table, per-ID counters, circular data
buffer, release queue and memory of the reorder buffer model, and adds the
rows of a Q8 table. A Q8 row is read whole or split into two reads, which take
consecutive tags and consecutive buffer beats because both are allocated in
issue order. The first read holds beats 0 to k - 1 of the row and the second
the rest, its ``beat_base`` being k. The streamer presents the second read in
any cycle after the first is taken and sends nothing between the two. bf16
reads are mixed in and are released per read as in build S. Each read can
return SLVERR or DECERR. A reset rule clears the engine, the streamer and
memory in any cycle.

The engine releases a Q8 row once every beat of both its reads has arrived.
The first beat that leaves is the row's last (``rel.beat`` = 2 here), followed
by beats 0 and 1. Each beat leaves with the error flag of its own read. When
the row's last beat in release order is taken, the tags and buffer beats of
both reads are freed and both release queue entries leave.

.. list-table::
   :header-rows: 1

   * - Size
     - Value
   * - Tags
     - 4, on 2 AXI IDs
   * - Data buffer
     - 6 beats, so that two Q8 rows fill it
   * - bf16 read length
     - 2 beats
   * - Q8 row
     - 3 read beats (D = 64 or 80), read whole or split 1 + 2 or 2 + 1
   * - Release queue entries
     - 4
   * - Error responses
     - on the last beat of any read

A split row's two reads are on different IDs, so memory can return the second
before the first, and a row's reads can wrap past the end of the buffer.

The model checks that:

- every returning beat finds its tag outstanding and a slot reserved for it
  and not yet written, and that RLAST agrees with the tracked length;
- rows and reads leave in issue order, a Q8 row's last beat first and then
  its other beats in order, with no token inside a row, and every released
  beat is the one that memory returned for that row and beat number;
- a Q8 row leaves only once both of its reads are issued and every one of its
  beats is in the buffer;
- every beat leaves exactly once, with the error flag of its own read;
- every tag and buffer beat is freed exactly once, only after each of its
  beats has left, and is never allocated while in use, and the free counts
  match the tags and beats in use;
- from every state, including a buffer full of Q8 rows that wait for their
  last beats, the engine can drain until no read is outstanding.

Three cover properties show that the colliding cases are reached, and the run
fails if one is not: a full buffer of Q8 rows waiting for their last beats, a
split row whose second read completes before its first, and a split row in
release whose second read failed while its first did not.

Results
-------

These figures were measured with ``make model`` on an 8-thread machine that
other jobs were loading. The run time depends on the machine and its load,
and the state counts do not.

.. list-table::
   :header-rows: 1

   * - Model
     - States
     - Rules fired
     - Time
     - Result
   * - ``versions``
     - 7,999,656
     - 51,586,096
     - 147 s
     - no error
   * - ``rob``
     - 3,183,232
     - 24,749,248
     - 130 s
     - no error
   * - ``rob_q``
     - 2,925,024
     - 23,359,344
     - 190 s
     - no error, every cover reached

Counterexamples
---------------

Each rule switch below is 1 in the checked models. With the switch at 0 the
model behaves as the rule was first written, or as a plausible reading of the
rule would have it, and ``make model-faults`` finds the counterexample shown.
Table T1 is used throughout the version model.

.. list-table::
   :header-rows: 1

   * - Switch
     - Counterexample
     - Rule in the checked model
   * - ``FREE_ON_COMMIT``
     - Stage region R1 and commit (generation 1). Commit again without a
       staging write, so R1 retires and its event is pushed. Commit a third
       time. The old slot still holds R1's descriptor, which becomes active as
       generation 3, and a job admitted now reads retired memory.
     - A commit marks the old active slot of each masked table invalid. A
       commit of a table with no new staging write since its last commit
       removes the table.
   * - ``HOST_SKIPS_LIVE_GENERATION``
     - Stage R1 and commit (generation 1), then commit so R1 retires and
       its event stays in the queue. Three more commits bring the generation
       back to 1 with R0 active. One more commit retires R0, and both events
       read (T1, 1), so the host cannot tell which region is free. If a job
       holds (T1, 1) instead, its release sees generation 1 as active and
       raises no event, and the old region never retires.
     - The host does not commit a table when the new generation equals that
       of a version of the table whose retire event it has not yet popped.
   * - ``DROP_KEEPS_RESERVED_ROOM``
     - A job holds T1's old version when a commit of T0 and T1 reserves both
       entries of the empty queue. The job's release counts only the
       entries in use, pushes its event, and the reserved events no longer
       fit.
     - A released hold needs a queue entry that is neither in use nor
       reserved.
   * - ``COMMIT_APART_FROM_DROP``
     - A job holds T1's active version and its job-end token is released in
       the cycle in which a commit of T1 applies. The commit sees the
       version held, the release sees it active, and it never retires.
     - A commit never applies in a cycle in which a hold is dropped.
   * - ``MEMORY_RESET``
     - Issue a one-beat read, reset the engine alone, and the old beat
       arrives for a tag that is not outstanding.
     - Memory is reset with the engine, so no beat of an earlier read
       returns.
   * - ``SECOND_PART_ISSUED``
     - Three bf16 reads take tags 0 to 2 and are released. A Q8 row split
       1 + 2 takes tag 3 for its first read, which returns, while the
       streamer has not yet presented the second read. The release finds
       tag 0 done, a flag left from the first bf16 read, and releases the row
       before its second read is issued.
     - A split row waits until its second read is in the release queue, and
       only then reads that read's done flag.
   * - ``OWN_PART_ERROR``
     - A Q8 row split 1 + 2 returns its first read without error and its
       second read with SLVERR. The row's last beat, which leaves first,
       carries the first read's flag, 0.
     - Each beat carries the error flag of the read that holds it.
   * - ``BOTH_PARTS_ISSUED``
     - The first read of a split row is issued and returns, and an abort
       stops the streamer before the second read. The row can never leave,
       and release stops for good.
     - The streamer issues both reads of a split row, whatever arrives
       between them.
   * - ``ROW_FREES_TOGETHER``
     - A Q8 row split 2 + 1 takes slots 0 and 1 and then slot 2, and a bf16
       read takes slots 3 and 4. When the row's last beat (slot 2) leaves, its
       one-beat second read is freed ahead of the first read. The free count
       then admits a two-beat read at slots 5 and 0, over the first read's
       beat 0, which has not yet left.
     - Both reads of a split row are freed together, when the row's last
       beat in release order is taken.

Decisions for the specification
-------------------------------

Writing the models needed the following rules, which the specification
states:

- A commit marks the old active slot of every masked table invalid.
  Committing a table that has no new staged descriptor removes the table
  and retires its old version.
- The host must not create a generation that is still outstanding for the
  table (committed and its retire event not yet popped). With a 16-bit
  generation this only limits a table that is committed 65,536 times while
  one of its versions is held or unpopped. The engine does not check it.
- Reserved events count as used entries for every later request for room,
  whether from a commit or from a released hold.
- A commit and a hold drop never take effect in the same cycle. A slot whose
  drop is waiting for room still counts as a holder.
- The event queue takes one event per cycle. Reserved events of an applied
  commit go first, and a released hold that finds the queue busy waits as it
  does when the queue is full.
- A job's completion record can come before its version's retire event, so
  you must wait for the event before you reuse the memory.
- A staged descriptor that is overwritten before any commit never becomes a
  version and raises no event. Its memory can be reused once the write has
  been accepted.
- A waiting commit needs room for all its events at once, so a full-mask
  commit can wait for as long as released holds keep taking entries. The
  model checks only that it can always apply, not how long it waits.
- The read tracker has no bypass within a cycle. Tags and buffer beats freed
  by release are seen in the next cycle, and a read completed by its last beat
  is released no earlier than the cycle after that beat is written to the
  buffer. The model leaves the write delay out, because it only adds to the
  memory latency, which the model lets take any value.
- A read's beats may wrap past the end of the data buffer. Beat i of a read
  is at (base + i) modulo the buffer size.
- The release queue holds tokens and reads as entries of its own. When it is
  full, the streamer stalls for tokens as well as reads.
- A read is released only once all its beats have returned.
- An error response does not shorten a burst. The read completes on its last
  beat, and a beat count that disagrees with RLAST is a memory protocol
  violation.
- A per-ID head counter advances when its tag's last beat arrives, not when
  the tag is released.
- A split Q8 row is released from the entry of its first read. The row is
  complete when the first read is done, the second read's entry is in the
  release queue and that read is done. The second tag is the first plus one.
  A done flag is cleared at issue, not when its tag is freed, so the check
  for the second entry cannot be left out, because until the second read is
  issued that tag's flag belongs to its previous read.
- The streamer may leave cycles between the two reads of a split row, but
  sends no other request between them.
- Completeness is checked once, before the row's first released beat. The
  other beats of the row then follow without a second check.
- Beat k of a Q8 row lies at the first read's buffer base plus k, modulo the
  buffer size, whichever read holds it. The last beat's slot is therefore
  known from the first read alone.
- The tags and buffer beats of both reads of a split row are freed in the
  cycle in which the row's last beat in release order is taken, and both
  release queue entries leave then. The free tag count can therefore rise by
  two in one cycle. Freeing each read once its own beats have left would free
  a one-beat second read before the first, and the buffer is allocated from a
  count, so the next read would take the first read's slots.
- The second read of a split row never reaches the head of release on its
  own. The model treats it as an error.
- The error flag of a read is the OR of the responses of its beats. Because
  the row's last beat leaves first, the row error that the dequantizer takes
  from the first released beat is the second read's flag, and the first
  read's beats carry their own flag.

What the models leave out
-------------------------

The version model does not model cycles, except in the one faulty rule that
applies a commit and a release together. It has three regions, so at most
three versions, staged ones included, hold memory at once, and one read per
job, and a commit covers at most two tables. It leaves out descriptor
contents, rings, completion records and the merge unit, and it does not check
fairness, such as how long a commit waits for room. The reorder buffer model
leaves out row data, the error flag of a beat (it has no effect on control),
AR backpressure (it appears as memory latency), the distinction between
bag-end and job-end tokens and the job each read belongs to. Neither model
covers a reset of the version manager alone.

The Q8 reorder buffer model has the same omissions as the reorder buffer
model. In addition, it reads Q8 rows of 3 beats only, so rows of 4 to 9 beats
and splits at other points are not checked, and its bf16 reads are 2 beats
long. A beat is identified by its read and beat number, not by its data. An
error response is returned only on the last beat of a read, because with
errors on every beat the run was stopped unfinished after more than eight
minutes on two threads. The engine ORs the responses of
a read's beats, so an error on an earlier beat sets the same flag, but the
model does not check that OR. The data buffer has 6 beats, not a power of
two. The dequantizer's group credits appear only as a consumer that may or
may not take a beat in each cycle. The model reads the two entries at the
head of the release queue directly and leaves out the read-ahead that
fetches them.

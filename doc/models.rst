Protocol models
===============

Two Murphi models check the protocols of Ionia-EMB that other units depend
on. ``model/versions.m`` follows table versions from staging write to retire
event as a set of messages. ``model/rob.m`` follows the read tracker and
reorder buffer cycle by cycle. Both are checked with rumur at the smallest
sizes at which requests collide.

Run them with::

    make model

or, without the top-level Makefile, ``make -f model/model.mk model``. The
target generates each checker with rumur, compiles it with ``cc -O2 -mcx16``,
runs it and fails on any error, deadlock or run past five minutes. Logs and
binaries go to ``build/model``. The target runs outside CI. If rumur is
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

Results
-------

These figures were measured with ``make -f model/model.mk model`` on an
8-thread machine. The run time depends on the machine and its load.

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
     - 98 s
     - no error
   * - ``rob``
     - 3,183,232
     - 24,749,248
     - 106 s
     - no error

Counterexamples
---------------

Each rule switch below is 1 in the checked models. With the switch at 0 the
model behaves as the rule was first written, and ``make model-faults``
finds the counterexample shown. Table T1 is used throughout.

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

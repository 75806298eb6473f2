Ionia-EMB user guide
====================

Ionia-EMB is an embedding gather and pooling engine for recommendation
inference. It serves 64 live bfloat16 tables of 64 to 256 dimensions, pools
bags of up to 4,096 rows in sum, weighted-sum or max mode, and writes one
binary32 or bfloat16 row per bag. The summation order is fixed by the design,
so a bag gives the same bits whatever order memory returns its rows in.

Design
------

::

   AXI4-Lite ──► control and rings ──► index streamer ──► read tracker and ──► accumulator ──► merge and
                 (registers, 8 rings,   (offsets, indices,  reorder buffer      array          output
                  admission, job table)  weights, bounds,   (128 tags, 16 KB    (16 lanes,     (TwoSum tree,
                       │                 row addresses)      data buffer)        Kahan, 2 banks) writes, completions)
                       ▼                       │                  │                                │
                 table directory and           └──────────► memory port ◄─────────────────────────┘
                 version manager                            (one AXI4 manager, 256-bit)

The host posts job descriptors on eight rings in memory. The control unit
fetches them by weighted round robin and admits each job into one of 16 job
slots, where it copies the job and the table's active descriptor. The index
streamer fetches the job's offsets, indices and weights well ahead of use,
checks every index against the table's row count and forms each row's address.
The read tracker issues up to 128 row reads on AXI IDs 0 to 15, each with its
beats reserved in a 16 KB buffer, and releases the returned beats in issue
order. The accumulator adds row ``i`` of a bag into partial ``i mod 8`` with
Kahan's compensated update, and the merge unit combines the eight partials of
each element through a fixed tree of TwoSum nodes. The memory port carries
descriptor, metadata and row reads and the output and completion writes.

The exact rules for every visible behaviour are in :doc:`interface`.

Normal operation
----------------

#. Stage each table's descriptor through the staging registers and commit the
   tables' mask. The table's generation then counts up from one.
#. Program each ring's descriptor base, size, completion base and weight, and
   enable it.
#. Write job descriptors into the ring and ring the doorbell by writing the new
   producer index.
#. Wait for the completion interrupt, or poll ``RING_CPL_IDX``, and read each
   completion record. A record with status zero means that every output row of
   the job was written.

A job's output rows and its completion record are in memory before the
completion index moves past it, so you can read them as soon as you see the
new index.

Changing tables while jobs run
------------------------------

To swap a table, stage its new descriptor and commit it. Jobs admitted before
the commit finish on the old version, and jobs admitted after it use the new
one. Keep the old version's memory intact until its retire event appears in
``EVENT_HEAD``, then pop the event and reuse the memory. A commit does not
wait for older versions to drain, only for room in the event queue, so pop
events promptly.

Q8 tables
---------

Build Q also reads row-wise 8-bit tables, and ``CAPS[31]`` tells you which
build you have. A Q8 row holds ``D`` unsigned codes followed by a binary32
scale and bias, and element ``e`` takes the value ``scale * q + bias``,
rounded in binary32 as :doc:`interface` states. To load a Q8 table, stage it
with ``STAGE_DIM[20]`` set and a stride of at least ``D + 8`` bytes, rounded
up to a multiple of 32. Every pooling mode and output format works on Q8
tables, and a job may read a Q8 table while another reads a bfloat16 one. A
commit may change a table's format, and each job keeps the format of the
version that it latched.

Q8 rows are three to nine beats long, so a Q8 table needs far less read
bandwidth than a bfloat16 table of the same dimension. The accumulator takes
16 elements per cycle for both formats, so a Q8 table of ``D`` elements pools
at the same row rate as a bfloat16 one. Build S refuses a staging write with
the Q8 format bit set.

Controlling rings
-----------------

Pause a ring to stop its fetch for a while, drain it to wait until all its
work has completed, or abort it to cut its work short. Other rings keep
running at full rate. Change a ring's base or size only while it is disabled
and idle. Its indices then restart at zero.

A drain waits only for the work that the engine has fetched. Descriptors that
you post while the ring drains, or after it has drained, stay in the ring and
do not clear the drained bit, and they are fetched when you clear the drain
bit. Before you rebase or resize a drained ring, check that ``RING_CONS``
equals ``RING_PROD``, because the rebase sets both to zero and the posted
descriptors would never run.

Rules that software keeps
-------------------------

The engine does not check two rules, so your driver must keep them.

A ring entry shares its descriptor slot and its completion slot with the entry
one ring size later. Count the completion records that you have read on each
ring, reading them up to ``RING_CPL_IDX``, and post a descriptor only while the
producer index leads that count by less than the ring size. Start the count
again at zero when you rebase or resize the ring.

A commit gives each table in its mask the next generation, modulo 2^16. Keep,
for each table, the generations of its old versions whose retire events you
have not popped, and leave a table out of a commit whose new generation is
among them until you have popped that event. Only a table committed 65,536
times while an old version is still held or unpopped can meet this case.

:doc:`interface` gives both rules in full, in its sections Posting jobs and
Versions and commit.

Errors
------

No error stops the engine. A bad index or a failed row read poisons one bag,
whose output is the canonical NaN, and the completion record names the first
such bag. A failed metadata read or an abort stops one job. A failed
descriptor read or completion write halts one ring until you clear its halted
bit.

Integration
-----------

The block has one clock and one active-low asynchronous reset, which you must
release synchronously to the clock. Reset the memory subsystem together with
the block. The struct types of both AXI ports are parameters of ``ion_top``,
so you can pass your own interconnect's structs as long as they have the same
field names. The C header ``sw/ion_regs.h`` lists every register and field.

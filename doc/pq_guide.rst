Ionia-EMB PQ retrieval engine user guide
========================================

The PQ retrieval engine finds the k best items of a product-quantized catalog
for one query. You give it a query vector, a codebook and a list of segments,
each an array of item codes with its identifiers, and it writes back the k best
items' scores and identifiers, best first. The arithmetic is fixed bit for bit,
so a job gives the same results whatever order memory returns data in. The
block stands alone, with its own registers, memory port and interrupt.

Design
------

::

   AXI4-Lite ──► control and ring ──► reader ──► LUT builder ──► scanner ──► top-k ──► output
                 (registers, ring,     (segment   (query register,  (32 LUT     (filter,   (identifiers,
                  descriptor checks,    tables,    16 lanes,         banks,      queues,    result and
                  job queue)            data       sum tree)         sum tree)   sorted     completion
                       │                stream,                                  list)      writes)
                       │                16 KB                                                  │
                       ▼                buffer)                                                │
                  memory port ◄─────────┴─────────────────────────────────────────────────────┘
                  (one AXI4 manager, 256-bit)

The control unit fetches descriptors from the ring, checks them, and passes
every job in ring order to the reader, failed checks included. The reader
takes one of four job slots for a job, reads its segment table, then streams
the query, the codebook and each segment's codes through a 16 KB buffer whose
space is reserved when each read is issued, and releases the beats in issue
order. The LUT builder turns the query and codebook into one lookup table
entry for every subspace and centroid. The scanner looks up the 32 codes of
each code beat in 32 table banks and sums each item's entries. The top-k unit
keeps the k best items in a sorted list of 256 cells. The output unit resolves
each result's identifier, writes the results and the completion record, and
frees the job's slot.

The exact rules for every visible behaviour are in :doc:`pq_interface`.

Normal operation
----------------

#. Write the ring base, ring size and completion base while the ring is
   disabled, then set ``CTRL`` bit 0.
#. For each job, write the query, codebook, segment table and code arrays to
   memory, write the descriptor at ring base + (``PROD`` mod size) × 64, and
   write ``PROD + 1`` to ``PROD``.
#. Wait for the completion interrupt, or poll ``CPL_IDX``, and read each
   completion record. A status of zero means that every result was written.

A job's results and its completion record are in memory before ``CPL_IDX``
moves past the job. Keep at most ring size jobs posted beyond ``CPL_IDX``.

Choosing the shape
------------------

``D`` is 64, 128 or 256 and ``M`` is 8, 16 or 32, so a subspace holds ``D / M``
elements, from 2 to 32. Each code beat of 32 bytes holds 32/M items, so a job
scans 4, 2 or 1 items per cycle for ``M`` of 8, 16 or 32. The codebook is read
once per job (512·D bytes), so jobs of few items spend most of their time on
it.

With squared L2 the reported score is the squared distance less the query's
squared norm. It ranks items exactly as the distance does. Add the query's
squared norm on the host if you need the distance itself.

Errors and abort
----------------

A job that fails a read completes with the bit of that read's kind and no
results, and the jobs after it run normally. A failed descriptor read or
completion write halts the ring. Clear the halt by writing ``CTRL`` with bit 0
clear, check the ring's memory, and enable it again.

To stop the ring at once, write ``CTRL`` bit 2. Jobs that were still reading
their data complete with the ``aborted`` bit and no results, jobs past that
point complete normally, all in ring order, and ``IRQ_CAUSE`` bit 2 tells you
when the last of them has completed. You can then rebase or resize the ring.

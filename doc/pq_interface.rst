Ionia-EMB PQ retrieval engine interface specification
=====================================================

The PQ retrieval engine finds, for one query vector, the k best items of a
product-quantized catalog in memory and writes their scores and identifiers
back, best first. You post jobs on one descriptor ring. For each job the engine
reads the query and the codebook, builds a lookup table of every subspace and
centroid, streams the code arrays of the job's segments, scores every item from
the lookup table, keeps the k best in a sorted list, and writes the results and
a completion record.

This page specifies everything that is visible at the block's ports: the
register map, the memory formats, the AXI use, the arithmetic bit for bit, the
ranking, errors, abort and reset. Where two requests meet on one address or
resource, it states the outcome or that the order is free. The block is usable
alone. It shares leaf modules with the gather engine and nothing else.

Ports
-----

The block has one clock and one active-low asynchronous reset. The register
port and the memory port are AXI4-Lite and AXI4 interfaces whose request and
response structs are type parameters of ``ion_pq_top``. The defaults are the
structs of ``ion_pq_pkg``.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Description
   * - ``clk``
     - in
     - logic
     - clock of the engine and both AXI ports (575 MHz target)
   * - ``rst_n``
     - in
     - logic
     - active-low asynchronous reset, released synchronously to ``clk``
   * - ``reg_req_i``
     - in
     - ``pq_lite_req_t``
     - AXI4-Lite subordinate requests, 12-bit address, 32-bit data
   * - ``reg_rsp_o``
     - out
     - ``pq_lite_rsp_t``
     - AXI4-Lite subordinate responses
   * - ``mem_req_o``
     - out
     - ``pq_axi_req_t``
     - AXI4 manager requests, 48-bit address, 256-bit data, 4-bit ID
   * - ``mem_rsp_i``
     - in
     - ``pq_axi_rsp_t``
     - AXI4 manager responses
   * - ``irq_o``
     - out
     - logic
     - level interrupt, synchronous to ``clk``. It is decoded from several
       flops, so sample it with ``clk`` and register it before any
       synchronizer.

Reset
~~~~~

While ``rst_n`` is low every valid and ready output of both ports is low and
``irq_o`` is low. Reset abandons every transaction in flight, so the memory
behind the manager port must be reset with the engine. After reset the ring is
disabled with its base, size, completion base and indices at zero, every
other register reads zero, and a register access in the first cycle after
reset completes normally. The ring's size reads zero until a size is written
and is taken as one descriptor until then.

Memory formats
--------------

All fields are little-endian. Addresses are 48 bits, and bits 63:48 of an
address field are ignored.

Job descriptor
~~~~~~~~~~~~~~

A descriptor is 64 bytes at ring base + (index mod size) × 64.

.. list-table::
   :header-rows: 1

   * - Offset
     - Size
     - Field
   * - 0x00
     - 2
     - ``D``, the dimension: 64, 128 or 256
   * - 0x02
     - 1
     - ``M``, the subspace count: 8, 16 or 32
   * - 0x03
     - 1
     - flags: bit 0 is the metric (0 inner product, 1 squared L2), bits 7:1
       are ignored
   * - 0x04
     - 2
     - ``k``, 1 to 256
   * - 0x06
     - 2
     - ``S``, the segment count, 1 to 64
   * - 0x08
     - 8
     - query address, 32-byte aligned
   * - 0x10
     - 8
     - codebook address, 32-byte aligned
   * - 0x18
     - 8
     - segment table address, 32-byte aligned
   * - 0x20
     - 8
     - result address, 32-byte aligned
   * - 0x28
     - 4
     - cookie, copied into the completion record
   * - 0x2C
     - 20
     - reserved, ignored

A descriptor is invalid when ``D``, ``M``, ``k`` or ``S`` is outside its set or
range, or when the query, codebook, segment table or result address is not
32-byte aligned. An invalid job issues no read and completes in ring order with
status ``invalid_desc`` and no results. The subspace width is ``d = D / M``,
from 2 to 32.

Query and codebook
~~~~~~~~~~~~~~~~~~

The query is ``D`` bfloat16 elements, element ``e`` at query address + 2e. The
codebook is 256 rows of ``D`` bfloat16 elements, element ``e`` of row ``r`` at
codebook address + 2(rD + e), so its size is 512·D bytes. Subspace ``m`` of a
row is its elements ``m·d`` to ``m·d + d − 1``, so row ``r`` holds centroid
``r`` of every subspace side by side.

Segment table
~~~~~~~~~~~~~

The segment table holds ``S`` entries of 32 bytes, entry ``s`` at segment table
address + 32s.

.. list-table::
   :header-rows: 1

   * - Offset
     - Size
     - Field
   * - 0x00
     - 8
     - code array address; bits 4:0 are ignored and taken as zero
   * - 0x08
     - 4
     - item count ``N`` in bits 23:0 (0 to 2^24 − 1); bits 31:24 are ignored
   * - 0x0C
     - 4
     - flags: bit 0 set means an identifier array, clear means an identifier
       base; other bits are ignored
   * - 0x10
     - 4
     - identifier base
   * - 0x14
     - 4
     - reserved, ignored
   * - 0x18
     - 8
     - identifier array address; bits 1:0 are ignored and taken as zero

Item ``i`` of a segment has its ``M`` one-byte codes at code array address +
``i·M + m``, code ``m`` naming the centroid of subspace ``m``. A segment's code
array is ``ceil(N·M / 32)`` beats, and the bytes past ``N·M`` in its last beat
are ignored. The identifier of item ``i`` is identifier base + ``i`` (modulo
2^32), or the 32-bit word at identifier array address + 4i.

Result array
~~~~~~~~~~~~

Result ``j`` (rank ``j``, best first) is 8 bytes at result address + 8j: the
binary32 score, then the 32-bit identifier. A job writes ``min(k, items)``
results, where ``items`` is the sum of its segments' item counts. Bytes past
the last result in its beat are not written (their strobes are low).

Completion record
~~~~~~~~~~~~~~~~~

Every job, failed and aborted ones included, writes one 32-byte record at
completion base + (index mod size) × 32, where index is the ring index at which
its descriptor was fetched.

.. list-table::
   :header-rows: 1

   * - Offset
     - Size
     - Field
   * - 0x00
     - 4
     - cookie of the descriptor
   * - 0x04
     - 4
     - status bits, zero for a job that succeeded
   * - 0x08
     - 4
     - result count
   * - 0x0C
     - 4
     - ring index of the job (the 32-bit consumer index of its fetch)
   * - 0x10
     - 16
     - zero

Status bits
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bit
     - Name
     - Meaning
   * - 0
     - ``invalid_desc``
     - the descriptor failed its checks, no read was issued
   * - 1
     - ``desc_read_err``
     - a beat of the descriptor's read returned SLVERR or DECERR
   * - 2
     - ``seg_read_err``
     - a segment table beat returned SLVERR or DECERR
   * - 3
     - ``query_read_err``
     - a query beat returned SLVERR or DECERR
   * - 4
     - ``codebook_read_err``
     - a codebook beat returned SLVERR or DECERR
   * - 5
     - ``code_read_err``
     - a code beat returned SLVERR or DECERR
   * - 6
     - ``id_read_err``
     - an identifier read returned SLVERR or DECERR
   * - 7
     - ``out_write_err``
     - a result write response was SLVERR or DECERR
   * - 8
     - ``cpl_write_err``
     - the completion write's response was SLVERR or DECERR; this bit is seen
       only in ``ERROR``, never in a record
   * - 9
     - ``aborted``
     - the job was aborted
   * - 15:10
     - reserved
     - zero

A job that fails a read issues no further reads, and no read of the job is
presented after the fourth cycle after the failed beat, except while the AR
channel holds earlier addresses. Reads already in flight may fail too, and
each failure sets the bit of its kind, so more than one of the bits 2 to 5 can
be set. A job with any of the bits 0 to 5 or 9 writes no
results and has a result count of zero. The cookie in the record of a job
with ``desc_read_err`` is undefined.

Register map
------------

Registers are 32 bits wide at the byte addresses below. An access to an
unmapped address changes nothing and is answered with SLVERR, a read with zero
data. A write to a read-only register is ignored and answered with OKAY, as is
every other access. Byte strobes select the bytes that a write changes. Bits
outside the listed fields read as zero. Address bits 1:0 are ignored.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Description
   * - 0x000
     - ``ID``
     - RO
     - 0x494F5101
   * - 0x004
     - ``CAPS``
     - RO
     - bits 8:0 largest k (256), bits 15:9 most segments (64), bits 18:16 the
       dimensions supported (bit 16 for 64, 17 for 128, 18 for 256), bits 21:19
       the subspace counts supported (bit 19 for 8, 20 for 16, 21 for 32)
   * - 0x008
     - ``STATUS``
     - RO
     - bit 0 enabled, bit 1 paused, bit 2 busy, bit 3 halted, bit 4 halted by
       a descriptor read error, bit 5 halted by a completion write error,
       bit 6 the last ring write was refused
   * - 0x00C
     - ``CTRL``
     - RW
     - bit 0 enable, bit 1 pause, bit 2 abort (write 1, reads 0)
   * - 0x010
     - ``IRQ_CAUSE``
     - W1C
     - bit 0 a completion record was written, bit 1 the ring halted, bit 2 an
       abort finished
   * - 0x014
     - ``IRQ_ENABLE``
     - RW
     - mask of ``IRQ_CAUSE``, bits 2:0
   * - 0x018
     - ``ERROR``
     - RO
     - bits 15:0 the status of the last job that completed with a nonzero
       status, with ``cpl_write_err`` where its completion write failed
   * - 0x020, 0x024
     - ``RING_BASE_LO``, ``RING_BASE_HI``
     - RW
     - ring base, 64-byte aligned (bits 5:0 read as zero), ``HI`` bits 15:0
       hold address bits 47:32
   * - 0x028
     - ``RING_SIZE``
     - RW
     - ring size in descriptors, a power of two from 1 to 65,536
   * - 0x02C, 0x030
     - ``CPL_BASE_LO``, ``CPL_BASE_HI``
     - RW
     - completion area base, 32-byte aligned (bits 4:0 read as zero)
   * - 0x034
     - ``PROD``
     - RW
     - producer index, the doorbell, 32 bits, free running
   * - 0x038
     - ``CONS``
     - RO
     - consumer index: descriptors whose fetch was issued
   * - 0x03C
     - ``CPL_IDX``
     - RO
     - completion index: completion records written and answered
   * - 0x040
     - ``JOBS``
     - RO
     - jobs completed
   * - 0x048, 0x04C
     - ``ITEMS_LO``, ``ITEMS_HI``
     - RO
     - items scored, 64 bits, those of jobs that later fail or are aborted
       included
   * - 0x050, 0x054
     - ``INSERTED_LO``, ``INSERTED_HI``
     - RO
     - candidates that passed the filter and were offered to the list, 64
       bits, those of jobs that later fail or are aborted included. The
       filter's threshold runs three cycles behind the list, so the list drops
       some of these candidates and the count depends on timing. A job adds
       at least the number of its scored items that each rank among the k best
       of its scored items up to and including that item in segment and
       position order, and at most the number of its items scored.
   * - 0x058, 0x05C
     - ``BUSY_LO``, ``BUSY_HI``
     - RO
     - cycles in which ``STATUS`` bit 2 was set, 64 bits

``irq_o`` is high while any bit of ``IRQ_CAUSE & IRQ_ENABLE`` is set. The
ring is busy while a descriptor fetch is in flight or a fetched job has not
completed. Reading a 64-bit counter's ``LO`` half does not latch its ``HI``
half.

Writes of ``RING_BASE_LO``, ``RING_BASE_HI``, ``RING_SIZE``, ``CPL_BASE_LO``
and ``CPL_BASE_HI`` are accepted only while the ring is disabled and not busy.
Otherwise they are refused: nothing changes and ``STATUS`` bit 6 is set. A
``RING_SIZE`` value that is not a power of two from 1 to 65,536 is refused in
the same way. An accepted write clears bit 6 and sets ``PROD``, ``CONS`` and
``CPL_IDX`` to zero.

Normal operation
----------------

Setting up the ring
~~~~~~~~~~~~~~~~~~~

While the ring is disabled, write its base, size and completion base, then
enable it with ``CTRL`` bit 0. You post a job by writing its descriptor at ring
base + (``PROD`` mod size) × 64 and then writing ``PROD + 1`` to ``PROD``. Keep
``PROD − CPL_IDX`` at most the ring size, because the engine does not check it,
and read a job's completion record only after ``CPL_IDX`` has passed its index
(or after the completion interrupt).

Fetch
~~~~~

While the ring is enabled, not paused and not halted, and ``CONS`` differs from
``PROD``, the engine reads descriptors in ring order, up to four in one burst.
A burst ends at the ring's end and at a 4 KB page. ``CONS`` counts the
descriptors of every read that was issued. Each fetched descriptor is checked
and becomes a job, and jobs go through the engine and complete in ring order.
Pause stops new fetches only. Jobs already fetched run and complete.

A job's work
~~~~~~~~~~~~

A job holds one of four job slots from the time its segment table is read until
its completion record is answered. The engine reads the job's segment table,
then its query, its codebook and the code array of each segment in order, and
runs ahead into the next job's reads as soon as the current job's are issued.
It builds the lookup table from the query and codebook, scores every item of
every segment, keeps the k best, resolves their identifiers, writes the results
and waits for their write responses, then writes the completion record. When
that write is answered, ``CPL_IDX`` and ``JOBS`` advance and ``IRQ_CAUSE``
bit 0 is set.

AXI4 manager use
----------------

.. list-table::
   :header-rows: 1

   * - Traffic
     - IDs
     - Bursts
   * - descriptor reads
     - ARID 8
     - up to 8 beats (four descriptors)
   * - segment table reads
     - ARID 9
     - up to 16 beats
   * - query, codebook and code reads
     - ARID 0 to 7, the next one for each burst
     - up to 16 beats
   * - identifier reads
     - ARID 10 to 15, the next one for each read
     - one beat for each result whose segment has an identifier array, at the
       identifier's address rounded down to 32 bytes
   * - result and completion writes
     - AWID 0
     - results up to 16 beats, the completion record one beat

Every burst is INCR of 32-byte beats and stays within one 4 KB page. ``RREADY``
is high from the second cycle after reset on, because every read has its
buffer space reserved when it is issued. Write data follows its address in
order. The engine may have many reads of one ID outstanding and relies on the
AXI rule that they return in order; reads of different IDs may return in any
order, and the results do not depend on that order. Reads of one job are
issued in the order query, codebook, then codes by segment and position. A
job's completion write is issued only after the write responses of all its
result writes.

Arithmetic
----------

The notation below uses binary32 operations, each rounded to nearest, ties to
even, with subnormal inputs and results kept, and overflow to infinity:

- ``add(a, b)`` is the IEEE 754 sum. A NaN result is the canonical NaN
  0x7FC00000. A zero sum is +0 except that (−0) + (−0) is −0.
- ``mul(a, b)`` is one rounding of the exact product of two bfloat16 values.
  It is exact wherever the result is in the normal range. A NaN input or an
  infinity times a zero gives the canonical NaN.
- ``mul2(a, b)`` is one rounding of the exact value −2·a·b, with the same NaN
  rules. It is not ``−2 × mul(a, b)``, which rounds differently below the
  normal range (for example ``a = 1.5·2^-75``, ``b = 2^-74``).
- ``pair(x[0..n−1])`` for n a power of two is the pairwise sum in a fixed tree:
  level one forms ``add(x[0], x[1])``, ``add(x[2], x[3])`` and so on, and each
  further level adds the previous level's results in pairs in the same way,
  until one value is left. ``pair`` of one value is that value.

These steps are written so that a C program that uses ``float`` with the
default rounding mode and no flush of subnormals, and ``double`` for the exact
products (a product of two bfloat16 values, and twice it, is exact in
``double``), computes the same bits.

Lookup table
~~~~~~~~~~~~

For subspace ``m`` (0 to M − 1) and centroid ``r`` (0 to 255), with ``q[e]``
the query's element ``e`` and ``c[e]`` element ``e`` of codebook row ``r``:

- inner product: ``term(e) = mul(q[e], c[e])``
- squared L2: ``term(e) = add(mul(c[e], c[e]), mul2(q[e], c[e]))``
- ``LUT[m][r] = pair(term(m·d), term(m·d + 1), ..., term(m·d + d − 1))``

The L2 entry is therefore the squared distance between the query's and the
centroid's subspace less the query's squared norm in that subspace. It ranks
items as the squared distance does in exact arithmetic, and the reported L2
score is this value, not the distance. No term is passed through an addition
of +0, so a −0 term stays −0.

Scores and ranking
~~~~~~~~~~~~~~~~~~

An item with codes ``code[0..M−1]`` scores
``pair(LUT[0][code[0]], LUT[1][code[1]], ..., LUT[M−1][code[M−1]])``.

Items are ranked by an order key, smaller first: the score mapped to a 32-bit
unsigned value, then the segment index (6 bits), then the position in the
segment (24 bits). The score's map is:

#. A score of −0 is taken as +0.
#. For inner product the sign bit is flipped, so that larger scores rank first.
#. A NaN maps to 0xFFFFFFFF, so it ranks after every number.
#. Otherwise a value with the sign bit set maps to its bitwise complement, and
   a value with the sign bit clear maps to itself with bit 31 set.

This is a total order, so a job's k best items are one set in one order
whatever the order in which memory returns data. Scores compare as numbers,
ties go to the smaller segment and then the smaller position, and a NaN ranks
last. The result array gives the score of each result as computed, with NaN
written as 0x7FC00000.

Errors
------

.. list-table::
   :header-rows: 1

   * - Case
     - Effect
   * - invalid descriptor
     - no read, the job completes in order with ``invalid_desc`` and no
       results
   * - SLVERR or DECERR on a descriptor read
     - a descriptor with a failed beat becomes a job with ``desc_read_err``
       that completes in order with no reads and no results; the ring halts
       (``STATUS`` bits 3 and 4, ``IRQ_CAUSE`` bit 1), and no new fetch starts
   * - SLVERR or DECERR on a segment table, query, codebook or code read
     - the job issues no further reads, its reads in flight retire, the job
       writes no results and completes with the bit of that read's kind
   * - SLVERR or DECERR on an identifier read
     - that result's identifier is 0xFFFFFFFF, every result is written, and
       the job completes with ``id_read_err``
   * - SLVERR or DECERR on a result write
     - the job completes with ``out_write_err`` (its result count is still
       the number of results written)
   * - SLVERR or DECERR on a completion write
     - the completion index still counts the job, ``ERROR`` gets its status
       with ``cpl_write_err``, and the ring halts (``STATUS`` bits 3 and 5,
       ``IRQ_CAUSE`` bit 1)

No error stops the engine, and every read that is issued retires exactly
once. A halted ring fetches nothing. Jobs already fetched when it halts run and
complete. Writing ``CTRL`` with bit 0 clear clears the halt and its cause
bits, and you may then set the ring up again.

Abort
~~~~~

Writing ``CTRL`` bit 2 aborts the ring. Enable is cleared and no new fetch
starts. Every fetched job whose work has not yet reached its end in the
engine's read stream stops issuing reads, its reads in flight retire, and it
completes in ring order with ``aborted`` and no results. A job that had already
reached that point completes normally. A job that fails its descriptor checks
or read is aborted by the same rule and keeps its own bit. Descriptors whose
fetch was in flight at the abort become aborted jobs. Once no job of the ring
is left uncompleted, ``IRQ_CAUSE`` bit 2 is set.

Abort, pause and a write that clears enable take effect in the cycle in which
the response to the ``CTRL`` write is presented. A read that the engine began
before then is still issued, and its address is presented no later than the
second cycle after that cycle, or later only while the AR channel holds earlier
addresses.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - result arrays or completion records that overlap other jobs' inputs
     - the engine does not order writes against reads, so a read sees either
       value
   * - result arrays or completion records of two jobs that overlap
     - the engine does not order them, and the final bytes are those of
       either write
   * - doorbell during pause or halt
     - ``PROD`` is updated, and fetch resumes once the ring may fetch again
   * - ring register write while enabled or busy
     - refused, ``STATUS`` bit 6
   * - abort while paused or halted
     - the same as while running
   * - register access during reset
     - not accepted, the port is not ready

Performance
-----------

The engine releases one read beat per cycle through the lookup-table builder
and the scanner. A code beat holds 32 codes, so the scan runs at 4, 2 or 1
items per cycle for M of 8, 16 or 32. The list takes one candidate per cycle,
so while it fills with the job's first k passing items, and when items arrive
in improving order so that every item passes the filter, the scan slows to one
item per cycle. For 65,536 items in 8 segments, k = 100, random codes and
memory latencies of 150 to 300 cycles, code beats fill at least 85% of the read
data channel's cycles during a job's scan, for each M.

Ionia-EMB interface specification
==================================

Ionia-EMB gathers rows of bfloat16 embedding tables from memory and pools each
bag of rows into one output row. You post jobs on eight descriptor rings in
memory, the engine reads each job's offsets, indices and optional weights,
fetches the rows over one 256-bit AXI4 manager port, sums them with
compensated binary32 arithmetic in a fixed order, and writes one output row per
bag and one completion record per job. Table descriptors are versioned, so you
can swap a table while jobs run on it.

This page specifies everything that is visible at the ports: the register map,
the memory formats, the AXI use, the arithmetic bit for bit, versions, rings,
errors and reset. Where two requests meet on one address or resource, it states
the outcome or that the order is free.

Ports
-----

The block has one clock and one active-low asynchronous reset. The register
port and the memory port are AXI4-Lite and AXI4 interfaces whose request and
response structs are type parameters of ``ion_top``. The defaults are the
structs of ``ion_pkg``.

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
     - ``lite_req_t``
     - AXI4-Lite subordinate requests, 16-bit address, 32-bit data
   * - ``reg_rsp_o``
     - out
     - ``lite_rsp_t``
     - AXI4-Lite subordinate responses
   * - ``mem_req_o``
     - out
     - ``axi_req_t``
     - AXI4 manager requests, 48-bit address, 256-bit data, 5-bit ID
   * - ``mem_rsp_i``
     - in
     - ``axi_rsp_t``
     - AXI4 manager responses
   * - ``irq_o``
     - out
     - logic
     - level interrupt, high while any enabled cause is set. It is
       synchronous to ``clk`` and can glitch between edges, so sample it with
       ``clk`` and register it before any synchronizer.

Reset
-----

While ``rst_n`` is low every valid and ready output of both ports is low, so no
port accepts a transfer while the logic behind it is in reset. A register write
presented during reset is therefore not taken, and you must present it again.
Reset abandons every transaction in flight on both ports. The memory subsystem
behind the manager port must be reset together with the engine, as AXI4
requires of both ends of an interface, so that no response of an abandoned
transaction arrives after reset.

After reset every ring is disabled with all its indices at zero, every table
has both descriptor slots free and generation zero, the event queue is empty,
no commit is pending and every interrupt cause is clear. The ready outputs of
both ports, ``RREADY`` and ``BREADY`` included, rise one cycle after ``rst_n``
rises. A register access presented in the first cycle after ``rst_n`` rises is
therefore taken one cycle later and completes normally. The
block has a single reset domain, so there is no partial reset.

Memory formats
--------------

All multi-byte fields are little-endian. Addresses are byte addresses of 48
bits.

Tables
~~~~~~

A table holds ``rows`` rows of ``D`` bfloat16 elements, where ``D`` is a
multiple of 16 from 64 to 256. Row ``r`` starts at ``base + r * stride``. The
base and the stride are multiples of 32 bytes and the stride is at least
``2 * D`` bytes, so a row is ``D / 16`` whole 32-byte beats. A row may cross a
4 KB page. The element ``e`` of a row is at byte ``2 * e`` of the row. The row
address is computed modulo 2^48.

Build Q also reads Q8 tables, whose descriptor has the Q8 format bit set. A Q8
row holds ``D`` unsigned 8-bit codes, the code of element ``e`` at byte ``e``,
then a binary32 scale at byte ``D`` and a binary32 bias at byte ``D + 4``. The
stride is a multiple of 32 bytes and at least ``D + 8``, so a Q8 row is read as
``floor(D / 32) + 1`` beats, 3 to 9. The scale and bias always lie in the last
beat of the row:

.. list-table::
   :header-rows: 1

   * - ``D mod 32``
     - Last beat of a Q8 row
     - Other beats
   * - 0
     - scale at byte 0, bias at byte 4, no codes
     - beat ``k`` holds the codes of elements ``32k`` to ``32k + 31``
   * - 16
     - codes of elements ``D - 16`` to ``D - 1`` at bytes 0 to 15, scale at
       byte 16, bias at byte 20
     - beat ``k`` holds the codes of elements ``32k`` to ``32k + 31``

The bytes of the last beat past the bias are not used. `Arithmetic`_ gives the
value of each element.

Offsets, indices and weights
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A job of ``B`` bags has an offsets array of ``B + 1`` unsigned 32-bit entries,
an index array of ``N`` unsigned 32-bit entries and, in weighted-sum mode, a
weight array of ``N`` bfloat16 entries parallel to the indices. ``N`` is the
job's index count. Offsets count from ``offsets[0]``: bag ``b`` holds index
entries ``offsets[b] - offsets[0]`` up to ``offsets[b+1] - offsets[0] - 1``,
and its row ``i`` is the entry ``offsets[b] - offsets[0] + i``. The index and
weight addresses name entry 0. The offsets and index arrays must be 4-byte
aligned and the weight array 2-byte aligned. The engine reads whole aligned
32-byte beats that contain the entries it needs, and never reads past the beat
that holds the last entry that the index count allows.

The engine reads the index entries of every bag, and in weighted-sum mode its
weight entries too. This includes a bag of more than 4,096 rows, although none
of that bag's rows is read. In sum and max mode no weight entry is read.

Output rows
~~~~~~~~~~~

Bag ``b`` writes its output row at ``out_addr + b * out_stride``. An output row
is ``D`` binary32 values (``4 * D`` bytes) or ``D`` bfloat16 values
(``2 * D`` bytes), element ``e`` at byte ``4 * e`` or ``2 * e``. The output
address and stride must be multiples of 32 bytes. Output rows may overlap each
other or any table, see `Requests that meet`_.

Job descriptor
~~~~~~~~~~~~~~

A job descriptor is 64 bytes, 64-byte aligned in its ring. Reserved fields are
ignored.

.. list-table::
   :header-rows: 1

   * - Byte
     - Bits
     - Field
     - Meaning
   * - 0x00
     - [5:0]
     - ``table``
     - table number, 0 to 63
   * - 0x00
     - [9:8]
     - ``mode``
     - 0 sum, 1 weighted sum, 2 max, 3 invalid
   * - 0x00
     - [12]
     - ``fmt``
     - output format: 0 binary32, 1 bfloat16
   * - 0x04
     - [31:0]
     - ``num_bags``
     - number of bags ``B``
   * - 0x08
     - [47:0]
     - ``offsets_addr``
     - address of ``offsets[0]`` (bytes 0x08 to 0x0D)
   * - 0x10
     - [47:0]
     - ``index_addr``
     - address of index entry 0 (bytes 0x10 to 0x15)
   * - 0x18
     - [47:0]
     - ``weight_addr``
     - address of weight entry 0 (bytes 0x18 to 0x1D), used in weighted sum
   * - 0x20
     - [47:0]
     - ``out_addr``
     - address of bag 0's output row (bytes 0x20 to 0x25)
   * - 0x28
     - [31:0]
     - ``out_stride``
     - bytes between output rows
   * - 0x2C
     - [31:0]
     - ``num_indices``
     - index count ``N``
   * - 0x30
     - [31:0]
     - ``cookie``
     - copied into the completion record

A descriptor is invalid (status ``invalid_desc``) when its mode is 3, when the
offsets or index address is not 4-byte aligned, when the mode is weighted sum
and the weight address is not 2-byte aligned, or when the output address or
stride is not a multiple of 32 bytes. A job with ``num_bags`` of zero is valid,
reads no offsets, index or weight entry, and writes no output row.

Completion record
~~~~~~~~~~~~~~~~~

Each ring has a completion area of ``size`` records of 32 bytes, 32-byte
aligned. The job at ring index ``j`` writes its record at
``cpl_base + (j mod size) * 32``, in one 32-byte write.

.. list-table::
   :header-rows: 1

   * - Byte
     - Field
     - Meaning
   * - 0x00
     - ``status``
     - status bits below, zero for success (bits 31 to 10 are zero)
   * - 0x04
     - ``first_bad_bag``
     - lowest poisoned bag (see `Errors`_), or 0xFFFFFFFF
   * - 0x08
     - ``cookie``
     - the descriptor's cookie, zero if the descriptor could not be read
   * - 0x0C
     - ``index``
     - bits [15:0] the ring index ``j``, bits [18:16] the ring number
   * - 0x10
     - reserved
     - zero (bytes 0x10 to 0x1F)

Status bits
~~~~~~~~~~~

Every condition that a job meets sets its own bit, so a record can carry
several.

.. list-table::
   :header-rows: 1

   * - Bit
     - Name
     - Set when
   * - 0
     - ``index_range``
     - an index was at or past the table's row count
   * - 1
     - ``bag_too_long``
     - a bag had more than 4,096 rows
   * - 2
     - ``bad_offsets``
     - an offset decreased, or an offset ran past the index count
   * - 3
     - ``row_read_err``
     - a row read returned SLVERR or DECERR
   * - 4
     - ``meta_read_err``
     - the engine reached an offsets, index or weight entry whose read
       returned SLVERR or DECERR
   * - 5
     - ``desc_read_err``
     - the job's descriptor read returned SLVERR or DECERR
   * - 6
     - ``out_write_err``
     - an output write response was SLVERR or DECERR
   * - 7
     - ``aborted``
     - an abort of the job's ring stopped the job, see `Rings`_
   * - 8
     - ``invalid_table``
     - the table's active descriptor was not valid at admission
   * - 9
     - ``invalid_desc``
     - the descriptor was invalid

Register map
------------

All registers are 32 bits wide at 32-bit aligned addresses, and address bits
[1:0] are ignored. Access types are RW (read and write), RO (read only, writes
ignored), W1C (write 1 to clear), WO (write only, reads return zero) and CMD
(any write triggers the action, reads return zero). Byte strobes select the
bytes of an RW field that a write changes and the bytes of a W1C register that
a write clears, and any write to a CMD register triggers it. Bits outside the
listed fields read as zero, and writes to them are ignored. A register write
takes effect in the cycle in which its response is presented, so a doorbell
makes its ring take part in the round robin from that cycle. An access to an
address that holds no register returns SLVERR, with read data zero, and
changes nothing. The register port handles one read and one write at a time
and answers every access.

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0000
     - ``ID``
     - RO
     - 0x494F4E01
     - block identifier and version
   * - 0x0004
     - ``CAPS``
     - RO
     - 0x00104008 (S), 0x80104008 (Q)
     - [7:0] rings, [15:8] tables, [23:16] job slots, [31] build Q
   * - 0x0008
     - ``STATUS``
     - RO
     - 0x00000004
     - [0] commit pending, [1] event queue not empty, [2] idle (no job in
       flight, no fetch outstanding, nothing queued), [12:8] jobs in flight.
       Idle does not wait for index and weight reads fetched ahead for a
       completed job.
   * - 0x000C
     - ``ERROR``
     - W1C
     - 0
     - [0] staging write refused by a pending commit, [1] staging write
       refused as malformed, [2] commit refused while one is pending, [3] ring
       base or size write refused
   * - 0x0010
     - ``IRQ_CAUSE``
     - W1C
     - 0
     - [7:0] completion index advanced, per ring; [15:8] drain or abort done,
       per ring; [23:16] ring halted, per ring; [24] retire event queued;
       [25] an ``ERROR`` bit was set
   * - 0x0014
     - ``IRQ_ENABLE``
     - RW
     - 0
     - enable of each ``IRQ_CAUSE`` bit
   * - 0x0020
     - ``COMMIT_MASK_LO``
     - RW
     - 0
     - tables 31 to 0 of the next commit
   * - 0x0024
     - ``COMMIT_MASK_HI``
     - RW
     - 0
     - tables 63 to 32 of the next commit
   * - 0x0028
     - ``COMMIT``
     - CMD
     - 0
     - requests a commit of the mask as it stands at this write
   * - 0x002C
     - ``COMMIT_STATUS``
     - RO
     - 0
     - [0] commit pending
   * - 0x0040
     - ``STAGE_TABLE``
     - RW
     - 0
     - [5:0] table that ``STAGE_WRITE`` writes
   * - 0x0044
     - ``STAGE_BASE_LO``
     - RW
     - 0
     - table base [31:0]
   * - 0x0048
     - ``STAGE_BASE_HI``
     - RW
     - 0
     - [15:0] table base [47:32]
   * - 0x004C
     - ``STAGE_ROWS``
     - RW
     - 0
     - row count
   * - 0x0050
     - ``STAGE_STRIDE``
     - RW
     - 0
     - [19:0] row stride in bytes
   * - 0x0054
     - ``STAGE_DIM``
     - RW
     - 0
     - [8:0] dimension ``D``, [16] valid, [20] format (0 bfloat16, 1 Q8)
   * - 0x0058
     - ``STAGE_WRITE``
     - CMD
     - 0
     - copies the staging registers into the staged slot of ``STAGE_TABLE``
   * - 0x0060
     - ``TABLE_SELECT``
     - RW
     - 0
     - [5:0] table that ``TABLE_STATE`` shows
   * - 0x0064
     - ``TABLE_STATE``
     - RO
     - 0
     - [15:0] generation of the active descriptor, [16] active descriptor
       valid, [17] staged descriptor valid, [18] active descriptor is valid
       and Q8
   * - 0x0080
     - ``EVENT_COUNT``
     - RO
     - 0
     - [6:0] retire events queued
   * - 0x0084
     - ``EVENT_HEAD``
     - RO
     - 0
     - [31] valid, [29:24] table, [15:0] generation of the oldest event.
       Reads zero while the queue is empty.
   * - 0x0088
     - ``EVENT_POP``
     - CMD
     - 0
     - removes the oldest event, no effect if the queue is empty

Ring registers
~~~~~~~~~~~~~~

Ring ``r`` has its registers at ``0x0100 + r * 0x40``. Ring indices are 16-bit
counters that wrap, and a ring holds ``2^SIZE`` descriptors.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x00
     - ``RING_DESC_LO``
     - RW
     - 0
     - descriptor ring base [31:0], 64-byte aligned (bits [5:0] read zero)
   * - 0x04
     - ``RING_DESC_HI``
     - RW
     - 0
     - [15:0] descriptor ring base [47:32]
   * - 0x08
     - ``RING_SIZE``
     - RW
     - 0
     - [3:0] log2 of the number of descriptors, 0 to 15
   * - 0x0C
     - ``RING_CPL_LO``
     - RW
     - 0
     - completion area base [31:0], 32-byte aligned (bits [4:0] read zero)
   * - 0x10
     - ``RING_CPL_HI``
     - RW
     - 0
     - [15:0] completion area base [47:32]
   * - 0x14
     - ``RING_PROD``
     - RW
     - 0
     - [15:0] producer index, the doorbell
   * - 0x18
     - ``RING_CONS``
     - RO
     - 0
     - [15:0] consumer index, descriptors fetched
   * - 0x1C
     - ``RING_CPL_IDX``
     - RO
     - 0
     - [15:0] completion index, jobs completed
   * - 0x20
     - ``RING_WEIGHT``
     - RW
     - 1
     - [3:0] descriptors fetched per round-robin turn, 1 to 15 (0 acts as 1)
   * - 0x24
     - ``RING_CTRL``
     - RW
     - 0
     - [0] enable, [1] pause, [2] drain, [3] abort
   * - 0x28
     - ``RING_STATUS``
     - RO, W1C
     - 0x1
     - [0] idle (RO), [1] drained (RO), [2] halted (W1C), [3] descriptor read
       error (W1C), [4] completion write error (W1C), [5] base or size write
       refused (W1C)

A write to ``RING_DESC_LO``, ``RING_DESC_HI``, ``RING_CPL_LO``, ``RING_CPL_HI``
or ``RING_SIZE`` is a rebase or resize. It is accepted only while the ring's
enable bit is clear and the ring is idle, and an accepted one also sets the
ring's producer, consumer and completion indices to zero. Otherwise it is
refused: the register keeps its value and ``RING_STATUS[5]`` and ``ERROR[3]``
are set. A refused write, like a refused staging write or commit, is answered
OKAY, because the register exists.

Normal operation
----------------

Setting up a table
~~~~~~~~~~~~~~~~~~

Write the table's fields to the staging registers, with ``STAGE_DIM[16]`` set,
write the table number to ``STAGE_TABLE`` and write ``STAGE_WRITE``. The
engine copies the whole staged descriptor in one step, so a descriptor is never
seen half written. A staging write with the valid bit set whose dimension is
not a multiple of 16 from 64 to 256, whose base is not a multiple of 32, or
whose stride is not a multiple of 32 or is less than the row's size (``2 * D``
for bfloat16, ``D + 8`` for Q8) is refused and sets ``ERROR[1]``. In build S
every staging write with the format bit ``STAGE_DIM[20]`` set is refused in the
same way, whether or not its valid bit is set. The bit reads back as written in
both builds. A staging write with the valid
bit clear stages an invalid descriptor, which removes the table when it is
committed. The format is part of the descriptor, so a commit can change a
table from bfloat16 to Q8 or back, and a job reads every row in the format of
the version that it latched at admission.

Then write the table's bit to ``COMMIT_MASK_LO`` or ``COMMIT_MASK_HI`` and
write ``COMMIT``. The staging registers keep their values, so you can stage
several tables by changing only the fields that differ.

Posting jobs
~~~~~~~~~~~~

Set the ring's descriptor base, size and completion base while it is disabled,
set its weight, and set ``RING_CTRL[0]``. Write descriptors into ring entries
``j mod 2^SIZE`` and then write the new producer index to ``RING_PROD``. The
engine fetches descriptors while the consumer index differs from the producer
index, and it writes the completion record of entry ``j`` before it advances
``RING_CPL_IDX`` past ``j``.

The producer index must never lead the completion records that you have read by
more than the ring size. Entry ``j`` shares its descriptor slot and its
completion slot with entry ``j + 2^SIZE``, and the consumer index alone does
not free a slot: post entry ``j + 2^SIZE`` only after you have read entry
``j``'s record. The engine does not check this rule. If you break it, a
record that you have not read can be overwritten, and a descriptor can be
overwritten before the engine has fetched it.

To keep the rule, count the records that you have read on each ring. Read
``RING_CPL_IDX``, read the records from your count up to it, and post only
while the producer index minus your count is less than ``2^SIZE``. Every entry
that the engine fetches gets a record, including one that fails at admission or
is aborted. The count wraps at 2^16 like the ring indices, and it restarts at
zero with them after a rebase or resize. After a completion write error the
index still advances past the entry, but the record may not be in memory, and
``RING_STATUS[4]`` is set.

Fetch and admission
~~~~~~~~~~~~~~~~~~~

Rings take turns by weighted round robin. A ring takes part when it is enabled,
not paused, not draining, not aborting, not halted and has posted descriptors.
In its turn a ring fetches up to ``RING_WEIGHT`` descriptors, in one or more
reads, into a shared four-entry descriptor queue. A read never crosses a 4 KB
page or the ring's end. Fetch order is admission order, and a descriptor that
has been fetched, or whose read has been issued, is always admitted.

Admission takes the head of the queue when one of the 16 job slots is free. It
checks the descriptor, looks up the table's active descriptor and generation,
and copies both into the job slot. From then on the job is unaffected by
staging writes and commits. A job whose descriptor is invalid, whose table's
active descriptor is invalid, whose descriptor could not be read or whose ring
is aborting is admitted with that status and no bags. The checks are made in
that order: a job whose descriptor could not be read, is invalid or belongs
to an aborting ring gets those bits and never ``invalid_table``, and only a
job that passes them is checked for ``invalid_table``.
Every admitted job completes, in admission order.

Streaming and pooling
~~~~~~~~~~~~~~~~~~~~~

Jobs are streamed in admission order. For each bag the engine reads its rows
in row order and pools them as `Arithmetic`_ specifies. The result does not
depend on the order in which memory returns data. An empty bag writes an
output row of +0.0.

Completion
~~~~~~~~~~

When every output write of a job has its response, the engine writes the job's
completion record. When that write has its response, the engine advances the
ring's completion index by one and sets the ring's completion cause. Jobs
complete in admission order, and so in ring order on every ring.

Interrupt
~~~~~~~~~

``irq_o`` is high while ``IRQ_CAUSE & IRQ_ENABLE`` is not zero. Causes are set
by events and cleared only by writing 1 to them. A cause that is set and
cleared in the same cycle stays set.

AXI4 manager use
----------------

.. list-table::
   :header-rows: 1

   * - Traffic
     - ID
     - Channel
   * - row reads
     - 0 to 15 (tag mod 16, see below)
     - AR, R
   * - descriptor reads
     - 16
     - AR, R
   * - offsets, index and weight reads
     - 17
     - AR, R
   * - output and completion writes
     - 0
     - AW, W, B

Every burst is INCR with 32-byte beats (``AxSIZE`` 5), starts at a 32-byte
aligned address, has at most 16 beats and stays inside one 4 KB page.
``AxLOCK``, ``AxPROT`` and ``AxQOS`` are zero and ``AxCACHE`` is 0b0010. Every
write beat has all strobes set, and write data is never interleaved. ``RREADY``
and ``BREADY`` are high from the second cycle after reset on, because every
read beat has its buffer space reserved before its read is issued.

Row reads are issued in admission order of their jobs, and within a job in bag
and row order, so every read of a job precedes every read of the next job. A
row is read by one burst, or by two bursts in address order where it crosses
a 4 KB page. A bfloat16 row is ``D / 16`` beats and a Q8 row
``floor(D / 32) + 1`` beats. Both bursts of a split row are always issued, even
when the job is aborted between them. Row read ``n``, counted from 0 after
reset over every row read burst, has tag ``n mod 128`` and ID ``n mod 16``.

The engine keeps at most 128 row reads outstanding. Reads of one ID return in
order as AXI4 requires, and reads of different IDs may return in any order.
Writes of a job are issued in bag order, and its completion write only after
the responses of all its output writes.

Arithmetic
----------

The notation below uses binary32 operations, each rounded to nearest, ties to
even, with subnormal inputs and results kept:

- ``add(a, b)`` is the IEEE 754 sum, ``sub(a, b)`` is ``add(a, -b)`` with the
  sign of ``b`` flipped, and ``mul(a, b)`` is the IEEE 754 product. A NaN
  result of any of them is the canonical NaN 0x7FC00000. A zero sum is +0
  except that (-0) + (-0) is -0.
- ``wide(h)`` widens a bfloat16 value exactly to binary32 (``h << 16``).
- ``canon(x)`` is the canonical NaN if ``x`` is a NaN and ``x`` otherwise.
- ``|x| >= |y|`` compares the magnitude bits (bits [30:0]) as unsigned
  integers.

These steps are written so that a C program that uses ``float`` with the
default rounding mode and no flush of subnormals computes the same bits.

Products
~~~~~~~~

Element ``e`` of row ``i`` of a bag gives the product ``p``:

- sum and max: ``p = canon(wide(x))``
- weighted sum: ``p = mul(wide(x), wide(w_i))``, where ``w_i`` is the row's
  weight

The product is exact unless it overflows or underflows the binary32 normal
range.

Q8 rows
~~~~~~~

In build Q, element ``e`` of a row of a Q8 table first takes the value

- ``x = add(mul(scale, float(q)), bias)``

where ``q`` is the element's code, ``float(q)`` is its exact binary32 value, and
``scale`` and ``bias`` are the row's. The weight plays no part in ``x``. The
element then gives:

- sum and max: ``p = canon(x)``, which enters its partial exactly as the
  product of a bfloat16 element does
- weighted sum: the pair ``p_hi = mul(x, wide(w_i))`` and
  ``p_lo = RN(w_i * x - p_hi)``, where ``w_i * x`` is the exact product and
  ``RN`` rounds it to binary32. ``p_lo`` is +0 where ``p_hi`` is a NaN or an
  infinity, and +0 where the product is exact. A negative remainder that
  rounds to zero gives -0.

A NaN or infinite scale or bias, a NaN from ``inf * 0``, or an ``x`` that
overflows gives a NaN or infinite ``x``, which then follows the rules for
non-finite products below. ``p_lo`` is the exact remainder whenever
``|p_hi| >= 2^-117``, because the
exact product's last bit then lies at or above 2^-149. Below that it can be
rounded, with an absolute error of at most 2^-150. In C, ``p_lo`` is
``(float)((double)x * (double)w - (double)p_hi)`` for finite ``p_hi``, since a
binary64 holds the product and the difference exactly.

Partials
~~~~~~~~

Row ``i`` of a bag goes to partial ``i mod 8``. Each partial holds a pair
``(s, c)`` per element. Rows ``0`` to ``7`` initialize their partial and later
rows update it, in row order.

In sum and weighted-sum mode a row initializes with ``s = p`` and ``c = +0``,
and it updates ``(s, c)`` with the Kahan step:

#. If ``s`` or ``p`` is a NaN, or they are infinities of opposite sign, then
   ``s = NaN`` and ``c = +0``.
#. Otherwise, if ``s`` is infinite, the pair is unchanged.
#. Otherwise, if ``p`` is infinite, then ``s = p`` and ``c = +0``.
#. Otherwise ``y = add(p, c)`` and ``t = add(s, y)``. If ``t`` is infinite,
   then ``s = t`` and ``c = +0``. Otherwise ``z = sub(t, s)``,
   ``c = sub(y, z)`` and ``s = t``.

The compensation ``c`` is the part of the exact sum that ``s`` lacks, with the
same sign convention as the error of a merge node, so the value of a pair is
``s + c``. This is Kahan's update with the compensation negated, and it gives
the same sums.

A Q8 row in weighted-sum mode carries its product as the pair
``(p_hi, p_lo)``. It initializes with ``s = p_hi`` and ``c = p_lo``, and it
updates ``(s, c)`` with the Kahan step above on ``p = p_hi``, in which step 4
ends with one more addition: ``c = add(sub(y, z), p_lo)``. Where steps 1 to 3,
or an infinite ``t``, set ``c = +0``, ``p_lo`` is not added. No other row takes
this addition, so a bfloat16 row, and a Q8 row in sum or max mode, keeps a
compensation of -0 where the step above gives one.

In max mode a row initializes with ``s = p``. It updates ``s`` to the canonical
NaN if ``s`` or ``p`` is a NaN, and otherwise to ``max(s, p)``, which is ``p``
if ``p > s``, +0 if one of them is +0 and the other -0, and ``s`` otherwise.
The compensation of every max partial is +0.

A partial that receives no row is absent.

Merge tree
~~~~~~~~~~

The eight partials of each element merge in a fixed tree. The leaves combine
partials (0, 1), (2, 3), (4, 5) and (6, 7), the second level combines the
results (01, 23) and (45, 67), and the root combines (0123, 4567). A node has a
left input (the lower partials) and a right input. A node with both inputs
absent is absent. The partials of a bag of ``n`` rows that receive a row are
always partials 0 to ``min(n, 8) - 1``, so the absent partials are the highest
ones and a node never has an absent left input beside a present right input.

In sum and weighted-sum mode a node with one absent input passes the other
input ``(s, c)`` on with -0 replaced by +0 in ``s`` and in ``c``. A node with
two inputs ``(s1, c1)`` and ``(s2, c2)`` gives:

#. If ``s1`` or ``s2`` is a NaN, or they are infinities of opposite sign, then
   ``(NaN, +0)``.
#. Otherwise, if ``s1`` is infinite, then ``(s1, +0)``, and if ``s2`` is
   infinite, then ``(s2, +0)``.
#. Otherwise ``(a, b) = (s1, s2)`` if ``|s1| >= |s2|`` and ``(s2, s1)``
   otherwise, and ``s = add(a, b)``. If ``s`` is infinite, the node gives
   ``(s, +0)``. Otherwise ``z = sub(s, a)``, ``e = sub(b, z)``,
   ``c = add(add(c1, c2), e)``, and the node gives ``(s, c)``.

The result of the bag is ``add(s, c)`` of the root.

In max mode a node with one absent input passes the other input on unchanged.
A node with two inputs gives the canonical NaN if either is a NaN and
``max(s1, s2)`` otherwise. The result of the bag is the root's ``s``.

Bag results and output format
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An empty bag gives +0.0 in every element, in every mode. A poisoned bag (see
`Errors`_) gives the canonical NaN in every element. In binary32 format the
result is written as it is. In bfloat16 format a NaN is written as 0x7FC0, and
any other value ``v`` as ``(v + 0x7FFF + ((v >> 16) & 1)) >> 16`` on its bit
pattern, which rounds to nearest even and overflows to infinity.

Error bound
~~~~~~~~~~~

In sum and weighted-sum mode, for bags of up to 4,096 rows, every binary32
result lies within ``2^-22 * sum(|w_i * x_i|)`` of the exact sum of the
products, provided every product is finite and either zero or normal and no
partial or node sum overflows. A product that underflows to a subnormal or to
zero adds at most 2^-150 to the error each. The bound holds for any data,
including bags built to cancel.

For a Q8 table the bound is the same, with ``x_i`` the element's value ``x``
from `Q8 rows`_ and ``w_i`` 1 in sum mode, and a row whose ``|p_hi|`` is below
2^-117 adds at most 2^-150 more. The rounding of ``x`` itself is not part of
the error, because the bound is stated for the rule's ``x``.

Versions and commit
-------------------

Each table has two descriptor slots, an active-slot bit and a 16-bit
generation. Staging writes go to the slot that is not active. A commit flips
the active slot of every table in the mask and adds one to its generation, in
one cycle. The staged descriptor becomes active, and the slot of the old
active descriptor becomes the staged slot, marked not valid, which you may
overwrite at once. Committing a table with no staging write since its last
commit therefore removes the table and retires its old version. A version is a
table and a generation. A version whose descriptor is not valid does not
exist, and a staged descriptor that is overwritten before any commit never
becomes a version.

At most one commit is pending. A write to ``COMMIT`` while one is pending is
refused and sets ``ERROR[2]``. A commit waits until the event queue has room,
beyond the room held for other events, for one event per masked table whose
active descriptor is valid. Then it applies, between two admissions and never
inside one. A job admitted before that cycle holds the old versions, and a job
admitted after holds the new. The commit stays pending until every retire
event that it raises at once has entered the queue.

A staging write to a table that is in the mask of a pending commit is refused
and sets ``ERROR[0]``. This holds up to and including the cycle in which the
commit applies, so a commit always activates the descriptor as it stood when
you wrote ``COMMIT``. Staging writes to other tables are taken at any time.

A job holds its table's version from admission until every row read of the
job has returned. A job that fails at admission holds no version. A version
retires when it is no longer active and no job holds it. Its retire event
(table, generation) then enters the 64-entry event queue, and only then may you
reuse the memory of that version. Every version that retires raises exactly one
event, and a version that never existed raises none. When the last holder of a
version finds the event queue without room, the version keeps its hold, and
the job's slot stays occupied until there is room. A commit never waits for an
older version to retire.

A hold that is released while a commit is about to apply takes effect after
the commit has applied, so the commit sees that version as held and its event
comes from the release. The commit stays pending for at least a few cycles
after ``COMMIT`` is written, even for an empty mask. Room is counted once: events already reserved by an applied commit count
as used for every later request, whether from a commit or from a released
hold. The queue takes one event per cycle, and the events of an applied commit
enter it before any released hold's.

Read the oldest event in ``EVENT_HEAD`` and remove it with ``EVENT_POP``.
``IRQ_CAUSE[24]`` is set each time an event enters the queue. A job's
completion record can come before its version's retire event, so wait for the
event before you reuse the memory.

Generations count modulo 2^16, and you must not commit a table when its new
generation would equal that of one of its versions whose retire event you have
not yet popped. Otherwise two events name the same version, and you cannot tell
which region is free. The engine does not check this rule, which only limits a
table committed 65,536 times while one of its versions is still held or
unpopped.

To keep the rule, note for each table the generations of its replaced versions
whose events you have not popped, whether a commit replaced them with a new
descriptor or removed the table. A commit gives every table in its mask the
active generation plus one, modulo 2^16, whether it stages a new descriptor or
removes the table. Before you put a table in a commit's mask, check that
generation against the noted ones. If it is among them, pop events until that
version's event has come, or leave the table out of this commit. A version that
a job still holds raises its event only after the job's last row read returns,
so the rule matters for a table that is committed very often while a long job
holds one of its old versions.

Rings
-----

Pause (``RING_CTRL[1]``) stops the ring's descriptor fetch. Descriptors
already fetched or in flight and jobs already admitted continue. Clearing pause
resumes fetch.

Drain (``RING_CTRL[2]``) also stops fetch. Once the ring has no fetch
outstanding, no descriptor queued and no admitted job left uncompleted, the
ring is idle, ``RING_STATUS[1]`` reads 1 and the ring's drain cause is set.

Abort (``RING_CTRL[3]``) stops fetch. Every descriptor of the ring that is
queued or in flight is admitted with status ``aborted``. Streaming sees the
abort from the cycle after the write takes effect. From then on, every
admitted job of the ring stops at the first offsets or index entry that the
engine has not yet reached (see `Errors`_), and completes with status
``aborted``. The engine reaches the index entry of a row when it queues the row
for issue. The bag that such a job was streaming is discarded and its output
row is not written, nor are the rows of its later bags. Bags that had ended
before then are written normally. A job that has no bags, or whose entries had
all been reached, is not stopped. Up to 20 row reads queued before then are
still issued, and reads already issued still return. Once the ring is idle,
its drain cause is set. While the abort bit is set, a descriptor of the ring
that is fetched is admitted as aborted. Clear the abort bit to resume fetch
from the consumer index.

A descriptor read that the engine began for the ring before a pause, drain or
abort took effect is still issued. Its address is presented no later than the
second cycle after the write's response, or later only while the AR channel
holds earlier addresses. The ring has that fetch outstanding from the cycle in
which the write takes effect, so a drain written just after a doorbell sets the
drain cause only once the read's jobs have completed.

``RING_STATUS[1]`` reads 1 while the ring's drain or abort bit is set and the
ring is idle, and 0 otherwise. The drain cause is set each time
``RING_STATUS[1]`` rises. A descriptor that is posted but not fetched does not
make the ring busy, so the producer index plays no part in either. A doorbell
written while the drain or abort bit is set, before or after the ring has
drained, therefore only updates ``RING_PROD``. It starts no fetch, does not
delay or clear ``RING_STATUS[1]``, and neither sets the drain cause again nor
clears it. Its descriptors wait in the ring, with ``RING_CONS`` behind
``RING_PROD``, until you clear the bit.

A write to ``RING_WEIGHT`` takes effect at the ring's next turn. Rebase and
resize are accepted only while the ring is disabled and idle, as the ring
register table states. None of these actions stalls another ring.

A ring halts on a descriptor read error or a completion write error. A halted
ring fetches nothing until you write 1 to ``RING_STATUS[2]``. Its jobs that are
already admitted complete normally.

Errors
------

.. list-table::
   :header-rows: 1

   * - Case
     - Effect
   * - index at or past the table's row count
     - no read for that row, the bag is poisoned, ``index_range``
   * - bag of more than 4,096 rows
     - its index and weight entries are read but none of its rows is, its
       indices are not checked against the row count, the bag is poisoned,
       ``bag_too_long``
   * - ``offsets[b+1] < offsets[b]``, or ``offsets[b+1] - offsets[0]`` past
       ``num_indices``
     - bags ``b`` and later are not read or written, ``bad_offsets``
   * - SLVERR or DECERR on a row read
     - the bag is poisoned, the rest of the job runs, ``row_read_err``
   * - SLVERR or DECERR on an offsets, index or weight read
     - the job stops issuing at the first entry that the failed beat holds,
       the bag in progress is discarded, later bags are not written,
       ``meta_read_err``
   * - SLVERR or DECERR on a descriptor read
     - the descriptor is admitted in its place with ``desc_read_err`` and no
       bags, its cookie reads zero, and the ring halts with
       ``RING_STATUS[3]``. It counts in the consumer index like any other.
       Descriptors fetched with it or before the halt are admitted normally
   * - SLVERR or DECERR on an output write
     - the job completes with ``out_write_err``
   * - SLVERR or DECERR on a completion write
     - the completion index still advances, and the ring halts with
       ``RING_STATUS[4]``
   * - invalid descriptor or table
     - admitted with ``invalid_desc`` or ``invalid_table`` and no bags

A poisoned bag's output row is the canonical NaN in every element, and the
job's ``first_bad_bag`` is the lowest poisoned bag. A discarded bag writes
nothing and adds nothing to the completion record. The status bits of a job are
the union of the conditions that it met. No error stops the engine or another
ring's jobs.

A failed offsets, index or weight beat is reported only when the engine reaches
one of its entries. The engine reaches ``offsets[0]`` when it starts the job,
``offsets[b+1]`` when it starts bag ``b``, and then the index and weight
entries of bag ``b`` in row order. It stops at the first failed entry or bad
offset that it reaches. An empty bag reaches no index or weight entry. A failed
beat none of whose entries is reached sets no status bit, discards no bag and
leaves ``first_bad_bag`` as it is, whether or not the engine read it. The
engine may read it, because it fetches index and weight entries ahead, up to
``num_indices``. Such a beat lies wholly past the last entry that the job uses,
which happens when:

- an offset decreases, an offset runs past the index count, or an offsets read
  fails, so the job stops before its last bag;
- an earlier metadata read error has stopped the job;
- ``offsets[B] - offsets[0]`` is less than ``num_indices``, which is not an
  error.

For example, a job whose offsets decrease at bag 2 completes with
``bad_offsets`` alone and bags 0 and 1 written, even when the index beat after
bag 1's last entry returns SLVERR.

The first failed entry that the engine reaches also bounds the job's row reads.
The job reads no row of that entry or of any later one. Of the rows of the
discarded bag that come before it, the job reads the first ones in row order,
from none to all of them, depending on when the failed beat returns. Those
reads retire normally, and their data is not used.

A failed index or weight beat among the entries of a bag of more than 4,096
rows is a metadata read error like any other, because those entries are read
as well. If the first entry that the failed beat holds lies in the long bag,
the long bag is the bag in progress and is discarded. It adds nothing to the
completion record, so it sets no ``bag_too_long`` and ``first_bad_bag`` does
not count it. Later bags are not written, and the job completes with
``meta_read_err``. If that entry lies in a later bag, the long bag has
already ended. It is written as a poisoned bag with ``bag_too_long``, and the
later bag is discarded. A weight beat can fail only in weighted-sum mode,
because no weight is read in sum or max mode.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - output rows of jobs that overlap each other
     - the engine does not order them, and the final bytes are those of
       either write
   * - output rows that overlap a table or another job's metadata
     - the engine does not order writes against reads, so a read sees either
       value
   * - staging write and commit of the same table
     - refused while the commit is pending, including its applying cycle
   * - admission and commit in one cycle
     - the commit applies between two admissions, so a job gets either the
       old or the new version, whole
   * - doorbell during pause, drain, abort or halt
     - the producer index is updated and fetch resumes once the ring may
       fetch again, and a drained ring stays drained, see `Rings`_
   * - register write during reset
     - not accepted, the port is not ready
   * - ``EVENT_POP`` on an empty queue
     - no effect
   * - commit of a table that a job is streaming
     - the job keeps reading its admitted version, see `Versions and commit`_
   * - commit that changes a table between bfloat16 and Q8 while a job reads
       it
     - the job reads every row in the format of its admitted version, and
       later jobs in the new one

Performance
-----------

The engine keeps up to 128 row reads and 512 row beats in flight and releases
one row beat per cycle. For 128-dimension tables, bags of 20 to 200 rows and
memory latencies of 150 to 300 cycles, row data fills at least 85% of the read
data channel's cycles, and a commit every 2,000 cycles costs at most two
points of that figure.

A Q8 row is released only when all its beats have arrived, both bursts of a
split row included. Its last beat, which holds the scale and bias, is released
first and the other beats follow in order. The dequantizer turns every beat
with 32 codes into two groups of 16 values in consecutive cycles, the last beat
of a row with ``D mod 32 = 16`` into one group (elements ``D - 16`` to
``D - 1``), and a last beat without codes into none. Release is paced by these
groups through a short credited queue, so a beat costs as many cycles as it has
groups, and the accumulator takes one group of 16 values per cycle. A Q8 row of
``D`` elements therefore takes ``D / 16`` accumulator cycles but only
``floor(D / 32) + 1`` read beats, and Q8 tables are bound by the accumulator,
not by the read data channel. The figure measured for them is the share of
cycles in which the accumulator takes a group, whose design value is one group
per cycle. The read channel target above is stated for bfloat16 tables.

Emplectite-EGR interface specification
======================================

Emplectite-EGR gathers embedding rows from memory and pools each bag of rows
into one vector. Software writes 64-byte job descriptors into per-queue rings in
memory and moves a queue's tail pointer over APB. The block fetches each
descriptor, reads the job's offset, index and weight arrays and the rows they
name over its AXI4 master port, pools the rows in a fixed summation order and
writes one vector per bag back over the same port. When every output write of
a job has its response, the block writes a 16-byte completion record into the
queue's completion ring, counts it and raises the queue's interrupt.

This document is everything seen at the ports and registers. It is written so
that a reference model and a testbench can be built from it alone.

Ports
-----

All ports are synchronous to ``clk``.

.. list-table::
   :header-rows: 1
   :widths: 18 8 8 66

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Clock for the whole block, APB and AXI included.
   * - ``rst_n``
     - in
     - 1
     - Active-low reset, asserted asynchronously, released through a
       two-stage synchronizer.
   * - ``apb_psel``, ``apb_penable``, ``apb_pwrite``
     - in
     - 1
     - APB4 control.
   * - ``apb_paddr``
     - in
     - 16
     - Byte address. Bits 1:0 must be zero.
   * - ``apb_pwdata``
     - in
     - 32
     - Write data.
   * - ``apb_pstrb``
     - in
     - 4
     - Byte strobes for writes. Ignored on reads.
   * - ``apb_pprot``
     - in
     - 3
     - Bit 0 set marks a privileged access. Bits 2:1 are ignored.
   * - ``apb_prdata``
     - out
     - 32
     - Read data.
   * - ``apb_pready``
     - out
     - 1
     - High in the access phase once the block is out of reset. A write to
       SLOT_BASE_LO, SLOT_BASE_HI, SLOT_ROWS, SLOT_STRIDE or SLOT_CFG takes
       one wait state, accepted or refused, so PREADY is low in its first
       access cycle.
   * - ``apb_pslverr``
     - out
     - 1
     - Refused access, valid with ``apb_pready``.
   * - ``axi_ar*``
     - out
     - \
     - Read address: ``arid`` (6), ``araddr`` (48), ``arlen`` (8), ``arsize``
       (3), ``arburst`` (2), ``arlock``, ``arcache`` (4), ``arprot`` (3),
       ``arvalid``; ``arready`` is an input.
   * - ``axi_r*``
     - in
     - \
     - Read data: ``rid`` (6), ``rdata`` (512), ``rresp`` (2), ``rlast``,
       ``rvalid``; ``rready`` is an output.
   * - ``axi_aw*``
     - out
     - \
     - Write address, same fields as the read address channel.
   * - ``axi_w*``
     - out
     - \
     - Write data: ``wdata`` (512), ``wstrb`` (64), ``wlast``, ``wvalid``;
       ``wready`` is an input.
   * - ``axi_b*``
     - in
     - \
     - Write response: ``bid`` (6), ``bresp`` (2), ``bvalid``; ``bready`` is an
       output.
   * - ``irq``
     - out
     - 16
     - One level interrupt per queue.

AXI transfers
~~~~~~~~~~~~~

Byte ``k`` of a 64-byte line travels on data bits ``8k+7:8k``, and every
multi-byte value is little-endian. Every burst is INCR with 64-byte beats (``arsize``/``awsize`` = 6), starts on
a 64-byte boundary and never crosses a 4 KB boundary. ``arlock`` and
``awlock`` are 0, ``arcache`` and ``awcache`` are 0011 and ``arprot`` and
``awprot`` are 000.

Read IDs are ``{domain, sub}``: the top three bits are the issuing protection
domain and the low three are chosen by the block. Reads of one domain
therefore never share an ID with another domain's reads, and a slow domain
cannot hold up another domain's responses. Write IDs are ``{2'b00, queue}``,
so all writes of a queue, its completion records included, share one ID and
their responses return in issue order.

``rready`` and ``bready`` are high from the third rising edge of ``clk`` after
``rst_n`` rises until the next reset, because the landing space of every read
is reserved before it is issued. Memory may reorder
responses between IDs and must keep order within an ID, as AXI4 requires.
An error response (SLVERR or DECERR) on any beat is handled as described in
`Errors`_, and the remaining beats of the burst are still accepted.

Read bursts are one beat for a descriptor, one to four beats for a piece of an
offset, index or weight array, and as many beats as the 64-byte lines a row
touches for a row (one to 33), split in two where the row crosses a 4 KB
boundary. Rows of a cacheable slot are read one line per burst, and a line
served by the row cache is not read at all. Write bursts carry pooled vectors
(up to 16 beats), rows of update jobs (one to 33 beats, split in two where the
row crosses a 4 KB boundary) and completion records (one beat, 16 strobed
bytes).

Clock and reset
---------------

There is a single clock domain. ``rst_n`` clears every control register of
the block at once. The block is in reset while ``rst_n`` is low and until the
second rising edge of ``clk`` after it rises, while the synchronizer releases.
In that time:

* ``apb_pready``, ``axi_arvalid``, ``axi_awvalid``, ``axi_wvalid``,
  ``axi_rready``, ``axi_bready`` and every ``irq`` bit are low;
* an APB access presented in this time is held with wait states (PREADY low)
  and completes normally once reset ends, so an access in the first cycle
  after ``rst_n`` rises is safe;
* no AXI handshake is accepted or offered.

PREADY can be high from that second edge on, and ``rready`` and ``bready``
are high from the edge after it.

Reset in the middle of traffic drops everything in flight. AXI transactions
outstanding at reset are forgotten, so the memory interconnect must be reset
together with the block. After reset every register holds its reset value,
every queue is disabled and idle, the error log is empty and all counters are
zero. The contents of memory written before the reset are left as they were.

Protection domains, queues and jobs
-----------------------------------

The block has 16 queues and 8 protection domains. Each queue is assigned to
one domain. Each domain owns four table slots, two address windows, a DWRR
weight and quotas of read tags and reorder lines.

A table slot describes an embedding table: base address, row count, row
stride, dimension and format. A window is a byte range ``[base, base + size)``
that a domain's rings, arrays and outputs must lie in. A slot's extent is
``[base, base + (rows - 1) * stride + row_bytes + 4 * STATE)`` rounded up to
64 bytes, where STATE is the slot's STATE bit. Every AXI burst the block
issues lies wholly within one slot extent or one window of the issuing
queue's domain. Writes go only to windows and to the extents of slots whose
UPDATE bit is set. Nothing outside them is ever read or written.

Each queue can have four jobs started and not yet completed (its four job
slots) and prefetches up to two more descriptors. Jobs of one queue run in
ring order and their completion records are written in ring order. Jobs of
different queues are independent.

Table formats
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Code
     - Format
     - Row bytes
     - Element value
   * - 0
     - FP32
     - ``4 * dim``
     - as stored
   * - 1
     - FP16
     - ``2 * dim``
     - widened exactly to binary32
   * - 2
     - BF16
     - ``2 * dim``
     - widened exactly to binary32
   * - 3
     - INT8
     - ``dim + 8``
     - ``RN(RN(q * scale) + bias)``

An INT8 row holds ``dim`` signed bytes followed by an FP32 scale and an FP32
bias, little-endian. All multi-byte values in memory are little-endian. The
dimension is 8 to 512 in steps of 8. Rows are addressed at
``base + index * stride``. The base must be 64-byte aligned and the stride a
multiple of 4, so every row starts on a 4-byte boundary and may start anywhere
inside a 64-byte line. The stride may be smaller than the row, in which case
rows overlap.

Widening keeps subnormals, infinities and signed zeros, and turns every NaN
into the canonical quiet NaN 0x7FC00000.

Row cache
~~~~~~~~~

Rows of a slot whose CACHEABLE bit is set may be served from a 64 KB row
cache of 64-byte lines shared by all domains. The cache changes only which
reads reach AXI and when, never a result, as long as software keeps table
memory in step with it:

* Table memory under a cacheable slot is changed only while no job reads
  it. Rows read while it changes have unspecified values.
* After such a change, software invalidates every slot whose extent covers a
  changed byte, by writing the slot's bit to CACHE_INVAL or by writing any of
  the slot's registers (which invalidates the slot too). A job whose doorbell
  is written after that write reads the new contents, even before the
  invalidation is done. CACHE_INVAL reads back the slots still pending.

Lines read for a domain are installed only into the ways of its WAY_MASK, so a
domain that streams through the cache never evicts lines from ways that
another domain has to itself. Lines may be shared by domains whose slots cover
the same memory. A request that finds a line already being read for another
domain waits for that read, so domains whose slots share cached memory also
share its latency. An error response is seen only by a job whose own read got
it: when a line read for one job fails, the other jobs waiting for that line
read it again. The cache holds no dirty data, and a reset empties it.

Register map
------------

Registers are 32 bits wide at 4-byte aligned addresses. Unlisted addresses and
addresses with bits 1:0 set read as zero and return PSLVERR on any access. A
write to a read-only register is refused.
Bytes whose PSTRB bit is clear keep their old value, and every rule below is
checked against the merged value. Where a write acts rather than stores
(IRQ_STATUS, LOG_CTRL, CACHE_INVAL and the ABORT bit of CTRL), such a byte is
taken as zero, so it clears, pops, invalidates or aborts nothing. A refused
write returns PSLVERR and changes nothing. A write takes effect at the clock
edge that completes its access, and a read returns the registers as they
stood in the access's setup cycle.

Privilege
~~~~~~~~~

Writes to configuration registers require PPROT[0] set. Without it they are
refused. The doorbell (TAIL), interrupt registers (IRQ_STATUS, IRQ_ENABLE)
and the error log controls accept unprivileged writes. Reads are never refused
for privilege.

Freezing
~~~~~~~~

A queue is *active* while its ENABLE, BUSY or ABORTING bit is set. A domain
is active while any queue assigned to it is active. These writes are
refused:

* domain registers other than WEIGHT (tag and line quotas, way mask, windows
  and table slots) while the domain is active;
* a queue's RING, CPL and CFG registers while the queue is active.

Because of this, a descriptor checked against a window or a slot stays valid
for the life of its job.

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 10 54

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0000
     - ID
     - RO
     - 0x454D0100
     - Block identifier and version.
   * - 0x0008
     - IRQ_PENDING
     - RO
     - 0
     - [15:0] current value of ``irq``.
   * - 0x0020
     - LOG_STATUS
     - RO
     - 0
     - [4:0] COUNT, entries in the log (0 to 16). [31:16] OVERFLOW,
       entries dropped because the log was full, saturating at 0xFFFF.
   * - 0x0024
     - LOG_INFO
     - RO
     - 0
     - Oldest entry: [7:0] CODE, [11:8] QUEUE. Zero when the log is empty.
   * - 0x0028
     - LOG_COOKIE_LO
     - RO
     - 0
     - Oldest entry's job cookie, bits 31:0.
   * - 0x002C
     - LOG_COOKIE_HI
     - RO
     - 0
     - Cookie bits 63:32.
   * - 0x0030
     - LOG_DETAIL_LO
     - RO
     - 0
     - Oldest entry's detail, bits 31:0.
   * - 0x0034
     - LOG_DETAIL_HI
     - RO
     - 0
     - Detail bits 63:32.
   * - 0x0038
     - LOG_CTRL
     - WO
     - \-
     - [0] POP removes the oldest entry (no effect when empty). [1] CLEAR
       sets OVERFLOW to zero. Reads return zero.
   * - 0x0040
     - CACHE_INVAL
     - RW, priv
     - 0
     - Bit ``4d + s`` stands for slot ``s`` of domain ``d``. Writing 1 starts
       an invalidation of that slot in the row cache, and writing 0 has no
       effect. A read returns the slots whose invalidation is still pending.
       A slot reads as pending from the access after the write that requests
       its invalidation (to CACHE_INVAL or to a slot register) until the
       cache has swept it.

Domain registers
~~~~~~~~~~~~~~~~

Domain ``d`` (0 to 7) starts at ``0x1000 + d * 0x100``. All are privileged
read-write registers.

.. list-table::
   :header-rows: 1
   :widths: 14 16 10 60

   * - Offset
     - Name
     - Reset
     - Fields and refusal rules
   * - 0x00
     - WEIGHT
     - 1
     - [7:0] DWRR weight, 1 to 255. Zero is refused. Not frozen.
   * - 0x04
     - TAG_RSV
     - 0
     - [8:0] read tags reserved for the domain.
   * - 0x08
     - TAG_MAX
     - 256
     - [8:0] most read tags the domain may hold.
   * - 0x0C
     - LINE_RSV
     - 0
     - [9:0] reorder lines reserved for the domain.
   * - 0x10
     - LINE_MAX
     - 512
     - [9:0] most reorder lines the domain may hold.
   * - 0x14
     - WAY_MASK
     - 0xF
     - [3:0] cache ways that lines read for the domain may be installed
       into. With zero the domain's misses are read uncached.
   * - 0x18
     - ENT_RSV
     - 0
     - [7:0] update table entries reserved for the domain.
   * - 0x1C
     - ENT_MAX
     - 128
     - [7:0] most update table entries the domain may hold.
   * - 0x20 + w * 0x10
     - WIN_BASE_LO
     - 0
     - Window ``w`` (0, 1) base bits 31:0. Bits 5:0 must be zero.
   * - 0x24 + w * 0x10
     - WIN_BASE_HI
     - 0
     - [15:0] base bits 47:32.
   * - 0x28 + w * 0x10
     - WIN_SIZE_LO
     - 0
     - Window size in bytes, bits 31:0. Bits 5:0 must be zero. A size of
       zero disables the window.
   * - 0x2C + w * 0x10
     - WIN_SIZE_HI
     - 0
     - [15:0] size bits 47:32.
   * - 0x40 + s * 0x20
     - SLOT_BASE_LO
     - 0
     - Slot ``s`` (0 to 3) table base bits 31:0. Bits 5:0 must be zero.
   * - 0x44 + s * 0x20
     - SLOT_BASE_HI
     - 0
     - [15:0] base bits 47:32.
   * - 0x48 + s * 0x20
     - SLOT_ROWS
     - 0
     - Row count, 32 bits.
   * - 0x4C + s * 0x20
     - SLOT_STRIDE
     - 0
     - [19:0] row stride in bytes, a multiple of 4.
   * - 0x50 + s * 0x20
     - SLOT_CFG
     - 0
     - [9:0] DIM, [17:16] FORMAT, [24] CACHEABLE, [25] UPDATE, [26] STATE,
       [31] VALID.

Quota rules. Let ``T = 256`` tags and ``L = 512`` lines. A write is refused
if it would leave TAG_MAX outside 33 to 256, LINE_MAX outside 33 to 512,
TAG_RSV above TAG_MAX, LINE_RSV above LINE_MAX, the sum of TAG_RSV over all
domains above ``T - 33`` or the sum of LINE_RSV above ``L - 33``. The last two
rules keep one largest request (33 tags and 33 lines) in the shared pool, so a
domain with a small reservation can always fit its largest row. Update table
entries follow the same rules with ``E = 128`` entries and a largest request
of one entry: ENT_MAX 1 to 128, ENT_RSV at most ENT_MAX, and the sum of
ENT_RSV over all domains at most ``E - 1``. Set the maximum before raising
the reservation.

Every read a domain's queues issue counts against the domain's tags until its
data has returned. A descriptor or array read takes one tag. A row takes one
tag a burst (two when it crosses a 4 KB boundary), or one tag a line when its
slot is cacheable, and a line that hits in the cache gives its tag back at
once. Only rows take reorder lines, one for each 64-byte line they touch.

Other refusals. Bits that must be zero in a base or size, a window whose end
``base + size`` exceeds 2\ :sup:`48` and a stride that is not a multiple of 4
are refused. A write that would leave a slot with VALID set breaking a slot
rule is refused too. The slot rules are that DIM is a multiple of 8 in 8 to
512, that the row count and the stride are not zero, and that the extent ends
at or below 2\ :sup:`48`. An UPDATE slot must also have CACHEABLE clear and a
FORMAT other than INT8, and a stride of at least the row bytes plus 4 when
STATE is set (plus 0 when it is clear), so its rows never share a byte. The
rules are checked on a SLOT_CFG write with VALID set and on a SLOT_BASE_LO,
SLOT_BASE_HI, SLOT_ROWS or SLOT_STRIDE write to a slot whose VALID is set, each
time on the slot as the write would leave it. Writes to a slot without VALID
are not checked. Reserved bits are ignored on write and read as zero.

Queue registers
~~~~~~~~~~~~~~~

Queue ``q`` (0 to 15) starts at ``0x2000 + q * 0x40``.

.. list-table::
   :header-rows: 1
   :widths: 8 14 10 8 60

   * - Offset
     - Name
     - Access
     - Reset
     - Fields and rules
   * - 0x00
     - RING_LO
     - RW, priv
     - 0
     - Descriptor ring base bits 31:0. Bits 5:0 must be zero.
   * - 0x04
     - RING_HI
     - RW, priv
     - 0
     - [15:0] ring base bits 47:32.
   * - 0x08
     - CPL_LO
     - RW, priv
     - 0
     - Completion ring base bits 31:0. Bits 5:0 must be zero.
   * - 0x0C
     - CPL_HI
     - RW, priv
     - 0
     - [15:0] completion ring base bits 47:32.
   * - 0x10
     - CFG
     - RW, priv
     - 0
     - [3:0] LOG2_SIZE, ring entries ``2**LOG2_SIZE``, 1 to 12. Other values
       are stored, but the queue cannot be enabled with them. [10:8] DOMAIN.
       [16] OOB_FAULT: an index at or above the row count faults the job
       when set and reads as a zero row when clear.
   * - 0x14
     - CTRL
     - RW, priv
     - 0
     - [0] ENABLE. [1] ABORT, write 1 to abort, reads zero.
   * - 0x18
     - STATUS
     - RO
     - 0
     - [0] BUSY, the queue has a started job or a descriptor read in flight.
       [1] ABORTING.
   * - 0x1C
     - HEAD
     - RO
     - 0
     - Ring index of the next descriptor to become a job.
   * - 0x20
     - TAIL
     - RW
     - 0
     - Doorbell. Ring index one past the last posted descriptor. A value at or
       above the ring size is refused.
   * - 0x24
     - CPL_COUNT
     - RO
     - 0
     - Completion records written, modulo 2\ :sup:`32`.
   * - 0x28
     - IRQ_STATUS
     - W1C
     - 0
     - [0] CPL, a completion record was written. [1] ERR, a completion with a
       non-zero code was written. [2] ABORT_DONE.
   * - 0x2C
     - IRQ_ENABLE
     - RW
     - 0
     - [2:0] enables for the IRQ_STATUS bits.

``irq[q]`` is the OR of ``IRQ_STATUS & IRQ_ENABLE`` for queue ``q``. When an
event sets a status bit in the same cycle software clears it, the bit stays
set.

Enabling. Writing ENABLE from 0 to 1 is refused unless LOG2_SIZE is 1 to 12,
the queue is neither BUSY nor ABORTING, and both the descriptor ring
``[RING, RING + 64 * 2**LOG2_SIZE)`` and the completion ring
``[CPL, CPL + 16 * 2**LOG2_SIZE)`` lie wholly inside windows of the queue's
domain, each ring inside a single window. An accepted enable sets HEAD and
TAIL to zero and the completion phase to 1, and leaves CPL_COUNT and
IRQ_STATUS as they were. Software then posts descriptors and writes TAIL.
A CTRL write with both ENABLE and ABORT set aborts an active queue, and on an
inactive queue is taken as an enable.

The ring is empty when HEAD equals TAIL, so it holds at most
``2**LOG2_SIZE - 1`` posted descriptors. HEAD counts descriptors that have
become jobs. Every descriptor before HEAD gets exactly one completion record,
in ring order. Completion slot ``i`` pairs with descriptor slot ``i`` at
``CPL + 16 * i``.

Disabling. Writing ENABLE to 0 stops the queue taking new jobs. Prefetched
descriptors are dropped (they are not before HEAD), and started jobs run to
completion. BUSY clears when the last of them has completed.

Abort. Writing ABORT while the queue is active clears ENABLE and sets
ABORTING. No new descriptor becomes a job and prefetched descriptors are
dropped. The abort then stops the issue of the queue's reads. A read is
*issued* when the block's read scheduler accepts it. Counting the rising clock
edge at which the ABORT write's access completes (PREADY high with PENABLE) as
edge 0, a read of the queue can still be issued in the cycle that begins at
edge 2, and none is issued from edge 3 on. This is the stop. A read issued
before the stop is carried out as usual and needs no further quota: a row read
goes on to the row cache or out on AR, and a descriptor or array read goes out
on AR when its domain has a free read tag. A line of a cacheable row that
merged into another job's cache miss is read again on its own when that
miss's fill fails, which can be at any time before ABORT_DONE.

Every started job ends at the stop. Its positions are issued in order. A
position with a row read is issued with that read (the first position of an
update bag also with the bag's gradient read), and a position that reads no
row (a zero row or an empty bag) when the block has passed it on. A job whose
positions were all issued completes normally. Any other job ends with an
ABORTED completion at its first position not issued, which lies after every
row read of the job that was issued and at or before its first row read that
was not, if any. Which zero rows and empty bags between the two were issued is
free. BAG gives that position's bag (ENTRY its index entry in an update job),
and the bags before it are written as for a fault. A job whose descriptor read
or validation failed ends with its own code. Data of reads in flight that a
stopped job no longer needs is discarded. When the queue has nothing left in
flight (no job, no descriptor read, no outstanding write), ABORTING and BUSY
clear and ABORT_DONE is set. Writing ABORT to an inactive queue has no
effect.

For example, a job of eight bags of four rows whose rows up to position 2 of
bag 5 were issued by the stop ends ABORTED with BAG 5, and its bags 0 to 4 are
written. Had its last row been issued, it would complete normally.

Descriptor
----------

A descriptor is 64 bytes at ``RING + 64 * i``, little-endian.

.. list-table::
   :header-rows: 1
   :widths: 10 16 74

   * - Bytes
     - Field
     - Description
   * - 0-3
     - CTRL
     - [1:0] SLOT, the table slot of the queue's domain. [5:4] MODE: 0 sum,
       1 weighted sum, 2 mean, 3 max. [8] IDX64: indices are int64 (else
       int32). [9] OFF64: offsets are int64 (else int32). [12] OUT_BF16: output
       elements are BF16 (else FP32). [16] UPDATE: an update job (else a
       gather). [17] ADAGRAD: row-wise Adagrad (else SGD), update jobs only.
       Every other bit must be zero.
   * - 4-7
     - NUM_BAGS
     - Number of bags, 1 to 2\ :sup:`24` - 1.
   * - 8-11
     - NUM_INDICES
     - Number of entries of the index array, 0 to 2\ :sup:`24` - 1.
   * - 12-15
     - LR
     - Update jobs: the FP32 learning rate. Gathers: must be zero.
   * - 16-23
     - INDEX_ADDR
     - Index array address. Bits 63:48 must be zero.
   * - 24-31
     - OFFSET_ADDR
     - Offsets array address, ``NUM_BAGS + 1`` entries.
   * - 32-39
     - WEIGHT_ADDR
     - FP32 weight array, one per index. Used and checked only in weighted
       sum.
   * - 40-47
     - OUT_ADDR
     - Output address. Bag ``b`` is written at
       ``OUT_ADDR + b * dim * out_bytes``. In an update job this is
       GRAD_ADDR, and bag ``b``'s gradient is ``dim`` FP32 values read from
       ``GRAD_ADDR + 4 * b * dim``.
   * - 48-55
     - COOKIE
     - Returned unchanged in the completion record and the error log.
   * - 56-59
     - EPS
     - Update jobs: the FP32 epsilon of Adagrad. SGD ignores it, whatever its
       value. Gathers: must be zero.
   * - 60-63
     - reserved
     - Must be zero.

Bag ``b`` is made of ``indices[offsets[b] .. offsets[b+1])``. Offsets and
indices of int32 width are sign-extended, and a negative value counts as
larger than any legal value. Offsets need not start at zero.

Validation
~~~~~~~~~~

A descriptor is checked before any of its arrays is read. The first failing
check, in the order below, gives the code of an error completion. The job then
reads nothing, writes only its completion record and the queue moves on.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Code
     - Check
   * - BAD_SLOT
     - SLOT names a slot whose VALID bit is clear. In an update job also a
       slot whose UPDATE bit is clear, or with ADAGRAD set a slot whose STATE
       bit is clear.
   * - BAD_FIELD
     - A reserved bit is set (ADAGRAD, LR and EPS count as reserved in a
       gather), or bits 63:48 of INDEX_ADDR, OFFSET_ADDR, OUT_ADDR or
       (weighted sum only) WEIGHT_ADDR are set. In an update job also MODE
       max or OUT_BF16 set.
   * - BAD_COUNT
     - NUM_BAGS is zero or above 2\ :sup:`24` - 1, or NUM_INDICES is above
       2\ :sup:`24` - 1.
   * - BAD_ALIGN
     - INDEX_ADDR is not a multiple of the index size, OFFSET_ADDR of the
       offset size, WEIGHT_ADDR (weighted sum) of 4, or OUT_ADDR of 16.
   * - BAD_RANGE
     - One of these byte ranges does not lie wholly inside one window of the
       domain: indices ``NUM_INDICES * isize`` (skipped when zero), offsets
       ``(NUM_BAGS + 1) * osize``, weights ``NUM_INDICES * 4`` (weighted sum,
       skipped when zero), output ``NUM_BAGS * dim * out_bytes`` (in an
       update job the gradients, ``NUM_BAGS * dim * 4``).

The detail of a descriptor error is the descriptor's own address. A
descriptor whose read returns an error response ends with DESC_READ, cookie
zero and the descriptor address as detail.

Completion record
-----------------

A record is 16 bytes at ``CPL + 16 * i`` for descriptor slot ``i``.

.. list-table::
   :header-rows: 1
   :widths: 10 14 76

   * - Bytes
     - Field
     - Description
   * - 0-7
     - COOKIE
     - The descriptor's cookie (zero for DESC_READ).
   * - 8-11
     - STATUS
     - [7:0] CODE. [8] WERR, update jobs only: some row write of the job
       returned an error. [31] PHASE. Other bits zero.
   * - 12-15
     - BAG
     - NUM_BAGS when the job succeeded. For a job fault or an ABORTED
       completion, the bag at which the job stopped: bags below it were written
       with correct values and no byte of bags at or above it was written. Zero
       for descriptor errors. Update jobs report ENTRY here instead (see
       `Update jobs`_).

PHASE is 1 on the first pass through the ring after the queue is enabled and
flips each time the ring index wraps to zero, so software polling a ring that
it zeroed sees a new record when PHASE differs from the previous pass.

The record is written only after every output write of its job has an OKAY
(or error) response. Records of one queue are written in ring order, and their
responses, CPL_COUNT, IRQ_STATUS and the error log follow the same order.
CPL_COUNT, IRQ_STATUS (and ``irq``) and the log take a record's response at
the third rising edge of ``clk`` after its B handshake.
Between queues the order is free.

Codes
-----

.. list-table::
   :header-rows: 1
   :widths: 8 18 20 54

   * - Code
     - Name
     - Detail
     - Meaning
   * - 0x00
     - OK
     - \-
     - All bags written.
   * - 0x01
     - DESC_READ
     - descriptor address
     - The descriptor read returned SLVERR or DECERR.
   * - 0x02
     - BAD_SLOT
     - descriptor address
     - See `Validation`_.
   * - 0x03
     - BAD_FIELD
     - descriptor address
     - See `Validation`_.
   * - 0x04
     - BAD_ALIGN
     - descriptor address
     - See `Validation`_.
   * - 0x05
     - BAD_RANGE
     - descriptor address
     - See `Validation`_.
   * - 0x06
     - BAD_COUNT
     - descriptor address
     - See `Validation`_.
   * - 0x10
     - INDEX_OOB
     - index value
     - An index at or above the row count under the fault policy. The detail
       is the index sign-extended to 64 bits.
   * - 0x11
     - BAD_OFFSETS
     - bag number
     - ``offsets[b] > offsets[b+1]`` or ``offsets[b+1] > NUM_INDICES``.
   * - 0x12
     - ARRAY_READ
     - line address
     - A beat of an offset, index or weight array returned an error. For a
       gradient read of an update job the detail is the gradient's address.
   * - 0x13
     - ROW_READ
     - row address
     - A beat of a row returned an error.
   * - 0x14
     - WRITE_ERR
     - burst address
     - An output write returned an error.
   * - 0x20
     - ABORTED
     - 0
     - The queue was aborted before every position of the job was issued (see
       `Queue registers`_). BAG gives the first position not issued.

The error log holds 16 entries. Each completion with a non-zero code adds one
entry of code, queue, cookie and detail, in completion order. When the log is
full the entry is dropped and OVERFLOW counts it. If the write of a completion
record itself returns an error, the completion still counts, IRQ_STATUS.CPL
and ERR are both set and the job's single log entry carries WRITE_ERR, the
job's cookie and the record's address in place of the job's own code and
detail.

Errors
------

Job faults are taken in position order. Every fault belongs to a position
``(b, p)``, position ``p`` of bag ``b``, and the job takes the fault with the
smallest position. Bags before it are completed and written; the faulting bag
and every later bag are not written, and the completion carries the fault's
code, detail and bag. The position of each fault:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Fault
     - Position
   * - ARRAY_READ on offsets
     - ``(b, 0)`` where ``b`` is the first bag whose bound ``offsets[b]`` or
       ``offsets[b+1]`` comes from an errored beat. The detail is the line of
       ``offsets[b]`` if that one errored, else the line of ``offsets[b+1]``.
   * - BAD_OFFSETS
     - ``(b, 0)`` where ``b`` is the first bag whose bounds fail.
   * - ARRAY_READ on indices
     - the position that consumes the index.
   * - INDEX_OOB
     - the position of the index.
   * - ARRAY_READ on weights
     - the position that consumes the weight.
   * - ROW_READ
     - the position of the row.
   * - ABORTED
     - the first position not issued when the queue was aborted (see
       `Queue registers`_). At that position it ranks after a fault that the
       block had already found there, except that an abort that stopped an
       update bag's gradient read ranks as that read.

At one position the order of the table decides. Array entries that no bag
consumes are never checked. An index under the zero policy that is out of
bounds reads nothing and so cannot take ROW_READ.

A write error does not stop the job. Its remaining bags are written, the
completion carries WRITE_ERR and BAG equal to NUM_BAGS, and the bytes of the
failed bursts are unspecified. The detail is the address of one of the job's
bursts that was answered with an error. Which one, when several were, is free.
A job that has both a fault and a write error reports the fault.

No error in one queue changes another queue's outputs, completions or their
order.

Numerics
--------

Each bag is reduced into four partials. The row at position ``i`` of a bag
goes to partial ``i mod 4``. Each partial starts at +0 and adds its rows in
position order in binary32 with round to nearest even (RN). The result is
``(p0 + p1) + (p2 + p3)``, with +0 for a partial that got no rows.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Mode
     - Element value
   * - Sum
     - ``(p0 + p1) + (p2 + p3)`` of the element values.
   * - Weighted sum
     - As sum, with each element value replaced by ``RN(w * x)`` for the
       index's weight ``w``.
   * - Mean
     - ``RN(sum * RN(1 / len))`` where ``len`` is the bag's row count.
   * - Max
     - The maximum of the element values, with -0 ranked below +0.

A row read as a zero row (out-of-bounds index under the zero policy) has
element values +0 in every format and mode, weighted as any other row.
Subnormal inputs and results are kept everywhere. Every NaN that an operation
produces is 0x7FC00000, and max returns 0x7FC00000 when any of its inputs is
NaN. An empty bag yields +0 in every mode.

The output element is the FP32 result as it is, or that result rounded to BF16
with round to nearest even (NaN gives 0x7FC0).

Example: a bag of rows ``r0..r5`` gives ``p0 = (+0 + r0) + r4``,
``p1 = (+0 + r1) + r5``, ``p2 = +0 + r2``, ``p3 = +0 + r3`` and the result
``(p0 + p1) + (p2 + p3)``. A bag of four -0 rows gives +0.

Update jobs
-----------

An update job applies the gradients of one training step to the rows of an
UPDATE slot and writes the rows back. It reads its offsets, indices and
weights as a gather does, so a bag's gradient reaches the bag's rows the way
the bag's rows would have reached its pooled vector in a gather of the same
mode. Bag ``b``'s gradient ``g`` is ``dim`` FP32 values at
``GRAD_ADDR + 4 * b * dim``. Rows are read, updated and written one position
at a time in position order. With STATE set in the slot, every row is
followed by one FP32 optimizer state word at ``row address + row_bytes``,
which row-wise Adagrad reads and writes with the row. SGD neither reads nor
writes a state word.

Scatter-add of gradients into a table is SGD with LR = -1.0: the step is
``-s`` and the new element is ``RN(x + RN(s * g))``, so in sum mode each row
gets ``RN(x + g)``.

Sum, weighted sum and mean are allowed, max is not. FP32, FP16 and BF16
slots are allowed, INT8 slots cannot be UPDATE slots. An index out of bounds
under the zero policy is skipped: its row is neither read nor written. An
empty bag reads no gradient. The gradient of any other bag is read once, ahead
of the bag's rows.

Update numerics
~~~~~~~~~~~~~~~

For position ``p`` of bag ``b`` with row elements ``x_d`` (widened exactly to
binary32), gradient elements ``g_d`` and state word ``v``, every operation
rounds to binary32 with round to nearest even (RN):

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Step
     - Value
   * - Scale of the position
     - ``s = 1.0`` (sum), the weight ``w`` of the position's index (weighted
       sum), ``RN(1 / len)`` for a bag of ``len`` indices (mean, the zero
       policy's skipped indices counted)
   * - SGD step
     - ``step = RN(LR * s)``
   * - Adagrad, once per bag
     - ``G = RN(Q * RN(1 / dim))``, with ``Q`` below
   * - Adagrad, per position
     - ``m = RN(RN(s * s) * G)``, ``v' = RN(v + m)``,
       ``r = RN(1 / RN(RN(sqrt(v')) + EPS))``,
       ``step = RN(RN(LR * s) * r)``
   * - New element
     - ``x'_d = RN(x_d - RN(step * g_d))``

``Q`` is the sum of the squares ``q_d = RN(g_d * g_d)`` over the bag's
``dim`` gradient elements, taken in an order that 16 lanes follow. Element
``d`` belongs to lane ``k = d mod 16`` and group ``j = d div 16``. Each lane
keeps four partials: ``A[k][m]`` starts at +0 and adds, in increasing ``j``,
the ``q_d`` of its lane whose group has ``j mod 4 = m``. Then
``t[k] = (A[k][0] + A[k][1]) + (A[k][2] + A[k][3])``, and ``Q`` is the pairwise
tree over the 16 lanes: ``u[i] = t[2i] + t[2i+1]`` for ``i`` of 0 to 7, then
``u'[i] = u[2i] + u[2i+1]`` for ``i`` of 0 to 3, then
``(u'[0] + u'[1]) + (u'[2] + u'[3])``. Lanes past ``dim`` (the upper eight in
the last group when ``dim`` is an odd multiple of 8) keep +0. Example at
``dim = 8``: lanes 0 to 7 each hold one square, and
``Q = (((q0 + q1) + (q2 + q3)) + ((q4 + q5) + (q6 + q7))) + (+0)``, since the
upper half of the tree sums +0.

Square root and reciprocal are correctly rounded. Subnormal inputs and results
are kept everywhere, and every NaN produced is 0x7FC00000. Adagrad writes
``v'`` to the state word as binary32. The new elements are written in the
slot's format: FP32 as they are, FP16 and BF16 rounded to nearest even as
IEEE 754 rounds to binary16 and bfloat16. So an FP16 result of magnitude
65520 or more becomes an infinity, one between 65504 and 65520 rounds to
65504, FP16 subnormals are kept, and a NaN is written as 0x7E00 (FP16) or
0x7FC0 (BF16).

Positions apply in position order. When two positions of one job name the
same row, the later one reads the row and state word that the earlier one
wrote, so the result is exactly as if the positions ran one after the other.

Update writes and completion
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A row is written in one write burst from the 64-byte line that holds its
first byte, with byte strobes on exactly its bytes (two bursts when it crosses
a 4 KB boundary). An
Adagrad row's burst also carries the state word. No other byte of the slot is
written, and nothing is written for a skipped index. Writes carry the queue's
write ID like every other write of the queue.

The completion record of an update job is written after the B response of its
last row write. Its bytes 12-15 hold ENTRY, the stop point as an index entry:
every position whose index entry is below ENTRY was applied, and none at or
above it was. A position is applied when its row write was issued (or, for a
skipped index, when it was passed). For a job that completes with OK or
WRITE_ERR, ENTRY is ``offsets[NUM_BAGS]``. For a fault at position ``p`` of bag
``b``, ENTRY is ``offsets[b] + p``, except for a fault of the offsets array at
bag 0 (ARRAY_READ on offsets, or BAD_OFFSETS), where it is 0 because no
position was applied. An ABORTED update job stops at its first position not
issued (see `Queue registers`_), and ENTRY follows the same rule for that
position, or is 0 when the job had not yet read ``offsets[0]``. Descriptor
errors give 0.

A write error does not stop an update job. The failed row's bytes are
unspecified. STATUS.WERR is set in the completion of every update job that had
a write error response, whatever its code: a job with a write error and no
fault completes with WRITE_ERR and WERR, and a job with both reports the fault
with WERR set, so software knows that some row before ENTRY may not hold its
new value. WERR is zero in the completions of gathers.

Update faults
~~~~~~~~~~~~~

Faults of an update job are taken in position order exactly as for a gather.
A gradient read that returns an error is ARRAY_READ at position ``(b, 0)``,
with the gradient's address ``GRAD_ADDR + 4 * b * dim`` as detail. At that
position it ranks after the faults of the offsets array and before the faults
of the position's own index and weight, because the gradient is read ahead of
the bag's rows. A row read
that returns an error is ROW_READ at the row's position. Rows at positions
before the fault are written, the faulting position and every later one are
not, and the completion carries the fault's code and detail and ENTRY.

An abort ends an update job at its first position not issued, as for a
gather. Rows of positions before it are written, later ones are not.

A reset in the middle of an update job leaves each row of the job either
applied, untouched, or (when its write was in flight) with unspecified bytes.
A row written in two bursts may be left half written.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Case
     - Outcome
   * - Jobs of two queues reading the same rows or arrays
     - Independent reads. Both see memory as it is.
   * - Output ranges of two jobs overlap
     - Each byte of the overlap ends with one of the two values. Which is
       free.
   * - A job's output overlaps its own arrays, rows, descriptor or rings
     - The values read are unspecified.
   * - Completion records of one queue
     - Ring order, and CPL_COUNT, IRQ_STATUS and the log in the same order.
   * - Completions and log entries of different queues
     - Order is free.
   * - Output writes of one job
     - Order is free. All have responses before the completion is written.
   * - Two faults in one job
     - The earlier position wins, see `Errors`_.
   * - Abort while a job completes
     - A job whose positions were all issued by the stop completes normally.
       Which jobs did so is free.
   * - APB write to a status bit in the cycle an event sets it
     - The event wins.
   * - Log POP in the cycle a new entry arrives
     - Both take effect.
   * - Log CLEAR in the cycle an entry is dropped
     - The drop is counted, so OVERFLOW reads 1.
   * - Doorbell write while the queue is disabled
     - Accepted, and overwritten with zero by the next enable.
   * - Two positions of one update job name the same row
     - Applied one after the other in position order. The later position
       reads the row and state word that the earlier one wrote.
   * - Update jobs of two queues of one domain name the same row
     - Applied one at a time, the later reading what the earlier wrote. Which
       goes first is free, and neither update is lost.
   * - Update jobs of two domains name the same row start address (their
       UPDATE slots cover the same rows, for example with equal base, stride
       and format)
     - As for two queues of one domain.
   * - A gather reads rows that an update job is writing
     - The values read are unspecified.
   * - An update job's arrays or gradients overlap the rows it writes
     - The values read are unspecified.
   * - Extents of two UPDATE slots overlap with different row start addresses
     - Results are unspecified, because rows are told apart by their start
       address only.
   * - Registers of a VALID slot rewritten one at a time, with a slot
       between two writes that breaks a slot rule (for example ROWS raised
       before STRIDE is lowered, at the top of the address space)
     - The write that would make that slot is refused and the slot keeps
       its registers, even when the later writes would make it legal. To
       change a valid slot, write SLOT_CFG with VALID clear first, then the
       other registers, then SLOT_CFG with VALID set.
   * - Abort while an update job's rows are in flight
     - The job stops at its first position not issued by the stop. Rows of
       earlier positions are written, also those still in flight, later ones
       are not, and the completion gives the stop point as ENTRY.
   * - Abort of a job that has a fault
     - The completion carries whichever comes first in position order, the
       fault or the point where the abort stopped the job.

Performance
-----------

Each queue keeps up to four jobs started, and reads the arrays of its next
jobs while the current job's rows are issued, so a job boundary adds no memory
latency once the next job has started. A queue issues at most one row stream
item per cycle. A domain holds the reduction turn for one bag at a time, and
its rows are released in issue order. The finisher combines partials at eight
elements per cycle, so bags shorter than four rows are limited by the finisher
rather than by the lanes: a BF16 bag of one row at dimension 128 takes 16
cycles to finish against 4 in the lanes.

A domain keeps its read rate beside a slow domain only when its TAG_RSV and
LINE_RSV cover its own latency window (the bursts and lines it reads in its
longest latency), because otherwise a domain with slow reads or slow write
responses can take the shared tags and lines and hold them for its own
latency. For example, a domain reading four-line BF16 rows at one beat a
cycle with latencies up to 250 cycles needs about 63 tags and 250 lines, and
the isolation test reserves 64 and 256.

Update jobs share the read port and the quotas with gathers. A gradient is
read like an FP32 row of ``dim`` elements and takes tags, reorder lines and
DWRR bytes like one. The update lanes take one FP32 line (16 elements) per
cycle, so FP32 rows update at the bus rate, and FP16 and BF16 rows at one
stored line every two cycles. A row stays in the update table from the grant
of its read to the B response of its write, about 580 cycles at 200 cycles of
read and write latency. The table has 128 entries, so rows shorter than about
five lines are limited by the table rather than by the bus. A queue's writes
waiting for B are limited too (see the design document), so a single queue
updating rows shorter than about nine lines cannot keep the bus busy alone.
A row named again while
its earlier update is in flight waits for that update's write response
before it is read, one read and write round trip per repeat. A domain whose
next row waits so is passed over, and its turn goes to other domains.

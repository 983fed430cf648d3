Emplectite-EGR design
=====================

The block is a pipeline of eleven units on one clock. Read requests flow from
the descriptor fetcher and the index streams through the scheduler to the read
queue. Returned rows land in the reorder buffer, which releases them per domain
in issue order through the dequantizer into the reduction lanes. Rows of
cacheable slots are looked up in the row cache first, which writes hits
straight into the reorder buffer. Finished bags go to the writer, which also
writes completion records.

.. code-block:: text

           APB
            |
        emp_regs ---- config ----+-----------+------------+
            |  ^                 |           |            |
            |  | completions  emp_dfetch   emp_sched     emp_idx
        emp_abort               |  ^  jobs   ^   ^  rows    |
                                |  +---------|---|---------+
                                +--descriptor reads  array reads
                                             |
                                  ctl grants | row grants
                                       v     v
                                  emp_rdq <- emp_rob (line allocation) <-> emp_cache
                                     |  AR/R    |                 lookups, hits, fills
                                 AXI read   emp_rob (release) -> emp_deq -> emp_red -> emp_wr -> AXI write

Every inter-unit bus is named for the unit that drives it (``sched_row_*`` is
driven by emp_sched). Widths, counts, encodings and the row meta layout are in
``rtl/include/emp_defs.vh``. All handshakes are valid/ready: a transfer happens
in a cycle where both are high, valid never depends on ready, and the payload
holds while valid waits.

Row stream
----------

Everything a job contributes to the reduction travels in one ordered stream
per domain, the *row stream*. emp_idx produces it per queue, emp_sched merges
a domain's queues at bag boundaries, and emp_rob keeps each domain's items in
issue order. Each item carries a row meta word (``RM_*`` fields):

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Kind
     - Meaning
   * - ROW
     - A table row to read. ``nlines`` lines from the line holding the row
       start, ``skip`` is the start's 4-byte word inside the first line.
   * - ZERO
     - An out-of-bounds index under the zero policy. One marker line, no read.
       Its elements are +0 before the weight.
   * - EMPTY
     - A bag with no indices. One marker line. Gives a vector of +0.
   * - FAULT
     - A job fault at this position: ``code`` and ``detail``, ``bag`` is the
       faulting bag. One marker line.
   * - END
     - The job's last item. One marker line. Every job ends with exactly one.

Other fields: ``jslot`` and ``domain`` of the job; ``bag`` and ``len`` (bag
length); ``part`` (position mod 4), ``first`` (position below 4) and ``last``
(last row of the bag, also set on EMPTY); the ``weight`` (the sample weight in
weighted sum, ``RN(1/len)`` on the rows of a mean bag, otherwise 1.0); ``dim``,
``fmt`` and ``mode`` of the job; ``cache`` and ``slot``, the table slot and
whether its rows take the cache path.

Job faults ride the stream. emp_idx stops issuing a job's rows when it finds a
fault and emits FAULT then END. emp_rob turns a row with an error response into
a FAULT as it reaches the head. When a FAULT leaves emp_rob the job slot is
marked cancelled there, later items of the job are dropped (their lines are
freed) until its END, and emp_rob tells emp_idx to stop the job. emp_red drops
the partial bag of a FAULT and passes the FAULT and the END on to emp_wr. So
faults are taken in position order whatever order memory answers in, bags
before the fault are written, and no other job is touched.

A malformed descriptor becomes a job with a non-zero ``dfetch_job_code``;
emp_idx emits FAULT and END for it with no reads. An abort cuts every job of
the queue at its first position not issued by the stop. A read still in
emp_idx's row buffer is shown there as FAULT(ABORTED) at its own position,
and a job that the walker had not finished gets FAULT(ABORTED) at the
walker's next position. A job with every position issued gets no FAULT and
completes normally. Both kinds of job therefore complete in ring order
through the ordinary path.

Job slots
---------

A job slot is ``{queue, seq}`` with a 2-bit sequence, 64 in all. emp_dfetch
assigns a queue's slots in order 0, 1, 2, 3, 0 and frees one when emp_wr
reports the job's completion (``wr_cpl_valid``), which also happens in order.
The job broadcast (``dfetch_job_*`` with ``idx_job_ready``) is captured by
emp_idx and emp_wr in the same cycle.

Interfaces
----------

.. list-table::
   :header-rows: 1
   :widths: 26 14 60

   * - Bus
     - From, to
     - Meaning
   * - ``regs_*``
     - regs, all
     - Configuration, flat per queue (``q``), domain (``d``), window
       (``2d + w``) and slot (``4d + s``). Slots, windows, quotas, way masks
       and the RING, CPL and QCFG fields are static while their owner is
       active. WEIGHT, TAIL and the queue enable are not frozen.
   * - ``regs_q_abort``
     - regs, abort
     - One-cycle pulse per queue on an accepted ABORT write.
   * - ``abort_q_stop``
     - abort, dfetch idx regs
     - Level per queue from the cycle after the ABORT write until the queue
       is idle. emp_dfetch takes no new job and drops prefetched descriptors;
       emp_idx registers it once more and cuts every job of the queue that
       has not emitted END.
   * - ``abort_q_done``
     - abort, regs
     - Pulse when an aborting queue is idle.
   * - ``dfetch_q_head``, ``dfetch_q_busy``
     - dfetch, regs abort
     - HEAD register value and BUSY bit per queue. BUSY covers started jobs
       and descriptor reads in flight.
   * - ``dfetch_rd_*``
     - dfetch, sched
     - One-beat descriptor read into descriptor slot ``dslot = {queue, n}``.
   * - ``rdq_desc_*``, ``rdq_r_data``, ``rdq_r_err``
     - rdq, dfetch
     - The descriptor beat and its error flag.
   * - ``dfetch_job_*``
     - dfetch, idx wr
     - A job. ``code`` non-zero marks a malformed descriptor (``detail`` is
       its address). Slot fields are copied from the slot registers.
   * - ``idx_rd_*``
     - idx, sched
     - Array read of ``beats`` (1 to 4) lines into staging lines ``sline``
       onwards, inside the queue's 16 lines.
   * - ``rdq_stage_*``
     - rdq, idx
     - One beat into one staging line, with its error flag.
   * - ``idx_row_*``, ``sched_row_pop``
     - idx, sched
     - Head of each queue's row stream (from flops). ``split`` is the line
       count of the first burst (equal to ``nlines`` when the row does not
       cross 4 KB). A pop takes the head in the selection cycle.
   * - ``sched_ctl_*``
     - sched, rdq
     - Granted control read: domain, address, beats, destination type and
       first destination line.
   * - ``sched_row_*``
     - sched, rob
     - Granted row stream item with meta, address and split.
   * - ``rob_burst_*``, ``rdq_burst_tag``
     - rob, rdq
     - One AXI burst of a row. rdq returns the tag it assigns in the same
       cycle as the handshake.
   * - ``rdq_rob_*``
     - rdq, rob
     - One R beat for a row tag; ``last`` is RLAST.
   * - ``rdq_tag_free_*``, ``rob_line_free_*``
     - rdq rob, sched
     - One tag or one line returned per cycle, with its domain. A tag from
       emp_rdq and one from emp_cache may return in the same cycle, also for
       the same domain.
   * - ``rob_stop_*``
     - rob, idx
     - Stop issuing the job slot (a FAULT left the reorder buffer).
   * - ``rob_line_*``
     - rob, deq
     - Released lines. ``first`` and ``last`` mark a row's lines. An INT8 row
       is preceded by the one or two lines holding its scale and bias, sent
       with ``sb`` set, ``first`` and ``last`` clear and the row's meta.
       Markers are one line with ``first`` and ``last``.
   * - ``deq_chunk_*``
     - deq, red
     - 32 FP32 element values of chunk ``index`` of a row (weight applied),
       ``last`` on the row's last chunk. Markers pass as one item with zero
       data, index 0 and ``last``. A ZERO row is sent as its chunks, every
       element the same. emp_red also accepts it as one item (chunk 0 with
       ``last``) and replays that chunk's lane 0 value up to the row's last
       chunk.
   * - ``red_out_*``
     - red, wr
     - Eight finished elements ``group`` of a bag, ``last`` on the bag's last
       group, meta kind ROW (an empty bag included). FAULT and END pass as one
       item each with group 0, ``last`` and zero data, in order behind the
       domain's bags.
   * - ``wr_cpl_*``
     - wr, regs dfetch
     - A completion record got its response: job slot, code, cookie, detail.
   * - ``sched_dfetch_room``, ``sched_idx_room``
     - sched, dfetch idx
     - One bit per domain, from registers: the domain's holding FIFO for that
       source has two free entries. A source offers only reads of domains
       whose bit was set in the cycle before, and emp_sched takes such an
       offer in the cycle it is made.
   * - ``rob_lookup_*``
     - rob, cache
     - One line of a cacheable ROW: domain, job slot, slot, line address, the
       reorder line it lands in and the row's first line.
   * - ``cache_rd_*``
     - cache, rob
     - A one-beat read that emp_rob issues for the cache into reorder line
       ``line``: a fill (``fill`` set, with its MSHR) or an uncached line read.
   * - ``rob_fill_*``
     - rob, cache
     - A fill beat, registered one cycle after its R beat: MSHR, data and
       error flag.
   * - ``cache_wr_*``
     - cache, rob
     - A hit, a replay or an error for a waiter, written into reorder line
       ``line`` of the row at ``row``. Taken only in a cycle when no R beat is
       written into the same data bank.
   * - ``cache_tag_free_*``
     - cache, sched
     - One tag returned per cycle, with its domain: a line that hit, or a
       merged waiter whose fill resolved without a read of its own.
   * - ``regs_inval_*``, ``cache_inval_ready``
     - regs, cache
     - One pending slot offered for a sweep: ``slot`` and the ``first`` and
       ``last`` line address of its extent. The offer holds until the cache
       takes it, which it does only while no sweep runs.
   * - ``cache_inval_done``
     - cache, regs
     - A one-cycle pulse when the walk of the offer taken last is over.
   * - ``regs_s_inval_pending``
     - regs, cache
     - A level per slot, from the first cycle its new register values are
       visible (or the cycle after its CACHE_INVAL write) until the done
       pulse of its last sweep. Lookups of a pending slot bypass the cache.
   * - ``rob_bag_*``, ``wr_d_room``
     - rob wr, wr rob
     - A pulse with domain, job slot and dimension for every bag whose first
       line emp_rob releases, and one bit per domain that lets emp_rob release
       the domain's items. See `Output room`_.

Data layout
-----------

Byte ``k`` of a 64-byte line travels on data bits ``8k+7:8k`` on AXI and on
every internal line bus. On ``deq_chunk_data`` lane ``i`` (bits
``32i+31:32i``) holds element ``32 * index + i`` of the row. On
``red_out_data`` lane ``i`` holds element ``8 * group + i`` of the bag. Lanes
past the dimension carry zero and are ignored.

Arithmetic cores
----------------

The cores are fixed-latency pipelines without back-pressure. ``out_valid`` is
``in_valid`` delayed by the latency, and every NaN they produce is
0x7FC00000. All round to nearest even and keep subnormals.

.. list-table::
   :header-rows: 1

   * - Module
     - Ports
     - Latency
   * - ``emp_fp32_add``
     - ``clk``, ``rst_n``, ``in_valid``, ``a[31:0]``, ``b[31:0]``,
       ``out_valid``, ``sum[31:0]``
     - 4
   * - ``emp_fp32_mul``
     - ``clk``, ``rst_n``, ``in_valid``, ``a[31:0]``, ``b[31:0]``,
       ``out_valid``, ``prod[31:0]``
     - 3
   * - ``emp_i8f32_mul``
     - ``clk``, ``rst_n``, ``in_valid``, ``q[7:0]`` (signed), ``b[31:0]``,
       ``out_valid``, ``prod[31:0]``
     - 3
   * - ``emp_fp32_recip``
     - ``clk``, ``rst_n``, ``in_valid``, ``len[23:0]``, ``out_valid``,
       ``recip[31:0]``, the correctly rounded ``1 / len`` (len of 1 or more)
     - parameter ``LATENCY``, 27 or 28
   * - ``emp_fp32_sqrt``
     - ``clk``, ``rst_n``, ``in_valid``, ``a[31:0]``, ``out_valid``,
       ``root[31:0]``, the correctly rounded square root (``sqrt(-0)`` is
       -0, a negative input gives NaN)
     - 27
   * - ``emp_fp32_rcp``
     - ``clk``, ``rst_n``, ``in_valid``, ``a[31:0]``, ``out_valid``,
       ``recip[31:0]``, the correctly rounded ``1 / a`` for every binary32
       input, subnormal results included
     - 28

emp_i8f32_mul applies the INT8 scale. Because q has eight bits, the product
of ``|q|`` and the 24-bit significand of ``b`` is exact in 32 bits, and the
core rounds it once, so every result is ``RN(q * b)``, the same value that
emp_fp32_mul gives for q widened to binary32. The special cases follow that
rule: q = 0 times a negative scale gives -0, q = 0 times an infinity gives
NaN, and a NaN scale gives 0x7FC00000. A subnormal result needs no rounding,
because ``q * b`` is a whole multiple of the smallest subnormal whenever
``b`` is finite. The core therefore never normalizes to the left. It looks
for the leading one in the top eight bits of the 31-bit product and shifts
right by at most seven places. A product whose leading one lies lower, which
only a subnormal ``b`` can give, is packed as it stands.

Resource accounting
-------------------

emp_sched charges a grant at selection. A control read takes one tag. A ROW
takes ``nlines`` lines and one tag, or two tags when ``split < nlines``, or
``nlines`` tags when ``RM_CACHE`` is set (see `Row cache`_). Every marker takes
one line and no tag. In DWRR a ROW is charged 64 bytes a line, a
control read 64 bytes a beat and a marker 64 bytes, so a stream of markers
cannot hold a domain's turn for free.

Control reads. Each source (descriptor reads and array reads) offers one read
at a time. emp_sched takes every offer into a four-entry holding FIFO of the
offer's domain as soon as that FIFO has room, and picks among the domains'
held reads round robin, so a read of a domain that sits at its tag maximum
never stops another domain's reads. A source offers a read only when its
domain's FIFO has room (``sched_dfetch_room``, ``sched_idx_room``), so it never
waits on a blocked domain and the other domains' reads still go out. Room is
reported while two entries are free, because a source registers its offer from
the bit of the cycle before, and the read taken in that cycle may use the
other entry. emp_dfetch picks a read two cycles before it offers it, so it also
holds back the domain of the pick waiting in its request stage. Control reads
get priority for two grants after each row grant, so neither class starves the
other. emp_rdq returns a tag with
``rdq_tag_free_*`` when the burst's last beat has been routed, and emp_rob
returns a line with ``rob_line_free_*`` when it leaves (released or dropped).
emp_sched registers each return and counts it in the next cycle, so a tag or
line stays charged one cycle after it is free. The counters are exact apart
from that cycle, and they never count less than is in use, so emp_rdq and
emp_rob never find their free lists empty for a granted request.

Selection. Each domain's next row stream item is picked one cycle ahead and
held in registers with its line, tag and byte need (emp_sched_cand). The
selection cycle then starts from flops only: the candidates, the deficits and
the quota counters. A granted domain has no candidate in the next cycle,
because its queue shows the next head only after the pop, so a domain issues
at most one row item every two cycles. Other domains can be granted in that
cycle. The turn holder keeps its turn through the gap, and a domain in its gap
counts as ready when the turn moves on, so the gap costs it no deficit. For
example, with two saturating domains the turn holder is granted every other
cycle and the other domain uses the cycles between from its own reservation.

The grant is settled late in the cycle, so nothing after it is more than a
select. Each domain's next deficit is formed from flops for every outcome
(idle, a ROW or marker, a descriptor read, an array read), each with and
without a new quantum and with a cleared credit, and the turn and the grant
pick one. The quantum is registered from WEIGHT, so a weight write applies one
cycle later. emp_sched_acct holds the free count and the pool without the last
grant's cost, keeps that cost in a register of its own and subtracts it where
the fit checks read them. The control-read pick is made both with and without
a pool claim, and the claim selects one. The queue to pop is chosen from the
turn holder or the spare pick ahead of the grant, and ``sched_row_pop`` is
that choice gated by the grant. In emp_idx the pop only sets one flop per
queue, and the row buffer shifts in the next cycle, so the grant logic does
not reach the buffer entries (see `Index streams`_).

A control read of a domain is held back while it would leave too few tags
under the domain's maximum for the domain's waiting row. Without this rule a
steady stream of control reads could keep a cacheable row of many lines from
ever fitting. In the gap cycle after each row grant the domain has no waiting
row, so its control reads still go out.

Row addresses. A ROW's ``sched_row_addr`` is the byte address of the row
start. Its first burst starts at that address rounded down to 64 bytes and
has ``split`` beats; the second, if any, follows with ``nlines - split``
beats. ``skip`` is address bits 5:2.

Units
-----

emp_regs
   APB slave and the register map of the interface specification, with all
   refusal rules, the interrupt logic and the 16-entry error log. The setup
   phase (decode, read data, PSTRB merge) sits in emp_regs_apb. It also
   decodes the domain, window, slot and queue of the address into one-hot
   vectors, which it registers for the access phase. Every per-entry field is
   read through an AND-OR over such a vector and written under its own enable,
   so no select shifts a whole register vector by an index. A write to any of
   the five slot registers takes one wait state for the slot checks. The setup
   phase captures the slot's base, rows, stride and SLOT_CFG with the written
   register's merged value in place, so a SLOT_BASE_HI write, for example, is
   checked with the new high half and the stored low half, rows, stride, DIM,
   FORMAT and STATE. The first access cycle registers the two halves of rows
   times stride, the low half with base plus row bytes less one stride added
   in, and the second adds the two and compares the end with 2\ :sup:`48`. The
   checks count only when the slot's VALID (the new one for SLOT_CFG) is set,
   but the wait state does not depend on it. The ends of every ring and window
   and the tag and line reservation totals are kept in registers of their own,
   written with the registers they derive from, so the ring fit and
   reservation rules start from flops. For example, a QCFG write that sets
   LOG2_SIZE to 4 also writes RING base plus 1 KB and CPL base plus 256 bytes
   as the queue's ring ends. PREADY is gated by its own copy of the reset
   synchronizer's last stage (``apb_rst_n``), because the synchronized reset
   itself drives the clear pins of every reset flop and its tree delay would
   otherwise reach the APB output. The copy equals the synchronized reset in
   every cycle after the first reset, and both carry ``keep`` so synthesis
   does not merge them.

emp_abort
   Per-queue abort sequencing: raises ``abort_q_stop`` in the cycle after the
   ABORT write's access, holds it until the queue is no longer busy, then
   pulses ``abort_q_done``. Call the cycle that begins at the edge where the
   ABORT write's access completes cycle 0. emp_dfetch sees the stop from
   cycle 1 and emp_idx from cycle 2 (``abort_s1``). A descriptor read is
   picked in cycle -1 at the latest, because the write clears ENABLE at the
   start of cycle 0, and is offered and taken in cycle 1. An array read is
   loaded in cycle 1 at the latest and taken in cycle 2, and a row read is
   granted in cycle 2 at the latest (see `Index streams`_). From cycle 3 on no
   read of the queue is issued, which ``emp_abort_stop_chk``, bound into
   emp_top, asserts in every top-level test.

emp_dfetch
   Two descriptor slots per queue (a 32-entry RAM written from R), ring
   pointers, descriptor validation, job slot assignment and the job broadcast.
   Descriptor reads and job starts each go round robin between queues on the
   enable and stop of the cycle before, so a queue that stops while it holds a
   grant drops it and the other queues wait that one cycle.

emp_sched
   One grant per cycle. Control reads and row stream items; DWRR in bytes
   between domains with the turn-holding claim on the shared pool; round robin
   between a domain's queues at bag boundaries; tag, line and update entry
   quotas with registered counters updated in the selection cycle. The row
   candidates sit in emp_sched_cand, the control-read holding FIFOs in
   emp_sched_ctl, the counters in emp_sched_acct and the update table in
   emp_sched_upd.

emp_idx
   Per-queue offset, index and weight streams into 16 staging lines per queue,
   read ahead across job boundaries; bag splitting, bounds checks, fault
   detection in position order, mean reciprocals, row address multiply and the
   per-queue row stream FIFOs. See `Index streams`_.

emp_rdq
   256 tags over 64 IDs, per-ID tag lists, AR issue and R routing by tag.
   A request gets its tag, its ID and its place in the ID's list when it is
   taken, and then waits in a two-entry AR stage, the AR register with a skid
   entry behind it, which it leaves in take order. A request is taken only
   while the skid entry is empty and a tag is ready, and the source that may
   take is picked a cycle ahead. ``rdq_ctl_ready`` and ``rdq_burst_ready``
   are therefore outputs of flops. They never depend on ARREADY or on a
   valid, and they can be high in a cycle in which their valid is low.

   While ARREADY stays high a take goes straight into the AR register and one
   request leaves per cycle. When ARREADY is low for a cycle while AR holds a
   read, the request taken in that cycle waits in the skid entry, both ready
   outputs are low in the next cycle, and the skid entry moves into AR as
   ARREADY returns. The pick flips after each take while both sources have a
   request waiting. Otherwise it goes to the one source that has a request
   waiting, or stays where it is, so a request that arrives while the other
   source holds the pick waits one cycle.

emp_rob
   512 lines in two banks of one-read, one-write RAM, a free list FIFO,
   per-domain lists in issue order, line allocation for granted items, per-line cache
   lookups for cacheable rows, per-row arrival counts, release round robin
   between ready domains with room for their output, one line per cycle.

emp_cache
   Lookup pipeline, tag and data RAMs, 32 MSHRs with eight waiters each, fill
   buffer, replays, installs under the way masks, and the invalidation sweep.

emp_deq
   Realignment, widening, INT8 dequantization and the weight multiply. Lines
   enter through a one-line skid entry, so ``deq_line_ready`` is a flop and the
   pop of emp_rob's output queue does not wait on the hold stage. At one line a
   cycle the skid entry stays empty. When the hold stage keeps a line for a
   second cycle (an INT8 window of two chunks, for example), the next line
   waits in the skid entry and ready is low until the hold stage takes it, so
   the hold stage never misses a cycle. Each chunk goes through an
   emp_i8f32_mul for the scale (other formats multiply by q = 1), an
   emp_fp32_add for the bias (other formats and zero rows add -0, which leaves
   every value unchanged, -0 included) and an emp_fp32_mul for the weight. A
   zero row enters the cores as +0 in every lane, so its elements leave as
   ``RN(w * +0)`` in weighted sum (NaN for an infinite or NaN ``w``, -0 for a
   negative finite one) and as +0 in the other modes, which weight by 1.0.
   Chunks wait for emp_red in a 16-entry output buffer whose RAM read register
   is the output stage, so an entry is read only when the output is empty or
   taken.

emp_red
   32 FP32 lanes, the four-bank accumulator, the finish buffer and the
   finisher. A ZERO row is accumulated as a ROW is, with the values emp_deq
   gives it.

emp_upd
   Update numerics: two gradient slots per domain with the sum of squares
   and ``G`` of each Adagrad gradient, a 128-line row queue, the scalar step
   pipeline and 16 update lanes. See `Update jobs`_.

emp_wr
   Output rounding, beat packing per job behind a two-entry skid buffer,
   AW/W/B, per-job write counts, the completion records in ring order per
   queue and the output room per domain. A burst closes at 16 beats, at a 4 KB
   boundary and at the end of every bag. Each queue can have 16 bag bursts
   waiting for their responses, and each job slot one more write for its flush
   or its record. Update rows have their own packer (emp_wr_rows) and beat
   queue, and their own share of each queue's table of writes waiting for B
   (emp_wr_uroom).

Port headers. Every size and field width of the block is a localparam in
``rtl/include``: ``emp_defs.vh`` for the whole block, ``emp_idx_defs.vh`` for
the parts of emp_idx, and ``emp_regmap.vh`` and ``emp_regs_sel.vh`` for the
register block. In Verilog-2005 a localparam is visible only after its
declaration, so a unit whose ports use these widths lists its port names in
the module header and declares them, with named widths, after the include. The
common cells, emp_abort, emp_sched_acct, emp_idx_buf, emp_regs_log and
emp_wr_beatq take their sizes as parameters and use ANSI headers.

RAMs
----

Every RAM sits behind ``emp_ram_1rw`` or ``emp_ram_1r1w``. Read data appears
the cycle after the read and must hold until the next read, because several
units read a word once and use it over later cycles. With ``EMP_ASAP7_MACROS``
defined, arrays over 4,096 bits map to the kit's macros, tiled in width and
depth (one-read, one-write arrays to its register files, one-port arrays to
its SRAMs), and smaller ones stay in flops. The behavioural macro models in
``syn/models`` hold their output between reads. That must be checked against
the real macros before tape-out.

A macro input pin is 5 fF in the kit's Liberty files, about ten times the D
input of a flop (0.52 fF), and synthesis buffers no net that runs straight
from a flop to macro pins. A single set of address flops would drive all 96
finish buffer macros or all 64 accumulator macros of emp_red. That is how
emp_red was first written, and ``make synth SYNTH_TOP=emp_red`` on the RTL of
1a53010 timed one gate on such a net at up to 3,100 ps. emp_red therefore
gives every bank of both RAMs its own address and enable flops, so that no
flop drives more than 16 macro pins. The copies, and the registers whose value
some of them repeat (``addr_s``, ``group`` and ``free_ptr``), carry a ``keep``
attribute on their always blocks, because Yosys ``opt_merge`` folds identical
flops into one and a ``keep`` on the reg alone does not stop it. The bound
checkers of emp_red and emp_red_fin assert in every cycle that each copy holds
the value it stands for.

.. list-table::
   :header-rows: 1

   * - RAM
     - Words x bits
     - Ports
     - Unit
   * - Reorder data
     - 2 banks of 256 x 512
     - 1R1W
     - emp_rob
   * - Reorder meta
     - 512 x meta
     - 1R1W
     - emp_rob
   * - Reorder row links and head fields
     - 512 x 15
     - 1R1W
     - emp_rob
   * - Reorder line links (R path and release walk copies)
     - 2 x 512 x 9
     - 1R1W
     - emp_rob
   * - Reorder free list
     - 512 x 9
     - 1R1W
     - emp_rob
   * - Reorder tags (first line, row, fill, MSHR)
     - 256 x 24
     - 1R1W
     - emp_rob
   * - Reorder tag current lines
     - 256 x 9
     - 1R1W
     - emp_rob
   * - Staging
     - 256 x 512
     - 1R1W
     - emp_idx
   * - Staging line addresses
     - 256 x 42
     - 1R1W
     - emp_idx
   * - Job array fields, job walk fields
     - 64 x 197, 64 x 185
     - 1R1W
     - emp_idx
   * - Descriptor slots
     - 32 x 512
     - 1R1W
     - emp_dfetch
   * - Chunk output buffer
     - 16 x 1,024
     - 1R1W
     - emp_deq
   * - Accumulator
     - 4 banks of 128 x 1,024
     - 1R1W
     - emp_red
   * - Finish buffer
     - 16 KB
     - 1R1W
     - emp_red
   * - Gradient slots
     - 512 x 512
     - 1R1W
     - emp_upd
   * - Update row queue
     - 128 x 512
     - 1R1W
     - emp_upd
   * - Step requests, steps, update items
     - 128 x 133, 128 x 64, 128 x 205
     - 1R1W
     - emp_upd
   * - LR and EPS per job slot
     - 64 x 64
     - 1R1W
     - emp_upd
   * - Updated row output queue
     - 16 x 754
     - 1R1W
     - emp_upd
   * - Partial beats
     - 64 x 512
     - 1R1W
     - emp_wr
   * - Write beat queue
     - 32 x 516
     - 1R1W
     - emp_wr
   * - Update row beat queue
     - 64 x 528
     - 1R1W
     - emp_wr
   * - Cache data
     - 4 ways of 256 x 512
     - 1RW
     - emp_cache
   * - Cache tags
     - 4 ways of 256 x 34
     - 1R1W
     - emp_cache
   * - MSHR fill buffer
     - 32 x 512
     - 1R1W
     - emp_cache
   * - MSHR waiter lists
     - 256 x 27
     - 1R1W
     - emp_cache
   * - Cache output queues
     - 32 x 512
     - 1R1W
     - emp_cache
   * - Job parameters, status, record results, stop points
     - 64 x 137, 64 x 96, 64 x 184, 64 x 24
     - 1R1W
     - emp_wr
   * - Outstanding writes
     - 1,216 x 57
     - 1R1W
     - emp_wr

Reset
-----

Every unit clears its state on the synchronized reset through asynchronous
clear pins. Valid and busy bits, states, counters, pointers and credits are
reset, and so are the counts and modes that end or steer an operation even
where they are loaded together with its busy bit (``alloc_lines`` of
emp_rob_alloc, ``job_num_bags`` of emp_idx_walk, the row shape of emp_deq).
The flops in the table
below have no reset. None of them is used before it has been written, so no
behaviour depends on its value at power-up. ``dv/xcheck/unreset.txt`` lists
them by module and register name in these groups, and ``make xcheck`` fails
when a register or array under ``rtl/`` has no reset and is not on that list,
or when a listed one has a reset or is gone. A new register without reset
must fit one of these rows and join the list, or get a reset.

.. list-table::
   :header-rows: 1
   :widths: 28 34 38

   * - Unit
     - Registers
     - Why no reset
   * - emp_fp32_add, emp_fp32_mul, emp_fp32_recip, emp_i8f32_mul,
       emp_fp32_sqrt, emp_fp32_rcp, emp_upd_grad, emp_upd_scalar,
       emp_upd_lanes
     - Stage registers and operand delay lines
     - Each stage has a reset valid bit beside it, and results are used only
       under ``out_valid``.
   * - emp_ram_1r1w, emp_ram_1rw, the macro models, emp_rob_lines
     - Contents, read row and read hold registers, ``read_bank``
     - A RAM holds no reset. The read row is loaded with every read, and read
       data are used only after a read.
   * - emp_fifo, emp_idx_buf, emp_idx_out, emp_idx_split, emp_cache_outq,
       emp_cache_queue, emp_deq, emp_upd_fifo
     - Queue and buffer entries
     - Read only below the reset fill count.
   * - Every unit
     - Stage, skid, hold and output registers (for example
       ``dfetch_job_*``, ``sched_ctl_*``, ``rdq_r_*``, ``expand_meta`` and
       ``meta_s`` of emp_red, ``open_line`` of emp_wr_pack)
     - Loaded in the cycle their reset valid bit is set, or on every edge
       beside a reset valid pipe, and used only while that bit is set.
   * - emp_cache_mshr, emp_idx_fill, emp_rob_lines, emp_rdq, emp_red, emp_idx,
       emp_idx_walk, emp_sched_upd, emp_upd, emp_upd_grad
     - Per-entry records: MSHR line and owner, staging line records, row
       arrival counts and error flags, tag class, destination and link, finish
       slot domain and written bits, row count per job slot, the walked job's
       gradient address, update table addresses and domains, ``G`` per gradient
       slot, the partials of the sum of squares and ``RN(1/dim)``
     - Written when the entry is taken (the MSHR line and owner in every
       cycle while the entry is free) and read only while its reset busy bit
       is set.
   * - emp_rob_alloc, emp_cache_sweep, emp_regs, emp_idx_walk, emp_deq
     - Addresses, line numbers and data of the operation in progress (burst
       addresses, sweep extent and slot, invalidation offer operands and
       lines, job base and stride, row scale, bias and weight)
     - Loaded when the operation starts and used only while its reset busy
       bit or state says it runs.
   * - emp_regs_apb, emp_regs
     - APB access stage (``access_s1``, ``write_s1``, ``sel_s1``, the one-hot
       selects, register copies and the extent sums)
     - Loaded on every edge, including the edges while the synchronized reset
       is low. An access held through reset is therefore decoded when reset
       ends and completes in the first cycle after it. A cleared decode would
       complete it as the wrong access.

Reorder lines
-------------

A granted item takes its lines from the free list, one per cycle, and each
line is linked to the one before it, so a row's bursts and its release both
follow the links. After reset the lines are handed out in order from a
counter. A freed line then goes through a FIFO in RAM whose head is read
ahead, so it can be taken again two cycles after it was freed. The links are
written once per line but read by the R path and by the release walk, so
there are two copies.

An R beat carries only its tag. In the cycle after the beat, emp_rob looks up
the tag's current line, writes the data there, lowers the row's arrival count
and reads the line's link. In the cycle after that the link is written back
as the tag's current line, unless the beat was the burst's last. The first
beat after an issue takes the burst's first line from the tag RAM instead,
because a per-tag flag is set at issue. The current-line RAM returns a word as
it was before the write of the same cycle, so a beat that follows another beat
of its tag closely takes its line from the pipeline. For example, with beats
of one tag in cycles 10, 11 and 13, the beat of cycle 11 takes the link of
the line of cycle 10 as it comes out of the RAM in cycle 12. The beat of cycle
13 takes the line from the register that holds the write of cycle 13.

The arrival counts, error flags and arrived bits stay in flops. An R beat and
a cache write can lower the counts of two rows in the same cycle, and the
release checks the arrived bit of every domain's head row each cycle.

Row cache
---------

Rows of a slot with CACHEABLE set take the cache path. emp_idx marks their
items with ``RM_CACHE`` and the slot number ``RM_SLOT``, and emp_sched charges
such a ROW one tag per line instead of one per burst. emp_rob allocates the
row's lines as usual, but instead of queueing bursts it sends one lookup per
line to emp_cache, in line order, as each line is allocated.

emp_cache holds 256 sets of four ways of 64-byte lines. The line address
splits into a 34-bit tag and an 8-bit set. Each way has a data RAM
(``emp_ram_1rw``, 256 x 512) and a tag RAM (``emp_ram_1r1w``, 256 x 34), and
valid bits sit in flops, so an install writes a tag without taking a lookup
cycle. The lookup pipeline reads the four tags in stage 0 and decides in stage
1, with exactly the three bypasses of the line protocol below. Each lookup has
one of four outcomes:

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Outcome
     - What happens
   * - Hit
     - The data RAM of the hitting way is read and the line is written into
       the requester's reorder line.
   * - Allocate
     - A free MSHR takes the line, the requester becomes its first waiter and
       a one-beat fill read goes out through emp_rob on the requester's own
       tag, so the fill is charged to the allocating domain.
   * - Merge
     - The line has an MSHR whose fill has not arrived, which is not marked,
       and whose list has room. The requester joins it and keeps its reserved
       tag until the fill resolves. A merge in the cycle the fill arrives
       joins that fill.
   * - Uncached
     - Every lookup while its slot has an invalidation pending, and a miss
       for which no MSHR is free, the matching MSHR is full, marked or
       already has its fill, or the domain's way mask is empty. A hit is
       taken whatever the way mask says, because the mask limits installs
       only. A one-beat read goes out on the requester's tag into its own
       line and is never installed.

The lookup pipeline never waits for memory. Stage 1 holds its lookup only
while the buffers of hits, replays and outgoing reads are full, for one cycle
when an install writes the data RAM of the way that a hit must read, in a
cycle that the invalidation walk takes, and for one cycle after a hit or read
of stage 1 took the output queue or the read queue from a fill engine that was
waiting for it, so the engine is never starved. A held lookup reads its set's
tags again, so it always decides on tags at most one install old. A lookup
that emp_rob offers while stage 1 holds is taken into a one-entry buffer, and
``cache_lookup_ready`` is low while that buffer is full and in the cycles that
the invalidation walk claims for itself. The ready therefore comes from flops
and never from the stage 1 decision, which keeps the tag compare out of the
allocator of emp_rob and the scheduler's grant. The buffered lookup reads its
tags in the cycle it enters stage 1.

The stage 1 decision settles late in the cycle, after the tag compare, the
MSHR search and the pending bit of the lookup's slot, which emp_regs drives in
the same cycle. We therefore keep it out of wide enables and long selects.
Stage 1 holds the valid bits of its set, and the engine's head holds the valid
bits and LRU order of the set it installs into, in flop copies. Each copy is
formed a cycle ahead with that cycle's install, walk and hit applied, so it
always equals the per-set flops and adds no bypass to the line protocol. The
pending bit is picked with a one-hot select of the slot, kept beside the
lookup. A hit reads its data RAM whether or not stage 1 goes ahead, and the
tag RAM address is formed for both outcomes and picked last. The read queue,
the fill queue (``emp_cache_queue``), the stage 2 registers, the hold buffer
and the record of the free MSHR are written in every cycle in which they are
free, so the decision drives only pointers, counts and valid bits. For
example, a lookup that allocates writes its line into the free MSHR and its
fill read into the read queue's tail exactly as a lookup that hits does, and
only the busy bit and the queue's write pointer tell the two apart.

Fills. The fill's R beat lands in the first waiter's reorder line through the
ordinary R path, and emp_rob copies it to the cache one cycle later
(``rob_fill_*``). The cache writes it into the MSHR's fill buffer (32 x 512,
1R1W) and queues the MSHR for the fill engine. The engine takes one MSHR at a
time, installs the line in its first cycle and then replays it to the other
waiters one per cycle. Each replay returns the waiter's tag. A lookup that
merges in the cycle the fill arrives is counted in and replayed like the
others. From the next cycle the MSHR takes no new waiter, because it may be
freed before a late waiter could be replayed, and a lookup that matches it
goes uncached until the installed line is visible in the tags. The install
picks a way allowed by the
allocating domain's WAY_MASK: the lowest-numbered invalid allowed way, else
the least recently used allowed way. LRU order is kept per set in flops and
updated by hits and installs. The MSHR is freed when its replays are done and
the line is installed. A fill is not installed when its MSHR was marked by an
invalidation or when the beat came back with an error.

Fill errors. An errored fill is an error for the waiters of the job that
allocated the MSHR only. The first waiter gets it through R, and the other
waiters of that job get an error write (``cache_wr_err``) and return their
tags. Waiters of any other job re-issue their line as an uncached read on the
tag they kept, so each sees what memory says to its own read. A failed MSHR
takes no new waiter.

Aborts. The cache never sees an abort. Rows issued before an abort marker get
their data and emp_rob drops them at its head, so every waiter is written
exactly once and no fill is dropped.

ROB write port. R beats, hits, replays and waiter errors all write the reorder
data RAM. The RAM is split into two banks by bit 0 of the line number, each
one read and one write port, so a cache write goes ahead in any cycle when R
does not write its bank. R always wins. Hits and replays wait in the cache in
per-domain queues, and the cache offers their heads round robin by domain, so
one domain's replays cannot hold back another domain's hits. A row's arrival
count at its first line can drop by two in one cycle, once for R and once for
the cache.

Invalidation. A slot is invalidated when any of its registers is written and
when software writes its bit to CACHE_INVAL. emp_regs keeps the invalidation
state, so the cache needs no copy of the slot table. Each request sets the
slot's pending bit (``regs_s_inval_pending``) at the edge that makes the new
register values visible. When no offer is out, emp_regs picks a pending slot
round robin and forms its extent in lines from the slot registers, with the
multiplier that also checks slot register writes. That takes three cycles
(capture the registers, multiply, add), plus one for every cycle in which a
slot register write holds the multiplier for its own check. The multiplier
gets the row bytes (with the state word of a STATE slot) less one, so its sum
is the last byte of the extent. A slot with no rows is offered as its first
line alone, and an extent that ends past 2\ :sup:`48` as every line from the
base to the top. A request for the slot while its extent is being formed
starts the forming again, so an offer never carries registers older than the
cycle it goes out.

The cache takes an offer only while its sweep is idle, walks the 256 sets
through the tag read port, clearing every valid line from ``first`` to
``last``, and pulses ``cache_inval_done`` when the walk is over. The walk
uses lookup cycles that are otherwise idle. Idle cycles alone would let a
steady lookup stream hold a sweep off indefinitely, so after three cycles
without one the walk takes the fourth. The walk of one slot therefore ends
within 1,024 cycles under any load, and the whole sweep within 1,056 cycles of
its request when no other slot is pending. During the first 32 cycles of the
walk the sweep also reads every MSHR and marks those whose line lies in the
extent. Installs wait until the last mark has landed, because an install of a
fill not yet marked could otherwise land in a set the walk has already passed.
A marked MSHR delivers its fill to its waiters but never installs it and takes
no new waiter. While a slot's pending bit is set, lookups of that slot go
uncached, starting in the cycle of the request.

Each slot also has a second bit, set by a request that arrives while the
slot's offer is out or taken. On the done pulse a slot with the second bit set
stays pending, loses the second bit and is offered again with its current
extent, and a slot without it leaves the pending bits. A request in the cycle
of the done pulse keeps the slot pending in the same way. Only the slot on
offer can have the second bit. For example, software moves a slot with four
writes (BASE_LO, ROWS, STRIDE, SLOT_CFG) some tens of cycles apart. The first
write starts an offer over the new base with the old rows, and the other three
find that offer out, so the slot is swept again over its final extent once the
first walk ends. Writes only a few cycles apart restart the forming instead,
and the one offer then carries the final extent. A job posted after the last write reads the new contents, because
the slot stays pending until that second walk is done.

Tags. The scheduler charges a cacheable ROW ``nlines`` tags at grant. Every
write that emp_rob takes on ``cache_wr_*`` (a hit, a replay or an error for a
waiter) returns that line's tag through ``cache_tag_free_*`` in the next
cycle, so the cache returns at most one tag per cycle. An allocating line's fill, an uncached line and a
re-issued waiter each hold a physical emp_rdq tag, returned by emp_rdq when the
beat has been routed. So the scheduler's counts always cover the physical tags
in use, and the quota proofs hold as before.

Output room
-----------

A domain whose write responses come back slowly must hold back only its own
output. Before emp_rob releases a domain's next item it checks ``wr_d_room``
for the domain, and each time it releases a bag's first line it tells emp_wr
with ``rob_bag_*``. emp_wr clears the domain's bit while its queues could not
issue every burst of the bags already released, plus one more bag, without
waiting for a B response. A bag that has left emp_rob can therefore always be
written, and the shared lanes, finisher and writer never wait on one domain's
responses. emp_rob checks the bit when it picks a domain's next item and sends
the pulse one cycle later, with the item's meta. A domain is never picked in
two consecutive cycles, so its pulses are at least two cycles apart.

Every write of a queue takes an entry of the queue's table of writes waiting
for B, which has 76 entries. Bag bursts and records use 20 of them and update
rows the other 56 (see `Update row room`_). Each queue may have 16 bag bursts
waiting, and each job slot has a place of its own outside that budget for its
flush burst and then its completion record. A job never has both open at
once, because its record goes out only after the B of its last burst, so the
four job slots need four places.

Burst bound. A bag closes bursts only for the beats it completes. Its last,
partly filled beat goes out with the job's next bag, or as the flush when the
job's FAULT or END arrives. A bag of ``b`` bytes that starts 48 bytes into a
beat completes the most beats, ``n = floor((b + 48) / 64)``. A run of ``n``
beats splits at 16 beats and at most once at a 4 KB boundary, so it needs at
most ``1 + ceil((n - 1) / 16)`` bursts. emp_wr works out this bound per job
slot from the dimension and output format of the job broadcast.

.. list-table::
   :header-rows: 1

   * - Output
     - Dimension
     - Bursts per bag
   * - BF16
     - 8 to 32
     - 1
   * - BF16
     - 40 to 512
     - 2
   * - FP32
     - 8 to 16
     - 1
   * - FP32
     - 24 to 272
     - 2
   * - FP32
     - 280 to 512
     - 3

For example, an FP32 bag at dimension 512 that starts 16 bytes into a beat
touches 33 beats and completes 32. If the first of them is the last beat of a
4 KB page, it closes bursts of 1, 16 and 15 beats, and the 33rd beat leaves
with the next bag.

Load. The load of a queue is the bound of every bag that emp_rob has released
and the packer has not finished, plus every closed bag burst still waiting
for its B response. A pulse adds the bag's bound, and the bag gives it back
when its last group leaves the packer, so a bag in the packer is counted
twice for a while, once by its bound and once by the bursts it has closed. A
released bag that a FAULT or an abort cuts is never written, and it gives its
bound back when the job's FAULT or END reaches the packer. Bags of one slot
reach the packer in release order and a FAULT or END cuts at most one of
them, so a bag is still charged exactly when the slot has seen an odd number
of pulses and finished bags, and one bit per slot tracks it.

Room. A domain has room while every one of its queues has a load of at most
``16 - 3 * 3 = 7``, which leaves room for three bags of the largest bound. Two
of them cover the pulses that emp_rob can send while the registered bit still
shows the old load, and the third covers the bag in the packer, whose closed
bursts are counted on top of its bound. The bit in cycle ``t`` reflects the
loads up to cycle ``t - 2``. emp_rob checks the bit when it picks an item and
sends the pulse one cycle later, and a domain sits out the cycle after its
pick, so its pulses are at least two cycles apart. A pulse in cycle ``t``
therefore follows a bit that reflects the loads up to ``t - 3``, and of the
cycles ``t - 2`` to ``t`` at most two carry a pulse of the domain. So a load
is at most 7 before the pulses that the bit cannot see, these add at most 6,
and the bag in the packer at most 3 more, and a queue never holds more than
16 bag entries. With the job slots' own places, no burst and no completion
record ever waits for a free entry. The bound checker accepts a pulse when
the domain's bit is set in the same cycle, or in the cycle before with no
pulse of the domain in that cycle. Queues join domains through the pulses
themselves, which carry the domain and the job slot. A queue moves to another
domain only while idle, when its load is zero.

Mean pooling. emp_idx computes ``RN(1/len)`` when the offsets give a bag's
length and sends it in the ``RM_WEIGHT`` field of every item of a mean bag.
emp_deq applies the weight only in weighted sum, so the finisher reads the
reciprocal from the bag's meta and never waits for it. An EMPTY item carries 1.0.

Update jobs
-----------

An update job runs through the same units as a gather up to emp_deq, which
sends its items to emp_upd instead of emp_red. emp_upd computes each row's
step and new elements, and emp_wr writes the rows back and completes the job.
emp_sched keeps a table of the rows in flight, so that two updates of one row
are never in flight together.

Row stream items
~~~~~~~~~~~~~~~~

Every item of an update job has ``RM_UPD`` set, and ``RM_STATE`` when the job
runs Adagrad. The ``len`` field carries the item's index entry
(``RM_ENTRY``), which is what the completion reports as ENTRY.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Kind
     - Meaning in an update job
   * - GRAD
     - The bag's gradient, ahead of every bag with at least one index. Read
       like an FP32 row of ``dim`` elements at ``GRAD_ADDR + 4 * b * dim``:
       ``fmt`` FP32, ``detail`` the gradient address, ``nlines`` and ``skip``
       from that address. ``entry`` is ``offsets[b]``. Takes tags, lines and
       DWRR bytes like a ROW, and no update table entry.
   * - UPD
     - One row to update: ``detail`` the row address, ``nlines`` covering the
       row and, with ``RM_STATE``, its state word. ``weight`` is the scale
       ``s`` of the position. ``entry`` is the position's index entry. Takes
       an update table entry at the grant, whose number rides in ``RM_ENT``
       from there on.
   * - FAULT
     - As for a gather, with ``entry`` the stop point.
   * - ZERO
     - An index out of bounds under the zero policy. One marker line, no read,
       nothing written.
   * - END
     - As for a gather, with ``entry`` equal to ``offsets[NUM_BAGS]`` after a
       walk without a fault. After a FAULT its ``entry`` is not used.

An index out of bounds under the zero policy gives a ZERO item as in a
gather, one marker line with no read. It carries ``last`` when it is the bag's
last position, so the walker never has to look ahead to find a bag's last
written row, and emp_deq drops it, so nothing is written for it. An empty bag
produces no item at all. ``last`` is set on the bag's last item, so emp_sched
hands the domain's turn to another queue only between bags, as for gathers.
emp_upd relies on that: a domain's UPD items always follow their own bag's
GRAD.

Interfaces
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 26 14 60

   * - Bus
     - From, to
     - Meaning
   * - ``regs_s_update``, ``regs_s_state``
     - regs, dfetch
     - SLOT_CFG UPDATE and STATE per slot.
   * - ``regs_d_ent_rsv``, ``regs_d_ent_max``
     - regs, sched
     - ENT_RSV and ENT_MAX per domain.
   * - ``dfetch_job_update``, ``dfetch_job_adagrad``, ``dfetch_job_lr``,
       ``dfetch_job_eps``
     - dfetch, idx upd wr
     - Part of the job broadcast. ``dfetch_job_out_addr`` is GRAD_ADDR in an
       update job. emp_upd keeps LR and EPS per job slot.
   * - ``wr_ent_free_*``, ``rob_ent_free_*``
     - wr rob, sched
     - An update table entry freed: by emp_wr at the last B response of the
       row's write, by emp_rob when it drops a UPD item without releasing it
       (the item of a cancelled job, or the UPD whose read failed). At most one
       each per cycle, possibly in the same cycle.
   * - ``wr_q_uroom``, ``rob_urow_*``
     - wr rob, rob wr
     - One bit per queue: the queue's table of writes waiting for B can take
       the bursts of two more update rows beyond those already announced.
       emp_rob checks the bit of the item's queue when it picks a UPD item
       and pulses ``rob_urow_valid`` with the job slot when it releases the
       row. See `Update row room`_.
   * - ``deq_uchunk_valid``, ``upd_chunk_ready``, ``deq_chunk_state``
     - deq, upd
     - Items of update jobs, on the payload of ``deq_chunk_*``: chunks of a
       GRAD or UPD in FP32 with no weight applied, FAULT and END as one item
       each. ``deq_chunk_state`` is the row's state word ``v`` on every chunk
       of a UPD with ``RM_STATE``.
   * - ``upd_out_*``
     - upd, wr
     - Updated row elements in FP32, 16 per transfer: ``data`` lane ``e``
       (bits ``32e+31:32e``) holds element ``16 * index + e``, ``last`` on the
       row's last group, ``state`` the new state word ``v'`` on every group of
       an Adagrad row, and the item's meta. FAULT and END pass as one transfer
       each with index 0 and ``last``. GRAD items end in emp_upd.

Units
~~~~~

emp_dfetch decodes the kind, the optimizer, LR and EPS, and checks an update
descriptor in the order of the interface specification. For an update job the
output range check becomes the gradient range check with 4 bytes an element.

emp_idx forms the items above. The row address multiplier is shared with the
gradient address ``GRAD_ADDR + 4 * b * dim``, and a UPD's byte count is the
row bytes plus 4 with ``RM_STATE``.

emp_sched keeps the update table, 128 entries of row start address, domain and
valid, in flops. Entries are a third quota resource beside tags and lines
with their own reserved and maximum counts and pool, and the turn-holding
claim of DWRR applies to each resource on its own. A domain whose head item is
a UPD whose address is in the table is blocked: it is skipped and loses its
turn, like a domain with nothing to send. One lookup port compares a domain's
head UPD against every valid entry when it becomes the head. A grant compares
its address against the heads already found clear and blocks a match, and a
free compares the freed entry's address against the blocked heads and clears a
match. Addresses in the table are unique, so both compares are exact. A head
whose lookup is still in progress counts as a clear head for the grant
compare and as a blocked head for the free compare, so a grant or a free in
the cycle of a lookup is never missed: a lookup that matches an entry freed in
the same cycle finds the head clear, and a grant of the same address in the
lookup cycle blocks it. The entry's number goes out in ``RM_ENT`` of
``sched_row_meta``.

In emp_sched_upd the lookup port is shared by the domains round robin and
compares a new UPD head against the table and against the grant of the cycle
before, which reaches the table a cycle late. A grant compares against the
other domains' heads through a pairwise address matrix kept in flops. A free
reads the entry, clears its valid bit, releases a head blocked on that row two
cycles later, and returns the entry to the counters a cycle after that. So a
domain issues at most one UPD every three cycles (grant, gap, lookup), which
limits a domain on its own only for rows of one or two lines. While the turn holder is
short only of entries, the other domains' rows may still use the line and tag
pools.

emp_rob treats GRAD and UPD like ROW for lines, bursts and release. For a UPD
with ``RM_STATE`` it first sends the line holding the state word with ``sb``
set, as it does for the INT8 scale and bias. Before it picks a UPD it checks
``wr_q_uroom`` for the item's queue, and it pulses ``rob_urow_*`` when it
releases the row. Items of update jobs never wait for ``wr_d_room`` and never
pulse ``rob_bag_*``. GRAD, ZERO, FAULT and END need no write room, because a
GRAD and a ZERO write nothing and the completion record has a place of its
own. The pick must know what each domain's head waits on
without reading the meta RAM, so the row link RAM keeps three fields beside
each link (the item is of an update job, it is a UPD, and its queue) and every
domain holds them for its head in flops. A GRAD whose read failed becomes
FAULT(ARRAY_READ) and a UPD whose read failed FAULT(ROW_READ), each keeping
its detail and entry. A UPD that is dropped or turned into a FAULT frees its
entry on ``rob_ent_free_*`` two cycles after its pick, and a UPD sent
downstream never frees it here. Cancellation works as for gathers, so a UPD
that has left emp_rob is always written.

emp_deq routes every item with ``RM_UPD`` to emp_upd, except ZERO items,
which it drops. It widens GRAD and UPD
lines as for gathers and applies no weight. For a UPD with ``RM_STATE`` it
takes the state word from the ``sb`` line at byte
``(row address + row_bytes) mod 64`` and sends it with every chunk of the row.
The route is chosen at the output register, so both kinds share the one
chunk buffer and keep their order, and ``deq_chunk_state`` is zero on every
other chunk. For example, a BF16 row of dimension 24 at byte 60 of its line
has its state word at byte ``(60 + 48) mod 64 = 44`` of the row's second
line, which is also sent first as the ``sb`` line.

emp_upd keeps two gradient slots per domain in one RAM of 512 x 512 bits
(32 KB), a per-job-slot table of LR and EPS, a scalar pipeline and 16 update
lanes. The existing reciprocal core takes an integer, so the scalar pipeline
has a general binary32 reciprocal core (``emp_fp32_rcp``) beside the new
square root core (``emp_fp32_sqrt``). The scalar chain takes 72 cycles for
both optimizers, so rows leave it in order. The row queue must cover that
chain plus the time from a GRAD's last chunk to its ``G`` (the Q tree and one
multiply, about 43 cycles), about 120 lines for Adagrad, or the first row of
every Adagrad bag stalls emp_upd and with it emp_deq. It therefore holds 128
lines. A GRAD's chunks are written into the domain's next gradient slot while
its squares are summed in the order of the interface specification, and ``G``
is formed once the last chunk is in. A UPD's chunks wait in the row queue while
the scalar pipeline forms the row's step from ``s``, ``LR``, ``EPS``, ``G`` and
``v``. The lanes then read the gradient slot and update one FP32 line per
cycle. A gradient slot is reused only when no UPD of its bag is left in the
unit.

emp_wr writes update rows through its own packer, emp_wr_rows, beside the bag
packer. Each group of 16 elements is rounded to the row's format in the first
stage (FP32 is passed as it is). In the second stage it is rotated to the
word where it lands, which is the row's word offset in its line plus the words
of the groups before it, and merged into the open beat with one strobe bit
per 4-byte word. After the last group the state word of an Adagrad row is
placed in the word after the row. A beat goes out as soon as its line is
complete, so an FP32 row gives one beat per group. When the row does not end
on a line boundary the last group takes a second cycle for the final partial
beat. For example, an FP32 row of dimension 128 that starts 20 bytes into a
line touches 9 lines. Group ``g`` gives beat ``g``, which holds the last 5
words of group ``g - 1`` (none for beat 0) and the first 11 words of group
``g``, and the final beat holds the last 5 words of group 7. FP16 and BF16 groups fill half a line, so
those rows give a beat every second group.

A row is one INCR burst of up to 33 beats, closed at its last beat, or two
bursts when a beat ends a 4 KB page. The burst is issued once all its beats
are in the row beat queue, as for bag bursts, so W never waits for a row that
is still in emp_upd. The row beat queue has 64 entries, enough for a row of 33
beats and the start of the next, so FP32 rows stream at one W beat per cycle.
Completion records go first on AW, and bag and row bursts take turns when
both wait. Row beats keep their word strobes on W.

Every row burst counts toward its job's completion. The table of writes
waiting for B keeps the row's entry number and a last-burst bit, and the B
response of the row's last burst frees the entry on ``wr_ent_free_*``, whatever
the response. Because a queue's responses return in order, the first burst of
a split row has then been answered too. The completion of an update job is
written once its END or FAULT has passed and every row burst of the job has
its response. Bytes 12 to 15 carry the FAULT's entry, or the END's when there
was no fault. STATUS.WERR is set when any row burst of the job got SLVERR or
DECERR, also one answered after a fault. The code and detail follow the rules
of gathers, with the first failed row burst's address as the WRITE_ERR
detail.

Update row room
~~~~~~~~~~~~~~~

An update bag writes a row at a time, so the room rule of `Output room`_ would
let a whole bag of released rows wait for write entries. emp_rob therefore
checks room before each UPD and announces each row it releases, and emp_wr
sizes each queue's table of writes waiting for B from release rather than
from AW.

emp_wr_uroom keeps a load per queue. A pulse on ``rob_urow_*`` adds two, the
bound of a row's bursts. When the packer closes the only burst of a row, the
load drops by one, and it drops by one more at the response of every row
burst. A row therefore counts two from its release until it is packed, and
then one for each of its bursts until that burst is answered.
``wr_q_uroom`` is high while the load is at most 56 - 4 = 52, which leaves
room for two more rows. The bit is registered from the next value of the
load, so in cycle ``t`` it counts every pulse up to ``t - 1``. emp_rob checks
the bit when it picks a row and sends the pulse in that cycle or the next.
Even if it picks the same queue in two cycles in a row, at most two pulses are
missing from the bit it saw, so the load never passes 56. A row that has left emp_rob
can therefore always be written, and emp_deq, emp_upd and emp_wr never wait on
one queue's write responses. The bound checker accepts a pulse when the bit of
its queue is set in that cycle or the cycle before.

The 56 entries are sized for one queue's update stream. A row counts two
from its release until it is packed, which takes well over 100 cycles because
the scalar chain alone is 72, and one for up to 250 cycles of write response.
For FP32 rows of dimension 128, which arrive one every 8 cycles, we take about
118 cycles to packing, which gives about 30 entries, and 32 more for the
responses. With the 4 of the two rows of room, one queue would need about 66
entries to take such rows at the full bus rate, so 56 hold it to about 85% of
that rate. Rows of about nine lines or more keep the bus busy from one
queue, which is the limit the interface specification gives, and two queues
that update together each need only part of the bus. Rows shorter than 8
lines cost more entries per line, but their rate is bounded by the 128
entries of the update table in emp_sched. Together with the 20 entries for bag bursts and records, a queue's table has
76 entries.

Gather bags and update rows share the queue's write ID and its table, but
each kind has a budget of its own (the 20 entries of `Output room`_ for bag
bursts and records, and the 56 for update rows), and each room bit counts
only its own budget, so a queue that runs an update job with slow write
responses and then a gather job never makes the gather's released bags wait
for entries.

emp_rob checks the bit of the UPD's queue in the cycle it picks the row and
pulses ``rob_urow_valid`` in the next cycle, with the timing of ``rob_bag_*``. A
queue belongs to one domain and a domain sits out the cycle after each pick,
so a queue's pulses are at least two cycles apart.

Index streams
-------------

emp_idx keeps each queue's row stream running across job boundaries, so a
queue with short jobs still keeps the bus busy. A job is written into two job
RAMs (array fields and walk fields, 64 entries by job slot) when it is
broadcast, and from then on every stage of the queue works through its jobs in
ring order, each running ahead of the next stage. The stages per queue are:

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Stage
     - What it does
   * - Offset fetch
     - Reads the offsets of the queue's jobs in order, up to three jobs ahead
       of the walker. A malformed job is skipped.
   * - Splitter
     - Turns offsets into bag records (length, or a fault) in a 16-entry FIFO.
       At a job's first offset it starts the job's index and weight streams
       at ``offsets[0]``.
   * - Fill
     - Copies entries out of arrived staging lines into six-entry buffers per
       stream, with the bounds check of every index.
   * - Walker
     - Pairs bag records with index and weight entries and emits one item per
       cycle: ROW, ZERO, EMPTY or FAULT, then END.
   * - Output
     - Computes the row address, ``nlines`` and ``split`` in two stages and
       keeps four items per queue. A pop is registered and shifts the buffer
       in the next cycle, and in that cycle ``idx_row_*`` already shows the
       item behind the popped one. Under an abort it shows reads as
       FAULT(ABORTED) and drops the rest of a cut job (see Cuts below).

The 16 staging lines of a queue are three rings: offsets in lines 0 to 3 and
indices in lines 4 to 15. In weighted sum the index ring is lines 4 to 11 and
the weights take lines 12 to 15. The layout changes only when the index and
weight rings are empty, so a queue that alternates between weighted sum and
another mode waits for its rings to drain at each change. A stream reads its
part of an array in line-aligned pieces of up to four lines, and at most half
its ring, that stay inside a 256-byte block and inside the ring, and offers a
piece only when all of its lines are free. The four-line offsets and weights
rings are therefore read two lines at a time, so the next piece is read while
the last one is consumed. This matters most for mean bags of one or two rows,
where a ring that ran empty would also wait out the 27 cycles of the next
bag's reciprocal. The next job's segment starts where the last one ended in the
ring, so the index stream of job ``n+1`` is read while job ``n`` is still
walking its last bags. For example, with bags of 32 int32 indices the index
ring holds six bags, so the next job's first index lines are requested about
six bags before the current job's END, and its offsets long before that.

Array reads are offered one at a time, round robin between queues whose
domain has its ``sched_idx_room`` bit set. The offer is registered, so a
queue is not picked while an offer for its domain is still on the bus, which
keeps two offers of one domain from taking its last holding entry twice.

Mean bags. One shared ``emp_fp32_recip`` (latency 27) serves all queues, one
bag per cycle, round robin. The splitter sends a mean bag's length to it when
it writes the bag record, and the record is not handed to the walker until the
reciprocal has come back. The 16-entry FIFO covers the latency for bags of two
rows at one item per cycle.

Cuts. A queue abort (``abort_q_stop``, registered as ``abort_s1``) stops the
queue's reads at the grant. Up to six items per queue sit in the row buffer
and the two address stages, and emp_sched may take a row among them long
after the walker has moved on, so the cut is made in the row buffer, where
emp_sched takes items:

* In the first cycle of the stop, and in the first cycle after it drops, the
  queue's head is hidden (``idx_row_valid`` low, payload unchanged).
  emp_sched registers its candidate from the head a cycle ahead and takes the
  payload at the grant, so a head must never change its kind while it may be
  granted. A grant in that cycle still pops the head as it is, and this is
  the last cycle in which a row of the queue can be issued.
* From the next cycle a ROW, GRAD or UPD at the head is shown as a FAULT at
  its own position: kind FAULT, code ABORTED, detail 0, weight 1.0, one
  line, ``split`` 1 and no address. It keeps the read's job slot, domain,
  bag, ``dim``, ``fmt``, ``mode``, ``slot`` and update flags and, in an
  update job, its index entry.
  ZERO, EMPTY, FAULT and END items are shown unchanged, so a ZERO ahead of
  the first read not taken still goes through and a fault found earlier
  still wins.
* The pop of such a FAULT opens the queue's cut, at the same edge as the
  pop. While it is open, every item but END is dropped in the buffer, one
  per cycle and never shown, and the END's pop closes it.

The walker emits FAULT(ABORTED) at its current position only while the job
still has positions to hand over and none of them carries a fault it has
already found. Once the item of the job's last position is handed over, or
the job's END is waiting after a normal walk, the row buffer alone decides, so
a job whose items were all taken completes normally. Every later job of the
queue, prefetched or not, is loaded and gets FAULT(ABORTED) and END with no
row, unless its descriptor was malformed, and no new array read is offered
for the queue. For example, with rows (3,1), (3,2) and (3,3) in the buffer
and the walker at (4,0), emp_sched may still take (3,1) in the gap cycle, then
(3,2) shows as FAULT(ABORTED) at bag 3, and (3,3) and the walker's own
FAULT(ABORTED) are dropped before the END.

A stop from emp_rob (``rob_stop_*``) emits only END, because the FAULT is
already in the stream. In both cases the walker drains the job before its
END: staging lines, entries and bag records of the job are dropped, and reads
still in flight are waited for, so a beat never lands in a line that a later
job owns.

Storage. emp_idx keeps three RAMs that all queues share: the staging lines,
the two job RAMs and the staging line addresses. Everything else is in flops.
The table gives every large group with its size per queue and the reads and
writes that the 16 queues make together in one cycle. A read here is any use
of an entry by logic in that cycle, so a FIFO head that a walker tests in
every cycle counts as one read per queue. The sizes are taken from the RTL.

.. list-table::
   :header-rows: 1
   :widths: 22 14 16 10 19 19

   * - Array
     - File
     - Per queue
     - Bits
     - Reads per cycle
     - Writes per cycle
   * - Bag records, with done bit
     - emp_idx_split
     - 16 x 61
     - 15,616
     - 16 heads
     - 16 pushes and 1 reciprocal
   * - Row buffers
     - emp_idx_out
     - 4 x 201
     - 12,864
     - 16 heads, 1 pop
     - 1
   * - Index entries
     - emp_idx_fill
     - 6 x 68
     - 6,528
     - 16 heads
     - 2 entries of one queue
   * - Offset entries
     - emp_idx_fill
     - 6 x 51
     - 4,896
     - 16 heads, 16 pops
     - 2 entries of one queue
   * - Weight entries
     - emp_idx_fill
     - 6 x 51
     - 4,896
     - 16 heads
     - 2 entries of one queue
   * - Stream state (line count, next line, segment, ring pointers)
     - emp_idx_fetch
     - 3 x 86 + 1
     - 4,144
     - 48 streams
     - 2 streams
   * - Walker (job fields 113, walk state 127)
     - emp_idx_walk
     - 240
     - 3,840
     - 16
     - 16
   * - Staging line records (first, last, sequence, wide, error, arrived, tail distance)
     - emp_idx_fill
     - 16 x 15
     - 3,840
     - 48 streams, one line each
     - 4 lines of a piece and 1 landing
   * - Splitter state
     - emp_idx_split
     - 142
     - 2,272
     - 16
     - 16
   * - Row count and bad flag by job slot
     - emp_idx
     - 4 x 33
     - 2,112
     - 16 row counts selected ahead of the fill grant, 16 bad flags
     - 1
   * - Fill read pointers
     - emp_idx_fill
     - 3 x 9
     - 432
     - 48 streams
     - 1 stream, or 2 on a ring reset
   * - Staging line addresses (RAM)
     - emp_idx_fill
     - 16 x 42
     - 10,752
     - 1
     - 1 piece
   * - Staging lines (RAM)
     - emp_idx_fill
     - 16 x 512
     - 131,072
     - 1
     - 1 beat
   * - Array fields and walk fields (RAMs)
     - emp_idx_setup, emp_idx
     - 4 x 197, 4 x 185
     - 24,448
     - 1 each
     - 1 each

The flop groups come to 61,440 bits, the sum of the Bits column above the
three RAMs. The synthesized unit has 65,577 flops (``make synth
SYNTH_TOP=emp_idx SYNTH_HIERARCHICAL=1 NUM_CORES=2`` on the RTL of f0d6de6,
which emp_idx still matches), about 4,100 more than the groups. The rest are the shared
pipelines of setup, fill and output, the reciprocal core, FIFO pointers, job
pointers and arbiter state.

Only an array that the 16 queues together read at most once and write at
most once per cycle can become one RAM behind ``emp_ram_1r1w``. In emp_idx
the job RAMs, the staging lines and the line addresses meet that rule, and
all three are now RAMs. The line addresses used to sit in four
flop banks of 64 x 42, one per ring position mod 4, because an offered piece
writes up to four lines in one cycle. The banks were already shared by all
queues with one read and one write each per cycle, but at 2,688 bits each
they stayed under the wrapper's 4,096-bit limit and so in flops (10,752 bits).
A piece never leaves its 256-byte block, so its lines differ only in the low
two address bits. We therefore write one word per piece, at the ring position
of its last line, and keep in each line record the line's distance to that
line (two bits). A read takes the word at the line's position plus the
distance and subtracts the distance from the low two bits. The RAM is mapped
to two fakeregfile_128x64 macros.

Note that the word of a piece must outlive every line of the piece. A ring
frees its lines in order, so the last line of a piece is freed after the
others, and its position is offered again only after that. The word is
written from registers one cycle after the offer, which keeps the macro pins
off the arbiter path, while the piece's lines land many cycles later. The read
is made in the same pipeline stage as before and its data is taken in the
next cycle, so the ports see no change and the wrapper's read-data hold is not
relied on. The bound checker keeps a shadow of every line address
and compares each read with it, and asserts that no word is read in the cycle
in which it is written.

The other arrays stay in flops, for these reasons:

* Bag records. Every walker tests its head record in every cycle, and all 16
  splitters can push a record in the cycle in which the reciprocal core
  writes one back.
* Offset, index and weight entries. Every splitter and walker tests its heads
  in every cycle, and the 16 splitters can pop offsets together. The fill
  pipeline writes two entries of one queue per cycle, so a shared RAM for the
  entries behind the heads would need two write ports. Split into two banks
  by entry, the index entries would make banks of 16 x 3 x 68 = 3,264 bits,
  under the 4,096-bit limit.
* Staging line records, stream state and fill read pointers. Each of the 48
  streams looks at its own counters and current line in every cycle to decide
  whether it can offer a read or fill an entry.
* Walker and splitter state. Every queue's walker and splitter act in every
  cycle. Only the row base and stride of the walker (68 bits per queue) are
  read once per cycle, by the output stage for the granted item, and at 1,088
  bits they would stay in flops.
* Row counts by job slot. One count is used per cycle and one written, but it
  is selected per queue ahead of the fill grant to keep the arbiter out of the
  bounds check, and at 2,048 bits a RAM would map to the same flops.
* Row buffers. ``sched_row_pop`` pops at most one queue per cycle and the
  address stage pushes one item, so the rings behind the heads meet the rule.
  A RAM there would put a macro read on the ``sched_row_pop`` path and show
  the next head one cycle later, which would lengthen the gap after each row
  grant of a domain.

Cache line protocol
-------------------

The line protocol of the row cache was model-checked in Murphi (``make
model``, outside CI) before its RTL was written. Lookups, MSHR merges, fills,
installs, invalidation and aborts all meet on one line, and these are the
rules the models settled:

* A fill and its tag belong to the MSHR and are charged to the allocating
  domain. A merged waiter keeps its own reserved tag until the fill resolves.
* An abort never removes a waiter and never drops a fill. Rows that a job
  issued before its abort marker still get their data, and the reorder buffer
  drops them at its head. So every reserved reorder line is written exactly
  once, and no other domain's waiter can lose its fill.
* A fill with an error response goes as an error only to the waiters of the
  allocating job. Every other waiter re-issues its line as an uncached read on
  the tag it kept, and sees what it would have seen alone. An errored fill is
  never installed.
* A slot rewrite marks every MSHR whose line lies in the slot's extent. A
  marked MSHR delivers its fill but never installs it and takes no new waiter.
  While the invalidation is pending, a lookup in the extent goes uncached.
* The lookup pipeline reads the tag RAM in stage 0 and decides in stage 1. It
  has exactly three bypasses. The install of the previous cycle overrides the
  tags read in stage 0, because the one-read, one-write tag RAM returns the old
  tag in the cycle it is written. A merge into an MSHR whose fill arrives in
  the same cycle joins that fill. A lookup in an extent with an invalidation
  pending goes uncached.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Model
     - What it checks
   * - Message model
     - Two domains, two line addresses, one cache entry, two MSHRs of two
       waiters, memory that can answer a domain's reads with errors, aborts
       and one slot rewrite. Checks that every outstanding request holds its
       tag and sits in exactly one place, that it gets exactly one response,
       that no stale or foreign error is delivered, that no stale line stays
       valid once the invalidation is done, and that every request completes.
   * - Pipeline model
     - The same agents cycle by cycle, with one set of two ways, way masks
       (domain 0 may use way 0 only), the tag RAM's read-before-write and the
       three bypasses. Checks that a line sits in at most one way, that data of
       the right line and version is delivered, that a merged waiter is never
       lost and that every request completes.

``make model`` runs each model as written, where it must find no error, and
then once with each rule above switched off, where it must find the
counterexample below. Each counterexample is a directed test for the cache.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Rule switched off
     - Counterexample
   * - Marked MSHR takes no waiter
     - A request issued after the rewrite merges into a fill that read the old
       data and gets stale data.
   * - Errors go to the allocator only
     - Domain 1 merges into domain 0's fill, domain 0's read fails, and domain
       1 sees an error it would not have seen alone.
   * - Fill survives the allocator's abort
     - Domain 0 aborts while domain 1 waits in its MSHR. The fill is dropped
       and domain 1's request never completes.
   * - Abort never removes a waiter
     - Domain 1's waiter is removed by its abort, its reorder line is never
       written and the domain's list stops at it.
   * - Hit under fill bypass
     - A lookup reads the tag RAM in the cycle a fill installs line 0 over
       line 1 in the same way. Stage 1 sees the way valid with the old tag and
       returns line 0's data for a line 1 request.
   * - Merge during install bypass
     - A lookup merges into an MSHR in the cycle its fill arrives. The fill
       frees the entry and the waiter is lost.
   * - Invalidation pending bypass
     - After the rewrite, a lookup hits the old line before the sweep clears
       it and gets stale data.

The models leave out what does not change these rules: 256 sets and LRU order
(one set), eight waiters (two), more than one job per domain, the replay
buffer's timing and its round robin (the message model delivers a fill to all
waiters at once), and errors in the pipeline model, which the message model
covers.

Formal proofs
-------------

We prove the properties that simulation finds hardest to cover on the units
that own them: tag and line ownership, ordering, quota limits and abort
progress, the FIFOs of emp_idx, and the answers and installs of the row
cache. Each proof is a SymbiYosys job in
``dv/formal`` that reads the unit's RTL together with a property module, which
is bound into the unit or, for emp_idx_buf and emp_idx_out, instantiates it. That module holds
the assumptions on the unit's inputs, the shadow state the properties need
and the assertions. ``make formal`` runs every task of every job and fails
unless all of them pass, and a cover task fails if any cover statement stays
unreached. The same properties are written as concurrent assertions in the
unit's bound checker in ``dv/checkers``, so every simulation checks them too.

Most units have no size parameter, so their proofs read the RTL at full size.
emp_idx_buf is proved at the one size emp_idx builds it with, six entries and
two push lanes in emp_idx_fill. emp_rdq is also
proved at a reduced size, for which its job reads ``dv/formal/small/emp_defs.vh``
in place of the shared include file. That copy holds only the names emp_rdq
uses, with two domains, four tags and one-bit data. Each domain keeps its
eight sub-IDs, and burst lengths, beat counts and staging lines are as
built. emp_rob, emp_cache and emp_sched_acct are proved at reduced sizes in
the same way. The verification
document gives their sizes, the rules they assume, their properties and their
results, in section "Formal proofs".

Every proof starts from reset. The inputs are free apart from these interface
rules of the neighbouring units:

* emp_rdq sees control reads of 1 to 4 beats and row bursts of 1 to 33 beats
  at both sizes, and an AXI memory that returns an R beat only on an ID with
  a read that it has accepted on AR and not yet finished. ARREADY and RLAST
  are free, so any number of reads may be in flight and a burst may end on
  any beat. The properties hold whatever the burst length, so the proof does
  not tie RLAST to ARLEN.
* emp_rob sees items with a legal kind, ``nlines`` and ``split``, gradient
  and update items with ``RM_UPD`` set and ``RM_CACHE`` clear, a UPD only
  with an update table entry that no other UPD holds, a tag per
  burst that no burst in flight holds, and row beats only for bursts in
  flight with RLAST on the last one. At most four bursts are in flight,
  the cache's one-beat reads included. The cache side is free: lookups may
  be refused in any cycle, and one-beat reads and cache writes may name any
  line and row, with only the rule that a request holds until it is taken.
  The properties therefore hold whatever the cache answers.
* emp_sched_acct sees static quotas that obey the quota rules of the
  register specification, at most one grant per cycle of at most 33 units
  and only where its fit outputs allow, and returns on two ports that never
  give back more than a domain holds. Both ports may return to one domain in
  the same cycle.
* emp_sched sees descriptor and array reads offered only for domains whose
  room bit was set in the cycle before, held until taken. The k-induction
  needs three steps, because the room bit of a cycle says nothing about the
  holding FIFO of an arbitrary earlier state.
* emp_abort needs no assumption.
* emp_idx_buf sees at most ``PUSH_MAX`` entries pushed per cycle, and never
  more than the room left after the pop of the same cycle. emp_idx_fill keeps
  a stricter rule, because it counts room without that pop.
* emp_idx_out needs no assumption. Walker items, the abort stop and the pops
  of emp_sched are free in every cycle, so a pop may also come while no entry
  is shown.

The properties are the following.

emp_rdq
   A tag is never handed out while in use, and a tag is freed exactly once, in
   the cycle after the last beat of its burst. Every beat belongs to the
   oldest burst in flight on its ID, counted in issue order, and reaches the
   destination recorded for its tag (descriptor slot, staging line plus the
   beat number, or the reorder buffer with the tag and RLAST). Requests leave
   AR in take order with their ID and length, at most two wait in the AR
   stage, and a ready output is high only while a tag is ready and the skid
   entry is empty.

   At the reduced size these properties are proved unbounded, by k-induction
   over two steps with invariants on the internal state added as assertions.
   Every tag in use sits in the list of its ID at the place its issue order
   gives it, or is the tag whose free is reported in that cycle. The head and
   tail of each busy list are the oldest and newest tags of the ID, and each
   link leads to the next tag in issue order. A tag at the first place of its
   ID is the head, one at the last place is the tail, and any other is the
   link of the tag issued just before it on the ID. That keeps two tags in
   use from sharing an ID and place, with a check per tag in place of one per
   pair of tags. The free bitmap, the prefetched tag and the tags in use
   agree. For each ID the reads taken are those accepted on AR plus those
   waiting in AR and the skid entry, and no more have been accepted than
   taken. The skid entry is valid only behind a valid AR register and holds
   the newer of the two waiting requests.
   Cover statements show a beat of the second burst on an ID routed, also when
   that burst was issued behind the first, a burst issued on an ID in the
   cycle the last beat of an earlier burst on that ID arrives, and a request
   moving from the skid entry into AR.

emp_rob
   The lines held by items plus the free count always make the number of
   lines (512 at full size). A line is
   taken only while free and freed only while held, so no line is held by two
   items. The items of a domain are released in the order in which they were
   granted. The entry of a UPD is either announced with the row on
   ``rob_urow_*`` or freed on ``rob_ent_free_*``, once and never both, and a
   row is announced only after a pick made while its queue's row room bit was
   set.

   At the reduced size these properties are proved unbounded, by k-induction
   over two steps with invariants on the internal state added as assertions.
   Every line is in exactly one place, from the free list through the item
   being allocated and the domain lists to the release walk, and each
   domain's list holds its rows in grant order. The fields that tell the pick
   what a head waits on match the meta of the row they describe, and the
   entries held are those of the UPDs not yet past the pick, with a dropped
   UPD's entry held until its free pulse.

emp_sched
   A grant goes only to a domain whose row or control read fits its line and
   tag counters, and at most one domain is granted per cycle. A descriptor or
   array read offered for a domain whose room bit was set in the cycle before
   is taken in the cycle it is offered. The counters
   (emp_sched_acct, proved on its own with the tag and line sizes of
   emp_sched) never exceed a domain's maximum, the free count never exceeds
   the total, the returns of a cycle never exceed a domain's count, and each
   domain's count equals its grants minus its returns. For this proof the grants are
   assumed to follow the fit outputs, which the first proof shows.

emp_idx_buf
   The count equals the entries pushed minus those popped, and the head is
   valid exactly when the count is not zero. The proof follows one pushed entry
   of free choice, which must reach the head with its own data after as many
   pops as there were entries ahead of it. As the entry is arbitrary, every
   entry leaves once and in push order. The control never looks at the data,
   so entries of two bits stand for any width. Cover statements reach a full
   FIFO with the followed entry last and a refill to full during a pop.

emp_idx_out
   For each queue, the count equals the items pushed into the row buffer
   minus those that left, and an item leaves only by a pop while the buffer
   holds one or, inside a cut, unshown and never as an END. ``idx_row_valid``
   is high exactly when the buffer holds an item, the stop neither rose nor
   dropped in this cycle, and the head is not being dropped, so without a
   stop the buffer is a plain FIFO and a pop with nothing held is ignored.
   While the stop is up no ROW, GRAD or UPD is shown. A push always finds a
   free entry without the late pop (held plus push is at most four), and the
   held count plus the items of that queue in both address stages is at most
   four. As for emp_idx_buf, one pushed item of free choice is followed to the
   head of its queue, where ``idx_row_meta``, ``idx_row_split`` and
   ``idx_row_addr`` must show it after exactly as many departures as items
   were ahead of it, as it was pushed or, if it is a read and the stop was up
   in the cycle before, as FAULT(ABORTED) at its position. The proof runs at
   full size and is unbounded, by k-induction over two steps. It adds
   invariants as assertions: the buffer holds the items counted plus the one
   that left in the cycle before (at most four), the followed item sits in
   the entry its place gives, one further back while that item is still in
   entry 0, and the stop and cut flags match the proof's own. Cover
   statements reach the case of A, B and C held with A popped and D pushed in
   the next cycle, D shown after B and C leave, a full buffer with the
   followed item last, a read popped in the cycle the stop rises, a read
   shown and popped as FAULT(ABORTED), an item dropped in a cut and the END
   that closes it. A push in the cycle after a pop never finds the buffer
   full, because room is counted without that pop.

emp_abort
   A done pulse comes only after the queue was stopped and not busy, lasts one
   cycle and ends the stop, unless a new abort arrived in the same cycle. The
   stop never drops without a done. Once a stopped queue has had BUSY low for
   three cycles, done follows in the next cycle. Two cycles is not enough, so
   the bound is tight.

.. list-table::
   :header-rows: 1
   :widths: 14 18 30 16 10 6 6

   * - Task
     - Unit and size
     - Properties
     - Method
     - Depth
     - CPU
     - Result
   * - ``rdq_full``
     - emp_rdq, full size
     - Tag ownership, free on the last beat, beat order per ID, destination
       per tag, AR order
     - BMC, smtbmc bitwuzla
     - 11 cycles
     - 149 s
     - Pass
   * - ``rdq_small``
     - emp_rdq, reduced size
     - As ``rdq_full``, with the list invariants
     - k-induction, smtbmc bitwuzla
     - Unbounded
     - 135 s
     - Pass
   * - ``rdq_small_cover``
     - emp_rdq, reduced size
     - Second burst on an ID routed (step 11), also issued behind the first
       (step 12), a burst issued at the last beat on its ID (step 9), the skid
       entry drained into AR (step 5)
     - Cover, smtbmc bitwuzla
     - 14 cycles
     - 27 s
     - Pass
   * - ``rob_full``
     - emp_rob
     - Held plus free is 512, single owner per line, release order per domain
     - BMC, smtbmc yices
     - 10 cycles
     - 78 s
     - Pass
   * - ``sched``
     - emp_sched
     - Grants only where the counters fit, one per cycle, an offer made with
       room is taken at once
     - k-induction, smtbmc yices
     - Unbounded
     - 11 s
     - Pass
   * - ``sched_acct_tags``, ``sched_acct_lines``
     - emp_sched_acct, tag and line sizes
     - Maximum, total, no underflow, exact counts
     - BMC, smtbmc bitwuzla
     - 8 cycles
     - 71 s, 68 s
     - Pass
   * - ``abort``
     - emp_abort
     - Done once per stop, done within the bound
     - abc pdr
     - Unbounded
     - 2 s
     - Pass
   * - ``idx_buf_fill``
     - emp_idx_buf, 6 entries, two push lanes
     - Count, order, no loss, no duplication
     - abc pdr
     - Unbounded
     - 5 s
     - Pass
   * - ``idx_buf_fill_cover``
     - emp_idx_buf, 6 entries, two push lanes
     - Refill to full during a pop (step 4), full with the followed entry
       last (step 5)
     - Cover, smtbmc yices
     - 16 cycles
     - 1 s
     - Pass
   * - ``idx_out_prove``
     - emp_idx_out, full size
     - Count, room, order, no loss, no duplication, gap, conversion and drops
       under the stop, with the invariants
     - k-induction, smtbmc bitwuzla
     - Unbounded
     - 61 s
     - Pass
   * - ``idx_out_cover``
     - emp_idx_out, full size
     - Read popped in the gap cycle (step 5), read popped as FAULT(ABORTED)
       (step 5), item dropped in a cut (step 6), END closing the cut
       (step 6), push in the cycle after a pop (step 7), that item shown
       (step 7), full with the followed item last (step 8)
     - Cover, smtbmc yices
     - 12 cycles
     - 22 s
     - Pass

The CPU column gives the seconds of each task in one run of ``make formal
JOBS=2`` on fb2ff97, which passed all 18 tasks in 710 CPU seconds and about
6 minutes of wall time on a busy shared machine. The two ``idx_out`` rows come
from a later run of those two tasks alone, after the abort stop was added to
emp_idx_out, and the other tasks were not run again for it. The cover steps in the table
are the ones that run reported. The three emp_rdq tasks took 311 of those
seconds. On the same machine a run of bb4d402, before the emp_rdq proof took
its present form, passed in 527 CPU seconds, 179 of them for emp_rdq.

The bounded proofs stop at the deepest step that finishes in about a minute of
CPU time, because every step costs much more than the one before.
``rdq_full`` goes one step further, to reach a second burst on one ID (see
below), and its last step alone takes about as long as the ten before it. At
full size neither k-induction nor abc pdr finished on the bounded units.
emp_sched_acct, emp_cache and emp_rob are proved unbounded at reduced sizes, with
invariants on their internal state asserted. The induction of emp_rdq needs
its invariants and the reduced size. At full size its induction step, with
the same invariants, had not finished after 20 minutes and had grown to 4 GB.
With eight tags and two domains it had not finished after five minutes, and
with four tags and four domains it took seven, so the reduced size keeps
four tags and two domains. abc pdr, which needs no invariants, did not
converge at the reduced size, and abc bmc3 was slower than smtbmc on
``rdq_full``. These attempts were runs of the same jobs with the engine, the
mode or the include file changed by hand, outside ``make formal``.

Note what the depths leave out. At full size an ID of emp_rdq comes back only
with the fifth request of a domain and class, because the sub-ID rotates over
four values. The first beat of such a burst is routed in step 10 at the
earliest, so the eleven steps (0 to 10) of ``rdq_full`` check the routing,
ownership and free of the first burst on every ID and of the first beat of a
second burst on one ID. A cover run of the same job, by hand, reached that
beat in step 10, also with the second burst issued behind the first. Order
across bursts on one ID is proved by ``rdq_small``, for any number of bursts
and with the sub-IDs and burst lengths as built, but with four tags and two
domains. Longer runs on one ID with the full 256 tags and 64 IDs are checked
only in simulation. In emp_rob ten cycles release several items of one
domain, so the order is exercised. In emp_sched_acct eight cycles reach a
domain maximum of 33 but not a full table of 256 tags or 512 lines. Deeper
states of these units are covered only by simulation.

Synthesis
---------

We synthesize the block unit by unit (``make synth SYNTH_TOP=emp_wr`` and so
on) and time the whole of emp_top in OpenSTA over the unit netlists, joined by
the top's own logic (``make sta-top``). The flow flattens its top into one
module and hands that module to ABC as a single network, and a flat run of the
whole emp_top ran out of memory as it handed the network to ABC. emp_idx and
emp_deq are synthesized with ``SYNTH_HIERARCHICAL=1``, which maps their kept
modules one at a time.

Most of the area is replicated arithmetic. emp_deq has one emp_i8f32_mul, one
emp_fp32_add and one emp_fp32_mul per lane, 32 of each, and emp_red has 56
emp_fp32_add (32 in the lanes and 24 in the finisher) and 8 emp_fp32_mul.
Synthesized on its own, an adder takes 2,244 cells and a multiplier 5,454
(``make synth SYNTH_TOP=emp_fp32_add NUM_CORES=2`` and the same for
emp_fp32_mul, on the RTL of f0d6de6). At that size the cores of emp_red come
to 56 x 2,244 + 8 x 5,454 = 169,296 cells, of the 269,741 cells of the unit
(``make synth SYNTH_TOP=emp_red NUM_CORES=1``, same version). To save area
emp_deq applies the INT8 scale with emp_i8f32_mul rather than a full
multiplier, because a signed 8-bit q needs only an 8 by 24 bit product.

The structure of the logic matters as much as its size. A field of a flat
per-queue or per-slot vector that is read or written with an
``[index*WIDTH +: WIDTH]`` select elaborates into a shifter over the whole
vector, which ABC must fold back into decoded multiplexers. emp_regs
therefore reads its register arrays through an AND-OR over a decoded index and
writes each entry under its own enable, and emp_idx_buf keeps its entries in a
ring with one decoded write per entry behind a registered head. In emp_regs
this took the unit from 93,633 to 81,737 cells, with 64 more flops for the
registered one-hot indices, and the flow's Yosys step from 500 s to 197 s of
CPU time (``make synth SYNTH_TOP=emp_regs NUM_CORES=2`` on 5b6c8aa and
7ece071).

Gate-level simulation
---------------------

``make gls GLS_TOP=emp_rdq`` runs a unit's netlist under the unit's own
testbench in Verilator and then the RTL under the same testbench on the same
seed. Both runs must pass and print the same lines. The netlist is the routed
one unless ``GLS_NETLIST`` names another, such as the synthesized
``1_2_yosys.v``. The run has no delays, and it leaves out the bound checkers
and every read of DUT internals in the testbench, because the netlist no
longer has those signals. The RAM macros use the models in ``syn/models``.

``GLS_CELLS`` picks where the standard cells come from:

.. list-table::
   :header-rows: 1

   * - ``GLS_CELLS``
     - Standard cells
     - emp_rdq build and run
   * - ``liberty`` (default)
     - Built by Yosys from each cell's Liberty function
     - 7 min in all
   * - ``kit``
     - The kit's Verilog models, with a 1 ps delay on every flop and latch
       output
     - 21 min build, 42 min run

We keep the Liberty functions as the default for speed. The kit's models are
the ones the PDK ships, written with UDP tables, and Verilator 5.052 compiles
them, but it gets the sequential ones wrong. It turns each edge row of a
sequential UDP into its own ``always`` block with a blocking assignment to
the output. When a flop changes at a clock edge, a flop that it feeds and that
samples on the same edge may then see the new value, depending on the order
in which Verilator evaluates the two. On the unchanged models the synthesized
emp_rdq sent its first AR request, in cycle 5, with the reset values of ARID,
ARADDR and ARLEN. The defect sits in the simulator and not in the design or
the cell tables. ``syn/gls_flop_chain.v`` shows it on two DFFASRHQNx1 flops
with an inverter between them, where a one-cycle pulse must reach the second
flop one edge after the first:

.. list-table::
   :header-rows: 1

   * - Simulator
     - Sequential cell models
     - Two-flop chain
   * - Icarus Verilog 13.0
     - Unchanged
     - Passes
   * - Verilator 5.052
     - Unchanged
     - Fails, the pulse is in both flops after one edge
   * - Verilator 5.052
     - 1 ps delay on each flop output
     - Passes

The same lowering applies to every kit flop. A chain of two DFFHQx4 flops
happened to come out right in Verilator, so a netlist can pass on the
unchanged models by luck. With ``GLS_CELLS=kit``, ``syn/gls.sh`` therefore
compiles a copy of the kit's sequential models in which every flop and latch
output has a 1 ps delay, well inside the testbench's clock period, so that
every flop samples before any of them changes. It checks the copy on the
two-flop chain before it builds the unit. The clock gates keep their models
unchanged, since a delay there would skew the clock, and our netlists contain
none. The delays and Verilator's translation of the tables make the run
hundreds of times slower than on the Liberty functions. The build compiles
each generated file on its own, which keeps it near 2 GB.

Verilator has two states only, so neither choice shows X propagation. To
check the synthesized emp_rdq on the unchanged kit models in a simulator that
runs UDPs as written and starts from X, we recorded the unit's ports in every
cycle of the RTL run of ``tb_rdq`` (seed 1), replayed the inputs into the
netlist in Icarus Verilog, and compared in each cycle every output that the
testbench checks in that cycle. All 94,617 cycles matched, with no X on a
compared output, in 2 h 16 min. That recorder and replay bench were a one-off
and are not part of the repository.

.. list-table::
   :header-rows: 1

   * - Unit
     - Netlist
     - ``GLS_CELLS``
     - Seed
     - Result
     - Build and run
   * - emp_rdq
     - Synthesized, RTL 531bb55
     - ``liberty``
     - 1
     - Passes and matches RTL
     - 7 min in all
   * - emp_rdq
     - Synthesized, RTL 531bb55
     - ``kit``
     - 1
     - Passes
     - 21 min and 42 min
   * - emp_wr
     - Synthesized, RTL 531bb55
     - ``kit``
     - 1
     - Passes and matches RTL
     - 29 min and 78 min
   * - emp_rdq
     - Routed, RTL cc8177b
     - ``kit``
     - 1
     - Passes and matches RTL
     - 27 min and 34 min

The synthesized netlists are the ``1_2_yosys.v`` of ``make synth SYNTH_TOP=<unit>
NUM_CORES=2``, named in ``GLS_NETLIST``. The emp_wr kit run used
``JOBS=1``. The kit run of the synthesized emp_rdq was built by hand with the
same cell models, two build jobs and Verilator's default file grouping, and it
checked the testbench result only, without the comparison against the RTL run.
The routed emp_rdq is the ``6_final.v`` of the layout in the README (Place and
route), run with ``make gls GLS_TOP=emp_rdq GLS_CELLS=kit JOBS=2``. Verilator
itself took 2.1 GB in the build, and the run used 67 MB.

Verification
============

The block is checked against one transaction-level reference model, a C
program called over DPI-C (``dv/model``). It was written from the interface
specification without reading the RTL. It takes the memory image, the register
writes and the doorbells, runs every job at once and predicts every output
byte, completion record, register value and error log entry. Where the
specification leaves an order free (completions and log entries of different
queues, which bags an abort lets through), the testbench accepts any allowed
order. NumPy with ml-dtypes cross-checks the model's numerics in the stated
summation order, and SoftFloat checks the three arithmetic cores bit for bit.

Every simulation runs on Verilator from random initial state, with the bound
checkers in ``dv/checkers`` asserting the handshakes, FIFO rules and unit
invariants, and with a cycle watchdog. ``make test`` runs all of it. It
builds each test binary once and then runs the tests side by side. A test
whose binary did not build is not run and fails with the build log, even when
``dv/known_failing.txt`` lists it.

In simulation an asynchronous reset acts only on a falling edge of ``rst_n``
or at a clock edge while it is low. The reset synchronizer can start with its
output already low, and then the units keep their random initial state until
the first clock edge, so the in-reset ready rule of the unit checkers
(``emp_reset_ready_chk``, used by the emp_idx, emp_red and emp_deq checkers)
starts at that edge or at an earlier falling edge and holds for every later
reset.

Top-level tests
---------------

The top-level testbench (``dv/tb``) drives APB, plays an AXI4 memory that
reorders responses between IDs, interleaves read beats, injects SLVERR and
DECERR by address and by beat, adds random backpressure on every channel and
checks that every burst stays inside a slot extent or window of its domain.
Registers are read without privilege, and a read must never be refused. Every
read of CACHE_INVAL may show only slots whose invalidation was requested (by a
CACHE_INVAL write or an accepted slot register write) since they last read
back clear. At the end of a test the testbench waits for every queue to go
idle and compares the whole memory image, the registers and the error log with
the model.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - What it shows
   * - ``bf16_sum``
     - One queue doing BF16 sum end to end, a directed job and ten random ones.
   * - ``bag_one``
     - One bag of one row at dimension 64, two chunks.
   * - ``multi``
     - Seven queues in four domains with random jobs and ring wrap.
   * - ``dims``
     - Dimensions 8 and 512 in every format and mode.
   * - ``empty_one``
     - Empty bags, bags of one, offsets not starting at zero, a job with no
       indices.
   * - ``oob_zero``
     - An index equal to the row count, -1 and a huge int64 index, under both
       policies.
   * - ``stride72``
     - A 72-byte stride whose rows straddle a 4 KB page.
   * - ``negzero``
     - -0, NaN and infinities in sum, mean and max.
   * - ``malformed``
     - Every descriptor code, a descriptor read error, bad offsets, an
       out-of-bounds index and an array read error.
   * - ``log_overflow``
     - Twenty error completions against a 16-entry log, then CLEAR.
   * - ``rowerr``
     - SLVERR on the third beat of a four-beat row, another domain untouched.
   * - ``reset``
     - Reset in mid-traffic, an APB write in the first cycle after rst_n rises,
       then a clean job.
   * - ``abort``
     - ABORT with four jobs started and a fifth descriptor prefetched, while
       another domain runs.
   * - ``abort_one``, ``abort_idle``
     - ABORT of a single job and of an idle queue, ENABLE with ABORT.
   * - ``fault_order``
     - Two faults in one job under five latency settings: the earlier position
       always wins.
   * - ``cpl_order``
     - A long job, a malformed descriptor and a short job: CPL_COUNT never runs
       ahead of the records in memory.
   * - ``util``
     - Read-bus utilization, BF16 dimension 128, bags of 32 over a
       1,048,576-row table, jobs of 64 bags, latency 150 to 250 cycles.
   * - ``fairness``, ``fairness_mixed``
     - Two saturating domains weighted 3:1 over 200,000 cycles, equal rows and
       4-line against 33-line rows.
   * - ``isolation``
     - A victim at half the weight of an aggressor with FP32 dimension 512
       rows, 2,000-cycle latency and half its indices out of bounds.
   * - ``util_one_queue``
     - The ``util`` workload posted to a single queue, once as jobs of 64 bags
       and once as jobs of 4 bags. Each must reach 90% read-bus utilization.
   * - ``wr_slow``
     - An aggressor writes short bags whose write responses take 2,000
       cycles. A victim in another domain with the same weight must keep at
       least half of the read bus and finish a job in every 5,000 cycles.
   * - ``ctl_blocked``
     - One domain held at its tag maximum by slow reads, with twelve queues
       waiting for descriptor and array reads. Jobs of three other domains
       must finish within the shortest latency of the blocked domain.
   * - ``mean_short``
     - Mean bags of one to three rows back to back in every format, printing
       bags per 1,000 cycles.
   * - ``rsv_limit``
     - Quota writes at and past the reservation limits (223 tags and 479
       lines in all), then 33-line rows from a domain that reserves one tag
       and three lines while the other domains hold the rest.
   * - ``inval_active``
     - Privileged CACHE_INVAL writes of every slot, of single bytes and of
       random values while all eight domains run jobs on cacheable slots. All
       are accepted and an unprivileged one is refused.
   * - ``stress_long_s1`` to ``_s3``
     - Random traffic on all 16 queues in 8 domains on three fixed seeds,
       about 500,000 cycles each. Slots cover every format with packed,
       padded and overlapping strides, some cacheable and one table shared by
       two domains. Some lines of the shared table fail only for domain 6, and
       domain 7 has an empty way mask so that it never installs one of them
       for domain 6 to hit. Jobs use every mode and both output formats. Memory
       reorders and delays responses with backpressure on every channel and
       fails rows, arrays, descriptors, output writes and record writes.
       Every 50 rounds two or three queues are drained, disabled, given jobs
       the model does not see and aborted at a random time. The model then
       runs the jobs the block started, and the aborted queue's records,
       outputs and log entries are checked by the abort rules. Everything
       else is compared bit for bit. The log is drained as the run goes.
   * - ``desc_range``
     - Descriptor ranges where a narrow sum or product would pass a refused
       job: outputs of 2\ :sup:`32` bytes and more, a window that ends at
       2\ :sup:`48`, two windows that meet, index and weight arrays that an
       empty index array skips, and several failing checks in one descriptor.
       Index, offset and weight arrays that run past 2\ :sup:`48` must be
       refused as well, so that a range end cut to 48 bits is caught.
   * - ``offset_edges``
     - Offsets of -1 and 0x80000000 in int32, above 2\ :sup:`32` and with
       bit 63 set in int64, empty bags at NUM_INDICES, and an out-of-bounds
       index ahead of backward offsets. The int32 offsets 0x80000001 and
       2\ :sup:`24` + 2 would close a legal bag if their sign were taken from
       a lower bit, and both must be refused.
   * - ``disable_busy``
     - ENABLE cleared at a random time with jobs started and descriptors
       prefetched, eight times. HEAD must not move after the write, started
       jobs complete as the model runs them, and dropped jobs write nothing.
       Domain and queue registers are refused until BUSY clears, a doorbell
       is taken, and the next enable starts at ring slot 0 with PHASE 1.
   * - ``cpl_response``
     - 48 jobs on one queue, a quarter of them malformed, with record write
       responses of 600 to 1,200 cycles and one failing line of the ring.
       CPL_COUNT and the log count must never run ahead of the record
       responses seen. IRQ_STATUS is cleared and read up to 300 cycles later,
       and each bit must be set if and only if a matching response came in
       between, allowing 16 cycles of slack at both ends.
   * - ``init_states``
     - ``bf16_sum`` from 16 random initial states (Verilator seeds 1 to 16).
       It passes only if every run passes. Every other test starts from the
       single initial state that ``SEED`` gives.
   * - ``cache_hot``
     - Six jobs over 16 hot rows, run through a slot with CACHEABLE clear and
       again through a cacheable slot on the same table. The table read bytes
       of both runs are printed, and the cached run must read at most a
       quarter of the other.
   * - ``cache_abort_merge``
     - Domain 0 misses on hot rows with 1,500 to 2,500 cycles of latency,
       domain 1 reads the same rows, and domain 0's queue is aborted with the
       fills out. The second queue of each domain keeps running.
   * - ``cache_slverr_merge``
     - Memory fails one read of the third line of a four-line row, made for
       domain 0, while domain 1 waits on the same line. Only domain 0's job
       faults.
   * - ``cache_rewrite``
     - The table changes between jobs, then the slots are rewritten (queues
       disabled) or invalidated through CACHE_INVAL. The pending bits must
       read back set, and jobs posted at once see only the new rows.
   * - ``cache_waymask``
     - Domain 0 keeps 256 hot lines in ways 0 and 1 while domain 1 streams a
       2,048-row table through ways 2 and 3. A pass over the hot set during
       streaming must read at most a quarter of the first pass, and at most
       twice a warm pass alone plus 16 lines.
   * - ``cache_random``
     - The ``multi`` workload with random cacheable slots, one table shared
       by four domains, random way masks and CACHE_INVAL writes.
   * - ``cache_reset``
     - Reset in mid-traffic while two domains hit on a shared table. The
       table then changes with no invalidation, and the jobs after the reset
       must read it from memory and see only the new rows.
   * - ``cache_bursts``
     - Cacheable slots with FP32 rows of 33 lines that cross 4 KB, overlapping
       INT8 rows and BF16 rows that straddle two lines, read also by a domain
       whose way mask is empty. The jobs run once while the slots are still
       pending from setup and once after the sweeps. Every read burst into
       these tables must be one line long, while a slot with CACHEABLE clear
       on the same table reads longer bursts.

A cache test can also be run by hand with ``+CACHE_OFF``, which clears
CACHEABLE in every slot, to tell a cache failure from one elsewhere.

Unit testbenches
----------------

Every unit has its own testbench in ``dv/unit``, with expected values from a
model inside the testbench. The scheduler and the reduction unit, the two
hardest units, get the most thorough ones: the scheduler bench measures the
3:1 split, 4-line against 33-line rows, a domain with the smallest legal
maximum against a saturating neighbour and a domain at its tag maximum, and
keeps a scoreboard of every tag and line; the reduction bench computes every
bag bit-exactly in the stated order and covers -0 rows, a bag of one after a
bag of 32, one-chunk rows back to back with no stall, three domains
interleaved row by row (``red_domains``) and 2,000 mean bags of one to three
rows, for which it prints the bag rate. Mean items carry ``RN(1/len)`` in
their meta, computed in the bench by long division.

The writer bench holds every write response of one queue for 2,000 cycles
while a queue of another domain writes short bags. The fast queue must finish
all its jobs before the slow queue's first response. The slow domain's room
bit must stay low for at least 1,000 cycles, while no other domain's bit and
no ``red_out`` transfer may wait more than 100 cycles. A second phase releases
a bag start every cycle into one domain, so the room bit falls with two pulses
still in flight, and the checker asserts that no queue's load passes 16 and
that no burst or record waits for a free entry. The phase is repeated with
emp_rob's own timing, where the pulse follows the pick by a cycle and can
arrive after the bit has fallen. In a third phase every job of
one queue is cut by a FAULT or an abort after its faulting bag was released.
After every phase the bench checks that each room bit is set and each queue's
load has come back to zero. At the AXI ports it checks that a completion
record is issued only after every data burst of its job has had its B
response. The checker counts the bursts that each bag closes against the
bound of the design document, worked out from the job's dimension and output
format.

The cache bench (``dv/unit/cache``) stands in for emp_rob, emp_rdq and
memory. It keeps a version per memory line and checks every delivered line
against the versions that were current between its lookup and its delivery,
so stale data is caught wherever it comes from. It also checks that every
lookup is answered exactly once, that each cache write returns its tag in the
next cycle, and that nothing is served from the cache while the slot's
invalidation is pending. Each of the following runs alone with ``+TEST=``.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Case
     - What it shows
   * - ``random``
     - Random rows over five shared sets of eight tags, private tables, INT8
       and 72-byte-stride slots, with errors and slow ports.
   * - ``mshr_full``, ``waiters``, ``mask_empty``
     - The 33rd miss, the ninth request for one line (the allocator and seven
       merged waiters fill the list) and a domain with WAY_MASK zero all go
       uncached and install nothing.
   * - ``waymask``
     - Installs stay in the allocating domain's ways, lowest invalid way
       first, then least recently used.
   * - ``lru``
     - A hit makes its line the most recently used of its set, also when the
       hitting domain's mask leaves out the line's way. With four lines in a
       set and the oldest one hit, an install into ways 0 and 1 evicts the
       line in way 1.
   * - ``hit_under_fill``
     - Hits on installed lines go on while a fill is held, and lookups of the
       held line wait in its MSHR.
   * - ``hit_fill``, ``merge_install``, ``inval_pending``, ``marked_mshr``,
       ``err_owner``, ``abort_alloc``, ``abort_waiter``
     - The seven counterexamples of the line protocol in the design document.
   * - ``wr_stall``
     - The reorder write port held low for up to 400 cycles while R beats take
       its banks. The lookup pipeline must stall and nothing is lost.
   * - ``rr_domain``
     - 112 replays of one domain against hits of another, which must be
       written while the replays are still going.
   * - ``tag_free``
     - Hits, replays and error writes in every domain with random write
       back-pressure, one tag per write.
   * - ``sweep_load``
     - A sweep under a lookup in every cycle ends within 1,056 cycles.
   * - ``sweep_rerequest``
     - A slot moved onto installed lines and invalidated again while its first
       sweep runs. The last sweep clears the new extent.
   * - ``inval_fill``, ``extent``, ``reset``
     - Invalidations with fills in flight, the first and last lines of odd
       extents, and reset in mid-traffic.
   * - ``extent_end``
     - A slot just below 2\ :sup:`48` whose ROWS is rewritten so that its
       extent runs past the top of the address space, and then to zero rows.
       The first sweep must clear the lines from the base up, and both sweeps
       must end within 1,056 cycles.

Cover points
------------

The cover points of this plan are cover properties in
``dv/checkers/emp_cover.sv``. ``make coverage`` fails if one is missed.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Cover point
     - Event
   * - ``c_desc_read`` to ``c_bad_count``
     - A job with each descriptor error code.
   * - ``c_abort_four_jobs``
     - An abort while the queue has four jobs started.
   * - ``c_domain_line_max``
     - A domain with work held at its line maximum.
   * - ``c_pool_short_claim``
     - The turn holder claiming freed lines while the pool is short.
   * - ``c_row_split_4k``
     - A row split in two bursts at a 4 KB boundary.
   * - ``c_int8_sb_split``
     - An INT8 row whose scale and bias lie in two lines.
   * - ``c_row_dropped``
     - A row of a cancelled job dropped at the reorder buffer's head.
   * - ``c_fault_out``
     - A FAULT leaving the reorder buffer.
   * - ``c_fmt_*``, ``c_mode_*``, ``c_out_*``
     - Every table format, pooling mode and output format.
   * - ``c_empty_bag``, ``c_zero_row``
     - An empty bag and a zero row reaching the lanes.
   * - ``c_one_chunk_rows``
     - One-chunk rows on consecutive cycles.
   * - ``c_finisher_full``
     - Both finish slots claimed.
   * - ``c_cpl_write``
     - A completion record write.
   * - ``c_log_overflow``
     - An error log entry dropped because the log was full.

Coverage, proofs and mutants
----------------------------

``make coverage`` measures Verilator's line and branch points of
``rtl/units`` and ``rtl/common`` over every unit and top-level test, with two
exclusions, each with its reason in ``dv/coverage/exclusions.txt``. The target
is 90% of each.

``make formal`` runs the SymbiYosys proofs described in the design document,
section "Formal proofs", one task per job slot (``JOBS``). The same properties
run as assertions in every simulation. The invariants that the induction of
emp_rdq adds on the unit's internal state run there too, at full size, apart
from the pairwise check that no two tags in use share an ID and place and the
fill order of the proof's own memory model.

``make mutants`` applies each one-line fault of ``dv/mutants/table.tsv`` to a
copy of the tree and runs the unit test named in its row. Every RTL file with
logic under ``rtl/units`` and ``rtl/common`` has at least two rows, and a
little over half of the rows are in control logic. ``dv/mutants/draw.sh``
draws the lines with shuf and picks every fault from a fixed list of
operators. These are deliberate test bugs and never touch the product.

A mutant is killed when its test fails, whether by a check, an assertion or
the testbench's own cycle watchdog. A mutant that does not build, or whose run
passes the 600-second wall-clock limit, is an error and fails the target. A
mutant that survives must be proved equivalent (``dv/mutants/equivalent.tsv``,
by ``dv/mutants/prove.sh``) or be one of at most two waivers with a reason
(``dv/mutants/waivers.tsv``).

Rows run in parallel, one per job slot (``JOBS``), and each row builds its own
copy of its unit testbench. Nearly all of a row's time is that build, so a row
costs about as much as the build of its testbench. We keep every row on a unit
test for that reason, so that a row builds only its own unit.

Every row was run on one revision of the RTL in five batches of ``bash
dv/mutants/run.sh``, at three jobs on a shared machine. All rows are killed
apart from six. Five of them are proved equivalent by ``bash
dv/mutants/prove.sh`` (M27, M50, M52, M59, M79), and M74 is waived with its
reason. M50 and M52 are proved at one macro size with pad bits (130 bits by
32 words under ``EMP_ASAP7_MACROS``).

.. list-table::
   :header-rows: 1
   :widths: 30 15 55

   * - Test
     - Rows
     - CPU seconds per row
   * - ``unit-cache``
     - 17
     - 71
   * - ``unit-idx``
     - 16
     - 158
   * - ``unit-wr``
     - 13
     - 83
   * - ``unit-red``
     - 9
     - 117
   * - ``unit-rob``
     - 8
     - 136
   * - ``unit-sched``
     - 8
     - 58
   * - ``unit-fpcores``
     - 8
     - 25
   * - ``unit-regs``
     - 6
     - 66
   * - ``unit-dfetch``
     - 6
     - 47
   * - ``unit-fifo``, ``unit-rammap``
     - 4 each
     - 9 and 35
   * - ``unit-abort``, ``unit-deq``, ``unit-rdq``
     - 3, 3 and 2
     - 30, 91 and 37

The CPU time is the mean over the rows whose time was recorded, which is 83
of the 107. The first batch ran before ``run.sh`` recorded CPU time, and only
3 of its 16 ``unit-idx`` rows were run again. The other 24 rows are counted
at their test's baseline build and run time scaled by the ratio seen on the
measured rows (1.67), and the rows then add up to about 8,700 CPU seconds.
The run was not timed at eight jobs. On eight otherwise idle cores we expect
about 18 minutes for the rows, plus about three minutes for the proofs, which
run one after another.

Mutant notes
~~~~~~~~~~~~

A row names a file, a line and the exact text it replaces. When a unit is split
or edited, a row whose line no longer holds that text is looked up by the same
text in the unit's files (``rtl/units/emp_<unit>*.v``). A single match moves the
row to the new file and line, with its old and new text untouched. No match, or
more than one, means the line is gone and the row is removed. Ids are never
reused, and a later draw only adds rows.

The row cache's share (M31 to M40, five rows in control logic and five in
the datapath) was added after the moves below with
``bash dv/mutants/draw.sh cache 10 1 unit-cache``, which leaves 30 live rows,
18 of them in control logic.

Three rows drawn for emp_abort and emp_sched with
``bash dv/mutants/draw.sh`` (seed 7) had been numbered M31 to M33 on their
own, before the cache rows were in the table. Those ids were taken, so the rows
joined as M41 to M43 with their text unchanged. With M38 removed the table
holds 32 live rows, 20 of them in control logic.

Later draws went one file at a time with ``bash dv/mutants/draw.sh FILE.v
COUNT SEED TEST``. Rows M44 to M91 (seed 11) cover the cache, reorder buffer,
reduction, write and descriptor files and the shared cells. Rows M92 to M118
(seed 12) went to the files that still had fewer than two rows: the eight
emp_idx files, emp_regs_apb, emp_regs_log, emp_rob_release, emp_sched,
emp_sched_cand, emp_sched_ctl and emp_i8f32_mul. A file with one row drew one
more. The table then holds 107 live rows, 59 of them in control logic, which is
about one row per 115 non-blank, non-comment lines of RTL. The two-row floor
per file is what sets that density.

M48 and M49 (emp_rst_sync) first ran against the top-level test bf16_sum. The
FIFO unit test now also checks the reset synchronizer, which must assert with
no clock edge and release on the second rising edge after its input goes
high, and both rows run against ``unit-fifo``.

Rows moved so far:

- M01 re-pointed from emp_regs.v:657 to emp_regs.v:558, the line moved in a split (emp_regs_apb) and an edit.
- M02 re-pointed from emp_regs.v:711 to emp_regs.v:620, the line moved in a split (emp_regs_apb) and an edit.
- M03 re-pointed from emp_regs.v:321 to emp_regs_apb.v:304, the line moved in a split (emp_regs_apb) and an edit.
- M04 re-pointed from emp_abort.v:43 to emp_abort.v:44, the line moved in an edit.
- M05 re-pointed from emp_abort.v:48 to emp_abort.v:46, the line moved in an edit.
- M08 re-pointed from emp_dfetch.v:423 to emp_dfetch.v:440, the line moved in two edits.
- M09 re-pointed from emp_dfetch.v:422 to emp_dfetch.v:439, the line moved in two edits.
- M08 re-pointed again from emp_dfetch.v:440 to emp_dfetch.v:447, the line moved when a stopping queue began to cancel its fetch grant.
- M09 re-pointed again from emp_dfetch.v:439 to emp_dfetch.v:446, the line moved when a stopping queue began to cancel its fetch grant.
- M10 re-pointed from emp_sched.v:638 to emp_sched.v:541, the line moved in a split (emp_sched_cand, emp_sched_ctl) and an edit.
- M16 re-pointed from emp_rdq.v:193 to emp_rdq.v:198, the line moved in an edit.
- M18 re-pointed from emp_rdq.v:175 to emp_rdq.v:182, the line moved in an edit.
- M21 re-pointed from emp_rob.v:538 to emp_rob_release.v:296, the line moved in a split (emp_rob_alloc, emp_rob_lines, emp_rob_release).
- M22 re-pointed from emp_deq.v:414 to emp_deq.v:436, the line moved in an edit.
- M23 re-pointed from emp_deq.v:171 to emp_deq.v:176, the line moved in an edit.
- M24 re-pointed from emp_deq.v:257 to emp_deq.v:262, the line moved in an edit.
- M25 re-pointed from emp_wr_jobs.v:299 to emp_wr_jobs.v:281, the line moved in an edit.
- M26 re-pointed from emp_wr_jobs.v:325 to emp_wr_jobs.v:304, the line moved in an edit.
- M27 re-pointed from emp_wr_jobs.v:260 to emp_wr_jobs.v:252, the line moved in an edit.
- M28 re-pointed from emp_red.v:636 to emp_red.v:566, the line moved in a split (emp_red_lanes) and an edit.
- M29 re-pointed from emp_red.v:632 to emp_red.v:562, the line moved in a split (emp_red_lanes) and an edit.
- M30 re-pointed from emp_red.v:390 to emp_red.v:360, the line moved in a split (emp_red_lanes) and an edit.
- M28 re-pointed again from emp_red.v:566 to emp_red.v:639, the line moved when the RAM banks got their own address flops.
- M29 re-pointed again from emp_red.v:562 to emp_red.v:635, the line moved when the RAM banks got their own address flops.
- M30 re-pointed again from emp_red.v:360 to emp_red.v:376, the line moved when the RAM banks got their own address flops.
- M32 re-pointed from emp_cache_lookup.v:379 to emp_cache_lookup.v:410, the line moved in an edit.
- M34 re-pointed from emp_cache_lookup.v:381 to emp_cache_lookup.v:412, the line moved in an edit.
- M36 re-pointed from emp_cache_lookup.v:158 to emp_cache_lookup.v:159, the line moved in an edit.
- M37 re-pointed from emp_cache_lookup.v:160 to emp_cache_lookup.v:161, the line moved in an edit.
- M39 re-pointed from emp_cache_lookup.v:171 to emp_cache_lookup.v:172, the line moved in an edit.
- M40 re-pointed from emp_cache_lookup.v:173 to emp_cache_lookup.v:174, the line moved in an edit.

Rows removed, with the proofs and the waivers that went with them:

.. list-table::
   :header-rows: 1
   :widths: 8 92

   * - Id
     - Reason
   * - M06
     - The settle counter of emp_abort became one register per queue in a
       generate block, and the drawn line no longer occurs in the unit. Its
       equivalence proof went with it.
   * - M07
     - The drawn line (``ds_full[d] <= 1'b0;``) now occurs twice in
       emp_dfetch.v, so the row cannot be placed.
   * - M11
     - emp_sched now forms the control read address from ``ctl_laddr``, and
       the drawn line is gone.
   * - M12
     - The holding stage moved to emp_sched_cand and keeps a pick mask in
       place of a queue number, and the drawn line is gone. Its equivalence
       proof went with it.
   * - M13
     - emp_idx_fill ends a pick with ``pick_done`` and ``pick_discard`` in
       place of ``pick_last``, and the drawn line is gone. Its equivalence
       proof went with it.
   * - M14
     - ``free_valid`` is now formed from ``pick_done`` and ``pick_discard``,
       and the drawn line is gone.
   * - M15
     - ``setup_req`` no longer exists in emp_idx. Its bounded proof and its
       waiver went with it.
   * - M17
     - Each ID's list head in emp_rdq is now its own register in a generate
       block, and the drawn line (``id_head[k] <= {TAG_W{1'b0}};``) is gone.
       An earlier revision of the table had rewritten this row's text to
       follow the code. We judge the row on its drawn text. Its bounded proof
       and its waiver went with it.
   * - M19
     - The release lists moved to emp_rob_release and are set from
       ``appended``, and the drawn line is gone.
   * - M20
     - The release lists moved to emp_rob_release, and the drawn line
       (``list_valid[i] <= 1'b1;``) is gone.
   * - M38
     - After an edit of emp_cache_lookup.v the drawn line
       (``if (!rst_n) begin``) no longer holds line 402, and the text occurs
       14 times in the cache files, so the row cannot be placed.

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
summation order (``dv/py/test_model_numpy.py``), and SoftFloat checks the
adder, the multiplier, the INT8 scale multiplier, both reciprocal cores and
the square root core bit for bit (``dv/py/test_fp_cores.py``).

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
     - Dimensions 8 and 512 in every format, each run in every mode with FP32
       and BF16 outputs. There is one job for each of the 64 combinations, in
       random order over two queues per domain, with bags of up to nine rows.
       Rows hold edge values of their format: signed zeros, the smallest and
       largest subnormals, the smallest normal and largest finite values,
       infinities, quiet and signaling NaNs, and FP32 values halfway between
       two BF16 values (one of them rounds to infinity). INT8 rows hold -128,
       127, 0, -1 and 1 under scale and bias pairs that give -0, subnormals,
       overflow, infinities and NaN, and under one pair that a fused
       multiply-add would round differently. Weights include both zeros,
       negative values, subnormals, the largest finite value, infinities and
       NaN. Every job starts with a bag of four -0 rows and a bag that sums to
       the negative smallest subnormal (a mean of three gives -0), and every
       mean and max job has an empty bag. The test fails unless every job
       completes with OK and the outputs of each format hold -0, NaN,
       infinite and subnormal elements.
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
   * - ``abort_grant``
     - ABORT written at each cycle from two cycles before to 40 cycles after
       the doorbell of three fresh jobs, one run per offset, while three other
       queues (one of them in the same domain) fetch and run jobs. Offsets -1
       to 1 are left out, because one APB port needs two cycles per access.
       The aborted queue's descriptors answer in 4 to 16 cycles, so job starts
       and the third descriptor fetch also fall in the window. Every run checks
       that none of the queue's reads or writes is in flight at ABORT_DONE and
       none follows it, the records, outputs, log entries and registers by the
       abort rules, and the whole memory image against the model once the
       other queues are idle. The test fails unless some offset puts the ABORT
       pulse in the cycle in which the queue holds the descriptor fetch grant
       (``c_abort_desc_grant``). On seed 1 that happens at offsets 2 and 15.
   * - ``abort_slow_rows``
     - Domain 0 with LINE_MAX 33 runs one job of eight bags of four FP32 rows
       of two lines (dimension 32, stride 128). Rows answer 400 cycles after
       their AR and other reads after 20 to 60 cycles, with no backpressure,
       so the first 16 rows fill the domain's lines and the rest wait for
       them. ABORT completes 20 cycles after the job's first row AR, in three
       rounds. Checked by the rules of `Abort stop point`_.
   * - ``abort_random_stop``
     - Random gathers in four queues of four domains, eight rounds, with
       ARREADY always high and backpressure on the other channels. Each
       domain has LINE_MAX 33 to 48 and reserves 55 tags. In each round one
       queue in turn gets three to five jobs and is aborted at a random time
       up to 1,000 cycles after its first row AR (before any row read in round
       2 and in about one other round in six), while the other three queues
       run jobs the model predicts. The aborted queue is checked by the rules
       of `Abort stop point`_, and the other queues' outputs and records
       against the model, with their records written in ring order.
   * - ``abort_faults``
     - Sixteen rounds on one queue that faults out-of-bounds indices, in a
       domain with LINE_MAX 33 and FP32 rows of 17 lines, so that one row is
       in flight at a time. Each round posts a job of six bags of four rows
       with one fault (INDEX_OOB, BAD_OFFSETS, an ARRAY_READ on an index line
       or a ROW_READ, in turn), a job that fails validation and a job whose
       first bag is empty. ABORT is written within 80 cycles of the doorbell,
       or before, at or after the row read that decides whether the fault's
       position is reached, timed from the cadence of the job's first two
       rows. Checked by the rules of `Abort stop point`_, where a job ends
       with its fault when every read before it went out and otherwise
       ABORTED at the first read that did not. A fault that has no read of
       its own may also give way to ABORTED at its bag unless a later read
       of the job went out. The failed job must end with its own code, and
       the job with an empty first bag may end ABORTED at any bag between its
       last row read that went out and its first that did not. The log must
       hold an ABORTED entry for each ABORTED record and the model's entry
       for every other error record. The test fails unless some fault job
       ends with its fault, some ends ABORTED, some failed job started and
       some job with an empty first bag ended ABORTED.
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
       rows, 2,000-cycle latency and half its indices out of bounds. The
       victim reserves 64 tags and 256 lines, and its share of read bytes is
       taken over 200,000 cycles after a 20,000-cycle warm-up.
   * - ``isolation_rst``
     - The ``isolation`` workload with every quota register at its reset
       value, over 25,000 cycles after a 15,000-cycle warm-up. The victim
       must keep 45% of read bytes.
   * - ``util_one_queue``
     - The ``util`` workload posted to a single queue, once as jobs of 64 bags
       and once as jobs of 4 bags. Each must reach 90% read-bus utilization.
   * - ``wr_slow``
     - An aggressor writes short bags whose write responses take 2,000
       cycles. A victim in another domain with the same weight, reserving 64
       tags and 256 lines, must keep at least half of the read bus and finish
       a job in every 5,000 cycles.
   * - ``wr_slow_rst``
     - The ``wr_slow`` workload and targets with every quota register at its
       reset value.
   * - ``ctl_blocked``
     - One domain held at its tag maximum by slow reads, with twelve queues
       waiting for descriptor and array reads. Jobs of two other domains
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
   * - ``axi_reads``
     - 28 jobs on two queues over four slots without the cache (33-line
       FP32 rows that cross 4 KB, BF16 and INT8 rows that straddle lines,
       overlapping FP16 rows), with out-of-bounds indices under the zero
       policy. Every row burst must match a row position whose index is in
       bounds, with the lines the row touches split only at 4 KB, and every
       such burst must be read. Descriptor reads are one beat and array
       reads one to four. Jobs that fail validation or whose descriptor read
       fails must read none of their arrays.
   * - ``axi_writes``
     - 48 jobs on four queues in two domains, rings of four entries that
       wrap often, a sixth of the jobs misaligned. Every write burst must
       strobe only bytes of its own queue's outputs (by AWID) or be a record
       of one beat with the 16 bytes of its ring slot strobed. Records go out
       in ring order, each after every output burst of its job has its
       response, and a job that failed validation strobes no byte.
   * - ``quota_caps``
     - Four domains under slow tables, held by TAG_MAX 40, LINE_MAX 70 with
       33-line rows, TAG_MAX 50 on a cacheable slot, and the defaults. In
       every cycle a domain's reads in flight must stay within TAG_MAX, its
       row beats in flight within LINE_MAX and the block within 256 reads.
       The maximums then drop to 33 with the queues off, and the caps must
       follow.
   * - ``array_unused``
     - Index and weight entries before ``offsets[0]`` and after the last bag,
       all out of bounds under the fault policy, with read errors on every
       line that holds only such entries and on the two lines after the
       offsets. Every job must complete OK. A failing offset line must stop
       the first bag with a bound in it (bag 15 of 20 int32 offsets, bags 0
       and 1 of int64 offsets across a line).
   * - ``freeze_abort``
     - Register rules seen at the top: unlisted addresses read zero with
       PSLVERR, one wait state on every write to a slot register and none
       elsewhere, rules checked on the value merged
       under PSTRB, window and slot extents that end at 2\ :sup:`48` and one
       step past it, TAIL at the ring size refused,
       enables refused for a bad LOG2_SIZE or a ring outside one window, and
       an enabled idle queue freezing its domain but not a queue that is
       off. ENABLE with ABORT then aborts the queue with rows in flight.
       While it is ABORTING, domain and queue writes and ENABLE must be
       refused, and while BUSY with ENABLE clear, ENABLE is refused. The next
       enable keeps CPL_COUNT and IRQ_STATUS.
   * - ``write_err``
     - Failing output lines in one bag, in the first and last bags, and in
       the last line, in FP32 and BF16 output. Each job must write its other
       bags and end with WRITE_ERR and BAG equal to NUM_BAGS, and its log
       detail must be a burst of the job that failed. An out-of-bounds index
       in bag 3 with a failing line in bag 0 must end with INDEX_OOB at bag 3.
       Then ``irq`` and IRQ_PENDING must follow IRQ_ENABLE within two cycles,
       and a W1C write clears only strobed bytes.
   * - ``long_bags``
     - Bags of 257 to 4,000 rows in every format, jobs of 600 short bags,
       int32 and int64 indices and offsets, mean, weighted sum and max, so
       that bags span many index, weight and offset pieces. An index at the
       row count at position 850 of bag 2 must end the job with INDEX_OOB
       at bag 2.
   * - ``zero_weight``
     - Zero rows (indices at or above the row count under the zero policy)
       in weighted sum, with weights of +inf, -inf, 0x7FC00000 and the
       signaling NaN 0x7F800001, on an FP32 slot of ten rows at dimension 16
       and on FP16 and BF16 slots at dimension 512, in FP32 and BF16 output.
       Every bag that holds such a zero row must give 0x7FC00000 (0x7FC0) in
       every element, and the test checks that the model does so before it
       compares the outputs. Negative finite weights on zero rows give -0
       products, and a bag of such rows must give +0. Mean and max jobs then
       run on the same queue with zero rows beside -0 and -1.0 rows. Their
       bags of zero and -0 rows, and every max bag, must give +0.
   * - ``slot_extent``
     - Writes to SLOT_BASE_LO, SLOT_BASE_HI, SLOT_ROWS and SLOT_STRIDE of a
       valid slot that would leave its extent ending above 2\ :sup:`48`, its
       rows or stride zero, or an UPDATE stride below the row and its state
       word. Each must be refused and read back unchanged, with the two
       halves of the base written in either order and under partial strobes,
       while extents that end exactly at 2\ :sup:`48` are accepted. A slot
       without VALID takes every such write until SLOT_CFG sets VALID. Jobs
       then run on two slots that were refused a base or rows write past
       2\ :sup:`48`, and their row reads must be exactly the rows named in
       bounds, so a row address taken modulo 2\ :sup:`48` (near address zero)
       fails. The wait states of these writes are not checked.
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

Abort stop point
~~~~~~~~~~~~~~~~

The tests ``abort_slow_rows``, ``abort_random_stop`` and ``upd_abort_stop``
check where an abort stops a queue's reads, against the AR channel. The
testbench numbers every clock edge and notes the edge at which each AR
handshake and each APB write completes. After the edge at which the ABORT
write completes, a read of the aborted queue's domain may still be handshaken
for ``ABORT_STOP_CYCLES`` edges (80), and any later one is a fault. Issue
stops at edge 3, but a row issued by then still has its lines taken by the
reorder buffer one per cycle, behind at most one other row, before its burst
goes out. The specification gives no figure at AR, so 80 is the tests' own,
and the exact bound at the grant is asserted in every top-level test by the
bound checker ``emp_abort_stop_chk``. These tests use
one queue per domain and keep tags plentiful, so that no descriptor or array
read waits for a tag and every read of the domain counts.

The reads that went out by then give the expected end of each started job.
Every index of the aborted queue's jobs is in bounds and names a row that no
other position of the round names, and the first and last bags hold rows, so
each row or gradient AR marks one position. A bag's bounds count as read once
the lines of both its offsets went out. A job whose reads all went out must
complete as the model runs it. Any other job must end ABORTED at its first
read that did not go out, ranked as faults are (a bag's bounds, then its
gradient, then each row): BAG is that read's bag, or any empty bag between it
and the last row read that went out, since the specification leaves free
which of those were passed on, and ENTRY is that read's entry in an update
job. Bags below BAG must hold the model's values and the rest, with
the guard bytes, their old bytes. A job that never started must write
nothing. ABORT_DONE must come within ``ABORT_DONE_CYCLES`` (1,000) of the
queue's last read beat, with nothing of the queue in flight. This figure is
the tests' own, because the specification gives none, and it allows for the
last output and record writes to wait behind other queues' writes. Faults are
counted over every round and fail the test at its end, so a run lists them
all.

Update jobs
~~~~~~~~~~~

The model runs an update job one position at a time in position order, so a
later position of the same row reads what an earlier one wrote. Each step
rounds once in the order of the update numerics table, ``Q`` is summed in the
order of the 16 lanes, and the new elements are rounded to the slot's format.
A skipped index reads and writes nothing. The model predicts every byte of
every row and state word, and since the testbench compares the whole memory
image, a stray strobe or a write outside the rows shows up as well. Faults
stop the job at their position and give ENTRY, a gradient fault ranking after
the offsets and before the index and weight of its bag's first position, and a
failed row write sets WERR. A failed write leaves the bytes of its failing lines as they were, as
the testbench memory does.

An abort is not predicted. After ABORT_DONE the testbench reads each started
job's record and tells the model to stop that job at the reported ENTRY
(``emp_model_set_abort_entry``) before it lets the model run it. An ENTRY of
0 stands for a stop before ``offsets[0]`` was read. The memory check then
shows whether every row before ENTRY was written whole and every row after it
left alone.

Updates of one row from two queues may go in either order. Tests that do this
use scatter-add (LR = -1.0) of small integer gradients on rows of small
integers, which is exact in any order. In every other test each UPDATE slot is
updated by one queue only, and gathers never read a slot that is being
updated.

``dv/py/test_update_numpy.py`` runs the model's update jobs against NumPy
float32 arithmetic and ml_dtypes rounding, one operation at a time in the
stated order. It covers 240 random jobs (FP32, FP16 and BF16 at dimensions 8
to 512, repeats within and across bags, skipped indices), 324 jobs of edge
values (signed zeros, subnormals, infinities, NaN, FP16 overflow, ties at the
FP16 subnormal step, zero state, EPS 0 and mean scales), the faults and their
ENTRY, WERR, aborts, the ENT quota and SLOT_CFG rules, and the validation
codes of update jobs.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - What it shows
   * - ``upd_sgd``, ``upd_adagrad``
     - FP32, FP16 and BF16 tables at dimensions 8 and 512 in sum, weighted
       sum and mean, with the edge rows of ``dims``, edge gradients, edge
       weights, edge state words, LR and EPS values, empty bags and bags of
       one. SGD also runs on slots with STATE, whose state words must stay
       as they were. An index equal to the row count is skipped under the
       zero policy and gives INDEX_OOB with its ENTRY under the fault policy.
   * - ``upd_stride72``
     - FP32 rows of dimension 16 with state words at a 72-byte stride, so
       rows straddle 4 KB pages and need two write bursts. The gap bytes of
       each stride hold random values that no write may touch.
   * - ``upd_rowerr``
     - SLVERR on the third beat of a four-beat update row. The job ends with
       ROW_READ at the row's entry, while another domain's updates go on.
   * - ``upd_graderr``
     - A failing line inside bag 2's gradient gives ARRAY_READ with the
       gradient's address and ENTRY at the bag's first position, in SGD and
       Adagrad, with entries before ``offsets[0]``.
   * - ``upd_werr``
     - The UR-4 case. Bag 0 = [5, 9], bag 1 = [3, 40], row 9's write fails
       and row 40's read fails later. The record must carry ROW_READ, WERR and
       ENTRY 3. A write error alone gives WRITE_ERR with WERR.
   * - ``upd_split_werr``
     - A row that crosses a 4 KB page, whose second write burst alone gets
       SLVERR. The row's entry must be freed at that second response, so
       the same row named again in the next job (Adagrad, state word across
       the page) is read, and both jobs complete WRITE_ERR with WERR.
   * - ``upd_abort``
     - An Adagrad queue is aborted once it has issued five row writes. Every started
       job's rows must match the model stopped at the reported ENTRY, then a
       job over the same rows must read what was written.
   * - ``upd_abort_stop``
     - The ``abort_slow_rows`` setting on an UPDATE slot under SGD. ABORT
       completes 20 cycles after the first row AR, then 400 to 440 cycles
       after it (as the first rows return and free their lines), then at a
       random time up to 900 cycles after it. Checked by the rules of
       `Abort stop point`_, with each bag's gradient read ranked at the bag's
       first position. The record's ENTRY must be the entry of the stop, and
       the model, stopped there, predicts every row of the job.
   * - ``upd_repeat``
     - Bag [7, 7] alone, row 7 repeated within and across bags, and three
       queues in two domains on the same rows at once (UR-2).
   * - ``upd_slow_wr``
     - The UR-1 case. Domain 1 gathers alone for 20,000 cycles, then beside
       domain 0's SGD on one-line rows (FP32 dimension 16) whose write
       responses take 2,000 cycles. Domain 1 must keep at least half its read
       rate. Every quota register keeps its reset value.
   * - ``upd_slow_wr_rows``
     - The ``upd_slow_wr`` workload on FP32 dimension 128 rows, eight lines a
       row.
   * - ``upd_fairness``
     - The UR-5 case. Two update domains weighted 3:1 on one-line rows, with
       four reserved entries each, must get 75% and 25% of read bytes within
       3 points over 200,000 cycles.
   * - ``upd_util_sgd``, ``upd_util_adagrad``
     - Read-bus utilization for FP32 dimension 128 updates, bags of 32
       uniform random rows over 1,048,576 rows, read and write-response
       latency 150 to 250 cycles, two queues of four jobs of 64 bags. The
       floors are 85% for SGD and 75% for row-wise Adagrad (rows of nine
       lines).
   * - ``upd_reset``
     - Reset while update rows of two domains are read and written, a write
       of ENT_MAX in the first cycle after reset, then update jobs over the
       rows that the reset left half done.
   * - ``upd_validate``
     - ENT_RSV and ENT_MAX reset values and quota rules, freezing while the
       domain is active, the SLOT_CFG refusals of UPDATE slots, every
       validation code of update jobs, and gathers with ADAGRAD, LR or EPS
       set.
   * - ``upd_stress``
     - Gathers and updates on eight queues in four domains with random
       quotas, latencies and backpressure, failing rows, gradients and row
       writes, index read errors and failing outputs, for 120 rounds.

On seed 1 (``bash .ci/run`` on a655a15) the update tests measured a read-bus
utilization of 100.0% for SGD and 91.3% for row-wise Adagrad. In
``upd_slow_wr`` the gathering domain read 1.000 beats a cycle alone and 0.966
beside the slow updates (96.6%), in ``upd_slow_wr_rows`` 0.203 beside them
(20.3%, below its bound), and in ``upd_fairness`` the two update domains got
74.74% and 25.26% of read bytes.
The update tests have not been run on other seeds yet.

The specification does not say whether an index skipped under the zero
policy consumes its weight, so no test fails a weight read at a skipped
position (the model checks it as a gather does). ``upd_repeat`` reaches one
row from two domains through two UPDATE slots with the same base, stride and
format, so their row start addresses are equal.

CI runs each top-level test on seed 1 only. ``make regress`` runs every
top-level test except ``init_states`` on seeds 2 to 9, and the three
``stress_long`` tests on seeds 10 to 17 as well, which makes 424 runs. The seed
sets both the Verilator initial state and the test's own random choices. A run
passes only if it exits cleanly within ``RUN_TIMEOUT`` seconds (1,800 by
default) and prints ``TEST PASSED``. A run that fails today stays in the suite
and is listed with its reason in ``dv/regress_known.txt``. Such a run is
reported but does not fail the target, and a listed run that passes again is
reported too, so that it can leave the list. The runs are started seed by seed,
so a regression cut short still leaves whole seeds. ``TEST_JOBS`` sets how many
run side by side.

Slow domain in the long random test
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In the ``stress_long`` tests the tables of domain 3 answer after 300 to 2,000
cycles (uniform, mean 1,150), while every other read takes 20 to 120. At the
end the test prints the weight, quotas and R beats of every domain, the slots
of domain 3, and the R beats of domain 3's tables twice: while the rounds post
jobs, and from the end of the rounds until every queue is idle, when domain 3
is nearly alone with its backlog. Domain 3 reads well below its maximums over
the mean latency, and we expect that for three reasons.

* The shared pool can bind before the maximum. While the other domains stay
  within their reservations, domain 3 can hold at most 512 lines less their
  line reservations, and 256 tags less their tag reservations.
* A line is held until every older row of its domain has arrived, because
  emp_rob releases a domain's rows in issue order. A tag is held until every
  older burst on its ARID has returned, because AXI returns one ID in order
  and a domain's rows share four IDs. So the hold time is close to the latest
  of the samples in flight rather than the mean. On seed 1, with about 13 rows
  in flight, a line is held for about the expected maximum of 13 samples,
  300 + 1,700 x 13/14, or 1,880 cycles.
* A cacheable row looks up every line on a tag of its own, and a line that
  misses is read on that tag as a one-beat burst. Rows of such slots need one
  tag per line, also when the way mask is empty.

By Little's law the rate is what the domain holds over the hold time. On seed
1 the pool gives domain 3 at most 227 lines and 135 tags (its maximums are 277
and 160). With the hold times of the model below, that is 227 / 1,879 = 0.121
lines a cycle and 135 / 1,731 = 0.078 tags a cycle. Slot 0 is cacheable and
its rows are 29 one-beat reads, so jobs on it run at the tag figure, and jobs
on the other three slots at the line figure. Jobs pick a slot at random, so
over rows of 29, 12, 14 and about 1.1 beats the mean is about 0.094 beats a
cycle. The model below, which also counts marker lines and the room left while
a large row waits, gives 0.090. On seed 15 the maximums bind (102 tags and 170
lines), three of the four slots are cacheable, and nearly every read is one
beat on its own tag. The tag maximum over the mean latency, 102 / 1,150 =
0.089, is what a plain quota estimate gives, about twice what domain 3 reads
over the whole run. The model holds 90.6 tags on average (a 33-tag row
waits until 33 are free) for 1,708 cycles each, which is 0.053.

``dv/py/slow_domain_rate.py`` gives the expected figures. It builds the row
stream that the test builds for domain 3 (one to six bags of zero to twelve
rows, 2% out-of-bounds indices, marker lines) from the slots the test prints,
and runs it for 2,000,000 cycles against the caps. It allocates one line a
cycle, rotates the reads over four IDs, returns a tag with its last beat and
releases rows in grant order one line a cycle. It assumes that the domain
may always draw on the pool and that no lookup hits. The measured figures are
the slow table beats that ``make run-top-stress_long_s2`` prints, on its
default seed and with ``SEED=15``. Over the whole run, with its descriptor and
array reads, domain 3 reads 0.086 beats a cycle on seed 1 and 0.044 on seed 15.

.. list-table::
   :header-rows: 1
   :widths: 8 22 14 14 14 28

   * - Seed
     - Binding caps (lines, tags)
     - Expected (beats a cycle)
     - While rounds run
     - After the rounds
     - Held on average in the model
   * - 1
     - 227, 135 (pool)
     - 0.090
     - 0.083
     - 0.090
     - 171 lines for 1,879 cycles, 90 tags for 1,731 cycles
   * - 15
     - 170, 102 (maximums)
     - 0.053
     - 0.040
     - 0.051
     - 106 lines for 1,974 cycles, 91 tags for 1,708 cycles

When domain 3 runs nearly alone after the rounds it reads at the expected
rate, less the other domains' last jobs and the drain at the end, which that
window still includes. While the rounds run, the DWRR rules take about 8% more
on seed 1 and 26% on seed 15. Only the turn holder may draw on the pool, so
domain 3 gets pool lines and tags back only in its own turns, and the other
domains hold pool lines beyond their reservations in theirs. A domain at its
maximum also loses its turn and waits through the other domains' turns, and on
seed 15 domain 3 reaches its tag maximum often. We found no defect behind the
figures. A line or tag that was never returned would keep domain 3 below its
caps for the rest of the run, and its rate after the rounds would fall short
of the model as well. A domain that must keep its own rate under load needs a
reservation that covers its latency window, as the victim in ``isolation``
has.

Unit testbenches
----------------

Every unit has its own testbench in ``dv/unit``, with expected values from a
model inside the testbench, and so do the shared FIFO, the arithmetic cores
and the RAM wrappers. ``make test`` runs each bench as ``unit-<name>``.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Bench
     - What it checks
   * - ``abort``
     - emp_abort against a model of each queue that stays busy for a while
       after its stop.
   * - ``cache``
     - emp_cache, with the bench in place of emp_rob, emp_rdq, emp_sched and
       memory. Its cases are listed below.
   * - ``deq``
     - emp_deq against a binary32 model of every element.
   * - ``dfetch``
     - emp_dfetch with its rings in a memory model, a reference validator and
       checks that jobs start in ring order.
   * - ``fifo``
     - emp_fifo against a queue model, with random pressure on both sides and
       a reset in mid-traffic, and emp_rst_sync with the PREADY copy of its
       last stage on the same clock.
   * - ``fpcores``
     - emp_fp32_add, emp_fp32_mul, emp_i8f32_mul, emp_fp32_recip,
       emp_fp32_sqrt and emp_fp32_rcp against double-precision references.
   * - ``idx``
     - emp_idx with array reads answered by a reordering memory model and
       its row streams checked against a model of the specification. In the
       abort phases the pops are picked a cycle ahead, as emp_sched grants
       them, so a pop can fall in the cycle the stop rises, and one abort
       hits a queue whose row buffer is full of rows, which must be cut at
       its second row.
   * - ``rammap``
     - The RAM wrappers built from the macro models of ``syn/models`` against
       a reference array, at every size the design uses and at the edges of
       the tiling rules.
   * - ``rdq``
     - emp_rdq against an AXI slave model that reorders between IDs.
   * - ``red``, ``red_domains``
     - emp_red against a bag-level model of the pooling numerics, the second
       with random traffic spread over all eight domains.
   * - ``regs``
     - emp_regs against a register model written from the interface
       specification.
   * - ``rob``
     - emp_rob against a per-domain model of the row stream, gathers and
       update jobs mixed, with random bag room per domain and row room per
       queue.
   * - ``sched``
     - emp_sched between models of the index heads, the read queue and the
       reorder buffer, with tags and lines returned after random latencies
       and update table entries freed on both ports.
   * - ``upd``
     - emp_upd against a C model of the update numerics, over random GRAD,
       UPD, FAULT and END streams of several domains, with back-pressure, a
       rate phase of back-to-back FP32 rows and resets with rows inside.
   * - ``wr``
     - emp_wr with an AXI write slave and a reference memory image.

The scheduler and the reduction unit, the two hardest units, get the most
thorough ones: the scheduler bench measures the 3:1 split, 4-line against
33-line rows, a domain with the smallest legal maximum against a saturating
neighbour and a domain at its tag maximum, and keeps a scoreboard of every tag
and line; the reduction bench computes every bag bit-exactly in the stated
order and covers -0 rows, a bag of one after a bag of 32, one-chunk rows back
to back with no stall, three domains interleaved row by row and 2,000 mean
bags of one to three rows, for which it prints the bag rate. Its random
traffic uses two domains, and ``red_domains`` runs the same bench with random
traffic over all eight. Mean items carry ``RN(1/len)`` in their meta, computed
in the bench by long division.

The writer bench holds every write response of one queue for 2,000 cycles
while a queue of another domain writes short bags. The fast queue must finish
all its jobs before the slow queue's first response. The slow domain's room
bit must stay low for at least 1,000 cycles, while no other domain's bit and
no ``red_out`` transfer may wait more than 100 cycles. A second phase releases
a bag start every cycle into one domain, so the room bit falls with two pulses
still in flight, and the checker asserts that no queue's load passes 16 and
that no burst or record waits for a free entry. The phase is repeated with
emp_rob's own timing, where the pulse follows the pick by a cycle and can
arrive after the bit has fallen. An earlier phase cuts every job of one
queue by a FAULT or an abort after its faulting bag was released.
After every phase the bench checks that each room bit is set and each queue's
load has come back to zero. At the AXI ports it checks that a completion
record is issued only after every data burst of its job has had its B
response. The checker counts the bursts that each bag closes against the
bound of the design document, worked out from the job's dimension and output
format.

The same bench drives update rows on ``upd_out`` and plays emp_rob on
``rob_urow``, picking a row when its queue's ``wr_q_uroom`` bit is set and
pulsing it in the next cycle, and sometimes picking one queue in consecutive
cycles. Row elements are drawn from a list of rounding edges (FP16 and BF16
ties both ways, 65504, 65520 and the largest FP32 value, the FP16 subnormal
boundaries, FP32 subnormals, infinities, NaNs with any payload and both
zeros) and from random values around the FP16 range. The expected FP16 value
is found by scaling in real arithmetic, a route that agrees with NumPy's
conversion on 600,000 values, and BF16 by adding and truncating. Phases cover
every word offset in a line with and without the state word, rows across 4 KB
pages up to 33 beats, write errors with and without a fault (the case of
review finding UR-4 among them), a failed second burst of a split row, a
failed record, gather and update jobs in one queue, and random traffic with a
reset in mid-traffic. In the rate phase FP32 rows of dimension 128 must keep W
busy in 95% of the cycles from the first row beat to the last. In the slow
phase (review finding UR-1) one queue's responses take 2,000 cycles. Its room
bit must stay low for at least 1,000 cycles, and the other queue's gathers and
rows must all complete before that queue's first response, with no
``upd_out`` or ``red_out`` transfer waiting more than 100 cycles. The checker
compares the strobes of every row beat with the row's bytes and state word,
tracks each update table entry from the row's first group to its single free,
and asserts that no row burst waits for a table entry and that no queue's row
load passes 56. The bench checks that each entry is freed only after the
response of the row's last burst, and that every entry, room bit and load is
back to its idle value after every phase.

The cache bench (``dv/unit/cache``) stands in for emp_rob, emp_rdq and
memory. It keeps a version per memory line and checks every delivered line
against the versions that were current between its lookup and its delivery,
so stale data is caught wherever it comes from. It also checks that every
lookup is answered exactly once, that each cache write returns its tag in the
next cycle, and that nothing is served from the cache while the slot's
invalidation is pending. ``make test`` runs the following cases in turn, and
each can be run alone with ``+TEST=``.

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
   * - ``extent_outside``
     - Two tables that end on the line below a swept extent and start on the
       line after it. The sweep clears its own lines and both neighbours
       stay cached.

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
   * - ``c_abort_desc_grant``
     - An ABORT pulse in the cycle in which its queue holds the descriptor
       fetch grant.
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

Lint and elaboration
--------------------

``make lint`` runs Verilator ``-Wall`` and slang on the shipped file list
(``rtl/emp_top.f``) with emp_top as the top. Every Verilator waiver sits in
``rtl/lint_waivers.vlt`` with its reason. It then checks every file of
``rtl/units``, ``rtl/common``, ``rtl/top`` and ``rtl/include`` with
``verible-verilog-format --verify`` under ``rtl/verible.flags`` and fails on
any file that Verible would reformat, and also when Verible is not installed.
``make elab`` reads the whole design into Yosys (``syn/elab.ys``) and fails on
a latch, a combinational loop, or an undriven or multiply driven net.

Yosys runs on one thread there (``YOSYS_MAX_THREADS=1``). Yosys 0.69 splits
``opt_clean`` of a large module over worker threads, and on the flattened
emp_top the result was not repeatable. Of 69 threaded runs of ``opt_clean`` on
one tree, 66 removed 4,620 cells and 83,713 wires, two removed more (4,636 and
4,679 cells) and one ended in a segmentation fault. In that crash something in
the threaded part wrote to the log. The logger asserts that no threads are
active and reports the failed assertion through itself, so it recursed until
the stack overflowed, and the log stops at the ``OPT_CLEAN`` header with no
message. The 42 single-threaded runs on the same tree all removed the same
4,620 cells, and ``make elab`` still takes about a minute. ``opt_clean``
cannot simply be dropped, because the ``$buf`` cells that read_slang leaves on
module-level ``integer`` loop variables then show up as 160 multiply driven
bits.

To show that the script still fails, each of four faults was planted in a copy
of the RTL and the script was run on it with one thread: a latch in emp_rdq, a
loop through two instances of a buffer in emp_top, emp_rdq's ``axi_arlock``
left undriven, and a second driver on ``axi_arvalid`` in emp_top. Every run
failed on its fault (a latch found, a logic loop, a wire used with no driver,
and conflicting drivers).

X-start check
-------------

``make xcheck`` runs emp_top under Icarus Verilog with the RAM macro models of
``syn/models`` (``EMP_ASAP7_MACROS`` defined). Icarus starts every register
and every RAM word at X, and neither the RTL nor the models give an initial
value, so whatever the reset misses stays X. The testbench
(``dv/xcheck/tb_xcheck.v``) is plain Verilog with its own APB master and AXI
memory. At build time Yosys lists every flop with an asynchronous reset (the
``$adff`` and ``$aldff`` cells of the flattened design, 2,148 of them in the
last ``make xcheck``), and each becomes a hierarchical check in the
testbench.

Before the simulation, the registers without reset are compared with the list
of those meant to have none, ``dv/xcheck/unreset.txt``. Yosys reads the RTL
unflattened, and every ``$dff`` cell under ``rtl/`` (a flop with no reset) and
every array that stays a memory gives its module and register name. Array and
generate indices are left out and parameter sets of one module are merged, so
a change of width or count leaves the list as it is. The list holds 456
registers and 7 arrays in 33 modules, in the groups of the design document,
section "Reset", each with its reason in a few words. One more group holds the
loop variable ``step`` of emp_red, which Yosys keeps as a flop because its
always block carries a keep attribute, although it holds no state.
``make xcheck`` fails when:

* a register or array without reset is not on the list, for example
  ``idx_first`` of emp_sched_ctl with its reset dropped (mutant M119)
* a listed one has gained a reset or is gone
* a line of the list is malformed or a register is listed twice
* Yosys finds a flop type other than ``$dff``, ``$adff`` and ``$aldff``, finds
  no register without reset at all, or gives a name that is not a plain
  module and register name.

The testbench holds ``rst_n`` low for eight cycles with the clock running. The
first APB access, a read of ID, is started while ``rst_n`` is low and has to
wait until the synchronizer lets the units out, two edges after ``rst_n``
rises. Then it plays the APB accesses and the memory image that
``dv/xcheck/xcheck_job.c`` writes from the reference model. The job uses
domain 0, a BF16 slot of 64 rows at dimension 32 and queue 0, and sums five
bags of 3, 0, 1, 5 and 4 rows to FP32. Memory answers reads in order and
stalls AR, R, AW and B at random. The checks are:

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Check
     - When
   * - Every reset flop is known
     - Every clock edge, in reset and to the end of the run
   * - ``apb_pready``, ``axi_rready``, ``axi_bready`` and the three AXI
       valids are low
     - Every edge while ``rst_n`` or the synchronized reset is low
   * - The control outputs (``apb_pready``, the AXI valids and readies,
       ``irq``) and the fixed AXI fields are known
     - Every edge
   * - ``apb_prdata`` and the AR, AW and W payloads are known
     - Eight cycles after ``rst_n`` rises
   * - Read data and PSLVERR equal the model, including a slot write that
       is refused because the slot is frozen
     - Every APB access
   * - AR and AW payloads are known, and W data under its strobes
     - While the valid is high
   * - HEAD, CPL_COUNT, IRQ_STATUS, STATUS, LOG_STATUS and IRQ_PENDING equal
       the model
     - After the completion interrupt
   * - The whole 64 KB image equals the model's (output rows, completion
       record and every byte the job must not touch)
     - End of the run

The testbench gives up after 2,000 cycles or 100 errors, because a run full of
X is slow. A passing run takes about a minute, most of it in Yosys. It also
works with Icarus 12, the Debian package that ``.ci/run`` installs when
``iverilog`` is missing.

In the current ``make xcheck`` run every reset flop and control output is
known from the first edge, the three readies stay low for all ten cycles of
reset, the first APB access completes on the first cycle after the
synchronized reset ends, and the job matches the model. The AR payload
register is reset, and the AW and W payloads are forced to zero while their
valid is low, because the queues behind them hold no reset.

The check does not cover these:

* A register on the list that is read before it is written. Its X is seen
  only when it reaches a reset flop or a port during the run. The list is
  compared by name, so bits of a listed register that lose their reset, in any
  instance or array word, also pass. For example, with the reset of
  ``idx_first`` in emp_sched_ctl dropped the simulation passes, because the
  first grant sets it before the two request sources ever compete, and only
  the list catches it. With the reset of ``ar_skid_valid`` in emp_rdq dropped,
  ``axi_arvalid`` is X on the third edge after reset and the simulation fails
  as well.
* X hidden by Icarus itself. An ``if`` on X takes the else branch and a
  ``case`` on X matches nothing, so an X in a condition can vanish where a
  gate would pass it on.
* More than one job on one queue. There are no read errors, aborts, other
  formats or resets in mid-traffic, which the Verilator tests cover from
  random initial state.
* The synthesized netlist, which ``make xcheck-gl`` runs (next section).

Gate-level X-start check
------------------------

``make xcheck-gl`` runs the same testbench and job on the synthesized emp_top.
It links the netlist exactly as ``make sta-top`` does, from the eleven unit
netlists of ``make synth`` (emp_idx and emp_deq hierarchical, their kept
modules prefixed by ``syn/sta_prefix.py``) and the top's glue synthesized with
the units as black boxes, and adds the RAM macro models of ``syn/models``.
Icarus starts every cell output and every RAM word at X and nothing gives an
initial value. The target is outside CI because it needs the unit netlists,
about 70 minutes of synthesis at ``make -j2``. Once they exist the target
takes about six minutes.

The standard cells are the kit's own Verilog models (the RVT files of the
ASAP7 platform's ``verilog/stdcell``), but inlined by ``syn/gls_inline.py``
rather than instantiated. Icarus keeps several kilobytes for every module
instance, so the 1.55 million instances would need about 20 GB to compile.
Each combinational cell becomes one UDP whose table is the kit model's gates
evaluated on every input combination of 0, 1 and X, so X passes through it as
through the kit's model. Each flop keeps the kit's own flop UDPs, with the
timing checks left out (a ``delayed_`` pin is the pin itself and the notifier
stays X). We did not use the cells that Yosys builds from the Liberty
functions, as ``make gls`` does, because they turn every flop into an
``always`` block and every cell into several gates, and Icarus did not finish
compiling even emp_regs (82,000 cells) that way in ten minutes. Before the
main build, a generated testbench compares every cell type of the netlist with
the kit's model on random 0, 1 and X inputs and stops the run on any
difference.

Note that the run has no delays, so the order of events within a time step
decides what a flop samples. The inliner therefore puts exactly three buffers
between the clock and every flop, so that no flop output changes before every
flop, RAM model and testbench process has seen the clock edge. It also splits
every other net with more than 64 loads into a buffer tree, because the
compile time of Icarus grows with the square of a net's fanout, and the
synthesized clock and reset nets each reach all 174,097 flops.

The checks are those of ``make xcheck`` without the per-flop check, because a
netlist has no register names to list. At gate level a condition is one more
gate input, and an X on it passes on unless the other inputs decide the
output, so the X that Icarus hides in an RTL ``if`` shows here. To trace an X
back to its register, ``build/xcheck-gl/flops.txt`` names the output net of
every flop by its instance name, which carries the RTL register name.

The last run, on the netlists of RTL cc8177b that the whole-block timing run
used, passes. It has 1,552,535 cells of 69 types with 174,097 flops. Every
control output is known from the first edge, the readies stay low through the
ten cycles of reset, the completion interrupt comes at cycle 229 as in the RTL
run, and the memory image equals the model's. The Icarus compile took 2 min
36 s at a peak of about 5 GB and the run 2 min 54 s at 1.4 GB, on a machine
shared with other jobs. Both are capped at 8 GB of address space
(``XCHECK_MEMORY``), so that a run beside a layout fails instead of taking its
memory.

We checked the target against two netlist edits of our own. With the reset of
the ``axi_arvalid`` flop in emp_rdq tied off, ``axi_arvalid`` is X from the
first edge and the run fails. With the reset of ``idx_first`` in
emp_sched_ctl tied off, the run passes, as the RTL run does, because the first
grant sets that flop before the two request sources compete.

Coverage, proofs and mutants
----------------------------

``make coverage`` measures Verilator's line and branch points of
``rtl/units`` and ``rtl/common`` over every unit and top-level test, with two
exclusions, each with its reason in ``dv/coverage/exclusions.txt``. The target
is 90% of each.

``make formal`` runs the SymbiYosys proofs described in the design document,
section "Formal proofs", one task per job slot (``JOBS``). The same properties
run as assertions in every simulation. The invariants that the inductions of
emp_rdq, emp_sched_acct, emp_cache and emp_idx_out add on the units' internal
state run there too, at full size. The emp_rdq proof assumes that an R beat
comes only on an ID with a read accepted on AR and not yet finished, and
simulation checks that rule as well.
Those of emp_rob walk every list line by line and run in the proof only.

``make mutants`` applies each one-line fault of ``dv/mutants/table.tsv`` to a
copy of the tree and runs the test named in its row. Every RTL file with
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
test for that reason, so that a row builds only its own unit. The one
exception is M119, which runs ``make xcheck``. Its kill must come from a check
of that target (a line starting ``xcheck: FAILED``), and any other failure of
the target counts as a row that does not build.

Every row was run on one revision of the RTL in five batches of ``bash
dv/mutants/run.sh`` (the row runs of ``make mutants``), at three jobs on a
shared machine. All rows are killed apart from six, and ``bash
dv/mutants/prove.sh`` proves all six equivalent (M27, M50, M52, M59, M74,
M79), so no row is waived. The proof of M74 was added after those batches and
is described below. M50 and M52 are proved at one macro size with pad bits
only (130 bits by 32 words under ``EMP_ASAP7_MACROS``). The one macro shape of
emp_ram_1rw in the design (512 bits by 256 words) fills its two macros
exactly, so M50 changes nothing there. The emp_ram_1r1w shapes with pad bits,
such as the finish buffer's 256 bits by 32 words, have no proof of M52.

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
about 18 minutes for the rows, plus about eight minutes for the proofs, which
run one after another. Five of the six take about three minutes together, and
M74 takes the rest.

Equivalence proof of M74
~~~~~~~~~~~~~~~~~~~~~~~~

M74 sets the reset value of ``through_valid`` in emp_red_lanes to 1. The flop
only selects the write-through word for a chunk at the adder input, but
emp_red_lanes takes ``add_valid`` as a free input, so within the lanes alone
the mutant can change a bank write. The proof therefore takes the whole
emp_red. A miter of two full copies, each with its 32 lane adders, was too
large here. We stopped a k-induction on it with yices after 8 minutes at
step 4 of the base case, and ``equiv_induct`` on the same pair at 22 million
clauses and 6.6 GB.

Instead, ``proof.sby`` joins the two copies. ``equiv_make`` matches every
named net of the original and the mutant, and ``opt_merge`` merges every cell
that reads the same nets in both. One ``$equiv`` cell is left, on
``through_valid``, and ``equiv_to_x.v`` maps it to X in any cycle the two flops
differ. ``xprop`` then carries X as a second rail, and k-induction at depth 8
(smtbmc with bitwuzla) shows that no output bit of emp_red and no RAM port
value the RAM acts on is ever X, with reset in the first cycle and free
afterwards. A known value in the joined design is the same for every choice
of the X values, the original's and the mutant's among them, so the two units
never differ at their outputs.

Two models keep the problem small.

- ``ram_model.v`` asserts that ``re`` and ``we`` are known, the read address
  with ``re`` and the write address and data with ``we``. Its array then
  becomes read data that is free but shared by both copies.
- ``adder_model.v`` keeps the valid chain of emp_fp32_add and gives a sum that
  is a free value, shared by both copies, or X when any operand bit was X four
  cycles earlier. That is sound only because the real sum depends on nothing
  but the operands four cycles before. ``proof.ys`` proves this with Yosys
  ``sat`` from an all-X state and with reset and valid X throughout: with
  known operands in one cycle only, the sum is known four cycles later.

Before the join, both copies get the same values for X constants and
out-of-range part-selects (``opt_expr -mux_undef``, ``setundef -zero``, and
``$shiftx`` read as ``$shift``), and ``keep`` is dropped so that the copied
bank and buffer port flops merge. As a check of the method, we ran the same
flow on two copies with real faults. Where ``through_valid`` is set on every
cycle after reset, the base case fails at step 7. Where the write-through
path forwards the adder output instead, the base case passes, because no chunk
is forwarded within 8 cycles of reset, but the induction fails, so neither is
proved.

The proof took 265 and 274 seconds in two runs beside other jobs, well over
the 120-second limit that ``prove.sh`` gives each proof, so its folder raises
that limit to 900 seconds (file ``limit``). The M50 and M52 proofs came within
a few seconds of 120 under load, so theirs is 600 seconds.

Formal proofs
~~~~~~~~~~~~~

emp_rob, emp_cache and emp_sched_acct are proved at a reduced size as well,
in the same way as emp_rdq. The job reads the unit's RTL unchanged and puts a
smaller copy of the shared include file from ``dv/formal/small`` in its place.
Each copy holds only the names that its unit and property module use.

.. list-table::
   :header-rows: 1
   :widths: 16 18 66

   * - Unit
     - Include file
     - Reduced size
   * - emp_rob
     - ``rob_defs.vh``
     - Two domains, two queues of one job slot each, four reorder lines,
       four tags, rows of up to three lines, one-bit data, and a row meta of
       only the fields emp_rob reads.
   * - emp_cache
     - ``cache_defs.vh``
     - Two domains with two slots each, 8 reorder lines, 16 line addresses
       over four sets of four ways, two MSHRs of two waiters, one-bit data.
   * - emp_sched_acct
     - ``sched_defs.vh``
     - Two domains and a total of 8 on four-bit counters. The unit takes its
       sizes as parameters from the job, and the file only gives the property
       module its names.

emp_idx_out needs no reduced copy. Its k-induction at full size, sixteen
queues with the 32 x 20 address multiply, takes about a minute, so the row
buffers are proved as built.

The cache keeps its four ways, because the LRU order is written for four. A
full waiter list at this size is the allocating lookup and one merged lookup.

The emp_cache proof assumes these rules of its neighbours. A lookup holds
until it is taken, and a reorder line has at most one lookup open. The way
masks stay fixed, because WAY_MASK is refused while the domain is active. A
fill beat comes only for an MSHR whose fill read emp_rob has taken, once and
one cycle or more after the read, with any response. The read and write ports
of emp_rob may refuse in any cycle, and the invalidation offers of emp_regs
(slot, first and last line, and the pending bits) are free.

Under these rules the sweep takes an offer only while idle and answers each
taken offer with exactly one done pulse, so emp_regs sees one sweep at a time.
A lookup taken is answered at most once, and only while it is open. The answer is one read on ``cache_rd_*`` (its own fill, an uncached
read or a re-issue after a failed fill) or one write that emp_rob takes on
``cache_wr_*`` (a hit, a replay or an error). It carries the lookup's own
reorder line and row, and a read also carries its domain and line address.
Once the cache holds no lookup (stage 1 and its buffer empty, no read queued,
no write reserved or offered, no MSHR busy), no lookup is open, so none is
lost. A fill read leaves at most once until its beat returns. An install
writes exactly one way, allowed by the WAY_MASK of the domain that allocated
the MSHR, with the line of an allocated MSHR whose fill has arrived without an
error. An MSHR that holds a line of a slot's extent when the walk of that slot
begins is never installed. Every write taken returns one tag in the next
cycle, for the domain of the lookup it answers.

These properties are proved unbounded, by k-induction over two steps with
invariants on the internal state added as assertions. Every MSHR of the RTL
matches its shadow (held, filled, failed, line and owner). A held MSHR is in
exactly one place on its way from allocation to free: its fill read in the
read queue, the read taken and its beat awaited, the fill queue, or the
engine, whose registers hold the MSHR's error, line and way mask. A swept MSHR
that is not yet marked has its mark on the way from the walk, which holds
installs until every mark is seen. The LRU bits of each set order its four
ways without a cycle. Every open lookup is in exactly one place with its own
line, row, domain and line address: the hold buffer, stage 1, stage 2, an
output queue entry or the output register, the read queue, the part of a
waiter list that the engine has not yet walked, or the engine. Each output
queue holds at most four entries and its reservation count equals its entries
plus a hit in stage 2. The lookup pipeline's flop copy of the valid bits of
the stage 1 set equals those bits while stage 1 holds a lookup, and its copy
of the valid bits and LRU order of the install set equals them while the
engine holds a head. Without these two the induction fails. In simulation
``emp_cache_copy_chk`` checks the two copies, and the other invariants
(``emp_cache_answer_chk``)
make the ``unit-cache`` run of ``make test`` take about twice as long, 30 s in
place of 14 s. The 14 s comes from one run by hand without the checker, which
no make target repeats.

The emp_rob proof at four lines checks the properties of the full-size job
and is unbounded, by k-induction over two steps. Its invariants are in a
second property module, ``emp_rob_lemmas_fv``, which only the reduced-size
tasks read, because it walks every list line by line. Every reorder line is
in exactly one place: the free list (the lines not yet handed out, the free
RAM and its read-ahead head), the item being allocated, a row of a domain's
list, the picked row, or the part of a queued row that the release walk has
not yet freed. The lines the shadow holds are exactly those outside the free
list. The item being allocated has taken fewer lines than it needs, linked
from its first line to the last one taken. Each domain's list runs from its
head to its tail. In the cycle after a pick the head register still names the
picked row, so the list then starts at the row link that the pick read. The
rows of a list carry consecutive grant numbers from the next one to be
released, and the lists and the item being allocated account for every grant
not yet released. The pointers and count of the row queue agree, and the
queue has room for the picked row. The head fields of each domain, and the
same fields beside every row link of its list, match the meta of the row they
name, and a UPD's meta carries ``RM_UPD``. The update table entries held are
exactly those of the UPDs being allocated, in a list or picked, together with
the entry of a free pulse in flight, each once.

The emp_sched_acct proof at the reduced size is unbounded. It adds these
invariants as assertions. In the cycle after reset every count, reservation
left and room is zero, the free count is the total and the pool is zero. From
the next cycle on, each domain's room is its maximum minus its count and its
reservation left is the part of its reservation not in use. The counts and
the free count add up to the total, the pool is the free count minus all
reservations left, and the pool is never negative while the quotas are
static.

.. list-table::
   :header-rows: 1
   :widths: 24 30 18 12 8 8

   * - Task
     - Properties
     - Method
     - Depth
     - CPU
     - Result
   * - ``cache_prove``
     - Answers, installs and tag returns, with the invariants
     - k-induction, smtbmc bitwuzla
     - Unbounded
     - 30 s
     - Pass
   * - ``cache_cover``
     - Full waiter list freed after one fill (step 9), the same after an
       error (step 9), a swept MSHR freed (step 10)
     - Cover, smtbmc yices
     - 12 cycles
     - 8 s
     - Pass
   * - ``rob_small``
     - Held plus free is four, one owner per line, release order per domain,
       one announce or free per update entry, row room at the pick, with the
       invariants
     - k-induction, smtbmc bitwuzla
     - Unbounded
     - 24 s
     - Pass
   * - ``rob_small_cover``
     - A line taken again after it was freed (step 9), the third item of a
       domain released (step 9), an update row announced (step 7), an entry
       freed (step 8)
     - Cover, smtbmc yices
     - 12 cycles
     - 10 s
     - Pass
   * - ``sched_acct_small_tags``, ``sched_acct_small_lines``
     - Maximum, total, no underflow, exact counts, with the invariants
     - k-induction, smtbmc yices
     - Unbounded
     - 4 s each
     - Pass

The table lists the tasks at the reduced sizes. The CPU column gives the
seconds of each task in one run of ``make formal JOBS=2`` on fb2ff97, which
passed all 18 tasks in 710 CPU seconds and took 6 minutes of wall time on a
busy shared machine, except the two emp_rob rows, which come from runs of
those two tasks alone with the update job properties.

Within its 12 cycles ``rob_small_cover`` frees a line and takes it again,
which ``rob_full`` never reaches, because the 512 lines are first handed out
in order. The figures in the rest of this paragraph and in the emp_sched_acct
note below come from runs by hand with the include file, engine, depth or mode
of a task changed, which no make target repeats. Without the invariants abc
pdr proved none of the four assertions at four lines in 13 minutes, and
k-induction failed on ``a_release_order``. The walks of the invariants grow
with the lines and rows. At eight lines the induction step had not finished
after 15 minutes on bitwuzla nor after 10 minutes on yices, so ``rob_full``
stays bounded at 10 cycles.

For emp_cache, ``cache_cover`` shows what the assumptions allow from reset.
An MSHR with a full waiter list is served by one fill and freed, with and
without an error, and a swept MSHR is freed, by step 10.

At full size the induction step of emp_sched_acct with the same invariants
had not finished after seven minutes for the tag counters, so
``sched_acct_tags`` and ``sched_acct_lines`` stay bounded.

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

M119 was not drawn. It was written for the list of registers without reset of
``make xcheck`` and drops the reset of ``idx_first`` in emp_sched_ctl, which
the simulation alone does not catch (see "X-start check").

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
- M22 re-pointed from emp_deq.v:447 to emp_deq.v:462, M24 from emp_deq.v:273 to emp_deq.v:288 and M69 from emp_rob_alloc.v:332 to emp_rob_alloc.v:338, the lines moved when the row shape and allocation registers got a reset.
- M23 re-pointed from emp_deq.v:187 to emp_deq.v:171. The capture condition it breaks became the ``row_start`` wire, which both row register blocks use, and the row's old and new text follow it with the same fault.

Later moves are kept in ``dv/mutants/repointed.tsv``, each with the line and
text the row had before and the reason.

Rows removed, with the proofs and the waivers that went with them:

.. list-table::
   :header-rows: 1
   :widths: 8 92

   * - Id
     - Reason
   * - M60
     - emp_cache no longer takes the slot table, and the line that masked
       the invalidation pulses with it is gone.
   * - M65
     - The sweep takes its extent from the offer of emp_regs, so the line
       that cleared the picked stride is gone.
   * - M104
     - The push condition of emp_idx_split also pushes the offsets[0] record
       of an update job, and the drawn line no longer occurs.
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

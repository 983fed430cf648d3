Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. A second reading of the plan later found six more
cases. The row cache, the output room per domain and the control-read room
were reviewed the same way before their RTL, from the requirements and the
changed specification, and that reading found eleven more (DR-17 to DR-27).
The timing changes for 400 MHz (the AR register and skid entry of emp_rdq,
the line skid entry of emp_deq, the registered row pop of emp_idx_out, the
line address RAM of emp_idx_fill and PREADY's copy of the reset synchronizer)
were reviewed the same way, from the specification without the RTL. That
reading found DR-28 to DR-31 and DR-53. The other rows from DR-32 on record
cases that were worked through and hold, apart from DR-49, whose case was
later run on the RTL, failed and is fixed as its row says.
Every finding below came with a concrete failing case, and each row says how
the design answers it and which test or run covers it. Tests are named as
``make run-NAME`` runs them.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - A job of one queue faults while its domain's context holds another
       job's bag. Resetting the context loses the other bag's rows.
     - high
     - A context is never reset. A FAULT abandons only the faulting job's bag,
       and the next bag's first rows overwrite the partials without reading
       them.
     - ``unit-red`` (FAULT in mid-bag, then the next bag)
   * - DR-2
     - A bag of four -0 rows gives -0 when first rows are written raw, and a
       bag of one after a bag of 32 sees stale partials.
     - high
     - First rows of each partial go through the adder with +0 in the sum
       modes. Four written bits per context, cleared at the bag's first row.
       The finisher uses +0 for unwritten partials, and max ignores them.
     - ``unit-red``, ``top-negzero``, ``top-empty_one``
   * - DR-3
     - With small reservations, a domain with 33-line rows never fits while
       its neighbour with 4-line rows takes every freed batch.
     - high
     - The domain holding the DWRR turn keeps it while the pool is short and
       claims freed lines and tags until its request fits. Others draw only on
       their own reservations. Maximums are at least 33.
     - ``unit-sched`` (4-line against 33-line rows, 3:1 weights);
       ``top-fairness``, ``top-fairness_mixed``
   * - DR-4
     - A two-stage selection on stale counts grants 8 lines against a pool of
       4.
     - high
     - Pool and headroom are registered counters updated in the selection
       cycle, so the next selection sees them.
     - ``unit-sched`` (over-grant scoreboard), formal tasks
       ``sched_acct_small_tags`` and ``sched_acct_small_lines`` (no count
       passes its maximum and the pool never goes negative, unbounded at the
       reduced size)
   * - DR-5
     - Merged cache misses: an error on another domain's fill, an abort of
       the allocating job, a merge into a fill marked by invalidation.
     - high
     - The fill and its tag belong to the MSHR. Merged waiters keep their
       tags and re-issue uncached on an error that is not theirs. A marked
       MSHR accepts no merges.
     - ``unit-cache`` (``err_owner``, ``abort_alloc``, ``marked_mshr``),
       ``top-cache_slverr_merge``, ``top-cache_abort_merge``,
       ``top-cache_rewrite``. ``make model`` shows each failing case with its
       rule switched off. Formal task ``cache_prove`` (a fill with an error or
       of a swept MSHR is never installed, and every lookup is answered at
       most once, unbounded at the reduced size).
   * - DR-6
     - Software moves a window while a queue runs a job in it, so later
       reads and writes leave the domain.
     - high
     - Slots, windows, quotas, ring bases and sizes and a queue's domain are
       frozen while the queue or domain is active. Writes are refused with
       PSLVERR.
     - ``unit-regs`` (freeze rules)
   * - DR-7
     - R data, cache hits and fill replays all need the one ROB write port in
       the same cycle.
     - medium
     - R has fixed priority. Hits and replays queue behind it and back-pressure
       the lookup pipeline.
     - ``unit-cache`` (``wr_stall``, ``rr_domain``, ``tag_free``)
   * - DR-8
     - Installs and the invalidation sweep take the one-port tag RAMs and stall
       lookups.
     - medium
     - Tags in one-read, one-write RAMs with valid bits in flops. The sweep
       uses idle lookup cycles and takes one cycle in four under full load, so
       a walk ends within 1,024 cycles.
     - ``unit-cache`` (``sweep_load``, ``hit_fill``, ``sweep_rerequest``)
   * - DR-9
     - With two job slots per queue, a queue of short jobs keeps the bus only
       20% busy.
     - medium
     - Four job slots per queue. The utilization measurement uses jobs of 64
       bags.
     - ``unit-dfetch`` (four slots), ``top-util``
   * - DR-10
     - Bags of one BF16 row at dimension 128 are limited by the finisher.
     - low
     - Kept at eight elements per cycle. The limit is stated in the interface
       specification, section "Performance".
     - Documented limit, no test.
   * - DR-11
     - An abort ends one job while the queue has four started, and a
       descriptor read in flight lands after the queue restarts.
     - high
     - Every job of the queue that has not issued all its reads ends with an
       ABORTED completion, prefetched descriptors are dropped after their reads
       land, and ABORT_DONE waits until the queue has nothing in flight.
     - ``top-abort`` (four jobs started and a fifth prefetched),
       ``top-abort_one``, ``top-abort_idle``, ``top-abort_grant`` (ABORT
       swept from 2 cycles before to 40 after the doorbell, cover point
       ``c_abort_desc_grant``), ``unit-dfetch``, ``unit-idx``, ``unit-abort``
   * - DR-12
     - An INT8 row's scale and bias fall in two lines (stride 76, dimension 64,
       index 5), so the first elements are dequantized with half the pair.
     - high
     - The reorder buffer sends the one or two lines holding scale and bias
       ahead of the row.
     - ``unit-rob`` (directed case), ``unit-deq``
   * - DR-13
     - Aborting a job removes its cache waiter, and the ROB line reserved for
       it never arrives, hanging the domain.
     - high
     - Aborts ride the row stream as markers, so a row issued before the abort
       is still delivered and then dropped at the head. The cache never removes
       a waiter.
     - ``make model`` (with waiters removed on abort the message model loses
       a waiter), ``unit-cache`` (``abort_waiter``, ``abort_alloc``),
       ``top-cache_abort_merge``, formal task ``cache_prove`` (no lookup is
       left open once the cache holds none)
   * - DR-14
     - A fault cancels a job at once, so which earlier bags are written, and
       which of two faults is reported, depend on memory latency.
     - high
     - Faults travel through the reorder buffer in position order. The first
       one released is taken, earlier bags are written and later items of the
       job are dropped.
     - ``top-fault_order`` (both orders under five latency settings),
       ``top-rowerr``, ``unit-rob``, ``unit-idx``, formal tasks ``rob_full``
       and ``rob_small`` (the items of a domain leave in grant order, 10
       cycles at full size and unbounded at the reduced size)
   * - DR-15
     - A malformed descriptor completes while the job before it still runs,
       and a count of one no longer means that slot 0 is done.
     - high
     - A malformed descriptor is a job like any other. Completion records of a
       queue are issued in ring order and share the queue's AWID.
     - ``top-cpl_order``, ``top-malformed``, ``unit-wr`` (later job finishes
       first)
   * - DR-16
     - A selection margin of one largest request makes a domain with the
       smallest legal maximum (33 lines) look full whenever its neighbour has
       a request in the second stage, so it starves.
     - high
     - The margin is removed. Selection compares against the registered
       counters, which already include the previous selection.
     - ``unit-sched`` (maximum 33 against a saturating neighbour, and a
       domain at its tag maximum holding control reads)
   * - DR-17
     - MSHR m has waiters of domains 0 and 1 and its fill has arrived. While
       the replays wait behind R, a lookup of domain 2 merges in the cycle m
       is freed, and its line is never written.
     - high
     - An MSHR takes no waiter once its fill has arrived. A lookup that
       matches it goes uncached until the installed line is visible.
     - ``unit-cache`` (``merge_install``, lookups taken around the fill's
       cycle), bound checker of emp_cache (``a_merge_open``), formal task
       ``cache_prove`` (no lookup open once the cache holds none)
   * - DR-18
     - FP32 output at dimension 512, 16 bytes into a beat: a bag is 33 beats
       and up to four bursts, so the room rule needs more bursts than a queue
       with eight may have, and the job hangs.
     - high
     - Each queue may have 16 bursts waiting for responses. A bag closes
       bursts only for the beats it completes, so it needs at most three.
     - ``unit-wr`` (pages, with this FP32 bag starting 16 bytes into the last
       beat of a 4 KB page, and the lag phases; the checker holds every bag
       to its burst bound and every queue's load to 16)
   * - DR-19
     - A bag released to the writer is cut by a later SLVERR, so its bursts
       stay counted and after two such jobs the domain never gets room again.
     - medium
     - A cut bag gives its bursts back when the job's FAULT or END reaches
       emp_wr.
     - ``unit-wr`` (cut bags, with every load back to zero after each phase)
   * - DR-20
     - Three malformed descriptors and a slow queue: the completion records
       take burst places that the room rule gave to bags, and the shared
       writer waits on B responses.
     - medium
     - Completion records have a place of their own per job slot, outside
       the bag budget.
     - ``unit-wr`` (faults, with jobs that write no vector; the checker
       asserts that no record waits for a free entry)
   * - DR-21
     - Two domains share a cacheable table and the aggressor has 2,000-cycle
       responses. The victim merges into the aggressor's fill and waits on the
       aggressor's read ID.
     - medium
     - No change. The requirements ask for merges across domains. Domains
       that share cached table memory share its fill latency, which the
       interface specification states.
     - Listed in the known issues.
   * - DR-22
     - R beats write one reorder bank in successive cycles while one domain's
       cache write waits for that bank, so the cache writes of every other
       domain wait behind it.
     - medium
     - No change. The cache offers one write at a time. The wait ends when R
       leaves the bank.
     - Listed in the known issues.
   * - DR-23
     - Hits arrive every cycle, so a sweep never finds an idle lookup cycle
       and the slot stays pending.
     - medium
     - One lookup cycle in four is kept for a running sweep, so a sweep ends
       within 1,024 cycles.
     - ``unit-cache`` (``sweep_load``)
   * - DR-24
     - An install and a hit need the same way's one-port data RAM in one
       cycle.
     - low
     - The install wins and the hit read waits one cycle.
     - bound checker of emp_cache (``a_data_port``, and the cover
       ``c_hit_behind_install`` hit in ``unit-cache``)
   * - DR-25
     - The accounting paragraph still charged a cacheable row one or two
       tags, against a physical use of one per line.
     - low
     - A cacheable ROW is charged ``nlines`` tags.
     - ``unit-sched`` (cacheable rows of 1, 2 and 33 lines, with the tag
       count checked every cycle)
   * - DR-26
     - A hit and a replay return tags in the same cycle over a port that
       carries one.
     - low
     - A tag is returned with each write that emp_rob takes from the cache,
       so at most one per cycle.
     - ``unit-cache`` (``tag_free``), bound checker of emp_cache, formal
       task ``cache_prove`` (one tag per write taken, for the line's domain)
   * - DR-27
     - A slot whose extent ends past 2\ :sup:`48` wraps, so a row read goes to
       address 0 and the sweep clears nothing.
     - medium
     - A SLOT_CFG write with VALID set, and a base, rows or stride write to a
       VALID slot, is refused when the extent would end above 2\ :sup:`48`.
     - ``unit-regs`` (slot extents ending exactly at and 4 bytes past
       2\ :sup:`48`, reached through each slot register), ``unit-cache``
       (``extent_end``)
   * - DR-28
     - Queue 3's row buffer holds A, B and C, and emp_sched pops A in
       cycle 10. In cycle 11 ``idx_row_*`` shows B while A still sits in
       entry 0, and the address stage pushes D. The edge at the end of cycle
       11 must drop A and place D behind C in one step. That logic is new in
       emp_idx_out, which no longer builds its row buffers from emp_idx_buf,
       yet ``idx_buf_rowq`` still proved emp_idx_buf at four entries and one
       push lane, a size that emp_idx no longer instantiates.
     - medium
     - A new proof covers the row buffers of emp_idx_out at full size,
       unbounded: count, room, push order per queue, each item shown exactly
       once, and a pop with nothing shown ignored. ``idx_buf_rowq`` is
       removed, and emp_idx_buf stays proved at the size emp_idx_fill builds.
     - ``idx_out_prove``, ``idx_out_cover``, the bound checker of
       emp_idx_out in ``unit-idx`` and every top-level test
   * - DR-29
     - The design document says emp_i8f32_mul only ever shifts left. For
       q = 3 and a scale of 1.5 (0x3FC00000) the product of q and the 24-bit
       significand is 0x2400000, whose leading one is bit 25, so the core
       must shift right by two to give 4.5 (0x40900000). With a normal scale
       the leading one always lies in bits 23 to 30, so a right shift of up
       to seven with one rounding is the normal case, and the RTL does this
       since 4d84e40, which cut its leading-one search to the top eight bits.
     - low
     - The design document now says that the core shifts right by at most
       seven and rounds once, and that a product in the subnormal range is
       exact.
     - ``unit-fpcores`` and ``py-test_fp_cores`` (every q against SoftFloat).
   * - DR-30
     - A max bag of four BF16 rows whose elements are all -0 (0x8000). The
       design document sends every chunk of emp_deq through emp_fp32_add for
       the bias but does not say what formats other than INT8 add. With +0
       the adder returns +0 under round to nearest even, and the bag gives +0
       where the interface requires -0. Only -0 as the other operand, or
       skipping the add, passes every value through unchanged.
     - low
     - The design document now states that formats other than INT8, and zero
       rows, add -0, as emp_deq does.
     - ``top-negzero`` for FP32 and BF16 max bags of -0 rows, ``top-dims``
       for such bags in all four formats.
   * - DR-31
     - None of the three timing changes has been timed. The synthesis rows of
       emp_rdq and emp_deq (32518d4) and of emp_idx (9062021) predate them.
       The README still names ``deq_line_ready`` as the end of the worst
       emp_deq path, and it lists as untimed paths between units exactly the
       three paths the changes cut (``axi_arready`` to ``rdq_ctl_ready``,
       ``deq_line_ready`` into emp_rob, and the grant into the row buffers
       through ``sched_row_pop``).
     - low
     - The unit syntheses were run again and the whole emp_top was timed over
       the unit netlists. Every path between two units passes, and the README
       table and known issues follow those runs.
     - ``make sta-top``, ``make synth SYNTH_TOP=emp_rdq``,
       ``SYNTH_TOP=emp_deq SYNTH_HIERARCHICAL=1`` and
       ``SYNTH_TOP=emp_idx SYNTH_HIERARCHICAL=1``
   * - DR-32
     - ARREADY is low in cycle 20 while AR holds R1, and R2 is taken in that
       cycle. R2 waits in the skid entry, both ready outputs are low in cycle
       21, R1 leaves in 21 and R2 moves into AR, and takes resume in 22. No
       request is lost, AR keeps take order, and R1's payload holds on AR
       until ARREADY.
     - none
     - None needed. A take needs an empty skid entry, so at most two wait.
     - ``rdq_small`` (AR order, unbounded), ``rdq_small_cover`` (skid entry
       drained), ``unit-rdq``, the AR hold check of emp_axi_chk in every top
       test.
   * - DR-33
     - ``rdq_burst_ready`` is high in cycle 30 and ``rob_burst_valid`` is
       low. Nothing is taken, the prefetched tag stays free, and a control
       read that waits gets the pick for cycle 31.
     - none
     - None needed. The unit benches of emp_sched and emp_rob drive the rdq
       ready outputs at random, independently of valid, so a consumer that
       took ready alone as a transfer fails there.
     - ``unit-sched``, ``unit-rob``, ``rdq_full`` (tag ownership).
   * - DR-34
     - Both sources are valid in every cycle and ARREADY stays high. The pick
       alternates, one request is taken and one leaves AR per cycle, and each
       source waits at most one take.
     - none
     - None needed.
     - ``unit-rdq`` (full-rate phase, 100 takes and 100 AR transfers in 100
       cycles).
   * - DR-35
     - Bursts B1 and B2 on ID 5 are taken in cycles 40 and 41 with ARREADY
       low, so B1 waits in AR and B2 in the skid entry. Both join the list of
       ID 5 in take order and leave AR in that order, so the first beats on
       ID 5 are routed to B1's tag.
     - none
     - None needed. A request gets its ID and list place when it is taken,
       and AR order equals take order.
     - ``rdq_small``, ``rdq_full``.
   * - DR-36
     - ``rst_n`` falls while AR and the skid entry both hold reads. ARVALID
       drops with the reset, and the tags, lists and skid entry clear
       together with the counters of emp_sched. Every source's valid is low
       in reset, so a ready flop that is high there takes nothing.
     - none
     - None needed. The interface already requires the interconnect to be
       reset with the block.
     - ``top-reset``, ``top-cache_reset``, ``unit-rdq`` (resets).
   * - DR-37
     - A domain at a TAG_MAX of 33 has two reads waiting in the AR stage.
       Their tags were charged at grant and stay charged until
       ``rdq_tag_free``, so the added AR cycle only holds a tag one cycle
       longer.
     - none
     - None needed.
     - ``unit-sched``, ``sched_acct_tags``.
   * - DR-38
     - One queue alone with BF16 rows of dimension 128, bags of 32 and
       latency 150 to 250. Rows need one AR take every four cycles and index
       pieces about one per two bags, so the one-cycle pick wait is rare. The
       AR register adds one cycle per read, which needs at most one reorder
       line more than the 350 of 512 and one tag more than the 70. A job of
       four bags lives about 1,620 cycles plus these few, against 2,080
       cycles of bus work in four job slots.
     - none
     - None needed. At one row every four cycles the row buffer, the skid
       entry of emp_deq and the line address RAM add no cycle.
     - ``top-util_one_queue``, ``top-util``.
   * - DR-39
     - INT8 lines take the hold stage of emp_deq for two cycles each. Line A
       enters in cycle 50 and stays through 51, line B is offered in 51 and
       waits in the skid entry, ready is low in 52 while the hold stage takes
       B, and line C offered in 53 waits in turn. One line every two cycles
       is the stated 32 elements per cycle, and at one BF16 line per cycle
       the skid entry stays empty.
     - none
     - None needed.
     - ``unit-deq``.
   * - DR-40
     - ``deq_line_ready`` is high while emp_rob offers nothing, then a row's
       scale and bias lines, its data lines and a FAULT follow with the hold
       stage stalling. The skid entry loads only on valid and ready, and the
       lines leave in the order they came.
     - none
     - None needed.
     - ``unit-deq`` (skid checks of emp_deq_chk), ``top-rowerr``,
       ``top-fault_order``.
   * - DR-41
     - emp_i8f32_mul replaces emp_fp32_mul in the scale stage. Both take
       three cycles, so the chunk pipeline and the room count of the 16-entry
       output buffer are unchanged.
     - none
     - None needed.
     - ``unit-deq``.
   * - DR-42
     - Queue 2 holds only A, and A is popped in cycle 60 with no push. In
       cycle 61 A still sits in entry 0 but ``idx_row_valid`` is low, so
       emp_sched_cand cannot register A again. With B pushed in cycle 60, B
       shows in cycle 61 as it did before the change.
     - none
     - None needed. The ports behave as before, cycle for cycle.
     - ``unit-idx``, emp_idx_out_chk.
   * - DR-43
     - One queue is popped in cycles 70 and 71. emp_sched never does this,
       because a granted domain has no candidate in the next cycle, but the
       pop of cycle 71 still takes the entry shown then and the buffer shifts
       twice.
     - none
     - None needed.
     - ``unit-idx`` (random pops per queue).
   * - DR-44
     - A pop hides one entry of room for a cycle. A queue is popped at most
       every other cycle and the two address stages refill it within about
       five cycles, while the target needs one pop every four cycles, so
       three of the four entries are enough.
     - none
     - None needed.
     - ``top-util_one_queue``, ``unit-idx``.
   * - DR-45
     - Piece X takes ring positions 8 to 11 and writes its line address word
       at 11. Lines 8 and 9 are freed, and a new piece, which needs all its
       lines free, cannot include position 11 until line 11 is freed, after
       line 10 in ring order. So every line of X reads X's word.
     - none
     - None needed. A piece never leaves its 256-byte block or wraps the
       ring, so the word and a two-bit distance give every line's address.
     - ``unit-idx``, the line address shadow of emp_idx_chk.
   * - DR-46
     - A piece offered in cycle t has its word written in t+1. Its first beat
       passes the holding FIFO, the grant, the control register, the AR
       register and the memory, so it lands at least four cycles later, and
       no line is read before its word is written. Offers of two queues in
       cycles t and t+1 write their words in t+1 and t+2, one per cycle on
       the one write port.
     - none
     - None needed.
     - emp_idx_chk (no word read in the cycle it is written), ``unit-idx``.
   * - DR-47
     - A job is cut while its pieces are in flight, a queue switches between
       weighted sum and sum, and a reset falls between an offer and its word
       write. The walker waits for reads in flight before END, the layout
       changes only with both rings empty, and a reset clears the line
       records, so no line reads a word from before the reset.
     - none
     - None needed.
     - ``top-abort``, ``top-reset``, ``top-init_states``, ``unit-idx`` (stops
       from the reorder buffer).
   * - DR-48
     - After reset ``rdq_tag_free_domain`` and ``cache_tag_free_domain`` are
       0 in place of X. Their valids reset low, so emp_sched counts no return
       for domain 0 and nothing else changes.
     - none
     - None needed.
     - ``top-init_states``, ``make gls``.
   * - DR-49
     - Queue 0 is aborted while its row buffer holds rows of a job whose
       domain sits at LINE_MAX 33 with rows of two lines answered after 400
       cycles. The walker puts FAULT(ABORTED) behind the buffered rows, and
       emp_sched issues them when lines come back, about 400 cycles after the
       ABORT write. A job whose rows were all issued but whose END was still
       buffered ends ABORTED with every bag written.
     - high
     - The stop is applied where emp_sched takes items. emp_idx_out hides a
       queue's head for one cycle when its registered stop rises or drops,
       then shows a read at the head as FAULT(ABORTED) at its own position,
       and after that FAULT's pop drops the rest of the job up to its END.
       The walker adds FAULT(ABORTED) only while the job has positions left
       to hand over, and not over a fault it has found. No read of the queue
       is issued from the third edge after the ABORT write.
     - ``unit-idx`` (abort phases, full row buffer), ``make formal``
       (``idx_out_prove``), ``top-abort``, ``top-abort_one``,
       ``top-upd_abort``.
   * - DR-50
     - SLVERR on the third beat of a four-beat row whose burst waited in the
       skid entry. The beat is routed by its tag like any other, and the row
       becomes a FAULT at the head of the reorder buffer in position order.
     - none
     - None needed.
     - ``top-rowerr``, ``top-fault_order``.
   * - DR-51
     - Two saturating domains weighted 3:1, and an aggressor with 2,000-cycle
       responses against a victim. The AR pick and the registered pop act
       after the grant, so the byte charges and the pool claim are as before.
     - none
     - None needed.
     - ``top-fairness``, ``top-fairness_mixed``, ``top-isolation``.
   * - DR-52
     - An APB write of WEIGHT whose setup cycle falls while the synchronizer
       still holds reset. The interface requires it to complete normally, so
       the one-hot decode that emp_regs now registers for the access phase
       must hold this access when PREADY rises.
     - none
     - None needed in the documents. We did not check the RTL for this case.
     - ``top-reset`` releases ``rst_n`` in the setup cycle of such a write
       and compares WEIGHT afterwards, so a decode held at its reset value
       fails there.
   * - DR-53
     - The PREADY proposal puts a ``keep`` on the copy only. The copy has the
       same D, clock and clear as ``sync[1]``, so ``opt_merge`` sees two equal
       flops. With ``(* keep *)`` on the copy's always block it removes
       ``sync[1]`` and drives the whole reset tree from the copy, and with the
       attribute on the copy's reg it folds the copy into ``sync[1]``. Either
       way PREADY is back on the 34,902-pin net. Yosys 0.69 does both on a
       module with the two flops, and with ``keep`` on both always blocks it
       keeps them apart.
     - medium
     - ``keep`` is on the always blocks of both the synchronizer and its
       copy in emp_rst_sync.
     - ``make sta-top`` (``apb_pready`` meets the clock with +878.5 ps, and
       the top keeps three synchronizer flops)
   * - DR-54
     - ``rst_n`` falls in mid-traffic and rises again. Both flops clear
       together on the falling edge and load the same ``sync[0]`` at the same
       clock edge, so the copy equals ``rst_sync_n`` in every cycle from the
       first reset on. From a random initial state they can differ only
       before the first edge that sees ``rst_n`` low, and emp_apb_chk arms at
       that edge.
     - none
     - None needed. The bound checker of emp_regs asserts that the two agree
       once a reset has been seen (``a_pready_reset_copy``).
     - ``top-reset``, ``top-init_states``, ``make xcheck``, ``make xcheck-gl``
       (the synthesized top from all-X, PREADY known from the first edge)
   * - DR-55
     - An APB write waits through reset and the copy rises at edge k. PREADY
       is high before edge k+1, where the write completes, so the registers of
       emp_regs must be out of reset at k+1. That is the recovery check of
       their clear pins.
     - none
     - None needed in the RTL. In a unit run ``rst_n`` keeps the port's input
       delays, so a unit's layout report checks recovery and removal at every
       clear pin of the unit at WC and BC, and fails if any pin has no check.
     - ``top-reset``, ``unit-regs`` (an access waiting through reset). The
       recovery of emp_regs itself is not yet checked, because emp_regs has
       not been laid out. The reset tree of the whole top, from the
       synchronizer to the units' ``rst_n`` ports, is timed in no run.
   * - DR-56
     - ``rst_n`` rises just before a clock edge and ``sync[0]`` goes
       metastable. The copy and ``sync[1]`` can load different values only if
       ``sync[0]`` is still unresolved a full cycle later, which is the event
       that makes ``sync[1]`` itself fail, so the failure rate stays of the
       same order. ``sync[0]`` drives two D pins in place of one.
     - none
     - None needed.
     - None (analysis only).

Update jobs and the narrow invalidation interface
-------------------------------------------------

The update path and the narrow cache invalidation interface were reviewed
before their RTL, from the requirements, the plan and the specification and
design documents of the released block. The reading found UR-1 to UR-5. The
specification and design of the update path were then read the same way, from
the requirements and the changed documents without the RTL, and that reading
found UJ-1 to UJ-5. It also found eight places where two careful readers could
build different behaviour (the stop point of an abort before ``offsets[0]`` is
known, the rank of a gradient read error at a bag's first position, the FP16
overflow threshold, rows named by two domains, an SGD job's EPS, memory after
a reset in mid-update, and an UPDATE slot's stride rewritten after SLOT_CFG),
and the specification now answers each of them.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - UR-1
     - Domain 0 runs SGD on one-line FP32 rows with 2,000-cycle write
       responses while domain 1 gathers. Room counted per bag misses about 30
       released rows, the queue's 20-entry table of writes waiting for B fills,
       and emp_upd and emp_deq stop, so domain 1 stops for 2,000 cycles.
       Counting the whole bag instead deadlocks the domain.
     - high
     - emp_rob checks the queue's room before each update row and reports it
       at release with a bound of two bursts. Each queue's table of writes
       waiting for B is sized from release, with 56 entries for update rows.
     - ``top-upd_slow_wr`` (domain 1 must keep at least half the read rate
       it has alone)
   * - UR-2
     - Bag [7, 7]. Position 0 is granted, position 1 becomes the head and its
       lookup finds row 7 in the table. When position 0's write response frees
       the entry nothing looks at position 1 again, and the domain never
       issues again.
     - high
     - Every freed entry compares its address with the blocked heads and
       clears a match, and every grant compares with the heads found clear.
     - ``top-upd_repeat`` (bag [7, 7] alone, then row 7 across bags, queues
       and domains) and the released-head cover point of the emp_sched
       checker
   * - UR-3
     - Software rewrites a cacheable slot with four register writes while its
       sweep runs. The first write starts a sweep over a half-written extent,
       the later writes find the pending bit set, the final extent is never
       swept, and a later gather hits stale lines. CACHE_INVAL and base, rows
       or stride writes had no extent to offer.
     - medium
     - A second bit per slot records a request that arrives after the offer
       was taken, and the done pulse offers the slot again. Each offer's
       extent is formed from the registers as they are at the offer.
     - ``top-cache_inval_rewrite``
   * - UR-4
     - Bag 0 = [5, 9] and bag 1 = [3, 40]. Row 9's write gets SLVERR, then row
       40's read gets SLVERR. The completion reports only ROW_READ with the
       stop at entry 3, so software takes entry 1 as applied while row 9
       holds unspecified bytes.
     - medium
     - The completion of an update job sets WERR whenever a row write failed,
       even when a fault is its code.
     - ``top-upd_werr``, ``py-test_update_numpy``
   * - UR-5
     - Two update domains weighted 3:1 on one-line rows with small
       reservations run out of update table entries before the bus. Skipping
       a domain with no free entry takes the turn from the turn holder, and
       the shares go to about 50/50.
     - medium
     - Entries take the turn-holding claim like lines and tags, kept per
       resource, and a domain is skipped for entries only at its ENT_MAX.
     - ``top-upd_fairness`` (75% and 25% of read bytes within 3 points over
       200,000 cycles)
   * - UJ-1
     - A head's lookup and a grant or a free meet in one cycle. (a) emp_wr
       frees domain 1's entry for row 7 in the cycle domain 0's head becomes
       UPD(7). The lookup still sees the entry and blocks the head, and the
       free found no blocked head, so nothing releases it. (b) Domain 1's
       UPD(7) is granted in the cycle domain 0's UPD(7) is looked up. The
       lookup misses the entry written a cycle later, and two updates of row
       7 are in flight.
     - high
     - The lookup also compares against the grant of the cycle before, a
       grant compares against every other domain's head through a pairwise
       address matrix, and a free releases a blocked head two cycles after
       the entry leaves the table. The emp_sched checker asserts unique
       addresses and no UPD granted while its address is held.
     - ``unit-sched`` (random rounds with frees on both ports and repeated
       rows), ``top-upd_repeat``, ``make formal`` (``sched_upd``, unbounded
       at two domains and four entries)
   * - UJ-2
     - Queue 5 runs SGD on one-line rows with 2,000-cycle write responses and
       fills its write table, then starts an FP32 dimension-512 gather. The
       bag room counted only bag bursts, so the gather's bags are released,
       the packer waits for table entries, and every domain's output stops.
     - high
     - Each queue's table has a budget for bag bursts and records (20
       entries) and one for update rows (56 entries), and each room bit
       counts only its own budget.
     - ``unit-wr`` (gather and update jobs in one queue with slow responses)
   * - UJ-3
     - emp_rob sends ``rob_bag_*`` for an update bag's GRAD, as for a gather
       bag. The bag never reaches the packer, its load is never returned, and
       after three update bags the domain's bag room stays low for good.
     - medium
     - No item of an update job sends ``rob_bag_*`` or waits on the bag
       room. Only UPD items check the update row room.
     - ``unit-rob``, ``top-upd_sgd``, ``top-upd_stress``
   * - UJ-4
     - The plan's Adagrad chain uses the existing reciprocal core, which only
       takes an integer. The chain with a binary32 reciprocal is about 73
       cycles, and ``G`` is ready about 31 cycles after a GRAD's last chunk,
       so a row queue sized for the chain alone stalls emp_upd and emp_deq at
       the start of every Adagrad bag.
     - medium
     - A new binary32 reciprocal core (``emp_fp32_rcp``, 28 cycles). The row
       queue holds 128 lines, more than the chain and the wait for ``G``.
     - ``py-test_fp_cores``, ``unit-fpcores``, ``unit-upd`` (throughput of
       back-to-back rows), ``top-upd_util_adagrad``
   * - UJ-5
     - The specification said rows below about eight lines are limited by
       the update table. At about 580 cycles from grant to write response
       the 128 entries bind below about five lines, and a single queue's
       write budget binds first, below about nine lines.
     - low
     - The Performance section of the specification states both limits.
     - None (analysis only).

Abort stop point and slot register checks
-----------------------------------------

Two changes were reviewed before their RTL, from the requirements and the
changed specification, by a reviewer who had no part in them: where an abort
stops a queue's reads (the first unissued read at the head of emp_idx_out's
row buffer becomes FAULT(ABORTED) and the rest of the job is dropped there),
and the slot rules checked on every write to a valid slot's base, rows and
stride. The reading found AS-1 to AS-7 and SR-1 to SR-3. It also worked
through aborts meeting pops, pushes, bag turns, blocked update heads,
cacheable rows, earlier faults, a second abort and reset, and slot writes
under partial strobes, in either order of the base halves and on slots
without VALID, and found those to hold.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - AS-1
     - An index read loaded for the aborted queue just before emp_idx sees
       the stop is offered in the first stop cycle. Refusing it in emp_sched
       leaves the offer held, which no source can withdraw, so no queue
       gets another array read and ABORT_DONE never comes.
     - high
     - No gate in emp_sched. The sources stop at their own arbiters, and an
       offer already made is taken and counts as issued. No read of the
       queue is accepted from the third edge after the ABORT write.
     - ``top-abort_random_stop``, ``top-abort_slow_rows``, the
       ``emp_abort_stop_chk`` assertions in every top-level test
   * - AS-2
     - emp_sched grants from a candidate registered a cycle ahead, so a row
       shown before the gap cycle can be granted in it. Ignoring that pop
       would send the row and then FAULT(ABORTED) at the same position.
     - medium
     - A grant in the gap cycle pops the head unchanged as an issued read,
       and the stated stop counts it.
     - ``unit-idx`` (pops in the gap cycle), ``make formal``
       (``idx_out``, cover ``c_gap_pop``)
   * - AS-3
     - A job whose row reads were all issued but whose walk stalls among
       empty bags or zero rows ends ABORTED, although it has no read left.
     - medium
     - The specification states the stop as the job's first position not
       issued, after every issued row read and at or before the first
       unissued one, and leaves free which zero rows and empty bags between
       them were issued.
     - ``top-abort_random_stop``, ``top-abort_faults`` (a first bag that is
       empty)
   * - AS-4
     - A malformed descriptor that became a job before the abort reports
       ABORTED instead of its own code, because the walker tests the abort
       first.
     - low
     - The walker takes the job's own code first, and the specification says
       so.
     - ``top-abort_faults``
   * - AS-5
     - A cacheable row that merged into another job's miss reads its line
       again on its own tag when that fill fails, possibly about 2,000
       cycles after the ABORT write.
     - medium
     - The stop is stated at the grant, and the specification names this
       one later read.
     - ``top-cache_abort_merge``, ``emp_abort_stop_chk``
   * - AS-6
     - A fault found at the current position but not yet handed over loses
       to ABORTED at the same position.
     - low
     - The walker adds no FAULT(ABORTED) while a fault is due at the current
       position, and the specification gives ABORTED's rank at one position.
     - ``top-abort_faults``
   * - AS-7
     - A cut state registered a cycle after the pop shows the job's next item
       once as a second FAULT(ABORTED) under a registered candidate.
     - low
     - The cut is set at the edge of the pop and reset with the control
       flops.
     - ``make formal`` (``idx_out``, unbounded), ``unit-idx`` (drops after a
       cut)
   * - SR-1
     - The invalidation offer shares the extent multiplier and gave way only
       to SLOT_CFG. A SLOT_ROWS write one idle cycle behind a SLOT_STRIDE
       write to the same slot was checked against the old extent and
       accepted.
     - medium
     - The offer gives way to every slot register write, and the multiplier
       takes the written value with the stored DIM, FORMAT and STATE.
     - ``unit-regs`` (a rows write zero to five idle cycles behind a write
       to the same slot)
   * - SR-2
     - A legal final slot can be refused part way, depending on the order of
       the writes, and leaves a slot that software did not ask for.
     - medium
     - The specification gives the order: SLOT_CFG with VALID clear, the
       other registers, then SLOT_CFG with VALID set.
     - ``unit-regs`` (the three orders of the case), ``top-slot_extent``
   * - SR-3
     - The wait state of the new checks was left open, for refused writes
       too.
     - low
     - Every write to a slot register takes one wait state, accepted or
       refused.
     - ``unit-regs``, ``top-freeze_abort``

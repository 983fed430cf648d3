Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. A second reading of the plan later found six more
cases. The row cache, the output room per domain and the control-read room
were reviewed the same way before their RTL, from the requirements and the
changed specification, and that reading found eleven more (DR-17 to DR-27).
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
       ``top-abort_one``, ``top-abort_idle``, ``unit-dfetch``, ``unit-idx``,
       ``unit-abort``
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
       and ``rob_small`` (the items of a domain leave in grant order, 10 and
       12 cycles)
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
     - A SLOT_CFG write with VALID set is refused when the extent ends above
       2\ :sup:`48`.
     - ``unit-regs`` (slot extents ending exactly at and 4 bytes past
       2\ :sup:`48`), ``unit-cache`` (``extent_end``)

# Emplectite-EGR

Emplectite-EGR is an embedding gather-and-reduction engine for a
recommendation-inference accelerator. Software posts 64-byte job descriptors to
16 queues in 8 protection domains. The engine reads each job's offset, index
and weight arrays and the embedding rows they name over one 512-bit AXI4 port,
pools every bag of rows in 32 FP32 lanes in a fixed summation order, and
writes the pooled vectors and a completion record back over the same port.
Rows of cacheable tables can be served from a 64 KB row cache. Results are
bit-exact whatever order memory answers in.

```
 APB ──> emp_regs ──config──> emp_dfetch ──jobs──> emp_idx ──row stream──┐
            ^   └──> emp_abort      │ descriptor reads   │ array reads   │
            │                       v                    v               v
            │                    emp_sched (DWRR, quotas, one grant a cycle)
            │                       │ control reads            │ row items
            │                       v                          v
            │                    emp_rdq <──── bursts ────── emp_rob (512 lines) <──> emp_cache
            │                  AXI AR / R ─── R beats ──────>  │ rows in issue order  64 KB, 4 ways,
            │                                                  v                      32 MSHRs
            └──── completions ── emp_wr <── emp_red <──── emp_deq
                                AXI AW/W/B   32 lanes,    widen, INT8,
                                             finisher     weights
```

The interface (ports, registers, descriptor and completion formats, numerics
and error rules) is specified in `doc/interface.rst`. The microarchitecture is
in `doc/design.rst`, and the design review with the test covering each finding
is in `doc/design_review.rst`. The test plan is `doc/verification.rst`, and
the register map for software is `sw/emp_regs.h`.

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | Verilog-2005 RTL, `rtl/include/` shared localparams, `rtl/emp_top.f` the shipped file list |
| `dv/` | Unit testbenches (`dv/unit/`), top-level testbench (`dv/tb/`), bound checkers, the C reference model, Python cross-checks, Murphi models, mutants |
| `doc/` | Specification, design and review |
| `syn/` | Elaboration script, flow configuration, constraints, behavioural models of the RAM macros |
| `sw/` | Register header |

## Running

| Command | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the shipped build |
| `make elab` | Yosys elaboration; fails on a latch, loop, undriven or multiply driven net |
| `make test` | Every self-checking unit, top-level and Python test |
| `make formal` | SymbiYosys proofs of ownership, ordering, quota limits and abort progress |
| `make mutants` | Applies each planted fault of `dv/mutants/table.tsv` to a copy, runs its test, and proves the survivors equivalent |
| `make coverage` | Line and branch coverage of the RTL over every test, and the cover points |
| `make xcheck` | emp_top in Icarus Verilog from an all-X start: reset flops and control outputs known, readies low in reset, then one BF16 sum job against the reference model |
| `make model` | Murphi models of the cache line protocol (needs the Debian package rumur) |
| `make synth` | Synthesis on ASAP7 with the OpenROAD flow scripts and a timing report (`SYNTH_TOP` picks a smaller top) |
| `bash .ci/run` | What CI runs: installs the Python packages, and gcc, make and Icarus Verilog where missing, checks for the other tools, then runs `make ci` |

The test command is `make ci` (lint, elab, xcheck, test, formal, mutants and
coverage). Before xcheck joined it, it took 25 minutes on 8 cores in its last
run through `bash .ci/run`, and xcheck adds about a minute.
The tools expected on the machine are Verilator 5.052, slang, Verible, Icarus
Verilog, Yosys with `read_slang`, SymbiYosys with yices and bitwuzla, gcc and
Python 3 with pip.

## Features

Working and covered by the tests of `make test`:

- APB register map with privilege, freezing and every refusal rule, including
  the reservation rule that keeps one largest request in the shared pools,
  per-queue interrupts and the 16-entry error log.
- Descriptor prefetch (two per queue), validation with error completions, four
  jobs started per queue, completion records in ring order with a phase bit.
- DWRR in bytes between domains with reserved and maximum tags and reorder
  lines, the turn-holding claim on the shared pool, round robin between a
  domain's queues at bag boundaries. A domain at its limit is skipped: the
  descriptor and array sources offer only queues whose domain has room for
  one more control read, and a domain's bags leave the reorder buffer only
  while the writer has burst room for them, so slow write responses hold back
  only their own domain.
- Offset, index and weight streams (int32 and int64), bag splitting, empty
  bags, bounds checks with the zero-row and fault policies, rows at any
  4-byte-aligned stride, rows split at 4 KB. A queue fetches its next job's
  arrays while the current job's rows are still issued, and issues one row
  item per cycle.
- 256 read tags over 64 IDs, a 512-line reorder buffer releasing rows in
  issue order per domain, INT8 scale and bias sent ahead of the row.
- Row cache of 256 sets of four 64-byte ways for slots marked CACHEABLE, with
  32 MSHRs of up to eight waiters, per-domain way masks for installs,
  invalidation by slot (CACHE_INVAL or a slot rewrite) swept in idle lookup
  cycles, fill errors seen only by the jobs whose own read failed, and hits
  taken round robin by domain.
- FP32, FP16, BF16 and INT8 tables; sum, weighted sum, mean and max; FP32 and
  BF16 output, all bit-exact to the reference model. The mean reciprocal is
  formed as soon as the offsets give a bag's length.
- Job faults (bad index, bad offsets, read errors) taken in position order,
  queue abort with every started job completed, write errors reported.

## Measured results

| Figure | Target | Measured | Command |
| --- | --- | --- | --- |
| Read-bus utilization, BF16 dim 128, sum, bags of 32, 150 to 250 cycle latency, cache off | at least 90% | 100.0% | `make run-top-util` |
| The same workload from one queue, jobs of 64 bags and jobs of 4 bags | at least 90% | 100.0% and 100.0% | `make run-top-util_one_queue` |
| Two saturating domains weighted 3:1, share of read bytes over 200,000 cycles | 75% / 25% within 3 points | 75.00% / 25.00% | `make run-top-fairness` |
| The same with 4-line rows against 33-line rows | 75% / 25% within 3 points | 75.01% / 24.99% | `make run-top-fairness_mixed` |
| Victim at half the aggressor's weight, aggressor FP32 dim 512, 2,000-cycle latency, half its indices out of bounds | at least 45% | 88.42% | `make run-top-isolation` |
| Victim's read share while an aggressor's write responses wait 2,000 cycles | at least 50%, a job every 5,000 cycles | read beats on 91.4% of cycles | `make run-top-wr_slow` |
| Mean bags of 1 to 3 rows, dimension 128 | no target | 61.7 bags per 1,000 cycles | `make run-top-mean_short` |
| Table bytes read for hot rows, cache off against cache on | at most a quarter with the cache on | 294,912 against 6,464 | `make run-top-cache_hot` |

| Check | Target | Result | Command |
| --- | --- | --- | --- |
| Line coverage of rtl/units and rtl/common | 90% | 100.0% (1,542 points) | `make coverage` |
| Branch coverage | 90% | 100.0% (1,206 points) | `make coverage` |
| Cover points of the test plan | all hit | 29 of 29 | `make coverage` |
| Formal proofs | all pass | 12 tasks pass, 5 unbounded, 4 bounded at 8 to 10 cycles, 3 covers reached | `make formal` |
| Mutants (deliberate test bugs on copies) | every one killed or proved equivalent, at most 2 waived | 32 run, 31 killed, 1 proved equivalent, none waived | `make mutants` |

The cache line protocol models (`make model`) pass with 92,260 states for the
message model and 4,768 for the pipeline model, and each of their seven rule
variants shows its counterexample.

## Synthesis

Each unit is synthesized on its own with `make synth SYNTH_TOP=<unit>`, which
runs the OpenROAD flow's Yosys synthesis for ASAP7 and times the netlist in
OpenSTA at the WC corner against the 2,500 ps clock. Technology mapping uses
the ABC area script (`ABC_AREA` in `syn/config.mk`). Only data pins are timed,
because the reset net is not buffered before placement, and there is no wire
load yet, so layout will take some of the slack. Every unit port carries the
750 ps external budget of `syn/constraints.sdc`, so the worst path of a unit
often starts or ends at a port, and the register-to-register figure is given
as well. Levels are counted on that register-to-register path. The version is
the commit whose RTL was synthesized.

| Unit | Cells | RAM macros | Flops | WNS (ps) | Register to register (ps) | Levels | Synthesis time | Command | Version |
| --- | ---: | ---: | ---: | ---: | ---: | ---: | ---: | --- | --- |
| emp_regs | 81,737 | 0 | 13,747 | +442.7 | +1,441.8 | 29 | 10.0 min | `make synth SYNTH_TOP=emp_regs NUM_CORES=2` | 7ece071 |
| emp_abort | 255 | 0 | 64 | +1,621.1 | +2,281.5 | 3 | 0.6 min | `make synth SYNTH_TOP=emp_abort` | 32518d4 |
| emp_dfetch | 36,446 | 12 | 3,015 | +322.9 | +947.7 | 24 | 3.3 min | `make synth SYNTH_TOP=emp_dfetch` | 9062021 |
| emp_sched | 57,097 | 0 | 5,117 | +528.0 | +1,216.6 | 28 | 3.8 min | `make synth SYNTH_TOP=emp_sched` | 1a53010 |
| emp_idx | 521,719 | 23 | 76,013 | +195.4 | +367.7 | 38 | 22.3 min | `make synth SYNTH_TOP=emp_idx SYNTH_HIERARCHICAL=1` | 9062021 |
| emp_rdq | 47,135 | 0 | 6,977 | +526.3 | +1,271.4 | 32 | 5.3 min | `make synth SYNTH_TOP=emp_rdq` | 32518d4 |
| emp_rob | 82,560 | 66 | 12,182 | +456.1 | +686.8 | 11 | 3.8 min | `make synth SYNTH_TOP=emp_rob` | 32518d4 |
| emp_cache | 66,078 | 42 | 8,497 | +809.1 | +859.0 | 15 | 5.5 min | `make synth SYNTH_TOP=emp_cache` | 32518d4 |
| emp_deq | 504,052 | 23 | 25,616 | +585.2 | +1,143.4 | 24 | 23.5 min | `make synth SYNTH_TOP=emp_deq SYNTH_HIERARCHICAL=1` | 32518d4 |
| emp_red | 269,407 | 160 | 26,392 | +472.9 | +911.6 | 39 | 12.6 min | `make synth SYNTH_TOP=emp_red NUM_CORES=1` | 323927d |
| emp_wr | 53,369 | 31 | 8,415 | +914.2 | +1,153.1 | 27 | 2.6 min | `make synth SYNTH_TOP=emp_wr` | 32518d4 |
| emp_fp32_mul | 5,454 | 0 | 187 | +720.6 | +1,211.1 | 32 | 0.8 min | `make synth SYNTH_TOP=emp_fp32_mul` | 32518d4 |
| emp_fp32_add | 2,244 | 0 | 211 | +1,013.4 | +1,340.2 | 29 | 0.7 min | `make synth SYNTH_TOP=emp_fp32_add` | 32518d4 |
| emp_fp32_recip | 9,118 | 0 | 1,826 | +1,230.3 | +1,885.3 | 18 | 1.0 min | `make synth SYNTH_TOP=emp_fp32_recip` | 32518d4 |

Every unit and core meets the clock on its own. emp_sched has not changed
since its run. emp_regs had 93,633 cells before its register arrays got
decoded write enables and indexed reads (5b6c8aa, the same command). The rows
of emp_idx and emp_deq come from the versions before their ready outputs lost
the reset gate (929bf50).

emp_idx and emp_deq are synthesized with `SYNTH_HIERARCHICAL=1`, because
their flat runs did not finish. The flat emp_idx run was stopped after 50
minutes, most of them in ABC, and on emp_deq ABC was killed after 32 minutes
with 7.4 GB in use. The hierarchical run keeps every module larger than the
flow's minimum (the area of 1,000 NAND2 gates on ASAP7) apart and maps the
modules one at a time in at most 1.5 GB. Constants and logic do not cross a
kept module, so these two cell counts are higher than flat netlists would
give. In emp_idx the worst path runs from the `sched_idx_room` input through
the fetch stage into the line address banks of emp_idx_fill, which also end
its worst register-to-register path. The worst path of emp_deq runs from
`row_skip` to the `deq_line_ready` output.

In emp_red every RAM bank of the accumulator and the finish buffer has its
own address and enable flops, so no flop drives the pins of more than 16
macros before placement (design document, RAMs). A single flop on the pins
of all 96 finish buffer macros took about 3,100 ps before buffering. The
worst path of emp_red runs from the `deq_chunk_meta` input to
`red_chunk_ready`, and its worst register-to-register path from the read data
of a finish buffer macro into a finisher adder.

Run times are wall-clock times of `make synth` with two cores on a shared
machine. We chose the area script after one comparison on emp_dfetch:

| ABC script | Cells | WNS (ps) | ABC time | ABC CPU time |
| --- | ---: | ---: | ---: | ---: |
| abc_speed (flow default) | 35,355 | +53.9 | 146 s | 121 s |
| abc_area | 39,340 | +154.6 | 126 s | 58 s |

## Known issues

- emp_top as a whole has not finished synthesis in two attempts. The second
  spent about 105 minutes in the Yosys passes and was killed when the machine
  ran out of memory as it handed the network to ABC, so the figures above are
  per unit. emp_idx and emp_deq finished only with their modules kept apart,
  and layout has not been run. Timing at 400 MHz is therefore known only for
  the units in the table and only before placement. The design document
  explains why mapping the whole top runs so long.
- The unit port budgets do not add up between units. Every unit port leaves
  750 ps to the outside, so logic on both sides of a port between two units
  can take 1,750 ps each. Paths between units stay untimed until the top
  synthesizes, for example `axi_arready` through emp_rdq to `rdq_ctl_ready`
  and on into emp_sched, emp_deq's `deq_line_ready` into emp_rob, and
  emp_sched's grant driving `sched_row_pop` into emp_idx's row buffers.
- Domains whose slots share cached table memory also share its fill latency:
  a request that merges into another domain's fill waits for that fill (review
  finding DR-21). A cache write waits while R beats are written into the same
  reorder bank, so every domain's hits can wait behind it (DR-22).
- The reference model has no cache. When table lines fail for one domain's
  reads only and another domain caches them, which jobs see the error is not
  predicted, so the long random tests give the second domain an empty way mask
  on such a table. `cache_slverr_merge` checks the rule directly.
- The RAM macro models hold their read data between reads, which the design
  relies on. The kit's macros come without models, so this is unchecked.
- The formal proof of emp_rdq's per-ID order is unbounded only at a reduced
  size (four tags, two domains, bursts of up to three beats). At full size it
  is bounded at 10 cycles, one short of a second burst on one ID, which there
  only simulation checks.
- Every test of `make test` starts from the initial state of one seed, except
  `init_states`, which runs bf16_sum from 16. The top-level tests were also
  run by hand on seeds 2 to 6 and the cache tests on seeds 2 to 10, and all
  passed, but CI does not repeat that.
- `cpl_response` allows 16 cycles between a record's write response and its
  IRQ_STATUS bit. The interface gives no bound, so the figure is the test's
  own choice.
- Only the unit testbench of emp_dfetch stops a queue in the cycle in which it
  holds an arbiter grant (the grant is then cancelled). No top-level test
  reaches that cycle.
- Verilator counts line coverage only in procedural blocks, so continuous
  assignments are not part of the line figure.

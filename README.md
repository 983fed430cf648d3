# Emplectite-EGR

Emplectite-EGR is an embedding gather-and-reduction engine for a
recommendation-inference accelerator. Software posts 64-byte job descriptors to
16 queues in 8 protection domains. The engine reads each job's offset, index
and weight arrays and the embedding rows they name over one 512-bit AXI4 port,
pools every bag of rows in 32 FP32 lanes in a fixed summation order, and
writes the pooled vectors and a completion record back over the same port.
Results are bit-exact whatever order memory answers in.

```
 APB ──> emp_regs ──config──> emp_dfetch ──jobs──> emp_idx ──row stream──┐
            ^   └──> emp_abort      │ descriptor reads   │ array reads   │
            │                       v                    v               v
            │                    emp_sched (DWRR, quotas, one grant a cycle)
            │                       │ control reads            │ row items
            │                       v                          v
            │                    emp_rdq <──── bursts ────── emp_rob (512 lines)
            │                  AXI AR / R ─── R beats ──────>  │ rows in issue order
            │                                                  v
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
| `make model` | Murphi models of the cache line protocol (needs the Debian package rumur) |
| `make synth` | Synthesis on ASAP7 with the OpenROAD flow scripts and a timing report (`SYNTH_TOP` picks a smaller top) |
| `bash .ci/run` | What CI runs: installs the Python packages, then `make ci` |

The test command is `make ci` (lint, elab, test, formal, mutants and coverage),
which takes about 20 minutes on 8 cores.
The tools expected on the machine are Verilator 5.052, slang, Yosys with
`read_slang`, SymbiYosys with yices and bitwuzla, gcc and Python 3 with pip.

## Features

Working and covered by the tests of `make test`:

- APB register map with privilege, freezing and every refusal rule, per-queue
  interrupts and the 16-entry error log.
- Descriptor prefetch (two per queue), validation with error completions, four
  jobs started per queue, completion records in ring order with a phase bit.
- DWRR in bytes between domains with reserved and maximum tags and reorder
  lines, the turn-holding claim on the shared pool, round robin between a
  domain's queues at bag boundaries.
- Offset, index and weight streams (int32 and int64), bag splitting, empty
  bags, bounds checks with the zero-row and fault policies, rows at any
  4-byte-aligned stride, rows split at 4 KB.
- 256 read tags over 64 IDs, a 512-line reorder buffer releasing rows in
  issue order per domain, INT8 scale and bias sent ahead of the row.
- FP32, FP16, BF16 and INT8 tables; sum, weighted sum, mean and max; FP32 and
  BF16 output, all bit-exact to the reference model.
- Job faults (bad index, bad offsets, read errors) taken in position order,
  queue abort with every started job completed, write errors reported.

## Measured results

| Figure | Target | Measured | Command |
| --- | --- | --- | --- |
| Read-bus utilization, BF16 dim 128, sum, bags of 32, 150 to 250 cycle latency | at least 90% | 98.6% | `make run-top-util` |
| Two saturating domains weighted 3:1, share of read bytes over 200,000 cycles | 75% / 25% within 3 points | 74.4% / 25.6% | `make run-top-fairness` |
| The same with 4-line rows against 33-line rows | 75% / 25% within 3 points | 74.3% / 25.7% | `make run-top-fairness_mixed` |
| Victim at half the aggressor's weight, aggressor FP32 dim 512, 2,000-cycle latency, half its indices out of bounds | at least 45% | 88.5% | `make run-top-isolation` |

| Check | Target | Result | Command |
| --- | --- | --- | --- |
| Line coverage of rtl/units and rtl/common | 90% | 100.0% (1,170 points) | `make coverage` |
| Branch coverage | 90% | 100.0% (956 points) | `make coverage` |
| Cover points of the test plan | all hit | 29 of 29 | `make coverage` |
| Formal proofs | all pass | 5 jobs pass, 2 unbounded, 3 bounded at 8 to 10 cycles | `make formal` |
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
as well.

| Unit | Cells | RAM macros | Flops | WNS (ps) | Register to register (ps) | Levels | Synthesis time |
| --- | ---: | ---: | ---: | ---: | ---: | ---: | ---: |
| emp_regs | 81,731 | 0 | 11,216 | +249.1 | +668.7 | 45 | 10.1 min |
| emp_dfetch | 39,340 | 12 | 2,999 | +154.6 | +856.9 | 27 | 5.2 min |
| emp_sched | 42,667 | 0 | 4,970 | +300.6 | +797.0 | 46 | 3.6 min |
| emp_idx | | | | | | | stopped at 33 min |
| emp_rdq | 48,635 | 0 | 6,977 | +452.6 | +1,193.3 | 34 | 3.7 min |
| emp_rob | 82,560 | 66 | 12,182 | +456.1 | +686.8 | 11 | 4.3 min |
| emp_cache | 65,364 | 42 | 8,425 | +575.6 | +883.2 | 18 | 5.2 min |
| emp_deq | | | | | | | stopped at 8 min |
| emp_red | 269,803 | 160 | 26,184 | -2,151.0 | -2,151.0 | 15 | 15.7 min |
| emp_wr | 53,369 | 31 | 8,415 | +914.2 | +1,153.1 | 27 | 3.0 min |

Every unit that finished meets the clock except emp_red. All of its 5,325
failing endpoints lie behind three nets that drive the address pins of its RAM
macros without buffers (`u_fin.group` has 100 loads), where a single gate takes
up to 3,100 ps. The logic on those paths is at most 15 levels deep. After the
resizer's `repair_design` on the synthesized netlist (run once by hand in
OpenROAD, still without wire load) emp_red meets the clock with +233.5 ps, so
the failure is one of fanout rather than logic depth. emp_idx gets through the
coarse passes in 7 minutes but was stopped after 33, with 26 minutes spent in
ABC. emp_deq was stopped after 8 minutes, still in the coarse passes, and has
no figures. Its 64 multipliers and 32 adders make it several times larger than
any other unit. The arithmetic cores alone meet the clock with room:
emp_fp32_add has 2,084 cells and +1,001 ps of slack, emp_fp32_mul 4,950 cells
and +640 ps, emp_fp32_recip 6,778 cells and +1,129 ps. The design document
explains why mapping emp_top as a whole runs so long.

The emp_cache figures were taken before its lookup ready became a register.
Run times are wall-clock times of `make synth` with two cores on a shared
machine. We chose the area script after one comparison on emp_dfetch:

| ABC script | Cells | WNS (ps) | ABC time | ABC CPU time |
| --- | ---: | ---: | ---: | ---: |
| abc_speed (flow default) | 35,355 | +53.9 | 146 s | 121 s |
| abc_area | 39,340 | +154.6 | 126 s | 58 s |

## Known issues

- The row cache (emp_cache) is not built. Table slots marked cacheable are read
  uncached, way masks have no effect, and the cache rules settled in Murphi
  (see the design document) have no RTL yet.
- Neither emp_top as a whole nor emp_idx and emp_deq on their own have
  finished synthesis, and layout has not been run, so timing at 400 MHz is
  known only for the other units and only before placement. The scheduler's
  selection path does a lot in one cycle.
- emp_red misses the 2,500 ps clock at synthesis by 2,151 ps, on unbuffered
  high-fanout nets to its RAM macro addresses. It meets the clock once these
  are buffered, which layout has not yet confirmed.
- The RAM macro models hold their read data between reads, which the design
  relies on. The kit's macros come without models, so this is unchecked.
- The formal proof of emp_rdq's per-ID order is bounded at 10 cycles, which is
  too short to reach a second burst on one ID. Only simulation checks it.
- A queue starts reading its next job's arrays only after the previous job's
  END, which costs about two memory latencies per job boundary.
- One queue alone issues at most one row item every two cycles.
- emp_sched holds four control reads per domain and source; a fifth read of a
  blocked domain stalls that source for every domain.
- Reservations of other domains above 479 lines leave a domain with fewer than
  33 reserved lines unable to fit a 33-line row. emp_regs does not refuse such
  settings.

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

Synthesis on ASAP7 at the WC corner (`make synth SYNTH_TOP=...`) meets the
2,500 ps clock for the arithmetic cores: emp_fp32_add 2,084 cells with
+1,001 ps of slack, emp_fp32_mul 4,950 cells with +640 ps, emp_fp32_recip 6,778
cells with +1,129 ps. The whole design has not finished synthesis yet.

## Known issues

- The row cache (emp_cache) is not built. Table slots marked cacheable are read
  uncached, way masks have no effect, and the cache rules settled in Murphi
  (see the design document) have no RTL yet.
- Synthesis of the whole design has not finished (its technology mapping runs
  well over half an hour) and layout has not been run, so timing at 400 MHz
  is unverified. The scheduler's selection path does a lot in one cycle.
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

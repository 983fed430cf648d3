# Emplectite-EGR

Emplectite-EGR is an embedding gather-and-reduction engine for a
recommendation-inference accelerator. Software posts 64-byte job descriptors to
16 queues in 8 protection domains. The engine reads each job's offset, index
and weight arrays and the embedding rows they name over one 512-bit AXI4 port,
pools every bag of rows in 32 FP32 lanes in a fixed summation order, and
writes the pooled vectors and a completion record back over the same port.
Rows of cacheable tables can be served from a 64 KB row cache. Update jobs
apply a training step's gradients to a table's rows (scatter-add, SGD or
row-wise Adagrad) and write the rows back. Results are bit-exact whatever
order memory answers in.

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
                                AXI AW/W/B   32 lanes,  ^  widen, INT8,
                                   ^         finisher   |  weights
                                   └────── emp_upd <────┘  update jobs
                                         gradients, SGD and Adagrad,
                                         16 update lanes
```

The interface (ports, registers, descriptor and completion formats, numerics
and error rules) is specified in `doc/interface.rst`. The microarchitecture is
in `doc/design.rst`, and the design review with the test covering each finding
is in `doc/design_review.rst`. The test plan is `doc/verification.rst`, and
the register map for software is `sw/emp_regs.h`.

## Release 1.0

Version 1.0 of the block has every gather feature of the interface
specification, built and covered by the tests of `make test`, with no known
data corruption or hang. The table gives each sign-off item of the
requirements with its result at 1.0. The requirements' isolation target is
met only when the victim domain reserves tags and reorder lines for its own
latency window (TAG_RSV 64 and LINE_RSV 256 in the test). With every quota
register at its reset value the same workload misses it (Known issues).
At 1.0 layout was met for emp_rdq, and emp_wr and emp_cache were misses
after two attempts each (Known issues gives the layouts on main).

Three defects of 1.0 were found later and are mended on main: a NaN or
infinite weight on a zero row was lost in weighted sum, base, rows and stride
writes to a valid slot could move its extent past 2^48 so that rows were
read at wrapped addresses outside the domain, and the rows already queued for
an aborted queue were still read, up to hundreds of cycles after the abort.
The layout of emp_rdq at 1.0 false-pathed `rst_n`, so recovery and removal
of its clear pins were not timed. On main they are, and emp_rdq meets them
(Place and route).

The main branch has moved on from 1.0 with update jobs and the narrow cache
invalidation interface (Features). They pass every CI check, and their
synthesis rows are in the Synthesis table, but they are not yet a release:
routed layouts of most changed units, mutants drawn from
the new lines, cover points for the update test plan and the other seeds are
still missing (Known issues).

| Item | Target | Result at 1.0 | Command |
| --- | --- | --- | --- |
| CI checks | lint, elab, xcheck, test, formal, mutants and coverage pass | pass, figures under Measured results | `bash .ci/run` |
| Performance targets | as stated under Measured results | all met in the configurations stated there, the isolation target only with the victim's reservation of 64 tags and 256 lines. The rows of `isolation_rst`, `wr_slow_rst` and `upd_slow_wr_rows` miss | `make run-top-<test>` |
| Other seeds | no failure | 474 runs, none failed (Seeds) | `make regress` |
| Unit synthesis at 2,500 ps, WC | no negative slack | met by every unit and core | `make synth SYNTH_TOP=<unit>` |
| Whole block before layout, WC | no negative slack | WNS +300.1 ps | `make sta-top` |
| Synthesized emp_top from all-X | control outputs known, one job exact | pass | `make xcheck-gl` |
| Layout of emp_rdq | every net routed, no router DRC, no negative setup or hold slack at WC and BC | met | `make pnr PNR_TOP=emp_rdq` |
| Layout of emp_cache | the same | miss: global routing converges with no overflow, detailed routing runs out of memory | `make pnr PNR_TOP=emp_cache` |
| Layout of emp_wr | the same | miss, two attempts stopped before routing | `make pnr PNR_TOP=emp_wr` |
| Routed emp_rdq at gate level | passes and matches the RTL run | pass on Liberty functions and on the kit's models | `make gls GLS_TOP=emp_rdq` |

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
| `make lint` | Verilator `-Wall` and slang on the shipped build, and `verible-verilog-format --verify` on every RTL file under `rtl/verible.flags` |
| `make elab` | Yosys elaboration; fails on a latch, loop, undriven or multiply driven net |
| `make xcheck` | Registers and arrays without reset exactly those listed in `dv/xcheck/unreset.txt`, then emp_top in Icarus Verilog from an all-X start: reset flops and outputs known, readies low in reset, then one BF16 sum job against the reference model |
| `make test` | Every self-checking unit, top-level and Python test |
| `make formal` | SymbiYosys proofs of ownership, ordering, quota limits, abort progress and the row cache |
| `make mutants` | Applies each planted fault of `dv/mutants/table.tsv` to a copy, runs its test, and proves the survivors equivalent |
| `make coverage` | Line and branch coverage of the RTL over every test, and the cover points |
| `make regress` | Every top-level test except `init_states` on seeds 2 to 9, and the long random tests also on seeds 10 to 17 (outside CI) |
| `make model` | Murphi models of the cache line protocol (needs the Debian package rumur) |
| `make synth` | Synthesis of the whole emp_top on ASAP7 with the OpenROAD flow scripts and a timing report, or of one unit with `SYNTH_TOP=<unit>` |
| `make sta-top` | Setup timing of the whole emp_top in OpenSTA over the unit netlists of `make synth` |
| `make pnr` | Place and route of every unit in turn with the OpenROAD flow, some at reduced counts, then every unit's row, failing if any unit misses (`PNR_TOP=<unit>` for one unit) |
| `make gls` | The routed netlist of one unit under the unit's own testbench, against the RTL run on the same seed (`GLS_TOP`, and `GLS_CELLS=kit` for the kit's cell models) |
| `make xcheck-gl` | The synthesized emp_top, linked from the unit netlists as `make sta-top` links them, in Icarus Verilog from an all-X start: control outputs known, readies low in reset, then the job of `make xcheck` (outside CI) |
| `bash .ci/run` | What CI runs: installs the Python packages, and gcc, make and Icarus Verilog where missing, checks for the other tools, then runs `make ci` |

The test command is `make ci` (lint, elab, xcheck, test, formal, mutants and
coverage), which took 61 minutes on 8 cores in a run through
`bash .ci/run` on a655a15 beside a whole-block timing run (38 minutes on
a01a722 with the machine to itself, before the update path). The tools expected on the machine are Verilator 5.052, slang,
Verible, Icarus Verilog, Yosys with `read_slang`, SymbiYosys with yices and
bitwuzla, gcc and Python 3 with pip. The flow targets (`synth`, `sta-top`,
`pnr`, `gls`, `xcheck-gl`) also need the OpenROAD flow scripts in `FLOW_HOME`.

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
  only their own domain's output. A domain without a reservation covering its
  latency window can still lose its read share to a slow domain that holds
  the shared tags and lines (interface specification, Performance).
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
  queue abort with every started job completed, write errors reported. An
  abort stops the issue of the queue's reads three cycles after the ABORT
  write, and a job whose reads were all issued by then completes normally.
- Update jobs on FP32, FP16 and BF16 tables of slots marked UPDATE: a gradient
  per bag, applied to the bag's rows in sum, weighted sum or mean with SGD
  (scatter-add is SGD with a learning rate of -1.0) or row-wise Adagrad with
  its state word beside each row, in position order, rows written back with
  byte strobes in one burst (two across 4 KB). A table of 128 rows in flight
  keeps two updates of one row apart, from one job, two queues or two domains,
  as a third quota resource with reserved and maximum counts and the
  turn-holding claim. Write room is counted per update row, so slow write
  responses hold back only their own queue's output, while a gathering domain
  without a reservation can still lose its read rate to a slow update domain
  that holds the shared tags and lines. Faults stop a job at a precise
  index entry, reported in the completion with a flag for write errors.
- Cache invalidation is offered to the cache one slot at a time with its
  extent, and a slot rewritten during its sweep is swept again over its final
  extent.

## Measured results

The performance figures below come from the run of `bash .ci/run` on a655a15.
The isolation, `wr_slow` and update tests print the reservations and maximums
of both domains as read back from the block.

| Figure | Target | Measured | Command |
| --- | --- | --- | --- |
| Read-bus utilization, BF16 dim 128, sum, bags of 32, 150 to 250 cycle latency, cache off | at least 90% | 100.0% | `make run-top-util` |
| The same workload from one queue, jobs of 64 bags and jobs of 4 bags | at least 90% | 100.0% and 100.0% | `make run-top-util_one_queue` |
| Two saturating domains weighted 3:1, share of read bytes over 200,000 cycles | 75% / 25% within 3 points | 75.00% / 25.00% | `make run-top-fairness` |
| The same with 4-line rows against 33-line rows | 75% / 25% within 3 points | 75.01% / 24.99% | `make run-top-fairness_mixed` |
| Victim at half the aggressor's weight, aggressor FP32 dim 512, 2,000-cycle latency, half its indices out of bounds, victim reserving 64 tags and 256 lines (TAG_RSV, LINE_RSV), share over 200,000 cycles after 20,000 | at least 45% | 88.52% | `make run-top-isolation` |
| The same with every quota register at its reset value, share over 25,000 cycles after 15,000 | at least 45% | 37.83%, a miss | `make run-top-isolation_rst` |
| Victim's read share while an aggressor's write responses wait 2,000 cycles, victim reserving 64 tags and 256 lines | at least 50%, a job every 5,000 cycles | read beats on 91.2% of cycles, a job in each of 10 slices | `make run-top-wr_slow` |
| The same with every quota register at its reset value | at least 50%, a job every 5,000 cycles | read beats on 4.6% of cycles, no job in 50,000 cycles, a miss | `make run-top-wr_slow_rst` |
| Mean bags of 1 to 3 rows, dimension 128 | no target | 61.6 bags per 1,000 cycles | `make run-top-mean_short` |
| Table bytes read for hot rows, cache off against cache on | at most a quarter with the cache on | 294,912 against 6,848 | `make run-top-cache_hot` |
| Read-bus utilization, update jobs, FP32 dim 128, SGD, bags of 32 uniform random indices over 1,048,576 rows, read and write latency 150 to 250 cycles, two queues in two domains | at least 85% | 100.0% | `make run-top-upd_util_sgd` |
| The same with row-wise Adagrad | at least 75% | 91.3% | `make run-top-upd_util_adagrad` |
| Two update domains weighted 3:1 on one-line rows with small reservations, share of read bytes over 200,000 cycles | 75% / 25% within 3 points | 74.74% / 25.26% | `make run-top-upd_fairness` |
| A gathering domain's read rate while another domain's one-line update rows (FP32 dim 16) wait 2,000 cycles for write responses, against its rate alone, every quota register at its reset value | at least 50% (the test's own bound) | 96.6% (0.966 against 1.000 beats a cycle) | `make run-top-upd_slow_wr` |
| The same with eight-line update rows (FP32 dim 128) | at least 50% (the test's own bound) | 20.3% (0.203 against 1.000 beats a cycle), a miss | `make run-top-upd_slow_wr_rows` |

The checks come from the same run, on a clean clone of a655a15 with an empty
HOME, which passed every step in 61 minutes on 8 cores beside a whole-block
timing run.

| Check | Target | Result | Command |
| --- | --- | --- | --- |
| Line coverage of rtl/units and rtl/common | 90% | 100.0% (2,032 points) | `make coverage` |
| Branch coverage | 90% | 99.9% (1,597 of 1,598 points; one branch of emp_regs line 740 missed) | `make coverage` |
| Cover points of the test plan | all hit | 31 of 31 | `make coverage` |
| Formal proofs | all pass | 20 tasks pass: 10 unbounded, 4 bounded at 8 to 11 cycles (emp_rdq at full size 11, up to a second burst on one ID), 6 covers reached | `make formal` |
| Mutants (deliberate test bugs on copies) | every one killed or proved equivalent, at most 2 waived | 105 run, 99 killed, 6 proved equivalent, none waived | `make mutants` |
| Reset from all-X in Icarus Verilog | registers and arrays without reset exactly as listed, every reset flop and output known, one job exact | pass (581 registers and arrays without reset, 2,455 reset flops) | `make xcheck` |

Outside CI, the synthesized emp_top (1,552,535 cells, the unit netlists of the
whole-block timing run of cc8177b) passes the same reset and job check from
all-X in `make xcheck-gl`.

The cache line protocol models (`make model`) pass with 92,260 states for the
message model and 4,768 for the pipeline model, and each of their seven rule
variants shows its counterexample.

### Seeds

CI runs every test on seed 1. `make regress` runs the top-level tests on
other seeds. It was last run whole on the RTL and testbench of 4eaf3b2, on a
shared 8-core machine beside a layout (first row). There seeds 2 to 9 ran the
43 top-level tests of that testbench (all but `init_states`), and seeds 10 to
17 ran `stress_long_s1` to `stress_long_s3`.

The RTL has not changed since, but the testbench of 1597901 adds `axi_reads`,
`axi_writes`, `quota_caps`, `array_unused`, `freeze_abort`, `write_err` and
`long_bags` and a new `dims`. These eight were run on seeds 2 to 9 (second
row), and the other 42 tests on seed 2 (third row), through `dv/regress.sh`,
which `make regress` calls:

| Runs | Passed | Failed | Wall time | Command | Version |
| ---: | ---: | ---: | ---: | --- | --- |
| 368 | 368 | 0 | 120 min | `TEST_JOBS=2 make regress JOBS=2` | 4eaf3b2 |
| 64 | 64 | 0 | 7 min | `TEST_JOBS=2 bash dv/regress.sh "2 3 4 5 6 7 8 9" "" <the eight>` | 1597901 |
| 42 | 42 | 0 | 9 min | `TEST_JOBS=2 bash dv/regress.sh 2 "" <the other 42>` | 1597901 |

The first two wall times include the build of the test binary, about 7 and 4
minutes. The whole target on 1597901 (424 runs) has not been run, so every run
of the 42 older tests on seeds 3 and up used the testbench of 4eaf3b2.

## Synthesis

Each unit is synthesized on its own with `make synth SYNTH_TOP=<unit>`, which
runs the OpenROAD flow's Yosys synthesis for ASAP7 and times the netlist in
OpenSTA at the WC corner against the 2,500 ps clock. Technology mapping uses
the ABC area script (`ABC_AREA` in `syn/config.mk`). Only data pins are timed,
because the reset net is not buffered before placement and OpenSTA here
accepts `set_ideal_network` but ignores it, so recovery and removal are left
to the layout report (Place and route). There is no wire load yet, so layout
will take some of the slack. Every unit port carries the 750 ps external
budget of `syn/constraints.sdc`, so the worst path of a unit often starts or
ends at a port, and the register-to-register figure is given as well. Levels
are counted on that register-to-register path. The version is the commit whose
RTL was synthesized. Plain `make synth` synthesizes the whole emp_top
in the same flow.

| Unit | Cells | RAM macros | Flops | WNS (ps) | Register to register (ps) | Levels | Synthesis time | Command | Version |
| --- | ---: | ---: | ---: | ---: | ---: | ---: | ---: | --- | --- |
| emp_regs | 89,546 | 0 | 14,250 | +448.4 | +1,179.2 | 35 | 2.6 min | `make synth SYNTH_TOP=emp_regs NUM_CORES=2` | 56fc350 |
| emp_abort | 255 | 0 | 64 | +1,621.1 | +2,281.5 | 3 | 0.3 min | `make synth SYNTH_TOP=emp_abort NUM_CORES=2` | f0d6de6 |
| emp_dfetch | 37,575 | 12 | 3,213 | +287.7 | +919.8 | 29 | 1.7 min | `make synth SYNTH_TOP=emp_dfetch NUM_CORES=2` | c9d98cc |
| emp_sched | 104,847 | 0 | 12,351 | +54.2 | +683.5 | 43 | 8.0 min | `make synth SYNTH_TOP=emp_sched NUM_CORES=2` | c9d98cc |
| emp_idx | 469,016 | 26 | 67,483 | +247.5 | +331.8 | 30 | 30.0 min | `make synth SYNTH_TOP=emp_idx SYNTH_HIERARCHICAL=1 NUM_CORES=2` | a655a15 |
| emp_rdq | 48,031 | 0 | 7,033 | +663.4 | +1,297.5 | 34 | 1.8 min | `make synth SYNTH_TOP=emp_rdq NUM_CORES=2` | 67d0530 |
| emp_rob | 83,542 | 66 | 12,320 | +184.4 | +628.3 | 11 | 3.8 min | `make synth SYNTH_TOP=emp_rob NUM_CORES=2` | c9d98cc |
| emp_cache | 59,802 | 42 | 8,231 | +895.4 | +895.4 | 16 | 2.0 min | `make synth SYNTH_TOP=emp_cache NUM_CORES=2` | 8309bfc |
| emp_deq | 414,556 | 23 | 24,803 | +965.4 | +1,186.7 | 31 | 15.6 min | `make synth SYNTH_TOP=emp_deq SYNTH_HIERARCHICAL=1 NUM_CORES=2` | c9d98cc |
| emp_red | 270,692 | 160 | 26,694 | +301.3 | +941.2 | 39 | 8.2 min | `make synth SYNTH_TOP=emp_red NUM_CORES=1` | 1e6f72d |
| emp_wr | 101,770 | 47 | 14,799 | +925.0 | +1,129.8 | 33 | 1.5 min | `make synth SYNTH_TOP=emp_wr NUM_CORES=1` | 6c8d385 |
| emp_fp32_mul | 5,454 | 0 | 187 | +720.6 | +1,211.1 | 32 | 0.6 min | `make synth SYNTH_TOP=emp_fp32_mul NUM_CORES=2` | f0d6de6 |
| emp_fp32_add | 2,244 | 0 | 211 | +1,013.4 | +1,340.2 | 29 | 0.5 min | `make synth SYNTH_TOP=emp_fp32_add NUM_CORES=2` | f0d6de6 |
| emp_fp32_recip | 9,118 | 0 | 1,826 | +1,230.3 | +1,885.3 | 18 | 0.7 min | `make synth SYNTH_TOP=emp_fp32_recip NUM_CORES=2` | f0d6de6 |
| emp_upd | 340,573 | 65 | 38,418 | +300.2 | +300.2 | 15 | 19.9 min | `make synth SYNTH_TOP=emp_upd NUM_CORES=2` | a091f51 |
| emp_fp32_sqrt | 6,264 | 0 | 1,449 | +1,195.3 | +1,839.0 | 14 | 0.6 min | `make synth SYNTH_TOP=emp_fp32_sqrt NUM_CORES=2` | a091f51 |
| emp_fp32_rcp | 9,589 | 0 | 1,935 | +1,219.8 | +1,907.9 | 14 | 0.5 min | `make synth SYNTH_TOP=emp_fp32_rcp NUM_CORES=2` | a091f51 |

Every unit and core meets the clock on its own. The RTL of every unit is
unchanged in logic since the version in its row: for the whole-block run of
a655a15 the other eight units were synthesized again and gave the same
cells, flops and slacks as their rows. Times are wall-clock times on a shared
machine, two units at a time. For the rows of 67d0530, cc8177b, a091f51,
c9d98cc, 56fc350, a655a15, 1e6f72d and 8309bfc they are the sum of the flow's
synthesis stages. The cc8177b rows and those of 56fc350, 1e6f72d and 8309bfc ran
beside a layout, and the a655a15 row beside a CI run. At cc8177b emp_idx, emp_rob and emp_deq
reset some control registers that had none before (design document, Reset).

The rows of 56fc350, a655a15 and 1e6f72d are of the slot checks on every
slot register write, the abort stop in emp_idx_out with array read pieces of
at most half a stream's ring, and the weighted zero rows of emp_red. emp_red's worst path now runs from its chunk input to
`red_chunk_ready` (+301.3 ps). Its earlier row (f0d6de6) was of the RTL
before the update path widened the row meta, so its flops are not comparable.

The rows of a091f51 and c9d98cc are of the update path. The RTL of emp_upd
and the two new cores is the same at c9d98cc (later commits change a comment
only). emp_upd was synthesized flat, and ABC peaked at 6.6 GB, so beside a
layout it may need `SYNTH_HIERARCHICAL=1`. emp_sched has the least slack of
any unit, +54.2 ps at an output (`sched_row_pop`), and its update table of
128 addresses is kept one flop per entry, because as an array it was taken
for a memory above the flow's 4,096-bit limit. The worst path of emp_rob
starts at the `wr_q_uroom` input, where one unbuffered inverter drives 25
loads before placement.

The emp_wr row of 6c8d385 is of the packers that take their group sizes from
the finish group and update lane counts. At full size both packers were
proven equivalent to the earlier ones with Yosys (`equiv_induct`), and the
row differs from the earlier one (101,931 cells, +930.7 ps) in mapping only.

The emp_cache row of 8309bfc is of the lookup pipeline with flop copies of
the stage 1 and install sets' state and queues that write their free tail
entry in every cycle (design document, Row cache). At c9d98cc the unit's
worst path ran from the `regs_s_inval_pending` input into a tag RAM address
(+815.6 ps). That input's worst path now has +1,024.9 ps, and the worst path
of the unit runs from the waiter RAM to an output queue entry (+895.4 ps).

Three rows changed with work that removed area the job does not need:

| Unit | Before | Cells before | Flops before | Cells now | Flops now |
| --- | --- | ---: | ---: | ---: | ---: |
| emp_deq | 32518d4, 32 binary32 multipliers for the INT8 scale | 504,052 | 25,616 | 409,371 | 24,055 |
| emp_regs | 1a53010, register fields through variable-offset selects | 93,633 | 13,683 | 81,737 | 13,747 |
| emp_idx | 9062021, line addresses in four flop banks | 521,719 | 76,013 | 448,447 | 65,577 |

emp_deq now applies the INT8 scale with emp_i8f32_mul, which forms the exact
product of q and the scale and rounds once. emp_regs decodes its per-queue,
per-domain and per-slot fields into write enables and AND-OR reads. emp_idx
keeps its line addresses in one RAM, and the design document gives its
storage by array with the reason for each array that stays in flops.

emp_idx and emp_deq are synthesized with `SYNTH_HIERARCHICAL=1`, because
their flat runs did not finish in earlier attempts (the flat emp_idx run was
stopped after 50 minutes in ABC, and on emp_deq ABC was killed after 32
minutes with 7.4 GB in use). They were not tried flat again, because a flat
ABC run next to the layout and the whole-block timing run did not fit this
machine's memory. The hierarchical run keeps every module larger than the
flow's minimum apart and maps the modules one at a time in at most 1.5 GB, so
constants and logic do not cross a kept module and these two cell counts are
higher than flat netlists would give.

In emp_red every RAM bank of the accumulator and the finish buffer has its
own address and enable flops, so no flop drives the pins of more than 16
macros before placement (design document, RAMs).

We chose the ABC area script after one comparison on emp_dfetch:

| ABC script | Cells | WNS (ps) | ABC time | ABC CPU time |
| --- | ---: | ---: | ---: | ---: |
| abc_speed (flow default) | 35,355 | +53.9 | 146 s | 121 s |
| abc_area | 39,340 | +154.6 | 126 s | 58 s |

### Whole block

`make sta-top` times the whole emp_top in OpenSTA at the WC corner against
the 2,500 ps clock. It links the netlist of every unit from `make synth`
(emp_idx and emp_deq with `SYNTH_HIERARCHICAL=1`, emp_red on one core) with
the top's own logic, which is synthesized with the units as black boxes.
Every path between two units is therefore timed from the flop that launches
it to the flop that captures it, and the 750 ps budgets of
`syn/constraints.sdc` apply to the ports of emp_top only. A unit is
synthesized again only when its RTL is newer than its netlist. The timing run
itself needs about 8 GB of memory, and the run below took 21 minutes on two
threads beside a CI run, the netlists already made. As in the unit runs, only data
pins are timed and there is no wire load. Recovery and removal are checked
only in a unit's layout, from the unit's `rst_n` port against the port
budget, so the reset tree from the synchronizer in emp_top to the units is
timed in no run, and neither are the clear pins of units that have not been
laid out.

| Figure | Result |
| --- | ---: |
| Standard cells | 2,023,307 |
| RAM macros | 441 |
| Flops | 229,618 |
| WNS | +331.8 ps |
| TNS | 0.0 ps |
| Failing endpoints | 0 |

The figures come from `make sta-top NUM_CORES=2` on the RTL of a655a15, with
emp_upd and its cores in the top's own netlist. The cells, macros and flops
of every unit equal its row in the table above. OpenSTA's setup check finds no
unclocked flop, no loop and no unconstrained endpoint. Nine of the ten worst
paths lie inside emp_idx and run from the walk pointer of queue 5 to the
in-use flags of the fetch stage, and one lies inside emp_upd:

| Slack (ps) | Levels | Starts in | Ends in | Startpoint | Endpoint |
| ---: | ---: | --- | --- | --- | --- |
| +331.8 | 30 | emp_idx | emp_idx | `u_idx/g_queue[5].u_walk/walk_ptr[1]` | `u_idx/u_fetch/in_use_all[49]` |
| +336.5 | 29 | emp_idx | emp_idx | `u_idx/g_queue[5].u_walk/walk_ptr[1]` | `u_idx/u_fetch/in_use_all[48]` |
| +337.5 | 13 | emp_top | emp_top | `u_upd.lane_group[0]` | `u_upd.u_items.rd_ptr[6]` |
| +340.3 | 30 | emp_idx | emp_idx | `u_idx/g_queue[5].u_walk/walk_ptr[1]` | `u_idx/u_fetch/in_use_all[19]` |
| +342.1 | 30 | emp_idx | emp_idx | `u_idx/g_queue[5].u_walk/walk_ptr[1]` | `u_idx/u_fetch/in_use_all[34]` |
| +342.3 | 30 | emp_idx | emp_idx | `u_idx/g_queue[5].u_walk/walk_ptr[1]` | `u_idx/u_fetch/in_use_all[4]` |
| +347.9 | 29 | emp_idx | emp_idx | `u_idx/g_queue[5].u_walk/walk_ptr[1]` | `u_idx/u_fetch/in_use_all[18]` |
| +349.8 | 31 | emp_idx | emp_idx | `u_idx/g_queue[5].u_walk/walk_ptr[1]` | `u_idx/u_fetch/in_use_all[109]` |
| +351.3 | 29 | emp_idx | emp_idx | `u_idx/g_queue[5].u_walk/walk_ptr[1]` | `u_idx/u_fetch/in_use_all[33]` |
| +351.5 | 29 | emp_idx | emp_idx | `u_idx/g_queue[5].u_walk/walk_ptr[1]` | `u_idx/u_fetch/in_use_all[3]` |

The handshakes between units that the unit runs could not time all meet the
clock with room:

| Path | Slack (ps) | Levels | From | To |
| --- | ---: | ---: | --- | --- |
| `axi_arready` into emp_rdq | +1,391.3 | 7 | `axi_arready` | `u_rdq/axi_araddr[29]` |
| `rdq_ctl_ready` into emp_sched | +1,609.2 | 21 | `u_rdq/next_valid` | emp_sched |
| `rdq_burst_ready` into emp_rob | +1,923.4 | 11 | `u_rdq/next_valid` | `u_rob/u_alloc.burst_laddr[18]` |
| `deq_line_ready` into emp_rob | +1,605.1 | 18 | `u_deq/skid_valid` | `u_rob/u_release.u_outq.mem[3][237]` |
| `sched_row_pop` into emp_idx | +668.2 | 44 | `u_sched/u_tag_acct.pool_base[1]` | `u_idx/u_out/g_rowq[9].cut` |
| `cache_lookup_ready` through emp_rob into emp_sched | +1,161.6 | 33 | `u_cache/u_sweep.state[1]` | emp_sched |
| Refusal rules to `apb_pslverr` (from emp_abort) | +1,079.9 | 21 | `u_abort/abort_q_stop[14]` | `apb_pslverr` |
| Refusal rules to `apb_pslverr` (from emp_dfetch) | +975.6 | 23 | `u_dfetch/ds_busy[24]` | `apb_pslverr` |
| `apb_pready` | +882.4 | 4 | `apb_penable` | `apb_pready` |

The path from `sched_row_pop` now ends at the cut flag of emp_idx_out's row
buffers, which the pop of a converted FAULT sets, and it is the tightest path
between two units.

The first run (RTL f0d6de6) failed at one endpoint, `apb_pready`, by
61,216.4 ps. PREADY was gated by the synchronized reset, which before
placement is one unbuffered net to the 34,902 reset pins of the block, and
after placement would have put the insertion delay of the whole reset tree in
front of the APB output. PREADY now takes its own copy of the synchronizer's
last stage (design document, emp_regs), and the path meets the clock.

## Place and route

The whole emp_top, 1.55 million cells in the whole-block timing run, is far
past what this flow can place and route on an 8-core machine with 24 GB, so it
is laid out unit by unit. Each unit is its own top, with the OpenROAD flow
scripts on ASAP7, the same `syn/config.mk` and `syn/constraints.sdc`, the
2,500 ps clock and the WC and BC corners. Plain `make pnr` lays out every unit
of emp_top in turn, smallest first, goes on past a unit that fails, prints
every unit's row at the end and fails if any unit missed or stopped. `make pnr
PNR_TOP=<unit>` lays out one unit. Each row is read from the routed database
with propagated clocks and extracted parasitics, and the report fails unless
every signal net is routed, the detailed router ends with no violation, and
setup, hold, recovery and removal slack are non-negative at both corners. It
also fails if any clear or preset pin that is not tied off lacks a recovery or
a removal check at either corner. In a unit run `rst_n` stands for the
synchronized reset and keeps the port budget, so these checks time the unit's
own reset tree. `make pnr-report PNR_TOP=<unit>` prints the row again from a
finished run. A copy of the repository without git history gives its RTL
version in `PNR_COMMIT`.

Detailed routing keeps the whole unit in memory, and its peak grows with the
die as well as with the cells. The largest units routed here, 40,000 to 49,000
cells on cores of 15,000 to 31,000 um2, peaked at 14 to 18 GB, and the reduced
emp_cache at 128 sets (31,495 cells on a 75,700 um2 core) passed 19 GB early
in its first iteration. Units past 40,000 cells are therefore laid out at
reduced sizes, which the define `EMP_REDUCED` in `rtl/include/emp_defs.vh`
gives to the units of `EMP_REDUCED_UNITS` in `syn/config.mk` (emp_regs,
emp_sched, emp_rob, emp_idx, emp_cache, emp_red and emp_wr). Their logic per
queue, domain, slot, set, MSHR, lane and group element is that of the full
size, with fewer copies and narrower indices. emp_abort, emp_dfetch and
emp_rdq are laid out at full size, and so are emp_upd and emp_deq, which have
no reduced build (below). The reduced build is used only by `make pnr`. No
test or proof runs at it, except the RAM mapping testbench, which also checks
the array shapes that the reduced units keep in macros. The top's own logic
(the reset synchronizer and the wiring between units) is not laid out on its
own.

| Count | Full size | Reduced |
| --- | ---: | ---: |
| Queues | 16 | 4 (2 in emp_idx) |
| Domains | 8 | 2 |
| Table slots | 32 | 8 |
| DWRR windows | 16 | 4 |
| Job slots | 64 | 16 (8 in emp_idx) |
| Descriptor slots | 32 | 8 (4 in emp_idx) |
| Read tags | 256 | 64 |
| Reorder lines | 512 | 64 |
| Stage lines | 256 | 64 (32 in emp_idx) |
| Update entries | 128 | 32 |
| Cache sets | 256 | 64 |
| Cache MSHRs | 32 | 8 |
| Reduction lanes | 32 | 4 |
| Elements of a finished group | 8 | 2 |
| Words of an update group, as emp_wr takes them | 16 | 4 |

An array that is a RAM macro at full size stays a macro in the reduced build,
although it may then hold less than the RAM wrapper's flop limit of 4,096
bits. Those instances pass the wrapper a lower limit (`FLOP_MAX_BITS`):
emp_rob for its free list, line links, tag RAM and row links, emp_cache for
its tag, fill, waiter and output queue RAMs, emp_wr for its job slot RAMs and
emp_idx for its four RAMs. In flops they would add 13,454 cells to the
layout synthesis of emp_rob and about 24,000 to that of emp_cache.

emp_idx is laid out with two queues (`EMP_TWO_QUEUES`, set for the units of
`EMP_TWO_QUEUE_UNITS`), because at four its layout synthesis was still
165,514 cells, and `rtl/include/emp_idx_defs.vh` gives it the smallest
per-queue buffers that keep their full-size logic. Two queues still exercise
every queue arbiter and the cut of one queue's jobs beside the other's
traffic, but each round robin and each select over queues or streams is one
level shallower than at four.

| emp_idx buffer | Full size | Layout build |
| --- | ---: | ---: |
| Entries per stream | 6 | 3 |
| Bag records per queue | 16 | 2 |
| Row items per queue | 4 | 2 |

Input delays are measured from the clock arrival at one of the unit's own
register clock pins, because the blocks that drive a unit sit on the same
clock tree. Measured from the ideal edge, every input-fed endpoint needed 300
to 450 ps of hold buffers at WC after CTS.

| Unit | Size | Cells | RAM macros | Core area (um2) | Utilization | Setup WNS at WC (ps) | Setup TNS at WC (ps) | Hold WNS at BC (ps) | Hold WNS at WC (ps) | Recovery WNS at WC (ps) | Removal WNS at BC (ps) | Removal WNS at WC (ps) | Router DRC | Met | Command | Version |
| --- | --- | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | --- | --- | --- |
| emp_abort | full | 393 | 0 | 97 | 52.4% | +1,487.1 | 0.0 | +33.2 | +34.0 | +1,542.9 | +33.4 | +34.0 | 0 | yes | `make pnr PNR_TOP=emp_abort NUM_CORES=1` | 05d64f5 |
| emp_sched | reduced | 25,137 | 0 | 8,113 | 42.3% | +231.1 | 0.0 | +20.0 | +21.2 | +1,157.8 | +25.6 | +24.9 | 0 | yes | `make pnr PNR_TOP=emp_sched NUM_CORES=4` | 702eff1 |
| emp_cache | reduced | 33,231 | 37 | 35,436 | 57.2% | +541.2 | 0.0 | +21.2 | +13.2 | +1,218.6 | +34.2 | +18.3 | 0 | yes | `make pnr PNR_TOP=emp_cache NUM_CORES=4` | eac7ac8 |
| emp_rob | reduced | 40,639 | 33 | 30,933 | 33.0% | +157.3 | 0.0 | +17.0 | +20.1 | +1,331.8 | +52.2 | +69.6 | 0 | yes | `make pnr PNR_TOP=emp_rob NUM_CORES=3` | e118572 |
| emp_dfetch | full | 45,900 | 12 | 18,709 | 34.3% | +165.3 | 0.0 | +10.3 | +24.7 | +1,157.8 | +24.9 | +24.7 | 0 | yes | `make pnr PNR_TOP=emp_dfetch NUM_CORES=4` | 7b33c4d |
| emp_regs | reduced | 46,483 | 0 | 14,088 | 43.0% | +93.3 | 0.0 | +29.2 | +38.3 | +1,052.4 | +34.1 | +38.3 | 0 | yes | `make pnr PNR_TOP=emp_regs NUM_CORES=2` | 1308295 |
| emp_rdq | full | 49,236 | 0 | 15,926 | 41.9% | +83.8 | 0.0 | +31.9 | +28.7 | +1,061.5 | +31.9 | +28.7 | 0 | yes | `make pnr PNR_TOP=emp_rdq NUM_CORES=4` | e53b681 |

Every row has every net routed. The report checked recovery and removal at 64
clear and preset pins of emp_abort, 540 of emp_sched, 803 of emp_cache, 293 of
emp_rob, 838 of emp_dfetch, 2,727 of emp_regs and 1,835 of emp_rdq. Where the
worst removal slack equals the worst hold slack, the worst hold check is a
removal check. Detailed routing of emp_rob took 44 minutes on three threads at
a peak of 18.2 GB, and that of emp_dfetch peaked at 16.0 GB on four threads.

Each row is of the version given, and no file of the unit itself has changed
since. The shared definitions have changed in their reduced values only, and
the RAM wrapper has gained its flop limit parameter with the old value as
default. emp_rdq was not laid out again, because neither change touches its
build. emp_regs was not laid out again either, and its reduced build now has
64 reorder lines against the 128 of its row, so its line counts are one bit
narrower than in the layout above.

The other units have no routed layout, and plain `make pnr` fails on them.
The table gives how far each got on this machine and its best figure.

| Unit | Size | Cells | RAM macros | Furthest stage | Best figure | Command | Version |
| --- | --- | ---: | ---: | --- | --- | --- | --- |
| emp_wr | reduced | 54,773 in the layout synthesis, 63,950 after clock tree synthesis | 46 | global routing | global routing with no overflow. Clock tree synthesis added 5,083 hold buffers at 1,065 endpoints, and detailed placement after global routing found no site for 7 of the 24 buffers that its repair added | `make pnr PNR_TOP=emp_wr NUM_CORES=4` | eac7ac8 |
| emp_idx | reduced, two queues | 48,233 in the layout synthesis, 56,626 after global routing | 24 | global routing | global routing with no overflow on a 22,796 um2 core, setup slack +164.8 ps at WC in the flow's estimate. Its detailed routing has not completed | `make pnr PNR_TOP=emp_idx NUM_CORES=4` | 89ee630 |
| emp_red | reduced | 79,960 in the layout synthesis | 32 | synthesis | layout synthesis WNS +460.8 ps at WC, 10,947 flops | `make pnr PNR_TOP=emp_red` | not run |
| emp_upd | full | 340,573 in synthesis | 65 | synthesis | synthesis WNS +300.2 ps at WC (Synthesis) | `make pnr PNR_TOP=emp_upd` | not run |
| emp_deq | full | 414,556 in synthesis | 23 | synthesis | synthesis WNS +965.4 ps at WC (Synthesis) | `make pnr PNR_TOP=emp_deq` | not run |

emp_cache is laid out at 64 sets and 8 MSHRs (design document, Row cache),
with the lookup pipeline that takes the stage 1 decision off the long paths.
The layout of the RTL before that pipeline (a655a15, full size, 72,107 cells)
routed with setup WNS -56.9 ps and TNS -1,026.5 ps and hold WNS -5.3 ps at WC,
on paths from `regs_s_inval_pending` and the fill engine's line address
through the stage 1 decision into the read queue and the RAM ports. Since then
emp_cache repairs setup to 100 ps and hold to 25 ps of margin
(`syn/config.mk`), because its slack fell by about 60 ps from global to
detailed routing in that run. With the new pipeline, detailed routing of the
full size (7b33c4d, 73,115 cells) grew past 24 GB, and at 128 sets on a 40%
core of 75,700 um2 it passed 19 GB about 15% into its first iteration, so both
were stopped. At 64 sets the data RAMs hold a quarter of their full-size words
in smaller macros, and the unit gets a 55% core with 3 um macro halos. The
first run of that floorplan routed with no violation but failed the flow's
final power grid check, because its cell rows started 2 um from the macros and
left a 2 um strip of rows between two macros with no VSS strap. With its rows
starting 3 um from the macros the run in the table meets every target. Its
detailed routing took 42 minutes on four threads at a peak of 14.4 GB.

emp_dfetch takes every slot's table extent from emp_regs, about 8,700 pins, so
it gets a 30% core with a pin on every edge track, and its twelve descriptor
RAM macros are placed in the middle of the core by
`syn/macros_emp_dfetch.tcl`. Placed by the macro placer, they stood against
the left and bottom edges, and global routing overflowed by 3,714 where the
pins there had to pass them. Two earlier runs of the same RTL were killed for
memory in detailed routing, each beside another large run. The reduced emp_rob
has 33 small macros, so it gets a 30% core, where with their 5 um halos they
cover about half of it. With 2 um halos clock tree synthesis found no site for
one leaf buffer among its RAMs.

emp_wr was laid out twice at the reduced counts. In both runs clock tree
synthesis added thousands of hold buffers, many of them in chains behind
input ports, and detailed placement could not place all of them. The first
run (497a622, with update groups of 16 words and 70,185 cells) had 2,633 hold
buffers for 643 endpoints and no site for 57. For the second the unit's cells
were placed at a density of 0.45 and update groups were cut to 4 words. Its
clock tree step placed every buffer, but the repair after global routing
left 7 unplaced. The RAM macros of emp_wr need 50 ps of hold at their pins,
and why so many endpoints need this much hold repair was not traced further.
About half of the reduced emp_wr is its 64-byte line datapath, which no count
touches: the prefetch of each beat queue, the bypass and merge of the bag
packer, the rotate and merge of the row packer and the W data select.

emp_red at the reduced counts (4 lanes, groups of 2 elements) is still
79,960 cells, past what detailed routing here holds, so it was not laid out.
Its FP32 adders, multipliers and max units are about 37,000 cells, and the
FIFOs that carry the full row meta beside each chunk about 22,000, which no
count reduces. A reduced lane count was also tried for emp_upd and emp_deq,
and it left 136,000 and 108,000 cells, because the scalar chain of emp_upd
(45,000 cells) and the line datapath of emp_deq (64,000 cells) do not shrink
with the lanes. Neither change was kept, and both units have no reduced
build. Laying out these three units here needs them split into smaller
layout blocks, with their FP32 cores as macros, which the flow configuration
does not do.

`make gls GLS_TOP=<unit>` runs the routed netlist and the RTL under the unit's
own testbench on the same seed, and both must pass and print the same lines.
By default the standard cells are built from their Liberty functions. With
`GLS_CELLS=kit` they are the kit's own UDP models, with a 1 ps delay on each
flop output, because Verilator 5.052 updates a sequential UDP with a blocking
assignment and a flop could otherwise pass its new value on within the same
clock edge. The design document (Gate-level simulation) gives the cause and a
two-flop case that shows it. The RAM macros use the models in `syn/models`
either way. The gate-level run has no delays and leaves out the bound
checkers.

| Unit | Netlist | Cells | Seed | Result | Wall time | Command | Version |
| --- | --- | --- | ---: | --- | --- | --- | --- |
| emp_rdq | Routed | Liberty functions | 1 | Passes, matches RTL | 3 min | `make gls GLS_TOP=emp_rdq JOBS=3` | e53b681 |
| emp_rdq | Routed | Kit models | 1 | Passes, matches RTL | 47 min | `make gls GLS_TOP=emp_rdq GLS_CELLS=kit JOBS=2` | e53b681 |
| emp_dfetch | Routed | Liberty functions | 1 | Passes, matches RTL | 2 min | `make gls GLS_TOP=emp_dfetch JOBS=2` | 7b33c4d |
| emp_dfetch | Routed | Kit models | 1 | Passes, matches RTL | 8 min | `make gls GLS_TOP=emp_dfetch GLS_CELLS=kit JOBS=2` | 7b33c4d |
| emp_abort | Routed | Liberty functions | 1 | Passes, matches RTL | under 1 min | `make gls GLS_TOP=emp_abort JOBS=2` | 05d64f5 |
| emp_wr | Synthesized | Liberty functions | 1 | Passes, matches RTL | not recorded | `make gls GLS_TOP=emp_wr GLS_NETLIST=<its 1_2_yosys.v>` | c790e1d |
| emp_wr | Synthesized | Kit models | 1 | Passes, matches RTL | 110 min | `make gls GLS_TOP=emp_wr GLS_NETLIST=<its 1_2_yosys.v> GLS_CELLS=kit JOBS=1` | 531bb55 |

The routed netlists are the ones in the layout table above, read from
`6_final.v` under `build/pnr`. On the kit models the netlist ran the
whole testbench (about 94,600 clock cycles with 50,711 row beats, 2,442 beats
with an error response and two resets in mid-traffic) in 47 minutes with its
build, beside a CI run. The largest process was Verilator itself at 2.1 GB,
which stays resident while the two compiler jobs run beside it. On the
Liberty functions the build and run took 3 minutes. The routed units at
reduced size have no gate-level run, because the unit testbenches are built
at full size.

## Known issues

- Plain `make pnr` fails. emp_abort, emp_sched, emp_cache, emp_rob,
  emp_dfetch, emp_regs and emp_rdq are routed and meet every layout target,
  the reduced ones at the counts of Place and route. emp_wr was laid out twice
  at the reduced counts, and both times detailed placement found no site for
  some of the hold buffers behind its input ports. emp_idx, with two queues,
  routes globally with no overflow, and its detailed routing has not
  completed. emp_red (79,960 cells at the reduced counts), emp_upd and emp_deq
  (no reduced build) were not laid out, because they are past what detailed
  routing here can hold. Their best figures are in Place and route.
- emp_rdq and emp_regs were not laid out again after the shared definitions
  gained further reduced counts and the RAM wrapper its flop limit parameter.
  The reduced emp_regs now has 64 reorder lines against the 128 of its routed
  row. Plain `make synth` of the whole emp_top was not run again after the
  emp_cache lookup change, nor after emp_wr's packers were written over the
  finish group count (its own full-size synthesis was). The reduced build of
  `make pnr` is not simulated or proved, apart from the RAM shapes it keeps in
  macros, and the routed units at reduced counts have no gate-level run.
- The whole emp_top is timed only before placement, as unit netlists joined
  by the top's own logic (`make sta-top`), with setup checked at WC and no
  wire load. Recovery and removal are timed only in unit layouts, so the
  reset tree from emp_rst_sync to the units is timed in no run, and the clear
  pins of units without a routed layout in none either.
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
  size (four tags and two domains, with the sub-IDs and burst lengths as
  built). At full size it is bounded at 11 cycles, which reaches the first
  beat of a second burst on one ID. Longer runs of bursts on one ID at full
  size are checked only in simulation. At full size k-induction had not
  finished after 20 minutes, and at eight tags after five.
- emp_rob is proved unbounded only at a reduced size (four lines, four tags,
  two domains), by k-induction with invariants that walk the free list and
  the per-domain lists. At full size it is bounded at 10 cycles, because the
  walks grow with the lines (at eight lines the induction had not finished
  in 15 minutes). emp_sched_acct is unbounded at a reduced size and bounded
  at 8 cycles at full size.
- The equivalence proofs of mutants M50 and M52 (pad bits of the
  macro-mapped RAM wrappers) are run at 130 bits by 32 words only. The one
  macro shape of emp_ram_1rw in the design (512 bits by 256 words) has no pad
  bits, so M50 changes nothing there. The emp_ram_1r1w shapes with pad bits,
  such as the finish buffer's 256 bits by 32 words, have no proof of M52.
- `make xcheck` compares the registers and arrays without reset with its list
  by module and register name only. Bits of a listed register that lose their
  reset, in any instance or array word, pass. That a listed register is never
  read before it is written is argued in the design document (Reset) and not
  checked. An X from such a register is seen only if it reaches a reset flop or
  a port during the one job, in the RTL run and in the netlist run of
  `make xcheck-gl` alike, and Icarus takes the else branch of an `if` on X, so
  some X that a netlist would show can vanish in the RTL run.
- With every quota register at its reset value the victim of the isolation
  workload keeps 37.83% of read bytes, below the requirements' 45%
  (`isolation_rst`), because the slow aggressor takes the shared tags and
  lines and holds them for its latency. A victim whose reservation covers its
  latency window meets the target (interface specification, Performance).
- With every quota register at its reset value the victim of the `wr_slow`
  workload reads on 4.6% of cycles and finishes no job in 50,000 cycles,
  against 50% and a job every 5,000 cycles (`wr_slow_rst`).
- Beside another domain's eight-line update rows whose write responses take
  2,000 cycles, a gathering domain without a reservation keeps 20.3% of its
  read rate alone, below 50% (`upd_slow_wr_rows`).
- In the long random tests, the domain with 300 to 2,000 cycle table latency
  reads far less than its maximums over the mean latency (0.083 beats a cycle
  on seed 1 and 0.040 on seed 15 while the rounds run). In-order release and
  per-ID read order hold its lines and tags for close to the longest latency,
  and it draws on the shared pool only while it holds the DWRR turn. The
  expected figures are derived in the verification document (Slow domain in
  the long random test). It is not one of the stated targets, and no defect
  was found behind it.
- Yosys 0.69 runs `opt_clean` of a large module on worker threads, and on the
  flattened emp_top that now and then removes a different set of cells or
  crashes. `make elab` and `make xcheck` run Yosys on one thread for this
  reason. The flow's synthesis still runs it threaded, and whether it is
  affected there has not been tested.
- `cpl_response` checks IRQ_STATUS against the record responses with 16
  cycles of slack, looser than the three clock edges of the interface
  specification (Completion record).
- Verilator counts line coverage only in procedural blocks, so continuous
  assignments are not part of the line figure.
- The update path is not yet closed as release 1.0 was. Of the units it
  changed, emp_abort, emp_sched, emp_regs, emp_dfetch, emp_rob and emp_cache
  are routed, the rest are not (Place and route), no mutant has been drawn
  from the new lines, the update test plan has no cover points in the coverage
  count (the emp_sched checker's cover points for a blocked head released by a
  freed entry and for an entry claim under DWRR are checked only by the sched
  unit test), and the update tests ran on seed 1 in CI only (by hand also
  `upd_stress` on two more seeds, `upd_adagrad` on one, `upd_split_werr` on
  three and `unit-upd` on seven).
- Updates of one row from two queues or two domains are checked at the top
  level only with values whose result does not depend on their order (small
  integer gradients under scatter-add), because the order is free. A reset
  while a row is written in two bursts is not checked at the top level.
  `upd_reset` takes the memory that the reset left as the model's new image.
- The specification leaves a failed row write's bytes unspecified, and the
  reference model keeps the old bytes, as the testbench memory does. A design
  that wrote something else there would be within the specification and still
  fail the memory check.
- A stream of writes to one slot's registers, each within about four cycles
  of the last, keeps restarting the formation of that slot's invalidation
  extent and so delays its offer to the cache. Lookups in the slot bypass the
  cache meanwhile, so no stale line hits.
- emp_upd holds a new GRAD back while an Adagrad gradient's squares are still
  being reduced (about 45 cycles after its last line) if the new one is also
  Adagrad or of the same domain. Only bags shorter than that lose throughput.
  A domain issues at most one update row every three cycles, which limits a
  domain alone on rows of one or two lines.
- The abort stop tests (`abort_slow_rows`, `abort_random_stop`,
  `upd_abort_stop`, `abort_faults`) check the AR channel against their own
  bound of 80 edges after the ABORT write, because the interface states the
  stop at the grant (no read issued from edge 3) and gives no figure at AR.
  The grant bound itself is asserted in every top-level test by the bound
  checker `emp_abort_stop_chk`. The 1,000 cycles they allow from the queue's
  last read beat to ABORT_DONE are also their own figure.
- The isolation workloads (`isolation`, `isolation_rst`) draw their uniform
  random rows from a pool of 4,096 rows of the 1,048,576-row table. With the
  cache off this does not change the bus figures, but the tests do not reach
  the whole table.
- `unit-regs` needs at least five invalidation requests while an offer waits,
  a count that depends on the random history. It passes on seed 1, which CI
  runs, and fell short on seed 4 of seeds 1 to 10.
- No mutant has been drawn from the lines changed by the zero-row, slot
  check and abort stop mends (emp_red, emp_regs, emp_regs_apb, emp_idx_out,
  emp_idx_walk). The mutants on the lines around them were moved with their
  text unchanged.

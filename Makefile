# Emplectite-EGR build and test entry points.
SHELL     := /bin/bash
BUILD     ?= build
VERILATOR ?= verilator
JOBS      ?= $(shell nproc)
SEED      ?= 1
RTL_F     := rtl/emp_top.f
RTL_FMT   := $(wildcard rtl/units/*.v rtl/common/*.v rtl/top/*.v rtl/include/*.vh)
RTL_SRC   := $(wildcard $(shell grep -v "^+" $(RTL_F)) rtl/include/*.vh)

# Verilator's run-once code (constructors, settle, coverage setup) is compiled
# at -O0 and the rest at -O1. GCC takes minutes at -O1 on the coverage setup
# of the top level, and the run-once code is too small a part of a run to gain.
SIMFLAGS  := --binary --timing --assert -j $(JOBS) -Wno-fatal -Wno-lint -Wno-style \
             -Wno-TIMESCALEMOD -Irtl/include --x-assign unique --x-initial unique \
             -CFLAGS -std=c++17 -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_GLOBAL=-O1 -MAKEFLAGS OPT_SLOW=-O0
RUNFLAGS  := +verilator+rand+reset+2 +verilator+seed+$(SEED) +SEED=$(SEED)

UNIT_TESTS := $(sort $(notdir $(wildcard dv/unit/*)))
-include dv/tb/tests.mk
PY_TESTS   := $(sort $(basename $(notdir $(wildcard dv/py/test_*.py))))
ALL_TESTS  := $(UNIT_TESTS:%=unit-%) $(TOP_TESTS:%=top-%) $(PY_TESTS:%=py-%)

.PHONY: all ci lint test elab model mutants clean
all: lint test elab

# What CI runs
ci: lint elab xcheck test formal mutants coverage

# Lint: Verilator -Wall and slang on the shipped build, and Verible's
# formatting of every RTL file under rtl/verible.flags
lint:
	$(VERILATOR) --lint-only -Wall -Irtl/include -f $(RTL_F) rtl/lint_waivers.vlt --top-module emp_top
	slang -q --top emp_top -f $(RTL_F) --error-limit 20
	@command -v verible-verilog-format >/dev/null || { echo "verible-verilog-format not found"; exit 1; }
	@unformatted=0; for f in $(RTL_FMT); do \
	  verible-verilog-format --flagfile=rtl/verible.flags --verify $$f >/dev/null 2>&1 || { echo "not formatted: $$f"; unformatted=1; }; \
	done; exit $$unformatted
	@echo "lint clean"

# Yosys elaboration: no latch, loop, undriven or multiply driven net
# Yosys 0.69 splits opt_clean of a large module over worker threads, and on
# the flattened emp_top that now and then removes a different set of cells or
# crashes. YOSYS_MAX_THREADS=1 keeps it on one thread.
elab:
	mkdir -p $(BUILD)/elab
	TMPDIR=/tmp YOSYS_MAX_THREADS=1 yosys -q -l $(BUILD)/elab/yosys.log -s syn/elab.ys
	@echo "elab clean"

test:
	BUILD=$(BUILD) bash dv/run_tests.sh $(ALL_TESTS)

# Unit tests: dv/unit/NAME/files.f with top module tb_NAME, optional extra
# Verilator flags in build.args
.SECONDEXPANSION:
$(BUILD)/unit/%/Vtb: dv/unit/%/files.f $(RTL_SRC) $$(wildcard dv/unit/$$*/*) $(wildcard dv/checkers/*.sv)
	$(VERILATOR) $(SIMFLAGS) $$(cat dv/unit/$*/build.args 2>/dev/null) -f dv/unit/$*/files.f --top-module tb_$* -Mdir $(BUILD)/unit/$* -o Vtb >$(BUILD)/unit-$*.build.log 2>&1 || (tail -n 40 $(BUILD)/unit-$*.build.log; exit 1)

# RUN_ONLY=1 runs a test binary as it is, without building it first
run-unit-%:
	@mkdir -p $(BUILD)/unit
	$(if $(RUN_ONLY),,$(MAKE) --no-print-directory $(BUILD)/unit/$*/Vtb)
	cd $(BUILD)/unit/$* && ./Vtb $(RUNFLAGS) $$(cat $(CURDIR)/dv/unit/$*/run.args 2>/dev/null)

# Python checks: dv/py/test_NAME.py
run-py-%:
	python3 dv/py/$*.py

# emp_top under Icarus Verilog from an all-X start, then one BF16 sum job
# against the reference model
.PHONY: xcheck
xcheck:
	BUILD=$(BUILD) bash dv/xcheck/run.sh

# Murphi models of the cache line protocol (outside CI)
model:
	BUILD=$(abspath $(BUILD)) bash dv/murphi/run.sh

mutants:
	BUILD=$(BUILD) MUTANT_JOBS=$(JOBS) bash dv/mutants/run.sh
	BUILD=$(abspath $(BUILD)) bash dv/mutants/prove.sh

# SymbiYosys proofs of dv/formal, bounded or unbounded as each .sby states
.PHONY: formal
formal:
	BUILD=$(abspath $(BUILD)) FORMAL_JOBS=$(JOBS) bash dv/formal/run.sh

# Every top-level test on eight seeds besides CI's, and the long random tests
# on eight more (outside CI). init_states is left out, because it runs its own
# 16 initial states whatever SEED says.
REGRESS_SEEDS      ?= 2 3 4 5 6 7 8 9
REGRESS_LONG_SEEDS ?= 10 11 12 13 14 15 16 17
REGRESS_TESTS      := $(filter-out init_states,$(TOP_TESTS))

.PHONY: regress
regress:
	BUILD=$(BUILD) JOBS=$(JOBS) bash dv/regress.sh "$(REGRESS_SEEDS)" "$(REGRESS_LONG_SEEDS)" $(REGRESS_TESTS)

# Line and branch coverage of rtl/units and rtl/common over the unit and
# top-level tests, and the cover points of dv/checkers/emp_cover.sv
.PHONY: coverage
coverage:
	BUILD=$(BUILD)/coverage SIMFLAGS="$(SIMFLAGS)" RUNFLAGS="$(RUNFLAGS)" \
	  JOBS=$(JOBS) python3 dv/coverage/run.py $(UNIT_TESTS:%=unit-%) $(TOP_TESTS:%=top-%)

# Synthesis on ASAP7 with the OpenROAD flow, then size and WC setup timing
# from OpenSTA. SYNTH_TOP picks a smaller top from the same file list.
SYNTH_TOP  ?= emp_top
SYNTH_DIR  := $(abspath $(BUILD)/synth)
NUM_CORES  ?= 4

# The flow makes 1_2_yosys.v and 1_2_yosys.sdc in one recipe without a
# grouped target, so under -j it runs the whole synthesis twice. We call it
# with -j1.
FLOW_MAKE   = $(MAKE) -j1 --no-print-directory -f $(FLOW_HOME)/Makefile \
              DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(SYNTH_DIR) \
              DESIGN_NAME=$(SYNTH_TOP) NUM_CORES=$(NUM_CORES)

.PHONY: synth
synth:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	TMPDIR=/tmp $(FLOW_MAKE) synth
	$(FLOW_MAKE) run RUN_SCRIPT=$(CURDIR)/syn/synth_report.tcl RUN_LOG_NAME_STEM=synth_report \
	  OPENROAD_EXE=$$(command -v sta)

# Layout on ASAP7 with the OpenROAD flow to the final stage, every unit of
# emp_top as its own top, smallest first, or only PNR_TOP. Each unit prints
# its table row, and the rows of all units end the run, which fails if any
# unit misses or stops. pnr-report prints a row again from a finished layout.
# A copy without git history names its RTL version in PNR_COMMIT.
PNR_UNITS  := emp_abort emp_sched emp_dfetch emp_regs emp_rdq emp_rob emp_cache \
              emp_wr emp_idx emp_red emp_upd emp_deq
PNR_TOP    ?=
PNR_LIST   := $(or $(PNR_TOP),$(PNR_UNITS))
PNR_DIR    := $(abspath $(BUILD)/pnr)
PNR_COMMIT ?= $(shell git log -1 --format=%h -- rtl 2>/dev/null)
PNR_MAKE    = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
              DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(PNR_DIR) \
              DESIGN_NAME=$(PNR_TOP) NUM_CORES=$(NUM_CORES) EMP_LAYOUT=1
PNR_ROW     = $(PNR_DIR)/reports/asap7/$(1)/base/pnr_row.md

.PHONY: pnr pnr-unit pnr-report pnr-check
pnr-check:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }

pnr: pnr-check
	@status=0; \
	for unit in $(PNR_LIST); do \
	  rm -f $(call PNR_ROW,$$unit); \
	  $(MAKE) --no-print-directory pnr-unit PNR_TOP=$$unit || status=1; \
	done; \
	echo; \
	cat $(PNR_DIR)/pnr_header.md 2>/dev/null; \
	for unit in $(PNR_LIST); do \
	  cat $(call PNR_ROW,$$unit) 2>/dev/null || echo "| $$unit | no row: the flow or its report stopped |"; \
	done; \
	exit $$status

pnr-unit: pnr-check
	@test -n "$(PNR_TOP)" || { echo "PNR_TOP is not set, for example PNR_TOP=emp_wr"; exit 1; }
	TMPDIR=/tmp $(PNR_MAKE) finish
	$(MAKE) --no-print-directory pnr-report

pnr-report: pnr-check
	@test -n "$(PNR_TOP)" || { echo "PNR_TOP is not set, for example PNR_TOP=emp_wr"; exit 1; }
	PNR_COMMIT=$(PNR_COMMIT) PNR_ROW=$(call PNR_ROW,$(PNR_TOP)) PNR_HEADER=$(PNR_DIR)/pnr_header.md \
	  $(PNR_MAKE) run \
	  RUN_SCRIPT=$(CURDIR)/syn/pnr_report.tcl RUN_LOG_NAME_STEM=pnr_report

# Gate-level run of a unit's routed netlist under the unit's own testbench,
# on cells built from their Liberty functions or on the kit's UDP models
GLS_TOP   ?=
GLS_CELLS ?= liberty

.PHONY: gls
gls:
	@test -n "$(GLS_TOP)" || { echo "GLS_TOP is not set, for example GLS_TOP=emp_wr"; exit 1; }
	BUILD=$(BUILD) PNR_DIR=$(PNR_DIR) JOBS=$(JOBS) SEED=$(SEED) GLS_CELLS=$(GLS_CELLS) bash syn/gls.sh $(GLS_TOP)

# Setup timing of the whole emp_top in OpenSTA, over one netlist per unit and
# the top's own glue synthesized with the units as black boxes. A unit is
# synthesized again only when its RTL is newer than its netlist. Up to two
# units run in parallel under make -j2.
STA_UNITS    := emp_regs emp_abort emp_dfetch emp_sched emp_idx emp_rdq emp_rob \
                emp_cache emp_deq emp_red emp_wr
STA_HIER     := emp_idx emp_deq
STA_ONE_CORE := emp_red
STA_DIR      := $(abspath $(BUILD)/sta)
STA_GLUE     := $(SYNTH_DIR)/results/asap7/emp_top/glue/1_2_yosys.v
STA_SYNTH    := $(STA_UNITS:%=$(SYNTH_DIR)/results/asap7/%/base/1_2_yosys.v)
STA_NETLISTS := $(STA_UNITS:%=$(STA_DIR)/%.v) $(STA_DIR)/emp_top.v
STA_FLOW      = $(MAKE) -j1 --no-print-directory -f $(FLOW_HOME)/Makefile \
                DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(SYNTH_DIR) \
                DESIGN_NAME=emp_top NUM_CORES=$(NUM_CORES)

.PHONY: sta-top
sta-top: $(STA_NETLISTS)
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	mkdir -p $(STA_DIR)
	rm -f $(STA_DIR)/sta_top.rpt $(STA_DIR)/summary.md
	STA_NETLISTS="$(STA_NETLISTS)" STA_UNITS="$(STA_UNITS)" STA_SDC=$(CURDIR)/syn/constraints.sdc \
	  STA_REPORT=$(STA_DIR)/sta_top.rpt $(STA_FLOW) FLOW_VARIANT=sta run \
	  RUN_SCRIPT=$(CURDIR)/syn/sta_top.tcl RUN_LOG_NAME_STEM=sta_top OPENROAD_EXE=$$(command -v sta)
	python3 syn/sta_summary.py $(STA_DIR)/sta_top.rpt "$(STA_UNITS)" >$(STA_DIR)/summary.md
	cat $(STA_DIR)/summary.md

# The same netlists linked into emp_top under Icarus Verilog from an all-X
# start, then one BF16 sum job against the reference model (outside CI)
.PHONY: xcheck-gl
xcheck-gl: $(STA_NETLISTS)
	BUILD=$(BUILD) bash dv/xcheck/run.sh $(STA_NETLISTS)

$(SYNTH_DIR)/results/asap7/%/base/1_2_yosys.v: $$(wildcard rtl/units/$$*.v rtl/units/$$*_*.v) \
    $(wildcard rtl/common/*.v rtl/include/*.vh) syn/config.mk syn/constraints.sdc
	$(MAKE) --no-print-directory synth SYNTH_TOP=$* \
	  $(if $(filter $*,$(STA_HIER)),SYNTH_HIERARCHICAL=1) $(if $(filter $*,$(STA_ONE_CORE)),NUM_CORES=1)

# Units share submodules such as emp_fifo, so the kept modules of a
# hierarchical netlist get the unit name as a prefix before linking.
$(STA_UNITS:%=$(STA_DIR)/%.v): $(STA_DIR)/%.v: $(SYNTH_DIR)/results/asap7/%/base/1_2_yosys.v syn/sta_prefix.py
	mkdir -p $(STA_DIR)
	python3 syn/sta_prefix.py $* $< $@

$(STA_DIR)/emp_top.v: $(STA_GLUE) syn/sta_prefix.py
	mkdir -p $(STA_DIR)
	python3 syn/sta_prefix.py emp_top $< $@

.PRECIOUS: $(STA_SYNTH)

# The glue stops at the Yosys netlist, because the flow's next step cannot
# load black boxes.
$(STA_GLUE): $(RTL_SRC) syn/config.mk syn/constraints.sdc
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	TMPDIR=/tmp $(STA_FLOW) FLOW_VARIANT=glue SYNTH_BLACKBOXES="$(STA_UNITS)" $@

clean:
	rm -rf $(BUILD)

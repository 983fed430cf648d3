# OpenROAD flow configuration for emp_top on ASAP7
EMP_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)

export DESIGN_NAME     = emp_top
export PLATFORM        = asap7

# Sources
export VERILOG_FILES        = $(wildcard $(addprefix $(EMP_ROOT)/,$(filter-out +%,$(shell cat $(EMP_ROOT)/rtl/emp_top.f))))
export VERILOG_INCLUDE_DIRS = $(EMP_ROOT)/rtl/include
export VERILOG_DEFINES      = -D EMP_ASAP7_MACROS
export SDC_FILE             = $(EMP_ROOT)/syn/constraints.sdc

# Layouts of these units use the reduced counts of emp_defs.vh (make pnr sets
# EMP_LAYOUT). Synthesis and whole-block timing stay at full size.
EMP_REDUCED_UNITS = emp_regs emp_sched emp_rob emp_idx
ifeq ($(EMP_LAYOUT),1)
ifneq ($(filter $(DESIGN_NAME),$(EMP_REDUCED_UNITS)),)
export VERILOG_DEFINES += -D EMP_REDUCED
endif
endif

# Synthesis
# Yosys's ABC pass turns wide adders into slow ripple chains, so the coarse
# script runs without it and the flow's own ABC mapping follows.
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE     =

# The area script maps emp_dfetch in half the CPU time of the speed script, with more slack
export ABC_AREA ?= 1

# RAM macros that the wrappers can instantiate
EMP_MACROS = fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64 \
             fakeram_32x46 fakeram7_64x256 fakeram7_256x256

export ADDITIONAL_LEFS = $(foreach m,$(EMP_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(EMP_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)

# Corners
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
# Core utilization counts the macros as well as the standard cells. At 40%
# the largest units keep room for the hold buffers and the macro channels.
# emp_cache stacks its tag and MSHR RAMs in columns at the core edge. When it
# took the whole slot table as inputs, those several thousand pins had to
# cross the columns on M6, which the power straps share, and global routing
# overflowed at 40% with a 2 um halo; a 10 um halo on a 30% core routed
# globally but was too large for detailed routing in this machine's memory.
# Narrowed to one offered slot extent, emp_cache has about 1,300 pins, so it
# gets a 5 um halo, which still leaves channels between the columns, on the
# common 40% core. The reduced emp_rob gets the same halo, because with 2 um
# clock tree synthesis found no site for one leaf clock buffer among its
# twenty line RAM macros.
ifneq ($(filter $(DESIGN_NAME),emp_cache emp_rob),)
export MACRO_PLACE_HALO   = 5 5
endif
# emp_dfetch takes every slot's table extent from emp_regs, about 8,700 pins,
# which need a pin on every edge track of a 30% core. Its twelve descriptor
# RAM macros are placed by syn/macros_emp_dfetch.tcl in the middle of the
# core: placed freely, the macro placer put them against the left and bottom
# edges, and global routing overflowed where the pins there had to pass them.
ifeq ($(DESIGN_NAME),emp_dfetch)
export PLACE_PINS_ARGS     = -min_distance 1 -min_distance_in_tracks
export CORE_UTILIZATION    = 30
export MACRO_PLACEMENT_TCL = $(EMP_ROOT)/syn/macros_emp_dfetch.tcl
endif
export CORE_UTILIZATION  ?= 40
export CORE_ASPECT_RATIO  = 1
export CORE_MARGIN        = 2
export PLACE_DENSITY     ?= 0.60

# Macros in layout
# The halo matches the keep-out of the platform's macro power grid.
export MACRO_PLACE_HALO ?= 2 2
export GDS_ALLOW_EMPTY  = fake.*

# Timing repair
# emp_cache lost about 60 ps of setup slack and 15 ps of hold slack at WC
# between the estimate from the global routes and the routed extraction, so
# its repair aims above zero by more than that.
ifeq ($(DESIGN_NAME),emp_cache)
export SETUP_SLACK_MARGIN = 100
export HOLD_SLACK_MARGIN  = 25
endif

# Hold is repaired to 10 ps above zero, so that the final extraction at the
# BC corner, which differs from the estimate used during repair, keeps a
# non-negative hold slack.
export HOLD_SLACK_MARGIN  ?= 10
export SETUP_SLACK_MARGIN ?= 0
export TNS_END_PERCENT    ?= 100

# Clock tree
# No dummy loads for balance, because CTS can put one beside a macro at the
# core edge where detailed placement then finds no site for it (emp_cache,
# an inverter load under the MSHR fill RAM).
export CTS_ARGS = -sink_clustering_enable -repair_clock_nets -dont_use_dummy_load

export PRE_CTS_TCL          = $(EMP_ROOT)/syn/pnr_repair.tcl
export PRE_GLOBAL_ROUTE_TCL = $(EMP_ROOT)/syn/pnr_repair.tcl

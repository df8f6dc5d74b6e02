# Tool selection for the project Makefile. Every tool name and tool option
# lives here or in the wrapper scripts beside this file.

TOOLS_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))

# LINT
VERILATOR       ?= verilator
VERILATOR_LINT  := $(VERILATOR) --lint-only -Wall
SLANG           ?= slang
SLANG_LINT      := $(SLANG) --quiet -Wextra -Werror

# SIMULATION
# Both wrappers take the same arguments (see README.rst).
SIM             ?= poppy
SIM_RUN         := $(TOOLS_DIR)/sim_run.sh
VERILATOR_RUN   := $(TOOLS_DIR)/verilator_run.sh
# Netlists with the kit's cell models, without their timing
SIM_GATE_RUN    := $(TOOLS_DIR)/sim_gate_run.sh

# COVERAGE
# The simulation wrapper's --coverage builds and runs with coverage on, and the
# merge script sums the runs' data into one database, an lcov file and an
# annotated copy of the sources.
COVERAGE_RUN_OPTION := --coverage
COVERAGE_MERGE      := $(TOOLS_DIR)/coverage_merge.sh

# SYNTHESIS LINT
# The chip rules also imply --ignore-assertions, --confine-includes and
# --no-data-files. --portable extends the checks to logic that no output reads.
SYNTH           ?= gatesyn
SYNTH_LINT      := $(SYNTH) lint --rules chip --no-latches --portable
# Macro models are read as trusted text and kept as black boxes
SYNTH_LINT_MACROS = $(addprefix --ours ,$(MACRO_MODELS)) $(addprefix --blackbox ,$(MACRO_CELLS))

# FORMAL
SBY             ?= sby
EQY             ?= eqy

# SYNTHESIS, PLACE AND ROUTE, EQUIVALENCE
PNR             ?= laypnr
EQUIV           ?= eqcheck

# SYNTHESIS
# Slow corner of the ASAP7 kit, regular threshold cells. The barred cells are
# the kit's own list for the flow: fractional drive strengths, scan flip-flops
# and clock gates.
SYNTH_LIB_DIR   ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_LIBS      ?= $(addprefix $(SYNTH_LIB_DIR)/asap7sc7p5t_, \
                     AO_RVT_SS_nldm_211120.lib.gz \
                     INVBUF_RVT_SS_nldm_220122.lib.gz \
                     OA_RVT_SS_nldm_211120.lib.gz \
                     SEQ_RVT_SS_nldm_220123.lib \
                     SIMPLE_RVT_SS_nldm_211120.lib.gz)
# The histogram RAM's register-file macro is read last, because the first
# library sets the time unit. Its cell replaces the wrapper's simulation model.
SYNTH_MACRO_LIBS ?= $(SYNTH_LIB_DIR)/fakeregfile_128x64.lib
SYNTH_LIBS      += $(SYNTH_MACRO_LIBS)
SYNTH_DONT_USE  ?= *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SYNTH_THREADS   ?= 8
SYNTH_RUN       := SYNTH_LIBS="$(SYNTH_LIBS)" SYNTH_DONT_USE="$(SYNTH_DONT_USE)" \
                   SYNTH_THREADS=$(SYNTH_THREADS) $(SYNTH) $(TOOLS_DIR)/synth.tcl

# LAYOUT
# The stock OpenROAD flow, with laypnr in place of openroad and the netlist of
# synthesis in place of the flow's own. Each call of the flow's make would
# redo every stage from synthesis on, unless both outputs of its synthesis
# step are named by -o, so the netlist and constraints are copied there first.
PNR_EXE         ?= $(shell command -v $(PNR))
PNR_CORES       ?= 3
PNR_FLOW        := $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
                   OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(PNR_CORES)
# Results of one layout: $(call PNR_RESULTS,WORK_HOME,DESIGN_NAME)
PNR_RESULTS      = $(1)/results/asap7/$(2)/base
PNR_REPORTS      = $(1)/reports/asap7/$(2)/base
PNR_LOGS         = $(1)/logs/asap7/$(2)/base

# EQUIVALENCE OF THE ROUTED NETLIST
# The reference is the RTL written flat in word cells, with the register-file
# macro a black box of its Liberty. eqcheck runs in its own folder with every
# input one folder below, since it refuses inputs beside it.
EQUIV_WALL_S    ?= 3600
EQUIV_RUN       := $(TOOLS_DIR)/equiv_run.sh

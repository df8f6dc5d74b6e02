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

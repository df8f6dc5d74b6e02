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

# SYNTHESIS LINT
# The chip rules also imply --ignore-assertions, --confine-includes and
# --no-data-files. --portable extends the checks to logic that no output reads.
SYNTH           ?= gatesyn
SYNTH_LINT      := $(SYNTH) lint --rules chip --no-latches --portable

# FORMAL
SBY             ?= sby

# SYNTHESIS, PLACE AND ROUTE, EQUIVALENCE
PNR             ?= laypnr
EQUIV           ?= eqcheck

# Lint, tests, elaboration, synthesis, proofs and mutants of the lane. Every tool is
# named in tools/flow.mk.
include tools/flow.mk

SHELL       := bash
.SHELLFLAGS := -eu -o pipefail -c

BUILD     ?= build
JOBS      ?= $(shell nproc)
TESTS     ?=
TEST_LIST ?= dv/tests.list
MUTANTS   ?= dv/mutants/mutants.csv
FORMAL_TIMEOUT ?= 1200
FORMAL_JOBS    ?= 2
FORMAL_CI_TIMEOUT ?= 1200
PYTHON    ?= python3

# BUILD TOPS AND PROOF CONFIGURATIONS
BUILD_TOPS          := nrx_top_lr nrx_top_ll
FILELIST_nrx_top_lr := rtl/nrx_lr.f
FILELIST_nrx_top_ll := rtl/nrx_ll.f

# Verilator's -G takes no struct, so the lint top picks the configuration by
# number (see dv/lint/nrx_lint_top.sv).
PROOF_CFGS                 := NRX_CFG_LR_P8 NRX_CFG_LL_P8 NRX_CFG_LL_P4
CONFIG_INDEX_NRX_CFG_LR_P8 := 0
CONFIG_INDEX_NRX_CFG_LL_P8 := 1
CONFIG_INDEX_NRX_CFG_LL_P4 := 2

.PHONY: all lint test test-model model-speed sim-speed test-verilator elab synth synth-unit formal formal-ci mutants mutants-ci clean
.DEFAULT_GOAL := all

all: lint test elab

# LINT
LINT_TARGETS := $(addprefix lint-verilator-,$(BUILD_TOPS) $(PROOF_CFGS)) \
                $(addprefix lint-slang-,$(BUILD_TOPS) $(PROOF_CFGS)) \
                lint-regs

.PHONY: $(LINT_TARGETS) lint-all

# The runs are independent, so they share the machine's cores.
lint:
	@$(MAKE) --no-print-directory -j$(JOBS) --output-sync=target lint-all

lint-all: $(LINT_TARGETS)
	@echo "lint passed: $(words $(LINT_TARGETS)) runs"

# The header, the register tables and the testbench map must match the register source
lint-regs:
	@echo "lint register map"
	@$(PYTHON) sw/gen_regs.py --check

$(addprefix lint-verilator-,$(BUILD_TOPS)): lint-verilator-%:
	@mkdir -p $(BUILD)/lint
	@echo "lint verilator $*"
	@$(VERILATOR_LINT) lint/verilator.vlt -F $(FILELIST_$*) --top-module $* \
	  > $(BUILD)/lint/verilator_$*.log 2>&1 || { cat $(BUILD)/lint/verilator_$*.log; exit 1; }

$(addprefix lint-verilator-,$(PROOF_CFGS)): lint-verilator-%:
	@mkdir -p $(BUILD)/lint
	@echo "lint verilator nrx_top $*"
	@$(VERILATOR_LINT) lint/verilator.vlt -F rtl/nrx_common.f dv/lint/nrx_lint_top.sv \
	  --top-module nrx_lint_top -GCONFIG=$(CONFIG_INDEX_$*) \
	  > $(BUILD)/lint/verilator_$*.log 2>&1 || { cat $(BUILD)/lint/verilator_$*.log; exit 1; }

$(addprefix lint-slang-,$(BUILD_TOPS)): lint-slang-%:
	@mkdir -p $(BUILD)/lint
	@echo "lint slang $*"
	@$(SLANG_LINT) -F lint/slang.f -F $(FILELIST_$*) --top $* \
	  > $(BUILD)/lint/slang_$*.log 2>&1 || { cat $(BUILD)/lint/slang_$*.log; exit 1; }

$(addprefix lint-slang-,$(PROOF_CFGS)): lint-slang-%:
	@mkdir -p $(BUILD)/lint
	@echo "lint slang nrx_top $*"
	@$(SLANG_LINT) -F lint/slang.f -F rtl/nrx_common.f --top nrx_top -G CFG=$* \
	  > $(BUILD)/lint/slang_$*.log 2>&1 || { cat $(BUILD)/lint/slang_$*.log; exit 1; }

# TESTS
# Without a filter, the mutant rows marked for CI run beside the test list,
# so that their long equivalence proofs overlap the simulations. The model's
# own tests run in the same pool as the list and start first, because a wrong
# model makes every trace check moot. The runner starts the longest runs
# first, keeps compiled models in $(BUILD)/sim-cache for later runs, and runs
# a channel pre-command shared by several lines once.
MODEL_TESTS    := $(sort $(wildcard dv/model/test_*.py))
MODEL_COMMANDS := $(foreach test,$(MODEL_TESTS),\
                    --command "model_$(basename $(notdir $(test)))=$(PYTHON) $(test)")

.PHONY: test-list

ifeq ($(strip $(TESTS)),)
test:
	@$(MAKE) --no-print-directory -j2 test-list mutants-ci
else
test: test-list
endif

test-list:
	@$(PYTHON) dv/run_tests.py --list $(TEST_LIST) --sim $(SIM_RUN) \
	  --out $(BUILD)/tests --jobs $(JOBS) --filter "$(TESTS)" \
	  --cache $(BUILD)/sim-cache --share-pre --times $(BUILD)/tests/times.csv \
	  $(MODEL_COMMANDS)

test-model:
	@mkdir -p $(BUILD)
	@for test in $(MODEL_TESTS); do \
	  echo "model test $$test"; \
	  $(PYTHON) $$test > $(BUILD)/model_$$(basename $$test .py).log 2>&1 \
	    || { cat $(BUILD)/model_$$(basename $$test .py).log; exit 1; }; \
	done
	@echo "model tests passed: $(words $(MODEL_TESTS)) files"

model-speed:
	@$(PYTHON) dv/model/bench_speed.py

sim-speed:
	@$(PYTHON) dv/tests/sim_speed.py --sim $(SIM_RUN) --out $(BUILD)/speed

test-verilator:
	@$(PYTHON) dv/run_tests.py --list $(TEST_LIST) --sim $(VERILATOR_RUN) \
	  --flavour verilator --shared-builds $(if $(VERILATOR_ALL),--no-skip) \
	  --out $(BUILD)/tests-verilator --jobs $(JOBS) --filter "$(TESTS)"

# ELABORATION
ELAB_TARGETS := $(addprefix elab-,$(BUILD_TOPS))

.PHONY: $(ELAB_TARGETS) elab-all

# The tops are independent, so they run side by side like the lint runs
elab:
	@$(MAKE) --no-print-directory -j$(JOBS) --output-sync=target elab-all

elab-all: $(ELAB_TARGETS)
	@echo "elab passed: $(words $(ELAB_TARGETS)) tops"

$(ELAB_TARGETS): elab-%:
	@mkdir -p $(BUILD)/elab
	@echo "elab $*"
	@$(SYNTH_LINT) --top $* -F $(FILELIST_$*) \
	  > $(BUILD)/elab/$*.log 2>&1 || { cat $(BUILD)/elab/$*.log; exit 1; }

# SYNTHESIS
# Each run writes its netlist and reports to $(BUILD)/syn/TOP and fails on a
# negative slack. Units run alone at P = 128 inside a top of port registers
# (syn/nrx_syn_UNIT.sv), for example make synth-unit UNIT=nrx_ffe.
SYN_DIR     := $(BUILD)/syn
SYNTH_SDC   := syn/nrx.sdc
SYNTH_UNITS := nrx_adc_if nrx_ffe nrx_levels nrx_dfe_la nrx_mlse nrx_cdr nrx_demap nrx_regs \
               nrx_agc nrx_seq nrx_adapt nrx_mon
SYNTH_TOP_TARGETS := $(addprefix synth-,$(BUILD_TOPS))

.PHONY: $(SYNTH_TOP_TARGETS)

synth: $(SYNTH_TOP_TARGETS)
	@echo "synth passed: $(words $(SYNTH_TOP_TARGETS)) tops"

$(SYNTH_TOP_TARGETS): synth-%:
	@mkdir -p $(SYN_DIR)/$*
	@echo "synth $*"
	@$(SYNTH_RUN) $* $(SYN_DIR)/$* $(SYNTH_SDC) $(FILELIST_$*) \
	  > $(SYN_DIR)/$*/synth.log 2>&1 || { tail -20 $(SYN_DIR)/$*/synth.log; exit 1; }
	@cat $(SYN_DIR)/$*/summary.txt

synth-unit:
	@if [ -z "$(filter $(UNIT),$(SYNTH_UNITS))" ]; then \
	  echo "synth-unit: UNIT must be one of $(SYNTH_UNITS)"; exit 1; fi
	@mkdir -p $(SYN_DIR)/$(UNIT)
	@echo "synth $(UNIT) alone"
	@$(SYNTH_RUN) nrx_syn_$(UNIT:nrx_%=%) $(SYN_DIR)/$(UNIT) $(SYNTH_SDC) \
	  rtl/nrx_common.f syn/nrx_syn_$(UNIT:nrx_%=%).sv \
	  > $(SYN_DIR)/$(UNIT)/synth.log 2>&1 || { tail -20 $(SYN_DIR)/$(UNIT)/synth.log; exit 1; }
	@cat $(SYN_DIR)/$(UNIT)/summary.txt

# FORMAL
# Every task of every proof runs on its own under a time bound of
# FORMAL_TIMEOUT seconds. A task passes only on PASS; a failure, an error or
# a task without a result by its bound (undecided) fails the target.
# formal-NAME runs the proofs of dv/formal/NAME alone, and formal-ci the
# tasks of dv/formal/ci.list under FORMAL_CI_TIMEOUT.
FORMAL_PROOFS := $(sort $(wildcard dv/formal/*/*.sby))

formal:
	@$(PYTHON) dv/formal/run_proofs.py --sby $(SBY) --out $(BUILD)/formal \
	  --timeout $(FORMAL_TIMEOUT) --jobs $(FORMAL_JOBS) $(FORMAL_PROOFS)

formal-ci:
	@$(PYTHON) dv/formal/run_proofs.py --sby $(SBY) --out $(BUILD)/formal-ci \
	  --timeout $(FORMAL_CI_TIMEOUT) --jobs $(FORMAL_JOBS) --list dv/formal/ci.list

formal-%:
	@$(PYTHON) dv/formal/run_proofs.py --sby $(SBY) --out $(BUILD)/formal \
	  --timeout $(FORMAL_TIMEOUT) --jobs $(FORMAL_JOBS) $(sort $(wildcard dv/formal/$*/*.sby))

# MUTANTS
mutants:
	@$(PYTHON) dv/mutants/run.py --table $(MUTANTS) --list $(TEST_LIST) --sim $(SIM_RUN) \
	  --out $(BUILD)/mutants --jobs $(JOBS) --eqy $(EQY)

mutants-ci:
	@$(PYTHON) dv/mutants/run.py --table $(MUTANTS) --list $(TEST_LIST) --sim $(SIM_RUN) \
	  --out $(BUILD)/mutants-ci --jobs $(JOBS) --eqy $(EQY) --ci

clean:
	rm -rf $(BUILD)

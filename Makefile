# Lint, tests, elaboration, synthesis, layout, proofs and mutants of the lane. Every tool is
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

# SIMULATION MODELS OF MACROS
# Lint, elaboration and the simulator read these models. Synthesis and layout
# take the macros from their Liberty and LEF files instead.
MACRO_LIST   := dv/macros/nrx_macros.f
MACRO_MODELS := dv/macros/fakeregfile_128x64.sv
MACRO_CELLS  := fakeregfile_128x64

# Verilator's -G takes no struct, so the lint top picks the configuration by
# number (see dv/lint/nrx_lint_top.sv).
PROOF_CFGS                 := NRX_CFG_LR_P8 NRX_CFG_LL_P8 NRX_CFG_LL_P4
CONFIG_INDEX_NRX_CFG_LR_P8 := 0
CONFIG_INDEX_NRX_CFG_LL_P8 := 1
CONFIG_INDEX_NRX_CFG_LL_P4 := 2

.PHONY: all ci lint test test-model model-speed startup-model trust-trap cdr-damping sim-speed test-verilator coverage elab synth synth-unit pnr pnr-equiv formal formal-ci mutants mutants-ci clean
.DEFAULT_GOAL := all

all: lint test elab

# CI
# The test list runs first with the machine to itself, because its wall-clock
# limits assume that. The proofs and the coverage runs then share the machine.
ci:
	@$(MAKE) --no-print-directory -j3 --output-sync=target lint test elab
	@$(MAKE) --no-print-directory -j2 --output-sync=target FORMAL_JOBS=3 formal-ci coverage

# LINT
LINT_TARGETS := $(addprefix lint-verilator-,$(BUILD_TOPS) $(PROOF_CFGS)) \
                $(addprefix lint-slang-,$(BUILD_TOPS) $(PROOF_CFGS)) \
                lint-regs lint-presets lint-lists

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

# The preset package must match the start-up model's preset design
lint-presets:
	@echo "lint preset package"
	@$(PYTHON) dv/model/gen_presets.py --check

# The start-up matrix list must match the table it is generated from
lint-lists:
	@echo "lint start-up matrix list"
	@$(PYTHON) dv/tests/startup_lines.py list --check

$(addprefix lint-verilator-,$(BUILD_TOPS)): lint-verilator-%:
	@mkdir -p $(BUILD)/lint
	@echo "lint verilator $*"
	@$(VERILATOR_LINT) lint/verilator.vlt -F $(FILELIST_$*) -F $(MACRO_LIST) --top-module $* \
	  > $(BUILD)/lint/verilator_$*.log 2>&1 || { cat $(BUILD)/lint/verilator_$*.log; exit 1; }

$(addprefix lint-verilator-,$(PROOF_CFGS)): lint-verilator-%:
	@mkdir -p $(BUILD)/lint
	@echo "lint verilator nrx_top $*"
	@$(VERILATOR_LINT) lint/verilator.vlt -F rtl/nrx_common.f -F $(MACRO_LIST) dv/lint/nrx_lint_top.sv \
	  --top-module nrx_lint_top -GCONFIG=$(CONFIG_INDEX_$*) \
	  > $(BUILD)/lint/verilator_$*.log 2>&1 || { cat $(BUILD)/lint/verilator_$*.log; exit 1; }

$(addprefix lint-slang-,$(BUILD_TOPS)): lint-slang-%:
	@mkdir -p $(BUILD)/lint
	@echo "lint slang $*"
	@$(SLANG_LINT) -F lint/slang.f -F $(FILELIST_$*) -F $(MACRO_LIST) --top $* \
	  > $(BUILD)/lint/slang_$*.log 2>&1 || { cat $(BUILD)/lint/slang_$*.log; exit 1; }

$(addprefix lint-slang-,$(PROOF_CFGS)): lint-slang-%:
	@mkdir -p $(BUILD)/lint
	@echo "lint slang nrx_top $*"
	@$(SLANG_LINT) -F lint/slang.f -F rtl/nrx_common.f -F $(MACRO_LIST) --top nrx_top -G CFG=$* \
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

# Floating-point start-up matrix, outside CI (about an hour on two processes)
startup-model:
	@$(PYTHON) dv/model/startup_matrix.py --processes $(or $(filter 1 2 3,$(JOBS)),2) $(if $(ROWS),--rows $(ROWS)) \
	  $(if $(LOCK_RULE),--lock-rule $(LOCK_RULE)) $(if $(TRUST_RULE),--trust-rule $(TRUST_RULE)) \
	  $(if $(RULES),--rules $(RULES)) $(if $(ONLY),--only $(ONLY)) $(if $(LINES),--lines $(LINES))

# Trust-gate trap: a frequency offset and a line phase step put into data mode under each gate exit
trust-trap:
	@$(PYTHON) dv/model/trust_trap.py --processes $(or $(filter 1 2 3,$(JOBS)),2) $(if $(ROWS),--rows $(ROWS)) \
	  $(if $(TRUST_RULE),--rules $(TRUST_RULE)) $(if $(STEPS),--steps $(STEPS))

# Floating-point tracking loop at P = 8 against the proportional lift, outside CI
cdr-damping:
	@$(PYTHON) dv/model/cdr_damping.py --starts 8

sim-speed:
	@$(PYTHON) dv/tests/sim_speed.py --sim $(SIM_RUN) --out $(BUILD)/speed

test-verilator:
	@$(PYTHON) dv/run_tests.py --list $(TEST_LIST) --sim $(VERILATOR_RUN) \
	  --flavour verilator --shared-builds $(if $(VERILATOR_ALL),--no-skip) \
	  --out $(BUILD)/tests-verilator --jobs $(JOBS) --filter "$(TESTS)"

# COVERAGE
# The list runs under Verilator with coverage on and the cover points of
# dv/coverage bound into the units, so the P = 128 long-reach lines are left
# to their P = 8 siblings as in test-verilator. The report merges the runs
# into $(COVERAGE_DIR) and fails below the target, on an unparsed line or a
# missing file, and on a cover point missed without a listed reason. It runs
# even when a test has failed, and the target fails in either case.
# The engine's unit testbench compiles in about 6 GB a build, and CI runs the
# proofs beside the coverage runs, so the builds share a budget of memory.
COVERAGE_DIR    := $(BUILD)/coverage
COVERAGE_TARGET ?= 90
COVERAGE_MEMORY ?= 14

coverage:
	@mkdir -p $(COVERAGE_DIR)/tests
	@rm -f $(COVERAGE_DIR)/tests/times.csv $(COVERAGE_DIR)/tests/*/seed*/coverage.dat
	@status=0; \
	$(PYTHON) dv/run_tests.py --list $(TEST_LIST) --sim $(VERILATOR_RUN) \
	  --flavour verilator --shared-builds --build-memory $(COVERAGE_MEMORY) \
	  --sim-option=$(COVERAGE_RUN_OPTION) \
	  --sim-option=-f --sim-option=$(CURDIR)/dv/coverage/files.f \
	  --out $(COVERAGE_DIR)/tests --jobs $(JOBS) --filter "$(TESTS)" \
	  --times $(COVERAGE_DIR)/tests/times.csv || status=1; \
	$(PYTHON) dv/coverage/report.py --times $(COVERAGE_DIR)/tests/times.csv \
	  --tests $(COVERAGE_DIR)/tests --merge $(COVERAGE_MERGE) --out $(COVERAGE_DIR) \
	  --exclusions dv/coverage/exclusions.txt --covers dv/coverage/nrx_cover.sv \
	  --target $(COVERAGE_TARGET) || status=1; \
	exit $$status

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
	@$(SYNTH_LINT) $(SYNTH_LINT_MACROS) --top $* -F $(FILELIST_$*) \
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
	@SYNTH_SCOPE=u_unit $(SYNTH_RUN) nrx_syn_$(UNIT:nrx_%=%) $(SYN_DIR)/$(UNIT) $(SYNTH_SDC) \
	  rtl/nrx_common.f syn/nrx_syn_$(UNIT:nrx_%=%).sv \
	  > $(SYN_DIR)/$(UNIT)/synth.log 2>&1 || { tail -20 $(SYN_DIR)/$(UNIT)/synth.log; exit 1; }
	@cat $(SYN_DIR)/$(UNIT)/summary.txt

# GATE LEVEL
# The lane at one proof configuration (CFG), synthesized into $(BUILD)/gate/CFG
# and simulated with the kit's cell models from an unknown start: the reset
# check and the flat link test with its trace check (dv/gate/tests.list).
CFG       ?= NRX_CFG_LL_P8
GATE_CFGS := NRX_CFG_LL_P8 NRX_CFG_LR_P8 NRX_CFG_LL_P4
GATE_DIR   = $(BUILD)/gate/$(CFG)
GATE_TESTS_NRX_CFG_LL_P8 := *_ll_p8*
GATE_TESTS_NRX_CFG_LR_P8 := *_lr_p8*
GATE_TESTS_NRX_CFG_LL_P4 := *_ll_p4*

.PHONY: synth-gate gate

synth-gate:
	@if [ -z "$(filter $(CFG),$(GATE_CFGS))" ]; then \
	  echo "synth-gate: CFG must be one of $(GATE_CFGS)"; exit 1; fi
	@mkdir -p $(GATE_DIR)
	@echo "synth nrx_top $(CFG) for gate level"
	@SYNTH_PARAMETERS="CFG=nrx_pkg::$(CFG)" $(SYNTH_RUN) nrx_syn_gate $(GATE_DIR) $(SYNTH_SDC) \
	  rtl/nrx_common.f syn/nrx_syn_gate.sv \
	  > $(GATE_DIR)/synth.log 2>&1 || { tail -20 $(GATE_DIR)/synth.log; exit 1; }
	@cat $(GATE_DIR)/summary.txt

gate: synth-gate
	@NRX_GATE_NETLIST=$(abspath $(GATE_DIR)/nrx_syn_gate.v) \
	  $(PYTHON) dv/run_tests.py --list dv/gate/tests.list --sim $(SIM_GATE_RUN) \
	  --out $(GATE_DIR)/tests --jobs $(JOBS) --filter "$(GATE_TESTS_$(CFG))"
# LAYOUT
# Each build is laid out whole at the smallest proof configuration that keeps
# every unit and the pipeline depth (syn/nrx_layout_BUILD.sv), because the
# shipped builds (2.77 and 0.68 million cells) are far past what the router
# takes in an hour. Synthesis writes its
# stages for the equivalence proof, the flow runs to GDS, and the layout check
# fails on an unrouted net, a routing violation or a negative slack at either
# corner. The register-file macro comes from its Liberty and LEF.
PNR_DIR     := $(BUILD)/pnr
PNR_BUILDS  := lr ll
PNR_CONFIG  := $(CURDIR)/pnr/config.mk
PNR_SOURCES := $(PNR_DIR)/sources.f
PNR_TARGETS := $(addprefix pnr-,$(PNR_BUILDS))
EQUIV_TARGETS := $(addprefix pnr-equiv-,$(PNR_BUILDS))

.PHONY: $(PNR_TARGETS) $(EQUIV_TARGETS) $(PNR_SOURCES)

pnr: $(PNR_TARGETS)
	@$(PYTHON) pnr/check_layout.py $(foreach b,$(PNR_BUILDS),$(b)=$(call PNR_REPORTS,$(abspath $(PNR_DIR)/$(b)),nrx_layout_$(b)))

pnr-equiv: $(EQUIV_TARGETS)
	@echo "pnr-equiv passed: $(words $(EQUIV_TARGETS)) routed netlists"

$(PNR_SOURCES):
	@mkdir -p $(dir $@)
	@sed -e 's|^+incdir+\.|+incdir+$(CURDIR)/rtl|' \
	  -e 's|^\([A-Za-z_]\)|$(CURDIR)/rtl/\1|' rtl/nrx_common.f > $@

$(PNR_TARGETS): pnr-%: $(PNR_SOURCES)
	@mkdir -p $(PNR_DIR)/$*/syn
	@echo "synth nrx_layout_$*"
	@rm -rf $(PNR_DIR)/$*/syn/stages
	@SYNTH_STAGES=$(PNR_DIR)/$*/syn/stages $(SYNTH_RUN) nrx_layout_$* $(PNR_DIR)/$*/syn \
	  $(SYNTH_SDC) $(PNR_SOURCES) syn/nrx_layout_$*.sv \
	  > $(PNR_DIR)/$*/syn/synth.log 2>&1 || { tail -20 $(PNR_DIR)/$*/syn/synth.log; exit 1; }
	@echo "layout nrx_layout_$*"
	@results=$(call PNR_RESULTS,$(abspath $(PNR_DIR)/$*),nrx_layout_$*); \
	  rm -rf $(abspath $(PNR_DIR)/$*)/{results,reports,logs,objects}; \
	  mkdir -p $$results; \
	  cp $(PNR_DIR)/$*/syn/nrx_layout_$*.v $$results/1_2_yosys.v; \
	  cp pnr/nrx.sdc $$results/1_2_yosys.sdc; \
	  $(PNR_FLOW) DESIGN_CONFIG=$(PNR_CONFIG) DESIGN_NAME=nrx_layout_$* \
	    WORK_HOME=$(abspath $(PNR_DIR)/$*) \
	    SYNTH_NETLIST_FILES=$(abspath $(PNR_DIR)/$*/syn/nrx_layout_$*.v) \
	    -o $$results/1_2_yosys.v -o $$results/1_2_yosys.sdc finish \
	    > $(PNR_DIR)/$*/flow.log 2>&1 || { tail -30 $(PNR_DIR)/$*/flow.log; exit 1; }
	@status=0; \
	  $(MAKE) --no-print-directory pnr-equiv-$* || status=1; \
	  $(PYTHON) pnr/check_layout.py $*=$(call PNR_REPORTS,$(abspath $(PNR_DIR)/$*),nrx_layout_$*) || status=1; \
	  exit $$status

$(EQUIV_TARGETS): pnr-equiv-%: $(PNR_SOURCES)
	@echo "equivalence of the routed nrx_layout_$*"
	@$(EQUIV_RUN) --top nrx_layout_$* --clock clk_i \
	  --netlist $(call PNR_RESULTS,$(PNR_DIR)/$*,nrx_layout_$*)/6_final.v \
	  --stages $(PNR_DIR)/$*/syn/stages --out $(PNR_DIR)/$*/equiv \
	  $(addprefix --lib ,$(SYNTH_LIBS)) --wall $(EQUIV_WALL_S) \
	  -- $(PNR_SOURCES) syn/nrx_layout_$*.sv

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

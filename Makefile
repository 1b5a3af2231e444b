# kuressaare-mimo build and test targets

SHELL := /bin/bash
PYTHON ?= python3
JOBS ?= $(shell nproc)
SYNTH_THREADS ?= $(shell echo $$(( $(JOBS) < 4 ? $(JOBS) : 4 )))
BUILD := build

# Cache the simulators' C++ objects, so that a rebuild of a copy that differs
# in one module, such as a mutant, recompiles only the code that changed
export OBJCACHE := $(shell command -v ccache)
export CCACHE_DIR := $(CURDIR)/$(BUILD)/ccache

include tools/tools.mk
include tools/pnr.mk

TOP := kur_top
TOP_LIST := rtl/kur_top.f
VERILATOR_LINT := verilator --lint-only -Wall --top-module $(TOP)

.PHONY: all lint elab tb cases test accuracy-full coverage formal formal-induction mutants model-selftest precoder-evm synth \
	clean synth-reduced gate-top gate-reset

all: lint elab test

# Lint each shipped build: behavioural RAMs, and RAMs on macros
lint:
	@echo "lint: Verilator, behavioural RAMs"
	$(VERILATOR_LINT) -f $(TOP_LIST)
	@echo "lint: Verilator, RAM macros"
	$(VERILATOR_LINT) -DKUR_RAM_MACROS $(MACRO_MODEL) -f $(TOP_LIST)
	@echo "lint: slang, behavioural RAMs"
	slang --top $(TOP) -f $(TOP_LIST)
	@echo "lint: slang, RAM macros"
	slang --top $(TOP) -DKUR_RAM_MACROS $(MACRO_MODEL) -f $(TOP_LIST)

# Whole design through synthesis elaboration
elab:
	$(call elab_check,$(TOP),$(TOP_LIST))

# Top-level testbench in Verilator, with coverage and the cover points bound
# in, so that the regression's runs also give the coverage data
TB_TOP := kur_tb
TB_LIST := dv/tb/tb.f
COV_LIST := dv/coverage/cov.f
TB_DIR := $(BUILD)/tb/obj
TB_BIN := $(TB_DIR)/kur_tb
TB_STAMP := $(BUILD)/tb/sources.sha256
TB_COVERAGE := --coverage-line --coverage-user
# Compile the model at -O1 instead of Verilator's -Os: the build takes about
# half the processor time, and the cases run at much the same speed
VERILATOR_SIM := verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	--timescale 1ns/1ps --x-initial unique -j $(JOBS) -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_GLOBAL=-O1
RTL_SOURCES := $(shell grep -v '^\s*\#' $(TOP_LIST))
TB_SOURCES := $(shell grep -v '^\s*\#' $(TB_LIST))
COV_SOURCES := $(shell grep -v '^\s*\#' $(COV_LIST))
TB_INPUTS := $(TOP_LIST) $(TB_LIST) $(COV_LIST) $(RTL_SOURCES) $(TB_SOURCES) $(COV_SOURCES)

# Hash the sources before the build starts and keep the hashes only once it
# passes, so that coverage can refuse data of a build from other sources.
# A tree without the binary or the hashes, such as one with an older plain
# build, builds again.
$(TB_STAMP): $(TB_INPUTS) $(if $(wildcard $(TB_BIN)),,FORCE)
	@echo "tb: building the top-level testbench with coverage"
	mkdir -p $(BUILD)/tb
	rm -f $(TB_STAMP)
	sha256sum $(TB_INPUTS) > $(TB_STAMP).new
	$(VERILATOR_SIM) $(TB_COVERAGE) --top-module $(TB_TOP) -Mdir $(TB_DIR) -o kur_tb \
		-f $(TOP_LIST) -f $(TB_LIST) -f $(COV_LIST) > $(BUILD)/tb/build.log 2>&1 || \
		{ tail -n 40 $(BUILD)/tb/build.log; exit 1; }
	mv $(TB_STAMP).new $(TB_STAMP)

tb: $(TB_STAMP)

FORCE:

# Stimulus and expected files from the reference model
cases:
	@echo "cases: generating from dv/tests/cases"
	$(PYTHON) dv/model/gen_case.py --jobs $(JOBS) --out $(BUILD)/cases

# Entries that do not use the testbench or the cases start while they build
test:
	$(PYTHON) dv/run_tests.py --list dv/tests/regression.list \
		--known dv/tests/known_failures.list --build $(BUILD)/tests --jobs $(JOBS) \
		--prepare "$(MAKE) --no-print-directory -j 2 tb cases" --needs build/tb/obj/ --needs build/cases/ \
		--testbench $(TB_BIN) --stamp $(TB_STAMP) --coverage-script dv/model/accuracy.py \
		--coverage-script dv/model/prior_accuracy.py

# Accuracy points at their full 10,000 vectors, of which the regression's
# cases hold only the first jobs
ACCURACY_DEFINITIONS := $(wildcard dv/tests/cases/accuracy_*.yaml dv/tests/cases/prior_accuracy_*.yaml)
accuracy-full: $(TB_STAMP)
	@echo "accuracy: generating the full cases in $(BUILD)/cases_full"
	$(PYTHON) dv/model/gen_case.py --full --jobs $(JOBS) --out $(BUILD)/cases_full $(ACCURACY_DEFINITIONS)
	$(PYTHON) dv/run_tests.py --list dv/tests/accuracy_full.list \
		--known dv/tests/known_failures.list --build $(BUILD)/accuracy_full --jobs $(JOBS) \
		--testbench $(TB_BIN) --stamp $(TB_STAMP) --coverage-script dv/model/accuracy.py \
		--coverage-script dv/model/prior_accuracy.py

# Line, branch and cover point coverage of the unit benches and of the top-level
# runs of the last make test, which must have run on the current sources
COVERAGE_JOBS ?= $(JOBS)
coverage:
	$(PYTHON) dv/coverage/run_coverage.py --jobs $(COVERAGE_JOBS) --regression $(BUILD)/tests \
		--stamp $(TB_STAMP) $(COVERAGE_ARGS)

# Bounded proofs of the dispatcher, ledger and reorder buffer
formal:
	mkdir -p $(BUILD)/formal
	cd dv/formal && sby -f --sequential --prefix ../../$(BUILD)/formal/kur_dispatch \
		kur_dispatch.sby safety progress reach

# Unbounded proofs of the safety properties and the progress bounds, too
# long for CI. The progress proof assumes the invariants the first one proves.
formal-induction:
	mkdir -p $(BUILD)/formal
	cd dv/formal && sby -f --sequential --prefix ../../$(BUILD)/formal/kur_dispatch \
		kur_dispatch.sby induction progress_induction

# One-line RTL faults, each run against the test that must catch it
mutants:
	$(PYTHON) dv/mutants/run.py --jobs $(JOBS) $(MUTANT_ARGS)

model-selftest:
	$(PYTHON) dv/model/selftest.py

# Precoder EVM over condition numbers, channel strengths, alpha and symbol
# amplitudes, on the downlink solver and MAC array (not in CI)
precoder-evm:
	$(PYTHON) dv/unit/linear/precoder_sweep.py --out $(BUILD)/precoder_evm --jobs $(JOBS)

# Whole block at the slow corner, unit by unit: each unit alone against its
# own constraints, as its layout takes it, and the top level with the units as
# black boxes, then the netlists joined into one. make -j N runs N of the
# syntheses at once, each with SYNTH_THREADS threads.
SYNTH_KEEP := kur_regs kur_job kur_dma kur_stream kur_context kur_gram_chol \
	kur_mac_array kur_trisolve kur_dispatch kur_tse kur_soft_output kur_prior
SYNTH_DIR := $(BUILD)/synth
SYNTH_PARTS := $(addprefix synth-block-,$(SYNTH_KEEP) top)
.PHONY: synth-start $(SYNTH_PARTS)

synth: $(SYNTH_PARTS)
	$(call synth_block_join,$(TOP),$(SYNTH_DIR),$(SYNTH_KEEP))

# Remove the joined netlist and the whole-block results before any part runs
synth-start:
	mkdir -p $(SYNTH_DIR)
	find $(SYNTH_DIR) -maxdepth 1 -type f -delete
	rm -rf $(SYNTH_DIR)/in

$(addprefix synth-block-,$(SYNTH_KEEP)): synth-block-%: synth-start
	$(call synth_block_unit,$*,$(SYNTH_DIR)/unit/$*)

synth-block-top: synth-start
	$(call synth_block_top,$(TOP),$(TOP_LIST),$(SYNTH_DIR)/top,$(SYNTH_KEEP))

# Gate-level runs of the whole block (not in CI). GATE_SIZE=reduced takes the
# netlist with fewer engines from synth-reduced.
GATE_SIZE ?= full
GATE_CASE ?= ul_smoke
GATE_DIR := $(BUILD)/gate/$(GATE_SIZE)
ifeq ($(GATE_SIZE),reduced)
GATE_NETLIST := $(BUILD)/synth_reduced/kur_top_reduced.v
else
GATE_NETLIST := $(BUILD)/synth/$(TOP).v
endif
GATE_PACKAGES := $(filter %_pkg.sv,$(RTL_SOURCES))

synth-reduced:
	$(call synth_run,kur_top_reduced,$(TOP_LIST),$(BUILD)/synth_reduced,$(SYNTH_KEEP) kur_top,syn/gate/kur_top_reduced.sv)

# One case on the netlist; the testbench compares egress with the model's
gate-top:
	@test -s $(GATE_NETLIST) || { echo "gate: no netlist $(GATE_NETLIST)"; exit 1; }
	@test -d $(BUILD)/cases/$(GATE_CASE) || { echo "gate: no case $(GATE_CASE), run make cases"; exit 1; }
	mkdir -p $(GATE_DIR)
	@echo "gate: $(GATE_CASE) on the $(GATE_SIZE) netlist"
	$(call gate_case_run,$(GATE_NETLIST),$(GATE_PACKAGES),$(BUILD)/cases/$(GATE_CASE),$(GATE_DIR)/$(GATE_CASE).log); \
		status=$$?; tail -n 4 $(GATE_DIR)/$(GATE_CASE).log; \
		grep -Eq "^[1-9][0-9]* passed, 0 failed" $(GATE_DIR)/$(GATE_CASE).log && test $$status -eq 0

# Netlist from X: control outputs known in reset and after it, and unknown
# without it, so the check is seen to fail
GATE_RESET_SUMMARY := ^(  [a-z_]|[0-9]+ (cycles|passed))
gate-reset:
	@test -s $(GATE_NETLIST) || { echo "gate: no netlist $(GATE_NETLIST)"; exit 1; }
	mkdir -p $(GATE_DIR)
	@echo "gate: $(GATE_SIZE) netlist from X, reset applied"
	$(call gate_reset_run,$(GATE_NETLIST),$(GATE_DIR)/reset.log,); \
		status=$$?; grep -E "$(GATE_RESET_SUMMARY)" $(GATE_DIR)/reset.log; \
		grep -Eq "^[1-9][0-9]* passed, 0 failed" $(GATE_DIR)/reset.log && test $$status -eq 0
	@echo "gate: $(GATE_SIZE) netlist from X, reset held off (must fail, the a priori ready among the outputs)"
	$(call gate_reset_run,$(GATE_NETLIST),$(GATE_DIR)/no_reset.log,+no_reset); \
		status=$$?; grep -E "$(GATE_RESET_SUMMARY)" $(GATE_DIR)/no_reset.log; \
		grep -Eq "^[0-9]+ passed, [1-9][0-9]* failed" $(GATE_DIR)/no_reset.log && \
		grep -q "^  s_axis_prior_rsp_o\[0\]: [1-9]" $(GATE_DIR)/no_reset.log && test $$status -ne 0

clean:
	rm -rf $(BUILD)

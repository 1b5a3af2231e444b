# kuressaare-mimo build and test targets

SHELL := /bin/bash
PYTHON ?= python3
JOBS ?= $(shell nproc)
SYNTH_THREADS ?= $(JOBS)
BUILD := build

include tools/tools.mk
include tools/pnr.mk

TOP := kur_top
TOP_LIST := rtl/kur_top.f
VERILATOR_LINT := verilator --lint-only -Wall --top-module $(TOP)

.PHONY: all lint elab tb cases test coverage formal formal-induction mutants model-selftest synth clean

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

# Top-level testbench in Verilator
TB_TOP := kur_tb
TB_LIST := dv/tb/tb.f
TB_DIR := $(BUILD)/tb/obj
TB_BIN := $(TB_DIR)/kur_tb
VERILATOR_SIM := verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	--timescale 1ns/1ps --x-initial unique -j $(JOBS)
RTL_SOURCES := $(shell grep -v '^\s*\#' $(TOP_LIST))
TB_SOURCES := $(shell grep -v '^\s*\#' $(TB_LIST))

$(TB_BIN): $(RTL_SOURCES) $(TB_SOURCES) $(TOP_LIST) $(TB_LIST)
	@echo "tb: building the top-level testbench"
	mkdir -p $(BUILD)/tb
	$(VERILATOR_SIM) --top-module $(TB_TOP) -Mdir $(TB_DIR) -o kur_tb \
		-f $(TOP_LIST) -f $(TB_LIST) > $(BUILD)/tb/build.log 2>&1 || \
		{ tail -n 40 $(BUILD)/tb/build.log; exit 1; }

tb: $(TB_BIN)

# Stimulus and expected files from the reference model
cases:
	@echo "cases: generating from dv/tests/cases"
	$(PYTHON) dv/model/gen_case.py --out $(BUILD)/cases

test: tb cases
	$(PYTHON) dv/run_tests.py --list dv/tests/regression.list \
		--known dv/tests/known_failures.list --build $(BUILD)/tests --jobs $(JOBS)

# Line, branch and cover point coverage of the regression and the unit benches
COVERAGE_JOBS ?= $(JOBS)
coverage:
	$(PYTHON) dv/coverage/run_coverage.py --jobs $(COVERAGE_JOBS)

# Bounded proofs of the dispatcher, ledger and reorder buffer
formal:
	mkdir -p $(BUILD)/formal
	cd dv/formal && sby -f --prefix ../../$(BUILD)/formal/kur_dispatch kur_dispatch.sby \
		safety progress reach

# Unbounded proof of the safety properties, too long for CI
formal-induction:
	mkdir -p $(BUILD)/formal
	cd dv/formal && sby -f --prefix ../../$(BUILD)/formal/kur_dispatch kur_dispatch.sby induction

# One-line RTL faults, each run against the test that must catch it
mutants:
	$(PYTHON) dv/mutants/run.py --jobs $(JOBS)

model-selftest:
	$(PYTHON) dv/model/selftest.py

synth:
	$(call synth_run,$(TOP),$(TOP_LIST),$(BUILD)/synth)

clean:
	rm -rf $(BUILD)

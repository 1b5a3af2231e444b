# kuressaare-mimo build and test targets

SHELL := /bin/bash
PYTHON ?= python3
JOBS ?= $(shell nproc)
SYNTH_THREADS ?= $(JOBS)
BUILD := build

include tools/tools.mk

TOP := kur_top
TOP_LIST := rtl/kur_top.f
VERILATOR_LINT := verilator --lint-only -Wall --top-module $(TOP)

.PHONY: all lint elab test model-selftest synth clean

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

test:
	$(PYTHON) dv/run_tests.py --list dv/tests/regression.list \
		--known dv/tests/known_failures.list --build $(BUILD)/tests --jobs $(JOBS)

model-selftest:
	$(PYTHON) dv/model/selftest.py

synth:
	$(call synth_run,$(TOP),$(TOP_LIST),$(BUILD)/synth)

clean:
	rm -rf $(BUILD)

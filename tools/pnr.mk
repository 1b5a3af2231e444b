# Unit synthesis, layout, equivalence and netlist reset recipes
# Included by the Makefile after tools.mk; uses SLOW_LIBS, MACRO_MODEL, BUILD
# and TOP_LIST from there.

PD_BUILD ?= $(BUILD)/pd
PD_THREADS ?= 4
PD_ROOT := $(abspath .)

# Units laid out, and units synthesized alone for the timing figures
PNR_UNITS ?= kur_regs kur_job kur_dma kur_context kur_soft_output kur_stream \
	kur_dispatch kur_trisolve kur_gram_chol kur_mac_array kur_tse kur_prior
SYNTH_UNITS ?= kur_regs kur_job kur_dma kur_stream kur_context kur_soft_output \
	kur_trisolve kur_dispatch kur_gram_chol kur_mac_array kur_tse kur_prior
GATE_UNITS ?= kur_dma

ROUTER_EXE ?= $(shell command -v laypnr)
ASAP7_DIR := $(FLOW_HOME)/platforms/asap7
FAST_LIBS := \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_FF_nldm_211120.lib.gz \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_FF_nldm_220122.lib.gz \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_FF_nldm_211120.lib.gz \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_FF_nldm_211120.lib.gz \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_FF_nldm_220123.lib \
	$(ASAP7_LIB_DIR)/fakeregfile_128x64.lib
CELL_MODELS := $(wildcard $(ASAP7_DIR)/verilog/stdcell/*RVT*.v) \
	$(ASAP7_DIR)/verilog/stdcell/empty.v

# Unit constraints where the unit has its own, else the block's
unit_sdc = $(firstword $(wildcard syn/$(1)/$(1).sdc) syn/kur_top.sdc)
export KUR_SYN_DIR := $(PD_ROOT)/syn

unit_dir = $(PD_BUILD)/unit/$(1)
flow_dir = $(PD_BUILD)/pnr/$(1)
flow_results = $(PD_BUILD)/pnr/$(1)/results/asap7/$(1)/base
flow_reports = $(PD_BUILD)/pnr/$(1)/reports/asap7/$(1)/base

PNR_TARGETS := $(foreach step,pnr flow signoff eqcheck,$(addprefix $(step)-,$(PNR_UNITS)))
.PHONY: pnr synth-units $(addprefix synth-,$(SYNTH_UNITS)) $(PNR_TARGETS) \
	$(addprefix gate-,$(GATE_UNITS))

# Every unit in turn, then one summary line a unit; a unit that fails or
# leaves a report missing fails the target after the others have run
pnr:
	status=0; \
	$(MAKE) --no-print-directory -k \
		$(foreach unit,$(PNR_UNITS),signoff-$(unit) eqcheck-$(unit)) \
		$(addprefix gate-,$(GATE_UNITS)) || status=1; \
	python3 syn/check_layout.py --build $(PD_BUILD) $(PNR_UNITS) || status=1; \
	exit $$status

# One unit, with its summary line
$(addprefix pnr-,$(PNR_UNITS)): pnr-%:
	status=0; \
	$(MAKE) --no-print-directory -k signoff-$* eqcheck-$* || status=1; \
	python3 syn/check_layout.py --build $(PD_BUILD) $* || status=1; \
	exit $$status

synth-units: $(addprefix synth-,$(SYNTH_UNITS))

# Unit synthesis at the slow corner, with the reference and stages for eqcheck
$(addprefix synth-,$(SYNTH_UNITS)): synth-%:
	@echo "synth: $*"
	rm -rf $(call unit_dir,$*)
	mkdir -p $(call unit_dir,$*)
	gatesyn tools/synth_unit.tcl $* $(TOP_LIST) $(call unit_sdc,$*) \
		$(call unit_dir,$*) $(PD_THREADS) $(SLOW_LIBS) \
		> $(call unit_dir,$*)/synth.log 2>&1 || \
		{ tail -n 20 $(call unit_dir,$*)/synth.log; exit 1; }
	$(call sdc_check,$(call unit_dir,$*)/synth.log)
	@grep -h "FLOW-040" $(call unit_dir,$*)/synth.log
	@cat $(call unit_dir,$*)/wns.txt

# Layout under the stock flow
$(addprefix flow-,$(PNR_UNITS)): flow-%: synth-%
	@echo "flow: $* (log in $(call flow_dir,$*).log)"
	rm -rf $(call flow_dir,$*)
	mkdir -p $(call flow_dir,$*)
	$(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
		DESIGN_CONFIG=$(PD_ROOT)/syn/$*/config.mk \
		WORK_HOME=$(abspath $(call flow_dir,$*)) \
		OPENROAD_EXE=$(ROUTER_EXE) NUM_CORES=$(PD_THREADS) \
		SYNTH_NETLIST_FILES=$(abspath $(call unit_dir,$*)/$*.v) \
		> $(call flow_dir,$*).log 2>&1 || \
		{ tail -n 30 $(call flow_dir,$*).log; exit 1; }

# Wiring, DRC and timing of the routed unit, both corners at once
$(addprefix signoff-,$(PNR_UNITS)): signoff-%: flow-%
	pids=""; \
	for corner in WC BC; do \
		SIGNOFF_CORNER=$$corner \
		RESULTS_DIR=$(abspath $(call flow_results,$*)) \
		REPORTS_DIR=$(abspath $(call flow_reports,$*)) \
		PLATFORM_DIR=$(ASAP7_DIR) \
		ADDITIONAL_LEFS=$(ASAP7_DIR)/lef/fakeregfile_128x64.lef \
		WC_LIB_FILES="$(SLOW_LIBS)" BC_LIB_FILES="$(FAST_LIBS)" \
		openroad -exit -no_init syn/signoff.tcl \
			> $(call flow_dir,$*)/signoff_$$corner.log 2>&1 & \
		pids="$$pids $$!"; \
	done; \
	failed=0; \
	for pid in $$pids; do wait $$pid || failed=1; done; \
	grep -h "^signoff:" $(call flow_dir,$*)/signoff_WC.log $(call flow_dir,$*)/signoff_BC.log; \
	exit $$failed

# Equivalence of the routed netlist and the RTL; only exit 0 proves it, and
# the result goes to equivalence.txt for the report check
$(addprefix eqcheck-,$(PNR_UNITS)): eqcheck-%: flow-%
	@echo "eqcheck: $*"
	cp $(call flow_results,$*)/6_final.v $(call unit_dir,$*)/in/net.v
	tools/eqcheck_job.sh $* $(SLOW_LIBS) > $(call unit_dir,$*)/eq.yaml
	cd $(call unit_dir,$*) && eqcheck --config eq.yaml > eq.out 2>&1; \
		status=$$?; grep "Verdict" eq.out; \
		case $$status in \
			0) result=proved ;; \
			2) result=undecided ;; \
			*) result=failed ;; \
		esac; \
		echo "equivalence: $$result (exit $$status)" \
			> $(abspath $(call flow_dir,$*))/equivalence.txt; \
		exit $$status

# Synthesized and routed netlists from unknown state in four-state simulation
$(addprefix gate-,$(GATE_UNITS)): gate-%: flow-%
	@echo "gate: $* netlists from X"
	mkdir -p $(PD_BUILD)/gate
	for netlist in $(call unit_dir,$*)/$*.v $(call flow_results,$*)/6_final.v; do \
		poppy sim -nospecify --timescale 1ns/1ps --seed 1 --top $*_gate_tb \
			$(CELL_MODELS) $(MACRO_MODEL) rtl/kur_pkg.sv \
			$$netlist syn/gate/$*_gate_tb.sv \
			> $(PD_BUILD)/gate/$*.log 2>&1; \
		status=$$?; echo "gate: $$netlist"; tail -n 1 $(PD_BUILD)/gate/$*.log; \
		test $$status -eq 0 || exit 1; \
	done

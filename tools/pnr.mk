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

# Modules that a unit keeps as parts, from its layout settings, those of
# them that stay inside the top part of its equivalence check, and the cells
# that the unit's synthesis may not use besides the block's
unit_parts = $(strip $(shell sed -n 's/^export SYNTH_KEEP_MODULES *+*= *//p' syn/$(1)/config.mk 2>/dev/null))
unit_dont_use = $(strip $(shell sed -n 's/^SYNTH_DONT_USE *= *//p' syn/$(1)/config.mk 2>/dev/null))
unit_inline = $(strip $(shell sed -n 's/^EQUIVALENCE_IN_TOP *= *//p' syn/$(1)/config.mk 2>/dev/null))

unit_dir = $(PD_BUILD)/unit/$(1)
flow_dir = $(PD_BUILD)/pnr/$(1)
flow_results = $(PD_BUILD)/pnr/$(1)/results/asap7/$(1)/base
flow_reports = $(PD_BUILD)/pnr/$(1)/reports/asap7/$(1)/base

PNR_TARGETS := $(foreach step,pnr flow signoff eqcheck eqcheck-synth,$(addprefix $(step)-,$(PNR_UNITS)))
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
	SYNTH_KEEP= SYNTH_KEEP_IN_PLACE="$(call unit_parts,$*)" \
	SYNTH_DONT_USE="$(call unit_dont_use,$*)" \
	gatesyn tools/synth_unit.tcl $* $(TOP_LIST) $(call unit_sdc,$*) \
		$(call unit_dir,$*) $(PD_THREADS) $(SLOW_LIBS) \
		> $(call unit_dir,$*)/synth.log 2>&1 || \
		{ tail -n 20 $(call unit_dir,$*)/synth.log; exit 1; }
	$(call sdc_check,$(call unit_dir,$*)/synth.log)
	@grep -h "FLOW-040" $(call unit_dir,$*)/synth.log
	@grep -h "FLOW-066" $(call unit_dir,$*)/synth.log || true
	@cat $(call unit_dir,$*)/wns.txt
	$(if $(call unit_parts,$*),$(call part_references,$*))

# References of a unit's parts: each kept module and the top, with the other
# parts as black boxes, so that a part that holds parts is proved on its own
# logic alone. A part that takes a type parameter cannot be a box (SV-037), so
# it stays inside the top part and is proved alone as well.
# $(1) unit
define part_references
	@echo "synth: references of the parts of $(1)"
	for part in $(1) $(call unit_parts,$(1)); do \
		boxes=""; \
		for other in $(filter-out $(call unit_inline,$(1)),$(call unit_parts,$(1))); do \
			test $$other = $$part || boxes="$$boxes $$other"; \
		done; \
		mkdir -p $(call unit_dir,$(1))/parts/$$part/in; \
		gatesyn ref --top $$part --lib "$(SLOW_LIBS)" -D KUR_RAM_MACROS -D SYNTHESIS \
			$${boxes:+--blackbox "$$boxes"} \
			--findings $(call unit_dir,$(1))/parts/$$part/in/ref.found \
			-o $(call unit_dir,$(1))/parts/$$part/in/ref.v -f $(TOP_LIST) \
			> $(call unit_dir,$(1))/parts/$$part/ref.log 2>&1 || \
			{ tail -n 5 $(call unit_dir,$(1))/parts/$$part/ref.log; exit 1; }; \
	done
endef

# Layout under the stock flow
$(addprefix flow-,$(PNR_UNITS)): flow-%: synth-%
	@echo "flow: $* (log in $(call flow_dir,$*).log)"
	rm -rf $(call flow_dir,$*)
	mkdir -p $(call flow_dir,$*)
	$(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
		DESIGN_CONFIG=$(PD_ROOT)/syn/$*/config.mk \
		WORK_HOME=$(abspath $(call flow_dir,$*)) \
		OPENROAD_EXE=$(ROUTER_EXE) NUM_CORES=$(PD_THREADS) \
		$(if $(call unit_parts,$*),POST_SYNTH_TCL=$(PD_ROOT)/tools/keep_modules.tcl) \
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
# the result goes to equivalence.txt for the report check. A unit with parts
# is proved part by part, one line a part.
$(addprefix eqcheck-,$(PNR_UNITS)): eqcheck-%: flow-%
	@echo "eqcheck: $*"
	$(call $(if $(call unit_parts,$*),prove_parts,prove_flat),$*,$(call flow_results,$*)/6_final.v,$(call flow_dir,$*)/equivalence.txt)

# The same on the synthesized netlist, with the result in the synthesis folder
$(addprefix eqcheck-synth-,$(PNR_UNITS)): eqcheck-synth-%:
	@echo "eqcheck: synthesized $*"
	$(call $(if $(call unit_parts,$*),prove_parts,prove_flat),$*,$(call unit_dir,$*)/$*.v,$(call unit_dir,$*)/equivalence.txt)

# One job for the whole unit
# $(1) unit, $(2) netlist, $(3) result file
define prove_flat
	cp $(2) $(call unit_dir,$(1))/in/net.v
	tools/eqcheck_job.sh $(1) $(SLOW_LIBS) > $(call unit_dir,$(1))/eq.yaml
	cd $(call unit_dir,$(1)) && eqcheck --config eq.yaml > eq.out 2>&1; \
		status=$$?; grep "Verdict" eq.out; \
		case $$status in \
			0) result=proved ;; \
			2) result=undecided ;; \
			*) result=failed ;; \
		esac; \
		echo "equivalence: $$result (exit $$status)" > $(abspath $(3)); \
		exit $$status
endef

# One job a part, each on its own modules of the netlist: a kept module alone,
# or the top with the parts that stay inside it. A kept module that synthesis
# wrote in variants (part$1 ..) has one job a variant against the part's
# reference, and instances of a variant are read as the part's box. The first
# line of the result names every job, so that one left without a verdict
# fails the check.
# $(1) unit, $(2) netlist, $(3) result file
define prove_parts
	jobs=$$(tools/part_netlist.py list $(2) --parts $(1) $(call unit_parts,$(1))) || exit 1; \
	echo "equivalence parts:" $$jobs > $(3); \
	status=0; \
	for job in $$jobs; do \
		part=$${job%%\$$*}; \
		dir=$(call unit_dir,$(1))/parts/$$part; \
		modules=$$job; \
		test $$part = $(1) && modules="$(1) $(call unit_inline,$(1))"; \
		if test $$job != $$part; then \
			mkdir -p $$dir/variant_$${job##*\$$}/in; \
			cp $$dir/in/ref.v $$dir/in/ref.v.boxes $$dir/variant_$${job##*\$$}/in/; \
			dir=$$dir/variant_$${job##*\$$}; \
		fi; \
		echo "eqcheck: part $$job (modules $$modules)"; \
		if tools/part_netlist.py cut $(2) $$modules --parts $(call unit_parts,$(1)) \
				> $$dir/in/net.v; then \
			clocks=clk_i; \
			grep -q '^ *input clk_i;' $$dir/in/ref.v || clocks=; \
			EQCHECK_HINTS= EQCHECK_CLOCKS=$$clocks \
				tools/eqcheck_job.sh $$part $(SLOW_LIBS) > $$dir/eq.yaml; \
			(cd $$dir && /usr/bin/time -f "%e s, %M kB" -o time.txt \
				eqcheck --config eq.yaml > eq.out 2>&1); \
			code=$$?; grep "Verdict" $$dir/eq.out; \
			echo "eqcheck: part $$job took $$(cat $$dir/time.txt)"; \
		else \
			code=1; \
		fi; \
		case $$code in \
			0) result=proved ;; \
			2) result=undecided ;; \
			*) result=failed ;; \
		esac; \
		test $$code -eq 0 || status=1; \
		echo "equivalence $$job: $$result (exit $$code)" >> $(3); \
	done; \
	cat $(3); \
	exit $$status
endef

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

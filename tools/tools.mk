# Tool commands of the flow; tools/README.rst lists versions and roles

ASAP7_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
SLOW_LIBS := \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
	$(ASAP7_LIB_DIR)/fakeregfile_128x64.lib
MACRO_MODEL := dv/models/fakeregfile_128x64.sv

TOOL_SYNTH := gatesyn
TOOL_SIM := poppy

# Elaboration check: refuse latches, loops, undriven and multiply driven nets
# $(1) top, $(2) file list
define elab_check
	gatesyn lint --top $(1) --rules chip --no-latches \
		--ours $(MACRO_MODEL) --blackbox fakeregfile_128x64 \
		-D KUR_RAM_MACROS -f $(2)
endef

# Whole-block synthesis in one run at the slow corner, with the named modules
# built once with their ports (synth-reduced)
# $(1) top, $(2) file list, $(3) output folder, $(4) kept modules, $(5) extra sources
define synth_run
	rm -rf $(3)
	mkdir -p $(3)
	{ cat $(2); printf '%s\n' $(5); } > $(3)/sources.f
	@echo "synth: $(1) into $(3), log in $(3)/synth.log"
	SYNTH_KEEP="$(4)" SYNTH_NO_REFERENCE=1 gatesyn tools/synth_unit.tcl $(1) \
		$(3)/sources.f syn/kur_top.sdc $(3) $(SYNTH_THREADS) $(SLOW_LIBS) \
		> $(3)/synth.log 2>&1 || { tail -n 30 $(3)/synth.log; exit 1; }
	$(call sdc_check,$(3)/synth.log)
	$(PYTHON) tools/synth_report.py $(3) $(1)
endef

# One unit of the whole block alone against its own constraints, as
# synth-<unit> builds it, but without the reference for the equivalence check
# $(1) unit, $(2) output folder
define synth_block_unit
	rm -rf $(2)
	mkdir -p $(2)
	@echo "synth: $(1) alone into $(2)"
	SYNTH_KEEP= SYNTH_KEEP_IN_PLACE="$(call unit_parts,$(1))" SYNTH_NO_REFERENCE=1 \
	SYNTH_DONT_USE="$(call unit_dont_use,$(1))" \
	/usr/bin/time -f "%e s, %M kB" -o $(2)/time.txt \
	gatesyn tools/synth_unit.tcl $(1) $(TOP_LIST) $(call unit_sdc,$(1)) $(2) \
		$(SYNTH_THREADS) $(SLOW_LIBS) > $(2)/synth.log 2>&1 || \
		{ tail -n 20 $(2)/synth.log; exit 1; }
	$(call sdc_check,$(2)/synth.log)
	@grep -h "FLOW-040" $(2)/synth.log
endef

# Top level of the whole block alone, each unit a black box of the unit's
# ports at its default parameters (tools/synth_boxes.py)
# $(1) top, $(2) file list, $(3) output folder, $(4) units
define synth_block_top
	rm -rf $(3)
	mkdir -p $(3)
	@echo "synth: $(1) with the units as black boxes into $(3)"
	gatesyn ports $(addprefix --top ,$(4)) -D KUR_RAM_MACROS -D SYNTHESIS -f $(2) \
		-o $(3)/unit_ports.json > $(3)/ports.log 2>&1 || { tail -n 20 $(3)/ports.log; exit 1; }
	$(PYTHON) tools/synth_boxes.py --ports $(3)/unit_ports.json --list $(2) --out $(3) $(4)
	SYNTH_KEEP="$(4)" SYNTH_BLACKBOXES="$(addsuffix _box,$(4))" SYNTH_NO_REFERENCE=1 \
	/usr/bin/time -f "%e s, %M kB" -o $(3)/time.txt \
	gatesyn tools/synth_unit.tcl $(1) $(3)/sources.f syn/kur_top.sdc $(3) \
		$(SYNTH_THREADS) $(SLOW_LIBS) > $(3)/synth.log 2>&1 || \
		{ tail -n 20 $(3)/synth.log; exit 1; }
	$(call sdc_check,$(3)/synth.log)
	@grep -h "FLOW-040" $(3)/synth.log
endef

# Join the top level and the unit netlists into one and summarize
# $(1) top, $(2) folder with top/ and unit/<unit>/, $(3) units
define synth_block_join
	$(PYTHON) tools/synth_join.py --top-netlist $(2)/top/$(1).v --unit-dir $(2)/unit \
		--lib $(SLOW_LIBS) --out $(2)/$(1).v $(3)
	$(PYTHON) tools/synth_report.py $(2) $(1) --units $(3)
endef

# Fail a synthesis whose constraints did not read whole: gatesyn reports a
# failed constraint command as warning SDC-002 and goes on without it
# $(1) synthesis log
define sdc_check
	@if grep -q "SDC-002" $(1); then \
		grep "SDC-002" $(1); \
		echo "synth: a constraint command failed, see $(1)"; \
		exit 1; \
	fi
endef

# Four-state simulation of the top-level testbench
# $(1) file list, $(2) top, $(3) plusargs, $(4) seed
define sim4_run
	poppy sim -f $(1) --top $(2) --seed $(4) $(3)
endef

# Netlist of the whole block from X in the four-state simulator
# $(1) netlist, $(2) log, $(3) plusargs
define gate_reset_run
	poppy sim -nospecify --timescale 1ns/1ps --seed 1 --top kur_top_gate_tb \
		$(CELL_MODELS) $(MACRO_MODEL) rtl/kur_pkg.sv $(1) syn/gate/kur_top_gate_tb.sv \
		$(3) > $(2) 2>&1
endef

# Top-level testbench on a netlist of the whole block, every register of the
# netlist starting from a random two-state value
# $(1) netlist, $(2) packages, $(3) case folder, $(4) log
define gate_case_run
	poppy sim -nospecify --timescale 1ns/1ps --seed 1 --top kur_tb -D KUR_NETLIST \
		--two-state=random:1 --two-state-module kur_top \
		$(CELL_MODELS) $(MACRO_MODEL) $(2) $(1) -f dv/tb/tb.f +case=$(3) > $(4) 2>&1
endef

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

# Whole-block synthesis at the slow corner, with the named modules built once
# with their ports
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

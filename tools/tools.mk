# Tool commands of the flow; tools/README.rst lists versions and roles

ASAP7_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
SLOW_LIBS := \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
	$(ASAP7_LIB_DIR)/fakeregfile_128x64.lib
DONT_USE := '*x1p*_ASAP7*' '*xp*_ASAP7*' 'SDF*' 'ICG*'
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

# Synthesis at the slow corner
# $(1) top, $(2) file list, $(3) output folder
define synth_run
	mkdir -p $(3)
	gatesyn --top $(1) $(foreach lib,$(SLOW_LIBS),--lib $(lib)) \
		--sdc syn/kur_top.sdc --threads $(SYNTH_THREADS) \
		$(foreach cell,$(DONT_USE),--dont-use $(cell)) --same-polarity \
		-D KUR_RAM_MACROS -f $(2) -o $(3)/$(1).v > $(3)/$(1).log 2>&1; \
	status=$$?; tail -n 40 $(3)/$(1).log; exit $$status
endef

# Four-state simulation of the top-level testbench
# $(1) file list, $(2) top, $(3) plusargs, $(4) seed
define sim4_run
	poppy sim -f $(1) --top $(2) --seed $(4) $(3)
endef

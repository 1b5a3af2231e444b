# Layout settings shared by every unit

SYN_DIR := $(dir $(lastword $(MAKEFILE_LIST)))
PROJECT_HOME ?= $(abspath $(SYN_DIR)/..)

export PLATFORM = asap7
export DESIGN_NICKNAME ?= $(DESIGN_NAME)
export KUR_SYN_DIR = $(PROJECT_HOME)/syn
export SDC_FILE = $(firstword $(wildcard $(KUR_SYN_DIR)/$(DESIGN_NAME)/$(DESIGN_NAME).sdc) \
	$(KUR_SYN_DIR)/kur_top.sdc)

# Netlist from the project's synthesis step
export SYNTH_NETLIST_FILES ?= $(PROJECT_HOME)/build/pd/unit/$(DESIGN_NAME)/$(DESIGN_NAME).v

# Register-file macro
MACRO_DIR = $(PLATFORM_DIR)
export ADDITIONAL_LEFS = $(MACRO_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(MACRO_DIR)/lib/NLDM/fakeregfile_128x64.lib
export MACRO_PLACE_HALO = 2 2
export MACRO_PLACEMENT_TCL = $(PROJECT_HOME)/syn/place_macros.tcl
export GDS_ALLOW_EMPTY = fake.*

# Slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Hold repair of wide port paths after the clock tree, and a timing mode for
# each corner before the repair after global routing
export POST_CTS_TCL = $(PROJECT_HOME)/syn/hold_repair.tcl
export PRE_GLOBAL_ROUTE_TCL = $(PROJECT_HOME)/syn/corner_modes.tcl

# Floorplan
export CORE_ASPECT_RATIO ?= 1
export PLACE_DENSITY ?= 0.60

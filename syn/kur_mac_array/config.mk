# MAC array layout

export DESIGN_NAME = kur_mac_array
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export CORE_UTILIZATION = 40

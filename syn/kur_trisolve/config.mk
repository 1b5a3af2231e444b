# Solver layout

export DESIGN_NAME = kur_trisolve
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export CORE_UTILIZATION = 40

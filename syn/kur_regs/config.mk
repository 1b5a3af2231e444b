# APB register unit layout

export DESIGN_NAME = kur_regs
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export CORE_UTILIZATION = 40

# Soft-output unit layout

export DESIGN_NAME = kur_soft_output
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export CORE_UTILIZATION = 40

# Context store layout, with the H store on four register-file macros

export DESIGN_NAME = kur_context
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export CORE_UTILIZATION = 20

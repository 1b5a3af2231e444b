# Dispatcher layout, with the reorder buffer on eight register-file macros

export DESIGN_NAME = kur_dispatch
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export CORE_UTILIZATION = 20

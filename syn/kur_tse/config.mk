# Engine layout, with its context rows on five register-file macros

export DESIGN_NAME = kur_tse
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export CORE_UTILIZATION = 30

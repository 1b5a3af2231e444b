# A priori stream unit layout, with its FIFO on eight register-file macros

export DESIGN_NAME = kur_prior
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export CORE_UTILIZATION = 20

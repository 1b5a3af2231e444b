# Job unit layout

export DESIGN_NAME = kur_job
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export CORE_UTILIZATION = 40

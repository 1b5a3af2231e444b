# Stream unit layout, with the ingress buffer on sixteen register-file macros

export DESIGN_NAME = kur_stream
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export CORE_UTILIZATION = 20

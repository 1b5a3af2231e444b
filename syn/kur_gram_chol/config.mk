# Gram and Cholesky unit layout

export DESIGN_NAME = kur_gram_chol
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export CORE_UTILIZATION = 40

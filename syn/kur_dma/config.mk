# DMA master layout

export DESIGN_NAME = kur_dma
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export CORE_UTILIZATION = 40

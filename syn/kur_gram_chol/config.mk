# Gram and Cholesky unit layout

export DESIGN_NAME = kur_gram_chol
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export CORE_UTILIZATION = 40

# Leave out the repair after global routing. Its estimate asked for hold
# buffers on start_channel_i that the routed layout did not need, and they
# took the WC setup of the channel register below zero.
export SKIP_INCREMENTAL_REPAIR = 1

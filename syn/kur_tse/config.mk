# Engine layout, with its context rows on five register-file macros

export DESIGN_NAME = kur_tse
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export CORE_UTILIZATION = 40

# Leave out the repair after global routing. Its estimate padded the far
# inputs (start_i, start_valid_i, res_ready_i) with hold buffers that the
# routed layout does not need at either corner, and they cost WC setup.
export SKIP_INCREMENTAL_REPAIR = 1

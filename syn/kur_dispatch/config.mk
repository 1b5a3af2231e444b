# Dispatcher layout, with the reorder buffer on eight register-file macros

export DESIGN_NAME = kur_dispatch
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

# The a priori ports bring the unit to 9,652 pins, which at 20 percent need a
# longer die edge than the core gives
export CORE_UTILIZATION = 16

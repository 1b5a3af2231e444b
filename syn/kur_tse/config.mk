# Engine layout, with its context rows on five register-file macros

export DESIGN_NAME = kur_tse
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export CORE_UTILIZATION = 40

# Keep the five parts as modules with their ports through synthesis and
# layout, so that the equivalence check proves them one at a time
export SYNTH_HIERARCHICAL = 1
export SYNTH_KEEP_MODULES = kur_tse_ctx kur_tse_step kur_tse_cancel kur_tse_update kur_tse_record
export OPENROAD_HIERARCHICAL = 1

# Parts proved inside the top part as well as alone, because they take type
# parameters and cannot stand as black boxes in the top's reference
EQUIVALENCE_IN_TOP = kur_tse_step kur_tse_record

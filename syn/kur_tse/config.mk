# Engine layout, with its context rows on five register-file macros

export DESIGN_NAME = kur_tse
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export CORE_UTILIZATION = 40

# Leave out the repair after global routing. Its estimate adds hold buffers
# on start_i that cost WC setup. Repair hold with a 10 ps margin after the
# clock tree instead, because the macro data pins in u_ctx lost 8 to 9 ps of
# BC hold between that estimate and the routed layout.
export SKIP_INCREMENTAL_REPAIR = 1
export HOLD_SLACK_MARGIN = 10

# Repair setup to 60 ps above the clock after the clock tree, and let no
# hold buffer take that margin. The result ready's paths into the output
# register met by the placement's wire estimate and missed by 21 ps once
# routed, behind hold buffers on the same input.
export SETUP_SLACK_MARGIN = 60

# Keep the five parts and the modules inside the cancellation and update
# parts as modules with their ports through synthesis and layout, so that the
# equivalence check proves them one at a time. The cancellation and update
# parts were not decided in 1,200 s as a whole.
export SYNTH_HIERARCHICAL = 1
export SYNTH_KEEP_MODULES = kur_tse_ctx kur_tse_step kur_tse_record kur_tse_cancel kur_tse_update
export SYNTH_KEEP_MODULES += kur_tse_cost kur_tse_prior kur_tse_slice kur_tse_corner kur_tse_nearest kur_tse_leaf
export OPENROAD_HIERARCHICAL = 1

# Build the cost sums without the full-adder cell. Its carry output is slow
# and, timed with the worst slew of any input, the ripple chains through it
# in the cancellation part's six-operand cost sum missed WC setup at sign-off
# while the router's own timing saw them met.
SYNTH_DONT_USE = FAx1_ASAP7_75t_R

# Parts proved inside the top part as well as alone, because they take type
# parameters and cannot stand as black boxes in the top's reference
EQUIVALENCE_IN_TOP = kur_tse_step kur_tse_record

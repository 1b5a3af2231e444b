# A priori stream unit port budgets

source [file join $::env(KUR_SYN_DIR) crossings.tcl]
unit_crossings kur_prior
require_crossings

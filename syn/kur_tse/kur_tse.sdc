# Engine port budgets

source [file join $::env(KUR_SYN_DIR) crossings.tcl]
unit_crossings kur_tse
require_crossings

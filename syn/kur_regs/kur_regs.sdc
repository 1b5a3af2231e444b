# APB register unit port budgets

source [file join $::env(KUR_SYN_DIR) crossings.tcl]
unit_crossings kur_regs
require_crossings

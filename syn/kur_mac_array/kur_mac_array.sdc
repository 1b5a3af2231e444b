# MAC array port budgets

source [file join $::env(KUR_SYN_DIR) crossings.tcl]
unit_crossings kur_mac_array
require_crossings

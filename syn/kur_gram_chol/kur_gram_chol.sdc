# Gram and Cholesky unit port budgets

source [file join $::env(KUR_SYN_DIR) crossings.tcl]
unit_crossings kur_gram_chol
require_crossings

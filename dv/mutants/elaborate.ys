# Elaboration of one side of an equiv proof
#
# run.py fills in the side (gold or gate) and the module. These are the
# coarse steps of prep without its check pass, which only reports and takes a
# fifth of the time on the larger modules. memory_map and async2sync turn
# memories and asynchronous resets into registers and logic that the SAT
# solver can import.

read_slang --dir-prefix {side}/ -f {side}/rtl/kur_top.f --top {top}
hierarchy -check -top {top}
proc
flatten
future
opt_expr -keepdc
opt_clean
opt -noff -keepdc
wreduce -keepdc
opt_clean
memory_collect
opt -noff -keepdc -fast
sort
memory_map
async2sync
rename {top} {side}

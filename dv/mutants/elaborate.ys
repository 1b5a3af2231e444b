# Elaboration of one side of an equiv proof
#
# run.py fills in the side (gold or gate), the module and the wrapper file
# that the proof runs on, if any. memory_map and async2sync turn memories and
# asynchronous resets into registers and logic that the SAT solver can import.

read_slang --dir-prefix {side}/ -f {side}/rtl/kur_top.f {files} --top {top}
prep -flatten -top {top} -run :check
memory_map
async2sync
rename {top} {side}

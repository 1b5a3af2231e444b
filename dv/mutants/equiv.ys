# Equivalence of the original and the mutated module, signal by signal
#
# run.py fills in the module and the original's netlist. Both sides go
# through the same elaboration, elaborate.ys, and the original is elaborated
# once for every proof on its module.

# Elaborate the mutant first, so that each side is elaborated by a fresh
# process, then read the original
script elaborate.ys
design -stash gate
read_rtlil {gold}
design -stash gold

# Pair the ports, registers and wires of the same name
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv

# Share the logic that both sides compute from the same pairs, keeping every
# undefined value undefined
opt -keepdc

# Turn each undefined value into a free input of its own
setundef -undriven -anyseq

# Prove every pair from its input cone, in which the pairs it reads count as
# equal, so that together the pairs form an induction over the paired registers
equiv_status
equiv_simple
equiv_status -assert

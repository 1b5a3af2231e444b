# One more product in the lane A clearing loop

# Every flip-flop and memory word starts at zero and every undefined value is
# zero on both sides, so the proof holds from that state. Matching only the
# ports keeps the partitions few, since matching every register splits this
# module into thousands of partitions.
[gold]
read_slang --dir-prefix gold/ -f gold/rtl/kur_top.f --top kur_subst
prep -flatten -top kur_subst
memory_map
setundef -undriven -zero -init

[gate]
read_slang --dir-prefix gate/ -f gate/rtl/kur_top.f --top kur_subst
prep -flatten -top kur_subst
memory_map
setundef -undriven -zero -init

# Leave the ports of the flattened submodules unmatched
[match *]
nodefault
gold-nomatch *\.*
gold-match *_i
gold-match *_o

# ABC without X propagation, so that logic both sides share is merged first
[strategy pdr]
use sby
engine abc pdr
xprop off

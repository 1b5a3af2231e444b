# One more bit position in the upper-bit packing loop

[gold]
read_slang --dir-prefix gold/ -f gold/rtl/kur_top.f --top kur_tse
prep -top kur_tse

[gate]
read_slang --dir-prefix gate/ -f gate/rtl/kur_top.f --top kur_tse
prep -top kur_tse

# Cut at ports and registers only, to keep the partitions few
[match *]
nodefault
gold-match *_i
gold-match *_o
gold-match *_q

# Try a short SAT run on each partition first, then ABC, which merges logic the two sides share
[strategy sat]
use sat
depth 3
timeout 3

[strategy pdr]
use sby
engine abc pdr

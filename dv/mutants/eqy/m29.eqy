# One more product in the lane A clearing loop

[gold]
read_slang --dir-prefix gold/ -f gold/rtl/kur_top.f --top kur_subst
prep -top kur_subst

[gate]
read_slang --dir-prefix gate/ -f gate/rtl/kur_top.f --top kur_subst
prep -top kur_subst

# Cut at ports and at the registers of both lanes only, to keep the partitions few
[match *]
nodefault
gold-match *_i
gold-match *_o
gold-match *_q
gold-match a?_*
gold-match b?_*

# Try a short SAT run on each partition first, then ABC, which merges logic the two sides share
[strategy sat]
use sat
depth 3
timeout 3

[strategy pdr]
use sby
engine abc pdr

# One more layer in the diagonal squaring loop

[gold]
read_slang --dir-prefix gold/ -f gold/rtl/kur_top.f --top kur_chol_array
prep -top kur_chol_array

[gate]
read_slang --dir-prefix gate/ -f gate/rtl/kur_top.f --top kur_chol_array
prep -top kur_chol_array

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

# All-ones default of the leading-one search

[gold]
read_slang --dir-prefix gold/ -f gold/rtl/kur_top.f --top kur_float_norm
prep -top kur_float_norm

[gate]
read_slang --dir-prefix gate/ -f gate/rtl/kur_top.f --top kur_float_norm
prep -top kur_float_norm

# Leave the search, the exponent and the zero flag unmatched, because the
# exponent differs only for a zero value, which the zero flag masks a cycle later
[match kur_float_norm]
gold-nomatch lead
gold-nomatch exp_q
gold-nomatch zero_q

# Try a short SAT run on each partition first, then ABC, which merges logic the two sides share
[strategy sat]
use sat
depth 5
timeout 20

[strategy pdr]
use sby
engine abc pdr

[tasks]
safety plain
progress
reach plain
induction

[options]
safety: mode bmc
progress: mode bmc
reach: mode cover
induction: mode prove
~induction: depth 16
induction: depth 3

[engines]
smtbmc bitwuzla

[script]
plain: read_slang -D SYNTHESIS -D FORMAL --top kur_dispatch_fv kur_pkg.sv kur_fifo.sv kur_ram_1r1w.sv kur_ledger.sv kur_result_arb.sv kur_rob.sv kur_dispatch.sv kur_dispatch_fv.sv
progress: read_slang -D SYNTHESIS -D FORMAL -D PROGRESS --top kur_dispatch_fv kur_pkg.sv kur_fifo.sv kur_ram_1r1w.sv kur_ledger.sv kur_result_arb.sv kur_rob.sv kur_dispatch.sv kur_dispatch_fv.sv
induction: read_slang -D SYNTHESIS -D FORMAL -D INVARIANTS --top kur_dispatch_fv kur_pkg.sv kur_fifo.sv kur_ram_1r1w.sv kur_ledger.sv kur_result_arb.sv kur_rob.sv kur_dispatch.sv kur_dispatch_fv.sv
prep -top kur_dispatch_fv
# Storage that is never reset starts at zero, so data that only ever holds
# zeros is removed; the tags start at one to keep a stale row visible
setundef -init -zero
opt -fast

[files]
../../rtl/kur_pkg.sv
../../rtl/kur_fifo.sv
../../rtl/kur_ram_1r1w.sv
../../rtl/kur_ledger.sv
../../rtl/kur_result_arb.sv
../../rtl/kur_rob.sv
../../rtl/kur_dispatch.sv
kur_dispatch_fv.sv

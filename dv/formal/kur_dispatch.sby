[tasks]
safety plain
progress
reach plain
induction
progress_induction

[options]
safety: mode bmc
progress: mode bmc
reach: mode cover
induction: mode prove
progress_induction: mode prove
safety: depth 16
progress: depth 16
reach: depth 13
induction: depth 3
progress_induction: depth 8
~induction: timeout 1800

[engines]
smtbmc bitwuzla

[script]
plain: read_slang -D SYNTHESIS -D FORMAL --top kur_dispatch_fv kur_pkg.sv kur_fifo.sv kur_ram_1r1w.sv kur_ledger.sv kur_result_arb.sv kur_rob.sv kur_dispatch.sv kur_dispatch_fv.sv
progress: read_slang -D SYNTHESIS -D FORMAL -D PROGRESS --top kur_dispatch_fv kur_pkg.sv kur_fifo.sv kur_ram_1r1w.sv kur_ledger.sv kur_result_arb.sv kur_rob.sv kur_dispatch.sv kur_dispatch_fv.sv
induction: read_slang -D SYNTHESIS -D FORMAL -D INVARIANTS -D LAST_JOB_HEAD --top kur_dispatch_fv kur_pkg.sv kur_fifo.sv kur_ram_1r1w.sv kur_ledger.sv kur_result_arb.sv kur_rob.sv kur_dispatch.sv kur_dispatch_fv.sv
progress_induction: read_slang -D SYNTHESIS -D FORMAL -D INVARIANTS -D PROGRESS -D LAST_JOB_HEAD --top kur_dispatch_fv kur_pkg.sv kur_fifo.sv kur_ram_1r1w.sv kur_ledger.sv kur_result_arb.sv kur_rob.sv kur_dispatch.sv kur_dispatch_fv.sv
prep -top kur_dispatch_fv
# Map the memories to flops, which start at zero like the other storage, so
# that row bits which only ever hold zero drop out of the model. Kept as
# arrays, the rows stayed full width and set the proof time.
memory_map
# Storage that is never reset starts at zero, so data that only ever holds
# zeros is removed; the tags start at one to keep a stale row visible
setundef -init -zero
opt -fine
# The safety task proves every other assertion over the same 16 cycles in a
# wider environment, so here they are assumed and only the bounds are checked
progress: chformal -assert2assume kur_dispatch_fv/t:$check kur_dispatch_fv/handoff_bound %d kur_dispatch_fv/release_bound %d
progress: select -assert-count 2 kur_dispatch_fv/t:$check r:FLAVOR=assert %i
# The induction task proves the safety properties and their invariants for
# every reachable state of a wider environment, so here they are assumed
progress_induction: chformal -assert2assume kur_dispatch_fv/t:$check kur_dispatch_fv/handoff_bound %d kur_dispatch_fv/release_bound %d kur_dispatch_fv/written_tags %d
progress_induction: select -assert-count 3 kur_dispatch_fv/t:$check r:FLAVOR=assert %i

[files]
../../rtl/kur_pkg.sv
../../rtl/kur_fifo.sv
../../rtl/kur_ram_1r1w.sv
../../rtl/kur_ledger.sv
../../rtl/kur_result_arb.sv
../../rtl/kur_rob.sv
../../rtl/kur_dispatch.sv
kur_dispatch_fv.sv

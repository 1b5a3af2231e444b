rtl/kur_pkg.sv
rtl/kur_fifo.sv
rtl/kur_ram_1r1w.sv
rtl/kur_ledger.sv
rtl/kur_result_arb.sv
rtl/kur_rob.sv
rtl/kur_dispatch.sv
rtl/kur_soft_output.sv
dv/unit/dispatch/kur_dispatch_tb_pkg.sv
dv/unit/dispatch/kur_engine_bfm.sv
dv/unit/dispatch/kur_dispatch_tb.sv

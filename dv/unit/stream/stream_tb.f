rtl/kur_pkg.sv
rtl/kur_fifo.sv
rtl/kur_ram_1r1w.sv
rtl/kur_stream_ingress.sv
rtl/kur_stream_admit.sv
rtl/kur_stream_egress.sv
rtl/kur_stream.sv
dv/unit/stream/kur_stream_tb.sv

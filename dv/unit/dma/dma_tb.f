rtl/kur_pkg.sv
rtl/kur_fifo.sv
rtl/kur_reset_seen.sv
rtl/kur_dma.sv
dv/unit/dma/kur_dma_tb_mem.sv
dv/unit/dma/kur_dma_tb.sv

// DMA cover point bind

bind kur_dma kur_cov_dma u_cov_dma (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .reads_full_i(reads_q == ReadCountW'(MaxReads))
);

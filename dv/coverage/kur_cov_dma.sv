// Test plan cover points of the DMA master

module kur_cov_dma (
    input logic clk_i,
    input logic rst_ni,
    input logic reads_full_i
);

  // Reads at the limit of 16
  dma_reads_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) reads_full_i);

endmodule

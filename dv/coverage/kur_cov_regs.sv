// Test plan cover points of the register unit

module kur_cov_regs (
    input logic clk_i,
    input logic rst_ni,
    input logic status_write_i,
    input logic status_set_i
);

  // Clear of IRQ_STATUS in the cycle a completion sets it
  w1c_meets_set :
  cover property (@(posedge clk_i) disable iff (!rst_ni) status_write_i && status_set_i);

endmodule

// Test plan cover points of the soft-output unit

module kur_cov_soft_output
  import kur_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input job_t job_i,
    input logic record_out_i
);

  // Records leaving in each output mode of an a priori job
  output_extrinsic :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      record_out_i && job_i.prior && !job_i.posterior);
  output_posterior :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      record_out_i && job_i.prior && job_i.posterior);

endmodule

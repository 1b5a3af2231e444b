// Test plan cover points of the register and job units

module kur_cov_ctrl (
    input logic clk_i,
    input logic rst_ni,
    input logic abort_write_i,
    input logic job_running_i,
    input logic job_frozen_i,
    input logic job_active_i,
    input logic seq_match_i
);

  // Abort writes that must have no effect
  abort_after_commit :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      abort_write_i && job_running_i && job_frozen_i && seq_match_i);
  abort_other_seq :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      abort_write_i && job_running_i && !seq_match_i);
  abort_no_job :
  cover property (@(posedge clk_i) disable iff (!rst_ni) abort_write_i && !job_active_i);

endmodule

// Test plan cover points of the a priori unit

module kur_cov_prior
  import kur_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic seek_i,
    input logic marker_i,
    input logic accept_i,
    input logic [StreamTagW-1:0] distance_i,
    input logic full_i
);

  // Start of an older job's frame taken and dropped while seeking
  prior_older_frame_dropped :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      seek_i && marker_i && accept_i && (distance_i inside {[1 : 127]}));

  // All 128 vectors of the FIFO held
  prior_fifo_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) full_i);

endmodule

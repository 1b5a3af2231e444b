// Test plan cover points of one tuple-search engine

module kur_cov_engine
  import kur_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input job_t job_i,
    input logic end_i,
    input logic found_i,
    input logic at_cap_i,
    input logic abort_i,
    input logic has_leaf_i,
    input logic [MaxBits-1:0] has_counter_i,
    input logic fifo_ready_i,
    input logic start_pending_i,
    input logic turn_free_i
);

  // Mask of the bits the job's vectors carry
  logic [MaxBits-1:0] bit_mask;

  always_comb begin
    automatic int unsigned total = 0;
    for (int l = 0; l < MaxLayers; l++) begin
      if (l < int'(job_i.layers)) begin
        total += int'(bits_per_symbol(job_i.mods[l]));
      end
    end
    for (int j = 0; j < MaxBits; j++) begin
      bit_mask[j] = (j < total);
    end
  end

  // How a path ends
  logic cut_at_cap;

  assign cut_at_cap = end_i && !abort_i && at_cap_i && found_i;

  engine_cap_reached :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cut_at_cap);
  engine_search_complete :
  cover property (@(posedge clk_i) disable iff (!rst_ni) end_i && !abort_i && !found_i);
  engine_path_aborted :
  cover property (@(posedge clk_i) disable iff (!rst_ni) end_i && abort_i);
  engine_cap_without_counters :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      cut_at_cap && has_leaf_i && ((~has_counter_i & bit_mask) != '0));
  engine_record_held :
  cover property (@(posedge clk_i) disable iff (!rst_ni) end_i && !fifo_ready_i);

  // Count a waiting start once, in its first pending cycle, which is the turn of
  // the announced path. That path is not free then only when its record was refused.
  engine_start_waiting :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      $rose(start_pending_i) && !turn_free_i);

endmodule

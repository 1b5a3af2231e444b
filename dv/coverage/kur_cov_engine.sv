// Test plan cover points of one tuple-search engine

module kur_cov_engine
  import kur_pkg::*;
  import kur_tse_pkg::*;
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
    input logic turn_free_i,
    input logic prior_i,
    input logic [TupleCountW-1:0] tuple_i,
    input logic visit_i,
    input logic skip_i,
    input metric_t full_i,
    input metric_t radius_i,
    input widening_t widen_i,
    input path_t turn_i,
    input logic staged_i,
    input logic last_valid_i,
    input path_t last_path_i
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

  // Skipped child, and an aborted path that ends without a leaf
  engine_skip :
  cover property (@(posedge clk_i) disable iff (!rst_ni) visit_i && skip_i);
  engine_record_empty :
  cover property (@(posedge clk_i) disable iff (!rst_ni) end_i && !has_leaf_i);

  // Visit that only the widening Wa lets in. Below T = 16 the radius is the
  // smaller of two terms that both carry Wa, so the radius less Wa is the
  // plain radius. At T = 16 the counter term does not carry it whole, so those
  // jobs are left out.
  logic widened_visit;

  assign widened_visit = visit_i && !skip_i && (widen_i != '0) && (radius_i != MetricInf)
      && (tuple_i != TupleCountW'(MaxTuple)) && (radius_i >= metric_t'(widen_i))
      && (full_i >= radius_i - metric_t'(widen_i));

  engine_widened_visit :
  cover property (@(posedge clk_i) disable iff (!rst_ni) widened_visit);

  // Start staged while the last step of the path that takes it is in its
  // write-back stage. That path's turn comes next, and it reads the a priori
  // store of the new vector from then on.
  path_t next_turn;

  assign next_turn = (turn_i == path_t'(Paths - 1)) ? '0 : turn_i + 1'b1;

  engine_prior_start_in_last_step :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      prior_i && staged_i && last_valid_i && (last_path_i == next_turn));

endmodule

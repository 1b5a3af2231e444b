// Engine update behind the step unit's turn count

module kur_tse_update_turns
  import kur_pkg::*;
  import kur_tse_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [LayerCountW-1:0] layers_i,
    input logic [TupleCountW-1:0] tuple_size_i,
    input mod_e [NumContexts-1:0][MaxLayers-1:0] mods_i,
    input logic [PathSlots-1:0][DiffW-1:0] path_clip_i,
    input widening_t [PathSlots-1:0] path_widen_i,

    input path_t turn_i,
    input logic turn_start_i,
    input logic turn_visit_i,
    input logic [LayerW-1:0] turn_level_i,
    output logic [MaxLayers-1:0] turn_level_valid_o,
    output metric_t [MaxLayers-1:0] turn_next_dist_o,
    output metric_t [MaxLayers-1:0] turn_next_full_o,
    output symbol_t [MaxLayers-1:0] turn_next_symbol_o,
    output pam_idx_t [MaxLayers-1:0] turn_next_row_o,
    output metric_t turn_radius_o,

    input path_t s1_path_i,
    input logic [BitW:0] s1_total_i,

    input path_t s3_path_i,
    input logic [LayerW-1:0] s3_level_i,
    input logic [CtxW-1:0] s3_ctx_i,
    input logic s3_leaf_i,
    input ptrs_t sib_ptrs_i,
    input dim_penalty_t [MaxPam-1:0] sib_penalty_i_i,
    input dim_penalty_t [MaxPam-1:0] sib_penalty_q_i,
    input cost_t [MaxPam-1:0] low_cost_i_i,
    input cost_t [MaxPam-1:0] low_cost_q_i,
    input order_t s3_low_order_i,
    input mod_e s3_low_mod_i,

    input step_t s4_i,
    input cost_t [MaxPam-1:0] sib_cost_i_i,
    input cost_t [MaxPam-1:0] sib_cost_q_i,
    input order_t low_order_i,
    input cost_t near_cost_i_i,
    input cost_t near_cost_q_i,
    input logic [SymPenaltyW-1:0] near_penalty_i,
    input symbol_t [MaxLayers-1:0] symbols_i,

    input  path_t  record_path_i,
    output logic   record_hyp_valid_o,
    output bits_t  record_hyp_o,
    output bits_t  record_has_o,
    output diffs_t record_diff_o,

    output logic idle_o
);

  path_t turn;

  // Fold the two index values past the last path onto paths 2 and 3. The step
  // unit's turn count starts at zero and wraps after the last path, so it
  // never presents them.
  assign turn = {turn_i[2] && !turn_i[1], turn_i[1:0]};

  kur_tse_update u_update (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .layers_i(layers_i),
      .tuple_size_i(tuple_size_i),
      .mods_i(mods_i),
      .path_clip_i(path_clip_i),
      .path_widen_i(path_widen_i),
      .turn_i(turn),
      .turn_start_i(turn_start_i),
      .turn_visit_i(turn_visit_i),
      .turn_level_i(turn_level_i),
      .turn_level_valid_o(turn_level_valid_o),
      .turn_next_dist_o(turn_next_dist_o),
      .turn_next_full_o(turn_next_full_o),
      .turn_next_symbol_o(turn_next_symbol_o),
      .turn_next_row_o(turn_next_row_o),
      .turn_radius_o(turn_radius_o),
      .s1_path_i(s1_path_i),
      .s1_total_i(s1_total_i),
      .s3_path_i(s3_path_i),
      .s3_level_i(s3_level_i),
      .s3_ctx_i(s3_ctx_i),
      .s3_leaf_i(s3_leaf_i),
      .sib_ptrs_i(sib_ptrs_i),
      .sib_penalty_i_i(sib_penalty_i_i),
      .sib_penalty_q_i(sib_penalty_q_i),
      .low_cost_i_i(low_cost_i_i),
      .low_cost_q_i(low_cost_q_i),
      .s3_low_order_i(s3_low_order_i),
      .s3_low_mod_i(s3_low_mod_i),
      .s4_i(s4_i),
      .sib_cost_i_i(sib_cost_i_i),
      .sib_cost_q_i(sib_cost_q_i),
      .low_order_i(low_order_i),
      .near_cost_i_i(near_cost_i_i),
      .near_cost_q_i(near_cost_q_i),
      .near_penalty_i(near_penalty_i),
      .symbols_i(symbols_i),
      .record_path_i(record_path_i),
      .record_hyp_valid_o(record_hyp_valid_o),
      .record_hyp_o(record_hyp_o),
      .record_has_o(record_has_o),
      .record_diff_o(record_diff_o),
      .idle_o(idle_o)
  );

endmodule

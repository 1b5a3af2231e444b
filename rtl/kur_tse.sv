// Tuple-search engine

module kur_tse
  import kur_pkg::*;
  import kur_tse_pkg::*;
#(
    parameter kur_pkg::cfg_t Cfg = kur_pkg::DefaultCfg,
    parameter type start_t = kur_pkg::tse_start_t,
    parameter type res_t = kur_pkg::res_beat_t
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // The reset also disables the assertions, which Verilator counts as a synchronous use
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    // verilator lint_off UNUSEDSIGNAL
    // The engine reads only the layer count, the tuple size and the a priori
    // flags of the job
    input job_t job_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic abort_i,

    input logic       bcast_valid_i,
    input ctx_bcast_t bcast_i,

    input  logic   start_valid_i,
    output logic   start_ready_o,
    input  start_t start_i,

    output logic res_valid_o,
    input  logic res_ready_i,
    output res_t res_o,

    output logic idle_o
);

  logic [LayerCountW-1:0] layers;
  logic [TupleCountW-1:0] tuple_size;
  logic prior;
  logic widen;
  pair_count_t [NumContexts-1:0] ctx_pairs_q;

  // Step launch
  path_t turn;
  logic turn_start;
  logic turn_visit;
  logic [LayerW-1:0] turn_level;
  logic [CtxW-1:0] turn_ctx;
  logic [LayerW-1:0] turn_low;
  symbol_t turn_symbol;
  logic [MaxLayers-1:0] turn_level_valid;
  metric_t [MaxLayers-1:0] turn_next_dist;
  metric_t [MaxLayers-1:0] turn_next_full;
  symbol_t [MaxLayers-1:0] turn_next_symbol;
  pam_idx_t [MaxLayers-1:0] turn_next_row;
  metric_t turn_radius;
  step_t s1;
  z_cplx_t [MaxLayers-1:0] start_z;
  logic [MaxBits-1:0][LlrW-1:0] start_la;
  logic [PathSlots-1:0][DiffW-1:0] path_clip;
  widening_t [PathSlots-1:0] path_widen;

  // Context copy
  r_cplx_t [MaxLayers-1:0] s1_row;
  level_const_t sib_const;
  level_const_t low_const;
  logic [NumContexts-1:0][DiffW-1:0] ctx_clip;
  logic [NumContexts-1:0][PriorWeightW-1:0] ctx_prior_w;
  mod_e [NumContexts-1:0][MaxLayers-1:0] ctx_mods;
  llr_pair_t [NumContexts-1:0][MaxLayers-1:0] ctx_llr_pairs;

  // Stage 3 and 4 hand-over
  path_t s3_path;
  logic [LayerW-1:0] s3_level;
  logic [CtxW-1:0] s3_ctx;
  logic s3_leaf;
  ptrs_t s3_sib_ptrs;
  dim_penalty_t [MaxPam-1:0] s3_sib_penalty_i;
  dim_penalty_t [MaxPam-1:0] s3_sib_penalty_q;
  cost_t [MaxPam-1:0] s3_low_cost_i;
  cost_t [MaxPam-1:0] s3_low_cost_q;
  order_t s3_low_order;
  mod_e s3_low_mod;
  step_t s4;
  cost_t [MaxPam-1:0] s4_sib_cost_i;
  cost_t [MaxPam-1:0] s4_sib_cost_q;
  order_t s4_low_order;
  cost_t s4_near_cost_i;
  cost_t s4_near_cost_q;
  logic [SymPenaltyW-1:0] s4_near_penalty;
  symbol_t [MaxLayers-1:0] s4_symbols;

  // Record of the ending path
  logic record_valid;
  logic record_ready;
  path_t record_path;
  logic [SlotW-1:0] record_slot;
  logic [CtxW-1:0] record_ctx;
  logic [BudgetW-1:0] record_nodes;
  logic record_hyp_valid;
  bits_t record_hyp;
  bits_t record_has;
  diffs_t record_diff;

  logic step_idle;
  logic cancel_idle;
  logic update_idle;
  logic record_idle;

  // Register the job constants to keep the port off the step's paths. They
  // hold for the whole job, which must be set a cycle before its first hand-off.
  // The clip distance is widened only for extrinsic output.
  // The bit pairs of a vector are counted per context slot from the same port,
  // so that the count is ready with the layers. A slot's modulations settle three
  // cycles after its broadcast beat, a cycle ahead of the earliest hand-off.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      layers <= '0;
      tuple_size <= '0;
      prior <= 1'b0;
      widen <= 1'b0;
      ctx_pairs_q <= '0;
    end else begin
      layers <= job_i.layers;
      tuple_size <= job_i.tuple;
      prior <= job_i.prior;
      widen <= job_i.prior && !job_i.posterior;
      for (int c = 0; c < NumContexts; c++) begin
        ctx_pairs_q[c] <= vector_pairs(ctx_mods[c], job_i.layers);
      end
    end
  end

  kur_tse_ctx u_ctx (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .layers_i(job_i.layers),
      .bcast_valid_i(bcast_valid_i),
      .bcast_i(bcast_i),
      .row_valid_i(turn_visit || turn_start),
      .row_ctx_i(turn_ctx),
      .row_level_i(turn_low),
      .row_o(s1_row),
      .sib_ctx_i(s1.ctx),
      .sib_level_i(s1.level),
      .sib_o(sib_const),
      .low_ctx_i(s1.ctx),
      .low_level_i(s1.low),
      .low_o(low_const),
      .clip_o(ctx_clip),
      .prior_w_o(ctx_prior_w),
      .mods_o(ctx_mods),
      .llr_pairs_o(ctx_llr_pairs)
  );

  kur_tse_step #(
      .start_t(start_t)
  ) u_step (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .layers_i(layers),
      .widen_i(widen),
      .abort_i(abort_i),
      .ctx_pairs_i(ctx_pairs_q),
      .ctx_clip_i(ctx_clip),
      .ctx_prior_w_i(ctx_prior_w),
      .start_valid_i(start_valid_i),
      .start_ready_o(start_ready_o),
      .start_i(start_i),
      .start_z_o(start_z),
      .start_la_o(start_la),
      .path_clip_o(path_clip),
      .path_widen_o(path_widen),
      .turn_level_valid_i(turn_level_valid),
      .turn_next_dist_i(turn_next_dist),
      .turn_next_full_i(turn_next_full),
      .turn_next_symbol_i(turn_next_symbol),
      .turn_next_row_i(turn_next_row),
      .turn_radius_i(turn_radius),
      .turn_o(turn),
      .start_o(turn_start),
      .visit_o(turn_visit),
      .level_o(turn_level),
      .ctx_o(turn_ctx),
      .low_o(turn_low),
      .symbol_o(turn_symbol),
      .step_o(s1),
      .record_valid_o(record_valid),
      .record_ready_i(record_ready),
      .record_path_o(record_path),
      .record_slot_o(record_slot),
      .record_ctx_o(record_ctx),
      .record_nodes_o(record_nodes),
      .idle_o(step_idle)
  );

  kur_tse_cancel u_cancel (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .layers_i(layers),
      .prior_i(prior),
      .mods_i(ctx_mods),
      .prior_w_i(ctx_prior_w),
      .llr_pairs_i(ctx_llr_pairs),
      .turn_i(turn),
      .turn_start_i(turn_start),
      .turn_visit_i(turn_visit),
      .turn_level_i(turn_level),
      .turn_ctx_i(turn_ctx),
      .turn_symbol_i(turn_symbol),
      .z_i(start_z),
      .la_i(start_la),
      .s1_i(s1),
      .row_i(s1_row),
      .sib_const_i(sib_const),
      .low_const_i(low_const),
      .s3_path_o(s3_path),
      .s3_level_o(s3_level),
      .s3_ctx_o(s3_ctx),
      .s3_leaf_o(s3_leaf),
      .sib_ptrs_o(s3_sib_ptrs),
      .sib_penalty_i_o(s3_sib_penalty_i),
      .sib_penalty_q_o(s3_sib_penalty_q),
      .low_cost_i_o(s3_low_cost_i),
      .low_cost_q_o(s3_low_cost_q),
      .s3_low_order_o(s3_low_order),
      .s3_low_mod_o(s3_low_mod),
      .s4_o(s4),
      .sib_cost_i_o(s4_sib_cost_i),
      .sib_cost_q_o(s4_sib_cost_q),
      .low_order_o(s4_low_order),
      .near_cost_i_o(s4_near_cost_i),
      .near_cost_q_o(s4_near_cost_q),
      .near_penalty_o(s4_near_penalty),
      .symbols_o(s4_symbols),
      .idle_o(cancel_idle)
  );

  kur_tse_update u_update (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .layers_i(layers),
      .tuple_size_i(tuple_size),
      .mods_i(ctx_mods),
      .path_clip_i(path_clip),
      .path_widen_i(path_widen),
      .turn_i(turn),
      .turn_start_i(turn_start),
      .turn_visit_i(turn_visit),
      .turn_level_i(turn_level),
      .turn_level_valid_o(turn_level_valid),
      .turn_next_dist_o(turn_next_dist),
      .turn_next_full_o(turn_next_full),
      .turn_next_symbol_o(turn_next_symbol),
      .turn_next_row_o(turn_next_row),
      .turn_radius_o(turn_radius),
      .s1_path_i(s1.path),
      .s1_total_i(pair_bits(s1.pairs)),
      .s3_path_i(s3_path),
      .s3_level_i(s3_level),
      .s3_ctx_i(s3_ctx),
      .s3_leaf_i(s3_leaf),
      .sib_ptrs_i(s3_sib_ptrs),
      .sib_penalty_i_i(s3_sib_penalty_i),
      .sib_penalty_q_i(s3_sib_penalty_q),
      .low_cost_i_i(s3_low_cost_i),
      .low_cost_q_i(s3_low_cost_q),
      .s3_low_order_i(s3_low_order),
      .s3_low_mod_i(s3_low_mod),
      .s4_i(s4),
      .sib_cost_i_i(s4_sib_cost_i),
      .sib_cost_q_i(s4_sib_cost_q),
      .low_order_i(s4_low_order),
      .near_cost_i_i(s4_near_cost_i),
      .near_cost_q_i(s4_near_cost_q),
      .near_penalty_i(s4_near_penalty),
      .symbols_i(s4_symbols),
      .record_path_i(record_path),
      .record_hyp_valid_o(record_hyp_valid),
      .record_hyp_o(record_hyp),
      .record_has_o(record_has),
      .record_diff_o(record_diff),
      .idle_o(update_idle)
  );

  kur_tse_record #(
      .Cfg  (Cfg),
      .res_t(res_t)
  ) u_record (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .layers_i(layers),
      .mods_i(ctx_mods),
      .record_valid_i(record_valid),
      .record_ready_o(record_ready),
      .slot_i(record_slot),
      .ctx_i(record_ctx),
      .nodes_i(record_nodes),
      .hyp_valid_i(record_hyp_valid),
      .hyp_i(record_hyp),
      .has_i(record_has),
      .diff_i(record_diff),
      .res_valid_o(res_valid_o),
      .res_ready_i(res_ready_i),
      .res_o(res_o),
      .idle_o(record_idle)
  );

  assign idle_o = step_idle && cancel_idle && update_idle && record_idle;

`ifndef SYNTHESIS
  // Hand-off at least four cycles after the last broadcast beat of its slot
  localparam int unsigned BcastSettle = 4;
  localparam int unsigned AgeW = 3;

  logic [AgeW-1:0] bcast_age_q[NumContexts];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < NumContexts; c++) begin
        bcast_age_q[c] <= '1;
      end
    end else begin
      for (int c = 0; c < NumContexts; c++) begin
        if (bcast_valid_i && (bcast_i.ctx == CtxW'(c))) begin
          bcast_age_q[c] <= AgeW'(1);
        end else if (bcast_age_q[c] != '1) begin
          bcast_age_q[c] <= bcast_age_q[c] + 1'b1;
        end
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   start_valid_i && start_ready_o |->
                   !(bcast_valid_i && (bcast_i.ctx == start_i.ctx))
                   && (bcast_age_q[start_i.ctx] >= AgeW'(BcastSettle)))
  else
    $error(
        "kur_tse: vector handed off on slot %0d less than %0d cycles after its broadcast",
        start_i.ctx,
        BcastSettle
    );

  // A path ends without a leaf only after an abort, because every cap covers
  // the first descent, which never skips
  logic abort_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_seen_q <= 1'b0;
    end else if (abort_i) begin
      abort_seen_q <= 1'b1;
    end else if (idle_o) begin
      abort_seen_q <= 1'b0;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   record_valid && !record_hyp_valid |-> abort_seen_q || abort_i)
  else $error("kur_tse: path %0d ended without a leaf and without an abort", record_path);
`endif

endmodule

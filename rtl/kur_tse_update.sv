// Engine corners, leaf and tuple write-back

module kur_tse_update
  import kur_pkg::*;
  import kur_tse_pkg::*;
(
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // The reset also disables the assertions, which Verilator counts as a synchronous use
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic [LayerCountW-1:0] layers_i,
    input logic [TupleCountW-1:0] tuple_size_i,
    input mod_e [NumContexts-1:0][MaxLayers-1:0] mods_i,
    input logic [PathSlots-1:0][DiffW-1:0] path_clip_i,
    input widening_t [PathSlots-1:0] path_widen_i,

    // Step launch, and the level state of the path whose turn it is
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

    // Stage 1 step, for the counter maxima
    input path_t s1_path_i,
    input logic [BitW:0] s1_total_i,

    // Stage 3 step, for the state read a stage early, with the sibling's
    // penalties and the lower level's leaf costs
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

    // Stage 4 step with the sibling's cost tables and the lower level's
    // nearest symbol
    input step_t s4_i,
    input cost_t [MaxPam-1:0] sib_cost_i_i,
    input cost_t [MaxPam-1:0] sib_cost_q_i,
    input order_t low_order_i,
    input cost_t near_cost_i_i,
    input cost_t near_cost_q_i,
    input logic [SymPenaltyW-1:0] near_penalty_i,
    input symbol_t [MaxLayers-1:0] symbols_i,

    // Search result of the path whose record is offered
    input  path_t  record_path_i,
    output logic   record_hyp_valid_o,
    output bits_t  record_hyp_o,
    output bits_t  record_has_o,
    output diffs_t record_diff_o,

    output logic idle_o
);

  // ---------------------------------------------------------------------------
  // Path state
  // ---------------------------------------------------------------------------

  metric_t radius_q[Paths];

  logic [Paths-1:0] hyp_valid_q;
  metric_t hyp_metric_q[Paths];
  bits_t hyp_q[Paths];
  bits_t has_q[Paths];
  diffs_t diff_s1;
  diffs_t diff_s5;
  diffs_t s5_diff;
  logic s5_leaf;
  metric_t tuple_q[Paths][MaxTuple];
  logic [TupleCountW-1:0] tuple_count_q[Paths];

  logic [MaxLayers-1:0] level_valid_q[Paths];
  metric_t next_dist_q[Paths][MaxLayers];
  metric_t next_full_q[Paths][MaxLayers];
  symbol_t next_symbol_q[Paths][MaxLayers];
  pam_idx_t next_row_q[Paths][MaxLayers];
  order_t order_q[Paths][MaxLayers];
  metric_t parent_q[Paths][MaxLayers];

  // Read views of the path state; the unused index values read as zero
  metric_t radius_rd[PathSlots];
  logic [PathSlots-1:0] hyp_valid_rd;
  metric_t hyp_metric_rd[PathSlots];
  bits_t hyp_rd[PathSlots];
  bits_t has_rd[PathSlots];
  metric_t tuple_rd[PathSlots][MaxTuple];
  logic [TupleCountW-1:0] tuple_count_rd[PathSlots];
  logic [MaxLayers-1:0] level_valid_rd[PathSlots];
  metric_t next_dist_rd[PathSlots][MaxLayers];
  metric_t next_full_rd[PathSlots][MaxLayers];
  symbol_t next_symbol_rd[PathSlots][MaxLayers];
  pam_idx_t next_row_rd[PathSlots][MaxLayers];
  order_t order_rd[PathSlots][MaxLayers];
  metric_t parent_rd[PathSlots][MaxLayers];

  for (genvar p = 0; p < PathSlots; p++) begin : gen_read
    if (p < Paths) begin : gen_path
      assign radius_rd[p] = radius_q[p];
      assign hyp_valid_rd[p] = hyp_valid_q[p];
      assign hyp_metric_rd[p] = hyp_metric_q[p];
      assign hyp_rd[p] = hyp_q[p];
      assign has_rd[p] = has_q[p];
      assign tuple_rd[p] = tuple_q[p];
      assign tuple_count_rd[p] = tuple_count_q[p];
      assign level_valid_rd[p] = level_valid_q[p];
      assign next_dist_rd[p] = next_dist_q[p];
      assign next_full_rd[p] = next_full_q[p];
      assign next_symbol_rd[p] = next_symbol_q[p];
      assign next_row_rd[p] = next_row_q[p];
      assign order_rd[p] = order_q[p];
      assign parent_rd[p] = parent_q[p];
    end else begin : gen_unused
      assign radius_rd[p] = '0;
      assign hyp_valid_rd[p] = 1'b0;
      assign hyp_metric_rd[p] = '0;
      assign hyp_rd[p] = '0;
      assign has_rd[p] = '0;
      assign tuple_rd[p] = '{default: '0};
      assign tuple_count_rd[p] = '0;
      assign level_valid_rd[p] = '0;
      assign next_dist_rd[p] = '{default: '0};
      assign next_full_rd[p] = '{default: '0};
      assign next_symbol_rd[p] = '{default: '0};
      assign next_row_rd[p] = '{default: '0};
      assign order_rd[p] = '{default: '0};
      assign parent_rd[p] = '{default: '0};
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  // The visited symbol and row are not needed in the last stage
  step_t s5_q;
  // verilator lint_on UNUSEDSIGNAL

  order_t s5_low_order_q;

  logic [DiffW-1:0] s2_dmax_part_q[MaxLayers];
  logic [DiffW-1:0] s3_dmax_q;
  metric_t s4_count_radius_q;
  metric_t s5_count_radius_q;

  logic [DiffW-1:0] step_clip;
  widening_t step_widen;
  mod_e [MaxLayers-1:0] step_mods;

  assign step_clip  = path_clip_i[s4_i.path];
  assign step_widen = path_widen_i[s4_i.path];
  assign step_mods  = mods_i[s4_i.ctx];

  // Counter differences, one array per level
  for (genvar l = 0; l < MaxLayers; l++) begin : gen_diff
    logic [7:0][DiffW-1:0] diff_q[Paths];
    logic [7:0][DiffW-1:0] diff_rd[PathSlots];

    for (genvar p = 0; p < PathSlots; p++) begin : gen_read
      if (p < Paths) begin : gen_path
        assign diff_rd[p] = diff_q[p];
      end else begin : gen_unused
        assign diff_rd[p] = '0;
      end
    end

    always_ff @(posedge clk_i) begin
      if (s5_leaf) begin
        diff_q[s5_q.path] <= s5_diff[l];
      end
    end

    assign record_diff_o[l] = diff_rd[record_path_i];
    assign diff_s1[l] = diff_rd[s1_path_i];
    assign diff_s5[l] = diff_rd[s5_q.path];
  end

  // ---------------------------------------------------------------------------
  // Counter radius term, stages 1 to 3
  // ---------------------------------------------------------------------------

  // Largest stored difference per group of eight bits, a missing counter
  // counting as the clip
  logic [DiffW-1:0] s1_dmax_part[MaxLayers];
  logic [DiffW-1:0] s1_clip;

  always_comb begin
    s1_clip = path_clip_i[s1_path_i];
    for (int g = 0; g < MaxLayers; g++) begin
      s1_dmax_part[g] = '0;
      for (int e = 0; e < 8; e++) begin
        logic [DiffW-1:0] value;
        value = has_rd[s1_path_i][g][e] ? diff_s1[g][e] : s1_clip;
        if ((8 * g + e < int'(s1_total_i)) && (value > s1_dmax_part[g])) begin
          s1_dmax_part[g] = value;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    s2_dmax_part_q <= s1_dmax_part;
  end

  // Combine the per-level maxima
  logic [DiffW-1:0] s2_dmax;

  always_comb begin
    s2_dmax = '0;
    for (int l = 0; l < MaxLayers; l++) begin
      if (s2_dmax_part_q[l] > s2_dmax) begin
        s2_dmax = s2_dmax_part_q[l];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    s3_dmax_q <= s2_dmax;
  end

  // Counter radius term from the state at the start of the step
  metric_t s3_count_radius;

  assign s3_count_radius = hyp_valid_rd[s3_path_i] ?
      hyp_metric_rd[s3_path_i] + TseMetricW'(s3_dmax_q) : MetricInf;

  always_ff @(posedge clk_i) begin
    s4_count_radius_q <= s3_count_radius;
  end

  // ---------------------------------------------------------------------------
  // Stages 3 and 4: corners, leaf search, first child and leaf candidates
  // ---------------------------------------------------------------------------

  logic sib_found;
  metric_t sib_dist;
  metric_t sib_full;
  pam_idx_t sib_row;
  pam_idx_t sib_index_i;
  pam_idx_t sib_index_q;

  // Read the sibling's enumeration state in stage 3 for the corner module,
  // which registers its table lookups. Nothing writes it in between: its
  // pointers change in stage 1 and its order in stage 5 of the path's steps.
  mod_e s3_sib_mod;
  order_t s3_sib_order;

  assign s3_sib_mod   = mods_i[s3_ctx_i][s3_level_i];
  assign s3_sib_order = order_rd[s3_path_i][s3_level_i];

  kur_tse_corner u_corner (
      .clk_i(clk_i),
      .mod_i(s3_sib_mod),
      .slice_i_i(s3_sib_order.i),
      .slice_q_i(s3_sib_order.q),
      .pointers_i(sib_ptrs_i),
      .penalty_i_i(sib_penalty_i_i),
      .penalty_q_i(sib_penalty_q_i),
      .cost_i_i(sib_cost_i_i),
      .cost_q_i(sib_cost_q_i),
      .parent_i(parent_rd[s4_i.path][s4_i.level]),
      .found_o(sib_found),
      .metric_o(sib_dist),
      .full_o(sib_full),
      .row_o(sib_row),
      .index_i_o(sib_index_i),
      .index_q_o(sib_index_q)
  );

  // Search every index of each leaf dimension, from the leaf costs of
  // stage 3
  pam_idx_t leaf_index_i;
  pam_idx_t leaf_index_q;
  cost_t leaf_cost_i;
  cost_t leaf_cost_q;
  cost_t [3:0] flip_cost_i;
  cost_t [3:0] flip_cost_q;

  kur_tse_nearest u_nearest_i (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .valid_i(s3_leaf_i),
      .mod_i(s3_low_mod_i),
      .slice_i(s3_low_order_i.i),
      .cost_i(low_cost_i_i),
      .index_o(leaf_index_i),
      .cost_o(leaf_cost_i),
      .flip_cost_o(flip_cost_i)
  );

  kur_tse_nearest u_nearest_q (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .valid_i(s3_leaf_i),
      .mod_i(s3_low_mod_i),
      .slice_i(s3_low_order_i.q),
      .cost_i(low_cost_q_i),
      .index_o(leaf_index_q),
      .cost_o(leaf_cost_q),
      .flip_cost_o(flip_cost_q)
  );

  // Read the tuple of the step's path once, for stages 4 and 5. Nothing
  // writes it in between: the path's own write-back comes in stage 5, and a
  // start clears the path in stage 0.
  logic s4_hyp_valid;
  metric_t s4_tuple[MaxTuple];
  logic [TupleCountW-1:0] s4_tuple_count;
  logic s5_hyp_valid_q;
  metric_t s5_tuple_q[MaxTuple];
  logic [TupleCountW-1:0] s5_tuple_count_q;

  assign s4_hyp_valid = hyp_valid_rd[s4_i.path];
  assign s4_tuple = tuple_rd[s4_i.path];
  assign s4_tuple_count = tuple_count_rd[s4_i.path];

  // First child of the lower level: the nearest symbol by distance, with its
  // penalty for the full metric
  metric_t s4_low_dist;
  metric_t s4_low_full;

  assign s4_low_dist = s4_i.metric + TseMetricW'(near_cost_i_i) + TseMetricW'(near_cost_q_i);
  assign s4_low_full = s4_i.metric + TseMetricW'(near_cost_i_i) + TseMetricW'(near_cost_q_i)
      + TseMetricW'(near_penalty_i);

  // Nearest leaf and every counter leaf, by leaf cost
  metric_t s4_near_metric;
  metric_t s4_leaf_metric[8];
  metric_t s4_leaf_rise[8];
  logic s4_new_hyp;
  logic [DiffW-1:0] s4_delta;
  logic [DiffW-1:0] s4_near_diff;
  logic [7:0][DiffW-1:0] s4_leaf_diff;
  logic [MaxTuple-1:0] s4_above;

  function automatic logic [DiffW-1:0] sat_diff(metric_t high, metric_t low,
                                                logic [DiffW-1:0] clip);
    metric_t difference;
    difference = high - low;
    return (difference > TseMetricW'(clip)) ? clip : difference[DiffW-1:0];
  endfunction

  always_comb begin
    int unsigned bits;
    metric_t hyp_metric;
    s4_near_metric = s4_i.metric + TseMetricW'(leaf_cost_i) + TseMetricW'(leaf_cost_q);
    bits = pam_bits(step_mods[0]);
    for (int b = 0; b < 8; b++) begin
      s4_leaf_metric[b] = MetricInf;
      s4_leaf_rise[b]   = MetricInf;
    end
    for (int b = 0; b < 4; b++) begin
      if (b < bits) begin
        s4_leaf_metric[b] = s4_i.metric + TseMetricW'(flip_cost_i[b]) + TseMetricW'(leaf_cost_q);
        s4_leaf_metric[bits+b] = s4_i.metric + TseMetricW'(leaf_cost_i)
            + TseMetricW'(flip_cost_q[b]);
        s4_leaf_rise[b] = TseMetricW'(flip_cost_i[b]) - TseMetricW'(leaf_cost_i);
        s4_leaf_rise[bits+b] = TseMetricW'(flip_cost_q[b]) - TseMetricW'(leaf_cost_q);
      end
    end
    hyp_metric = hyp_metric_rd[s4_i.path];
    s4_new_hyp = !s4_hyp_valid || (s4_near_metric < hyp_metric);
    s4_delta = sat_diff(hyp_metric, s4_near_metric, step_clip);
    s4_near_diff = sat_diff(s4_near_metric, hyp_metric, step_clip);

    // A leaf's distance to the nearest leaf is its rise in cost in the one
    // dimension where it differs. Both distances are formed ahead of the new
    // hypothesis decision, which then only selects.
    for (int b = 0; b < 8; b++) begin
      s4_leaf_diff[b] = s4_new_hyp ? sat_diff(s4_leaf_rise[b], '0, step_clip) :
          sat_diff(s4_leaf_metric[b], hyp_metric, step_clip);
    end
    for (int t = 0; t < MaxTuple; t++) begin
      s4_above[t] = (t < int'(s4_tuple_count)) && (s4_tuple[t] > s4_near_metric);
    end
  end

  // Widen the tuple radius ahead of the insertion. The largest entry after
  // the insertion is the old largest, the one below it, or the new leaf.
  metric_t s4_last_wide;
  metric_t s4_below_wide;
  logic s4_above_last;
  logic s4_above_below;

  always_comb begin
    pam_idx_t last;
    pam_idx_t below;
    last = PamIdxW'(tuple_size_i - 1'b1);
    below = PamIdxW'(tuple_size_i - 2'd2);
    s4_last_wide = s4_tuple[last] + TseMetricW'(step_widen);
    s4_below_wide = s4_tuple[below] + TseMetricW'(step_widen);
    s4_above_last = s4_above[last];
    s4_above_below = (tuple_size_i != TupleCountW'(1)) && s4_above[below];
  end

  // Pack the bits of the visited symbols of levels 1 and up behind the leaf bits
  bits_t s4_upper_bits;
  bits_t s5_upper_bits_q;

  always_comb begin
    logic [BitW:0] offset;
    s4_upper_bits = '0;
    offset = (BitW + 1)'(2 * pam_bits(step_mods[0]));
    for (int l = 1; l < MaxLayers; l++) begin
      logic [7:0] bits;
      bits = symbol_bits(step_mods[l], symbols_i[l].index_i, symbols_i[l].index_q);
      for (int s = 0; s < 8; s++) begin
        logic [BitW:0] index;
        logic used;
        index = offset + (BitW + 1)'(s);
        used  = (l < int'(layers_i)) && (s < 2 * pam_bits(step_mods[l]));
        if (used && (index < (BitW + 1)'(MaxBits))) begin
          s4_upper_bits[index[BitW-1:3]][index[2:0]] = bits[s];
        end
      end
      if (l < int'(layers_i)) begin
        offset = offset + (BitW + 1)'(2 * pam_bits(step_mods[l]));
      end
    end
  end

  metric_t s5_near_metric_q;
  metric_t s5_low_dist_q;
  metric_t s5_low_full_q;
  symbol_t s5_leaf_symbol_q;
  logic s5_new_hyp_q;
  logic [DiffW-1:0] s5_delta_q;
  logic [DiffW-1:0] s5_near_diff_q;
  logic [7:0][DiffW-1:0] s5_leaf_diff_q;
  logic [MaxTuple-1:0] s5_above_q;
  metric_t s5_clip_near_q;
  metric_t s5_clip_hyp_q;
  metric_t s5_near_wide_q;
  metric_t s5_last_wide_q;
  metric_t s5_below_wide_q;
  logic s5_above_last_q;
  logic s5_above_below_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s5_q <= '0;
    end else begin
      s5_q <= s4_i;
    end
  end

  always_ff @(posedge clk_i) begin
    s5_near_metric_q <= s4_near_metric;
    s5_low_dist_q <= s4_low_dist;
    s5_low_full_q <= s4_low_full;
    s5_leaf_symbol_q <= '{index_i: leaf_index_i, index_q: leaf_index_q};
    s5_new_hyp_q <= s4_new_hyp;
    s5_delta_q <= s4_delta;
    s5_near_diff_q <= s4_near_diff;
    s5_leaf_diff_q <= s4_leaf_diff;
    s5_above_q <= s4_above;
    s5_low_order_q <= low_order_i;
    s5_clip_near_q <= s4_near_metric + TseMetricW'(step_clip);
    s5_clip_hyp_q <= hyp_metric_rd[s4_i.path] + TseMetricW'(step_clip);
    s5_near_wide_q <= s4_near_metric + TseMetricW'(step_widen);
    s5_last_wide_q <= s4_last_wide;
    s5_below_wide_q <= s4_below_wide;
    s5_above_last_q <= s4_above_last;
    s5_above_below_q <= s4_above_below;
    s5_count_radius_q <= s4_count_radius_q;
    s5_upper_bits_q <= s4_upper_bits;
    s5_hyp_valid_q <= s4_hyp_valid;
    s5_tuple_q <= s4_tuple;
    s5_tuple_count_q <= s4_tuple_count;
  end

  // ---------------------------------------------------------------------------
  // Stage 5: write back levels, tuple, counters and radius
  // ---------------------------------------------------------------------------

  bits_t s5_bits;
  bits_t s5_hyp;
  bits_t s5_has;
  mod_e  s5_leaf_mod;
  logic  s5_visit;

  // A skipped child changes nothing but its own level
  assign s5_visit = s5_q.valid && !s5_q.skip;
  assign s5_leaf = s5_visit && s5_q.leaf;

  assign s5_leaf_mod = mods_i[s5_q.ctx][0];

  // Bits of the nearest leaf: the visited symbols packed one stage earlier,
  // and the nearest leaf symbol in the first bits
  logic [BitW:0] s5_total;
  logic [3:0] s5_leaf_bits;

  always_comb begin
    logic [7:0] leaf_symbol;
    s5_total = pair_bits(s5_q.pairs);
    s5_leaf_bits = 4'(2 * pam_bits(s5_leaf_mod));
    leaf_symbol = symbol_bits(s5_leaf_mod, s5_leaf_symbol_q.index_i, s5_leaf_symbol_q.index_q);
    s5_bits = s5_upper_bits_q;
    for (int e = 0; e < 8; e++) begin
      if (e < int'(s5_leaf_bits)) begin
        s5_bits[0][e] = leaf_symbol[e];
      end
    end
  end

  kur_tse_leaf u_leaf (
      .total_i(s5_total),
      .leaf_bits_i(s5_leaf_bits),
      .new_hyp_i(s5_new_hyp_q),
      .bits_i(s5_bits),
      .clip_i(path_clip_i[s5_q.path]),
      .delta_i(s5_delta_q),
      .nearest_diff_i(s5_near_diff_q),
      .leaf_diff_i(s5_leaf_diff_q),
      .hyp_valid_i(s5_hyp_valid_q),
      .hyp_i(hyp_rd[s5_q.path]),
      .has_i(has_rd[s5_q.path]),
      .diff_i(diff_s5),
      .hyp_o(s5_hyp),
      .has_o(s5_has),
      .diff_o(s5_diff)
  );

  // Insert the nearest leaf into the tuple
  metric_t s5_tuple[MaxTuple];
  logic [TupleCountW-1:0] s5_tuple_count;
  logic s5_full;
  logic s5_inserted;

  always_comb begin
    s5_full = (s5_tuple_count_q == tuple_size_i);
    s5_inserted = !s5_full || s5_above_q[PamIdxW'(tuple_size_i-1'b1)];
    for (int t = 0; t < MaxTuple; t++) begin
      s5_tuple[t] = s5_tuple_q[t];
      if (s5_inserted && s5_above_q[t]) begin
        s5_tuple[t] = (t == 0 || !s5_above_q[t-1]) ? s5_near_metric_q : s5_tuple_q[t-1];
      end else if (s5_inserted && (t == int'(s5_tuple_count_q))) begin
        s5_tuple[t] = (t == 0 || !s5_above_q[t-1]) ? s5_near_metric_q : s5_tuple_q[t-1];
      end
    end
    s5_tuple_count = s5_full ? s5_tuple_count_q : s5_tuple_count_q + 1'b1;
  end

  // Largest tuple entry plus the widening, selected as the insertion does
  metric_t s5_last_wide;

  always_comb begin
    logic moved;
    moved = s5_above_last_q || (s5_tuple_count_q == tuple_size_i - 1'b1);
    if (s5_leaf && s5_inserted && moved) begin
      s5_last_wide = s5_above_below_q ? s5_below_wide_q : s5_near_wide_q;
    end else begin
      s5_last_wide = s5_last_wide_q;
    end
  end

  // New radius
  metric_t s5_radius;

  always_comb begin
    logic hyp_valid;
    metric_t clip_radius;
    metric_t tuple_radius;
    metric_t count_radius;
    logic [TupleCountW-1:0] count;
    count_radius = MetricInf;
    if (s5_leaf) begin
      hyp_valid = 1'b1;
      clip_radius = s5_new_hyp_q ? s5_clip_near_q : s5_clip_hyp_q;
      count = s5_tuple_count;
    end else begin
      hyp_valid = s5_hyp_valid_q;
      clip_radius = s5_clip_hyp_q;
      count = s5_tuple_count_q;
    end
    tuple_radius = (count == tuple_size_i) ? s5_last_wide : MetricInf;
    if (!hyp_valid) begin
      clip_radius = MetricInf;
    end
    s5_radius = (tuple_radius < clip_radius) ? tuple_radius : clip_radius;
    if (tuple_size_i == TupleCountW'(MaxTuple)) begin
      count_radius = (s5_count_radius_q < clip_radius) ? s5_count_radius_q : clip_radius;
      if (count_radius > s5_radius) begin
        s5_radius = count_radius;
      end
    end
    if (s5_q.start) begin
      s5_radius = MetricInf;
    end
  end

  // Level state
  always_ff @(posedge clk_i) begin
    if (s5_q.valid) begin
      if (!s5_q.start) begin
        level_valid_q[s5_q.path][s5_q.level] <= sib_found;
        next_dist_q[s5_q.path][s5_q.level] <= sib_dist;
        next_full_q[s5_q.path][s5_q.level] <= sib_full;
        next_symbol_q[s5_q.path][s5_q.level] <= '{index_i: sib_index_i, index_q: sib_index_q};
        next_row_q[s5_q.path][s5_q.level] <= sib_row;
      end
      for (int l = 0; l < MaxLayers; l++) begin
        if (s5_visit && (l < int'(s5_q.low))) begin
          level_valid_q[s5_q.path][l] <= 1'b0;
        end
      end
      if (s5_visit && !s5_q.leaf) begin
        level_valid_q[s5_q.path][s5_q.low] <= 1'b1;
        next_dist_q[s5_q.path][s5_q.low] <= s5_low_dist_q;
        next_full_q[s5_q.path][s5_q.low] <= s5_low_full_q;
        next_symbol_q[s5_q.path][s5_q.low] <= '{
            index_i: s5_low_order_q.i.nearest,
            index_q: s5_low_order_q.q.nearest
        };
        next_row_q[s5_q.path][s5_q.low] <= '0;
        order_q[s5_q.path][s5_q.low] <= s5_low_order_q;
        parent_q[s5_q.path][s5_q.low] <= s5_q.metric;
      end
    end
  end

  // Search results
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hyp_valid_q <= '0;
      for (int p = 0; p < Paths; p++) begin
        radius_q[p] <= MetricInf;
        tuple_count_q[p] <= '0;
        has_q[p] <= '0;
      end
    end else begin
      if (turn_start_i) begin
        hyp_valid_q[turn_i] <= 1'b0;
        tuple_count_q[turn_i] <= '0;
        has_q[turn_i] <= '0;
      end
      if (s5_visit) begin
        radius_q[s5_q.path] <= s5_radius;
      end
      if (s5_leaf) begin
        hyp_valid_q[s5_q.path] <= 1'b1;
        tuple_count_q[s5_q.path] <= s5_tuple_count;
        has_q[s5_q.path] <= s5_has;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s5_leaf) begin
      hyp_metric_q[s5_q.path] <= s5_new_hyp_q ? s5_near_metric_q : hyp_metric_rd[s5_q.path];
      hyp_q[s5_q.path] <= s5_hyp;
      tuple_q[s5_q.path] <= s5_tuple;
    end
  end

  // Read ports
  // The leaf level never holds a next child. Reading its full metric as zero
  // leaves its registers unread, which the selection already does for the
  // distance.
  for (genvar l = 0; l < MaxLayers; l++) begin : gen_turn
    assign turn_level_valid_o[l] = level_valid_rd[turn_i][l];
    assign turn_next_dist_o[l] = next_dist_rd[turn_i][l];
    assign turn_next_full_o[l] = (l == 0) ? '0 : next_full_rd[turn_i][l];
    assign turn_next_symbol_o[l] = next_symbol_rd[turn_i][l];
    assign turn_next_row_o[l] = next_row_rd[turn_i][l];
  end

  assign turn_radius_o = radius_rd[turn_i];
  assign record_hyp_valid_o = hyp_valid_rd[record_path_i];
  assign record_hyp_o = hyp_rd[record_path_i];
  assign record_has_o = has_rd[record_path_i];
  assign idle_o = !s5_q.valid;

`ifndef SYNTHESIS
  // Tuple stays sorted
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   s5_leaf |-> (s5_tuple_count <= tuple_size_i))
  else $error("kur_tse: tuple holds more than T entries");

  for (genvar t = 0; t + 1 < MaxTuple; t++) begin : gen_sorted
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     s5_leaf && (t + 1 < int'(s5_tuple_count)) |-> (s5_tuple[t] <= s5_tuple[t+1]))
    else $error("kur_tse: tuple out of order at entry %0d", t);
  end

  // The widened tuple radius follows the insertion
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   s5_leaf && (s5_tuple_count == tuple_size_i) |->
                   (s5_last_wide == s5_tuple[PamIdxW'(tuple_size_i-1'b1)]
                                    + TseMetricW'(path_widen_i[s5_q.path])))
  else $error("kur_tse: widened tuple radius differs from the largest entry");

  // Radius never grows within a vector
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   s5_visit && !s5_q.start |-> (s5_radius <= radius_rd[s5_q.path]))
  else $error("kur_tse: radius grew");

  // Children come in order of distance, so nothing below the radius is passed over
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   s5_q.valid && !s5_q.start && sib_found |->
                   (sib_dist >= next_dist_rd[s5_q.path][s5_q.level]))
  else $error("kur_tse: next sibling better than the visited child");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   s5_visit && !s5_q.leaf |-> (s5_low_dist_q >= s5_q.metric))
  else $error("kur_tse: first child better than its parent");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   turn_visit_i |-> (next_dist_rd[turn_i][turn_level_i] >= parent_rd[turn_i][turn_level_i]))
  else $error("kur_tse: selected child below its parent");

  // No metric, penalty sum or radius wraps: a full metric lies at or above its
  // distance by less than a symbol's largest penalty, every leaf metric lies
  // at or above its parent, and the widened radii at or above what they widen
  localparam metric_t SymPenaltyMax = TseMetricW'(MaxBitsPerSymbol) * TseMetricW'({PenaltyW{1'b1}});
  localparam metric_t MetricLimit = (TseMetricW'(1) << 39) + (TseMetricW'(1) << 37);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   s5_q.valid && !s5_q.start && sib_found |->
                   (sib_dist >= parent_rd[s5_q.path][s5_q.level]) && (sib_full >= sib_dist)
                   && (sib_full - sib_dist <= SymPenaltyMax) && (sib_full < MetricLimit))
  else $error("kur_tse: next sibling's metric wrapped");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   s5_visit && !s5_q.leaf |->
                   (s5_low_full_q >= s5_low_dist_q) && (s5_low_full_q - s5_low_dist_q <= SymPenaltyMax)
                   && (s5_low_full_q < MetricLimit))
  else $error("kur_tse: first child's full metric wrapped");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   s5_leaf |-> (s5_near_metric_q >= s5_q.metric) && (s5_near_metric_q < MetricLimit)
                   && (s5_clip_near_q >= s5_near_metric_q) && (s5_near_wide_q >= s5_near_metric_q))
  else $error("kur_tse: leaf metric or its radius wrapped");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   s5_visit && s5_hyp_valid_q |-> (s5_clip_hyp_q >= hyp_metric_rd[s5_q.path]))
  else $error("kur_tse: clip radius wrapped");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   s5_visit && (s5_tuple_count_q == tuple_size_i) |->
                   (s5_last_wide_q >= s5_tuple_q[PamIdxW'(tuple_size_i-1'b1)])
                   && (s5_last_wide_q < MetricInf))
  else $error("kur_tse: tuple radius wrapped");
`endif

endmodule

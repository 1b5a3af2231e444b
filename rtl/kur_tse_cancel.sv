// Engine cancellation and cost tables

module kur_tse_cancel
  import kur_pkg::*;
  import kur_tse_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [LayerCountW-1:0] layers_i,
    input logic prior_i,
    input mod_e [NumContexts-1:0][MaxLayers-1:0] mods_i,
    input logic [NumContexts-1:0][PriorWeightW-1:0] prior_w_i,
    input llr_pair_t [NumContexts-1:0][MaxLayers-1:0] llr_pairs_i,

    // Step launch, and the received vector and a priori LLRs of a starting path
    input path_t turn_i,
    input logic turn_start_i,
    input logic turn_visit_i,
    input logic [LayerW-1:0] turn_level_i,
    input logic [CtxW-1:0] turn_ctx_i,
    input symbol_t turn_symbol_i,
    input z_cplx_t [MaxLayers-1:0] z_i,
    input logic [MaxBits-1:0][LlrW-1:0] la_i,
    input step_t s1_i,

    // Context reads, one cycle after their addresses
    // verilator lint_off UNUSEDSIGNAL
    // Entry 0 of a row lies left of every visited level
    input r_cplx_t [MaxLayers-1:0] row_i,
    // verilator lint_on UNUSEDSIGNAL
    input level_const_t sib_const_i,
    input level_const_t low_const_i,

    // Stage 3 step, for the state read a stage early, the sibling's
    // penalties, and the lower level's leaf costs for the leaf search
    output path_t s3_path_o,
    output logic [LayerW-1:0] s3_level_o,
    output logic [CtxW-1:0] s3_ctx_o,
    output logic s3_leaf_o,
    output ptrs_t sib_ptrs_o,
    output dim_penalty_t [MaxPam-1:0] sib_penalty_i_o,
    output dim_penalty_t [MaxPam-1:0] sib_penalty_q_o,
    output cost_t [MaxPam-1:0] low_cost_i_o,
    output cost_t [MaxPam-1:0] low_cost_q_o,
    output order_t s3_low_order_o,
    output mod_e s3_low_mod_o,

    // Stage 4 step, with the costs and the penalty of the lower level's
    // nearest symbol
    output step_t s4_o,
    output cost_t [MaxPam-1:0] sib_cost_i_o,
    output cost_t [MaxPam-1:0] sib_cost_q_o,
    output order_t low_order_o,
    output cost_t near_cost_i_o,
    output cost_t near_cost_q_o,
    output logic [SymPenaltyW-1:0] near_penalty_o,
    output symbol_t [MaxLayers-1:0] symbols_o,

    output logic idle_o
);

  // Received vector, visited symbols, staircases, and the dimension value
  // each level was activated with
  z_cplx_t [MaxLayers-1:0] z_q[Paths];
  symbol_t symbol_q[Paths][MaxLayers];
  ptrs_t ptrs_q[Paths][MaxLayers];
  res_cplx_t level_a_q[Paths][MaxLayers];

  // Read views of the path state; the unused index values read as zero
  z_cplx_t [MaxLayers-1:0] z_rd[PathSlots];
  symbol_t symbol_rd[PathSlots][MaxLayers];
  ptrs_t ptrs_rd[PathSlots][MaxLayers];
  res_cplx_t level_a_rd[PathSlots][MaxLayers];

  for (genvar p = 0; p < PathSlots; p++) begin : gen_read
    if (p < Paths) begin : gen_path
      assign z_rd[p] = z_q[p];
      assign symbol_rd[p] = symbol_q[p];
      assign ptrs_rd[p] = ptrs_q[p];
      assign level_a_rd[p] = level_a_q[p];
    end else begin : gen_unused
      assign z_rd[p] = '0;
      assign symbol_rd[p] = '{default: '0};
      assign ptrs_rd[p] = '{default: '0};
      assign level_a_rd[p] = '{default: '0};
    end
  end

  step_t s2_q;
  step_t s3_q;
  step_t s4_q;

  res_cplx_t s2_sib_q;
  res_cplx_t s2_low_q;

  order_t s3_low_order_q;
  order_t s4_low_order_q;
  mod_e s3_low_mod_q;

  always_ff @(posedge clk_i) begin
    if (turn_start_i) begin
      z_q[turn_i] <= z_i;
    end
  end

  // Decode the symbol of every level for the cancellation a stage early: the
  // visited symbols above, and the child visited in this step. Levels that
  // take no part in the sum are zeroed here rather than masked in stage 1,
  // so that stage 1 is one sum of products behind the row read. A start
  // zeroes every level, which leaves the received value. The leaf level is
  // never cancelled from a row, so it has no value.
  logic signed [MaxLayers-1:1][5:0] s1_value_i_q;
  logic signed [MaxLayers-1:1][5:0] s1_value_q_q;

  always_ff @(posedge clk_i) begin
    for (int m = 1; m < MaxLayers; m++) begin
      symbol_t symbol;
      mod_e mod;
      logic used;
      mod = mods_i[turn_ctx_i][m];
      symbol = (m == int'(turn_level_i)) ? turn_symbol_i : symbol_rd[turn_i][m];
      used = turn_visit_i && (m >= int'(turn_level_i)) && (m < int'(layers_i));
      s1_value_i_q[m] <= used ? pam_value(mod, symbol.index_i) : '0;
      s1_value_q_q[m] <= used ? pam_value(mod, symbol.index_q) : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: cancel the visited symbols from the lower row
  // ---------------------------------------------------------------------------

  res_cplx_t s1_low;
  res_cplx_t s1_sib;

  // The lower level's value is its row of z less the row of R times the
  // symbols visited on the way down. Recomputing it every step replaces a
  // stored triangle of residuals per path.
  always_comb begin
    s1_low.re = ResW'(z_rd[s1_i.path][s1_i.low].re);
    s1_low.im = ResW'(z_rd[s1_i.path][s1_i.low].im);
    for (int m = 1; m < MaxLayers; m++) begin
      logic signed [5:0] value_i;
      logic signed [5:0] value_q;
      value_i = s1_value_i_q[m];
      value_q = s1_value_q_q[m];
      s1_low.re = s1_low.re - ResW'(row_i[m].re) * ResW'(value_i)
          + ResW'(row_i[m].im) * ResW'(value_q);
      s1_low.im = s1_low.im - ResW'(row_i[m].re) * ResW'(value_q)
          - ResW'(row_i[m].im) * ResW'(value_i);
    end
    s1_sib = level_a_rd[s1_i.path][s1_i.level];
  end

  // Keep the value the lower level starts with, for its later siblings. It is
  // written from its stage 2 register to keep the fan-out off the sum.
  always_ff @(posedge clk_i) begin
    if (s2_q.valid && !s2_q.skip) begin
      level_a_q[s2_q.path][s2_q.low] <= s2_low_q;
    end
  end

  // Visited symbols and staircases. A skipped child only advances its level.
  always_ff @(posedge clk_i) begin
    if (s1_i.valid && s1_i.start) begin
      ptrs_q[s1_i.path][s1_i.low] <= '0;
    end else if (s1_i.valid && s1_i.skip) begin
      ptrs_q[s1_i.path][s1_i.level][s1_i.row] <= ptrs_rd[s1_i.path][s1_i.level][s1_i.row] + 1'b1;
    end else if (s1_i.valid) begin
      symbol_q[s1_i.path][s1_i.level] <= s1_i.symbol;
      ptrs_q[s1_i.path][s1_i.level][s1_i.row] <= ptrs_rd[s1_i.path][s1_i.level][s1_i.row] + 1'b1;
      ptrs_q[s1_i.path][s1_i.low] <= '0;
    end
  end

  // A priori LLRs and penalties, stages 1 to 3
  penalty_parts_t low_parts_i;
  penalty_parts_t low_parts_q;

  kur_tse_prior u_prior (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .prior_i(prior_i),
      .mods_i(mods_i),
      .prior_w_i(prior_w_i),
      .llr_pairs_i(llr_pairs_i),
      .turn_i(turn_i),
      .turn_start_i(turn_start_i),
      .la_i(la_i),
      .s1_i(s1_i),
      .sib_penalty_i_o(sib_penalty_i_o),
      .sib_penalty_q_o(sib_penalty_q_o),
      .low_parts_i_o(low_parts_i),
      .low_parts_q_o(low_parts_q)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_q <= '0;
    end else begin
      s2_q <= s1_i;
    end
  end

  always_ff @(posedge clk_i) begin
    s2_sib_q <= s1_sib;
    s2_low_q <= s1_low;
  end

  // ---------------------------------------------------------------------------
  // Stages 2 and 3: products, slicing and cost tables
  // ---------------------------------------------------------------------------

  cost_t [MaxPam-1:0] sib_cost_i;
  cost_t [MaxPam-1:0] sib_cost_q;
  cost_t [MaxPam-1:0] low_cost_i;
  cost_t [MaxPam-1:0] low_cost_q;
  slice_t s2_slice_i;
  slice_t s2_slice_q;

  // Place the lower level's penalty parts as its costs are laid out. Only
  // a leaf step adds them: a lower level that is activated takes its first
  // child by distance, and its penalty apart.
  function automatic penalty_part_t [MaxPam-1:0] place_parts(mod_e mod, penalty_part_t [3:0] parts,
                                                             logic upper, logic leaf);
    penalty_part_t [MaxPam-1:0] placed;
    int size;
    size   = int'(pam_size(mod));
    placed = '0;
    for (int k = 0; k < MaxPam; k++) begin
      logic [3:0] code;
      code = 4'(k) ^ (4'(k) >> 1);
      if (leaf && (k < size)) begin
        placed[cost_pos(mod, pam_idx_t'(k))] = upper ? parts[code[3:2]] : parts[code[1:0]];
      end
    end
    return placed;
  endfunction

  penalty_part_t [MaxPam-1:0] low_upper_i;
  penalty_part_t [MaxPam-1:0] low_lower_i;
  penalty_part_t [MaxPam-1:0] low_upper_q;
  penalty_part_t [MaxPam-1:0] low_lower_q;

  assign low_upper_i = place_parts(s3_low_mod_q, low_parts_i.upper, 1'b1, s3_q.leaf);
  assign low_lower_i = place_parts(s3_low_mod_q, low_parts_i.lower, 1'b0, s3_q.leaf);
  assign low_upper_q = place_parts(s3_low_mod_q, low_parts_q.upper, 1'b1, s3_q.leaf);
  assign low_lower_q = place_parts(s3_low_mod_q, low_parts_q.lower, 1'b0, s3_q.leaf);

  kur_tse_cost u_sib_cost_i (
      .clk_i(clk_i),
      .a_i(s2_sib_q.re),
      .level_i(sib_const_i),
      .penalty_upper_i('0),
      .penalty_lower_i('0),
      .cost_o(sib_cost_i)
  );

  kur_tse_cost u_sib_cost_q (
      .clk_i(clk_i),
      .a_i(s2_sib_q.im),
      .level_i(sib_const_i),
      .penalty_upper_i('0),
      .penalty_lower_i('0),
      .cost_o(sib_cost_q)
  );

  kur_tse_cost u_low_cost_i (
      .clk_i(clk_i),
      .a_i(s2_low_q.re),
      .level_i(low_const_i),
      .penalty_upper_i(low_upper_i),
      .penalty_lower_i(low_lower_i),
      .cost_o(low_cost_i)
  );

  kur_tse_cost u_low_cost_q (
      .clk_i(clk_i),
      .a_i(s2_low_q.im),
      .level_i(low_const_i),
      .penalty_upper_i(low_upper_q),
      .penalty_lower_i(low_lower_q),
      .cost_o(low_cost_q)
  );

  kur_tse_slice u_slice_i (
      .a_i(s2_low_q.re),
      .level_i(low_const_i),
      .slice_o(s2_slice_i)
  );

  kur_tse_slice u_slice_q (
      .a_i(s2_low_q.im),
      .level_i(low_const_i),
      .slice_o(s2_slice_q)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_q <= '0;
    end else begin
      s3_q <= s2_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s3_low_order_q.i <= s2_slice_i;
    s3_low_order_q.q <= s2_slice_q;
    s3_low_mod_q <= low_const_i.mod;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_q <= '0;
    end else begin
      s4_q <= s3_q;
    end
  end

  // Keep the sibling's cost tables for the corners, and of the lower level
  // only what its nearest symbol costs. The leaf search takes the whole
  // tables in this stage.
  function automatic logic [SymPenaltyW-1:0] near_penalty(penalty_parts_t parts, pam_idx_t index);
    logic [3:0] code;
    code = index ^ (index >> 1);
    return SymPenaltyW'(parts.upper[code[3:2]]) + SymPenaltyW'(parts.lower[code[1:0]]);
  endfunction

  cost_t [MaxPam-1:0] s4_sib_cost_i_q;
  cost_t [MaxPam-1:0] s4_sib_cost_q_q;
  cost_t s4_near_cost_i_q;
  cost_t s4_near_cost_q_q;
  logic [SymPenaltyW-1:0] s4_near_penalty_q;

  always_ff @(posedge clk_i) begin
    s4_sib_cost_i_q <= sib_cost_i;
    s4_sib_cost_q_q <= sib_cost_q;
    s4_low_order_q <= s3_low_order_q;
    s4_near_cost_i_q <= low_cost_i[cost_pos(s3_low_mod_q, s3_low_order_q.i.nearest)];
    s4_near_cost_q_q <= low_cost_q[cost_pos(s3_low_mod_q, s3_low_order_q.q.nearest)];
    s4_near_penalty_q <= near_penalty(
        low_parts_i, s3_low_order_q.i.nearest
    ) + near_penalty(
        low_parts_q, s3_low_order_q.q.nearest
    );
  end

  // Read the sibling's staircase a stage early, to keep the path and level
  // select off the corner stage. Its pointers change only in stage 1.
  assign s3_path_o = s3_q.path;
  assign s3_level_o = s3_q.level;
  assign s3_ctx_o = s3_q.ctx;
  assign s3_leaf_o = s3_q.valid && s3_q.leaf && !s3_q.skip;
  assign sib_ptrs_o = ptrs_rd[s3_q.path][s3_q.level];
  assign low_cost_i_o = low_cost_i;
  assign low_cost_q_o = low_cost_q;
  assign s3_low_order_o = s3_low_order_q;
  assign s3_low_mod_o = s3_low_mod_q;

  assign s4_o = s4_q;
  assign sib_cost_i_o = s4_sib_cost_i_q;
  assign sib_cost_q_o = s4_sib_cost_q_q;
  assign low_order_o = s4_low_order_q;
  assign near_cost_i_o = s4_near_cost_i_q;
  assign near_cost_q_o = s4_near_cost_q_q;
  assign near_penalty_o = s4_near_penalty_q;

  for (genvar l = 0; l < MaxLayers; l++) begin : gen_symbols
    assign symbols_o[l] = symbol_rd[s4_q.path][l];
  end

  assign idle_o = !s2_q.valid && !s3_q.valid && !s4_q.valid;

endmodule

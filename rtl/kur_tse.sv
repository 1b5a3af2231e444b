// Tuple-search engine

module kur_tse
  import kur_pkg::*;
  import kur_tse_pkg::*;
#(
    parameter kur_pkg::cfg_t Cfg = kur_pkg::DefaultCfg
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // The reset also disables the assertions, which Verilator counts as a synchronous use
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    // verilator lint_off UNUSEDSIGNAL
    // The engine reads only the layer count and the tuple size of the job
    input job_t job_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic abort_i,

    input logic       bcast_valid_i,
    input ctx_bcast_t bcast_i,

    input  logic       start_valid_i,
    output logic       start_ready_o,
    // verilator lint_off UNUSEDSIGNAL
    // The sequence number is not part of the result record
    input  tse_start_t start_i,
    // verilator lint_on UNUSEDSIGNAL

    output logic      res_valid_o,
    input  logic      res_ready_i,
    output res_beat_t res_o,

    output logic idle_o
);

  localparam int unsigned Paths = 6;
  localparam int unsigned PathIdxW = 3;
  localparam logic [PathIdxW-1:0] LastPath = PathIdxW'(Paths - 1);

  typedef logic [PathIdxW-1:0] path_t;
  typedef logic [MaxLayers-1:0][7:0] bits_t;
  typedef logic [MaxLayers-1:0][7:0][DiffW-1:0] diffs_t;
  typedef ptr_t [MaxPam-1:0] ptrs_t;

  typedef struct packed {
    pam_idx_t index_i;
    pam_idx_t index_q;
  } symbol_t;

  typedef struct packed {
    slice_t i;
    slice_t q;
  } order_t;

  // ---------------------------------------------------------------------------
  // Path state
  // ---------------------------------------------------------------------------

  logic [Paths-1:0] busy_q;
  logic [Paths-1:0] abort_q;
  logic [BudgetW-1:0] nodes_q[Paths];
  logic [BudgetW-1:0] cap_q[Paths];
  logic [SlotW-1:0] slot_q[Paths];
  logic [CtxW-1:0] ctx_q[Paths];
  metric_t radius_q[Paths];

  logic [Paths-1:0] hyp_valid_q;
  metric_t hyp_metric_q[Paths];
  bits_t hyp_q[Paths];
  bits_t has_q[Paths];
  diffs_t diff_turn;
  diffs_t diff_s1;
  diffs_t diff_s5;
  diffs_t s5_diff;
  logic s5_leaf;
  metric_t tuple_q[Paths][MaxTuple];
  logic [TupleCountW-1:0] tuple_count_q[Paths];

  logic [MaxLayers-1:0] level_valid_q[Paths];
  metric_t next_metric_q[Paths][MaxLayers];
  symbol_t next_symbol_q[Paths][MaxLayers];
  pam_idx_t next_row_q[Paths][MaxLayers];
  order_t order_q[Paths][MaxLayers];
  ptrs_t ptrs_q[Paths][MaxLayers];
  metric_t parent_q[Paths][MaxLayers];
  symbol_t symbol_q[Paths][MaxLayers];

  // Residual row l holds rows below l with levels l and up cancelled
  res_cplx_t [MaxLayers-1:0] res_above[MaxLayers+1];

  // ---------------------------------------------------------------------------
  // Pipeline registers
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic valid;
    logic start;
    path_t path;
    logic [CtxW-1:0] ctx;
    logic [LayerW-1:0] level;
    logic [LayerW-1:0] low;
    logic leaf;
    metric_t metric;
    symbol_t symbol;
    pam_idx_t row;
  } step_t;

  step_t s1_q;
  step_t s2_q;
  step_t s3_q;
  step_t s4_q;
  // verilator lint_off UNUSEDSIGNAL
  // The visited symbol and row are not needed in the last stage
  step_t s5_q;
  // verilator lint_on UNUSEDSIGNAL
  z_cplx_t [MaxLayers-1:0] s1_z_q;

  res_cplx_t s2_sib_q;
  res_cplx_t s2_low_q;

  order_t s3_low_order_q;
  order_t s4_low_order_q;
  order_t s5_low_order_q;
  mod_e s3_low_mod_q;
  mod_e s4_low_mod_q;

  logic [DiffW-1:0] s2_dmax_part_q[MaxLayers];
  logic [DiffW-1:0] s3_dmax_q;
  metric_t s4_count_radius_q;
  metric_t s5_count_radius_q;

  // Start and end decisions
  path_t turn_q;
  logic [LayerCountW-1:0] layers;
  logic [TupleCountW-1:0] tuple_size;

  logic s0_busy;
  logic s0_ending;
  logic s0_found;
  logic [LayerW-1:0] s0_level;
  logic s0_free;
  logic s0_start;
  logic s0_visit;

  // Result FIFO
  logic fifo_in_valid;
  logic fifo_in_ready;
  record_t fifo_in;
  logic fifo_out_valid;
  logic fifo_out_ready;
  record_t fifo_out;
  logic [BeatCountW-1:0] beat_q;

  assign layers = job_i.layers;
  assign tuple_size = job_i.tuple;

  // ---------------------------------------------------------------------------
  // Context copy
  // ---------------------------------------------------------------------------

  r_cplx_t [MaxLayers-1:0] column;
  level_const_t sib_const;
  level_const_t low_const;
  logic [NumContexts-1:0][DiffW-1:0] ctx_clip;
  mod_e [NumContexts-1:0][MaxLayers-1:0] ctx_mods;
  mod_e [MaxLayers-1:0] rec_mods;
  logic [DiffW-1:0] step_clip;
  mod_e [MaxLayers-1:0] step_mods;

  assign rec_mods  = ctx_mods[ctx_q[turn_q]];
  assign step_clip = ctx_clip[s4_q.ctx];
  assign step_mods = ctx_mods[s4_q.ctx];

  kur_tse_ctx u_ctx (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .bcast_valid_i(bcast_valid_i),
      .bcast_i(bcast_i),
      .col_ctx_i(s1_q.ctx),
      .col_level_i(s1_q.level),
      .col_o(column),
      .sib_ctx_i(s2_q.ctx),
      .sib_level_i(s2_q.level),
      .sib_o(sib_const),
      .low_ctx_i(s2_q.ctx),
      .low_level_i(s2_q.low),
      .low_o(low_const),
      .clip_o(ctx_clip),
      .mods_o(ctx_mods)
  );

  // ---------------------------------------------------------------------------
  // Stage 0: select, end and start
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_q <= '0;
    end else begin
      turn_q <= (turn_q == LastPath) ? '0 : turn_q + 1'b1;
    end
  end

  // Pick the deepest level whose next child lies inside the radius
  always_comb begin
    s0_found = 1'b0;
    s0_level = '0;
    for (int l = MaxLayers - 1; l >= 1; l--) begin
      if ((l < int'(layers)) && level_valid_q[turn_q][l]
          && (next_metric_q[turn_q][l] < radius_q[turn_q])) begin
        s0_found = 1'b1;
        s0_level = LayerW'(l);
      end
    end
  end

  assign s0_busy = busy_q[turn_q];
  assign s0_ending = s0_busy && (abort_q[turn_q] || abort_i || !s0_found
                                 || (nodes_q[turn_q] == cap_q[turn_q]));
  assign s0_visit = s0_busy && !s0_ending;
  assign s0_free = !s0_busy || (s0_ending && fifo_in_ready);
  assign start_ready_o = s0_free;
  assign s0_start = s0_free && start_valid_i;
  assign fifo_in_valid = s0_ending;

  // Pack the ending path's record in tree order, leaf level first
  always_comb begin
    int unsigned offset;
    int unsigned total;
    logic has_leaf;
    has_leaf = hyp_valid_q[turn_q];
    fifo_in = '0;
    fifo_in.head.slot = slot_q[turn_q];
    fifo_in.head.ctx = ctx_q[turn_q];
    fifo_in.head.nodes = nodes_q[turn_q];
    offset = 0;
    for (int l = 0; l < MaxLayers; l++) begin
      for (int s = 0; s < 8; s++) begin
        logic [5:0] bit_index;
        bit_index = 6'(offset + s);
        if ((l < int'(layers)) && (s < 2 * pam_bits(rec_mods[l]))) begin
          if (has_leaf) begin
            fifo_in.head.hyp[bit_index] = hyp_q[turn_q][l][s];
            fifo_in.head.has_counter[bit_index] = has_q[turn_q][l][s];
            fifo_in.diff[bit_index[5]][bit_index[4:0]] = has_q[turn_q][l][s] ? diff_turn[l][s] : '0;
          end else begin
            fifo_in.head.has_counter[bit_index] = 1'b1;
          end
        end
      end
      if (l < int'(layers)) begin
        offset = offset + 2 * pam_bits(rec_mods[l]);
      end
    end
    total = offset;
    fifo_in.head.beats = BeatCountW'((total + 15) >> 4);
  end

  // Path control state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q  <= '0;
      abort_q <= '0;
      for (int p = 0; p < Paths; p++) begin
        nodes_q[p] <= '0;
        cap_q[p]   <= '0;
        slot_q[p]  <= '0;
        ctx_q[p]   <= '0;
      end
    end else begin
      if (abort_i) begin
        abort_q <= busy_q;
      end
      if (s0_ending && fifo_in_ready) begin
        busy_q[turn_q]  <= 1'b0;
        abort_q[turn_q] <= 1'b0;
      end
      if (s0_visit) begin
        nodes_q[turn_q] <= nodes_q[turn_q] + 1'b1;
      end
      if (s0_start) begin
        busy_q[turn_q]  <= 1'b1;
        abort_q[turn_q] <= 1'b0;
        nodes_q[turn_q] <= (layers == LayerCountW'(1)) ? BudgetW'(1) : '0;
        cap_q[turn_q]   <= start_i.cap;
        slot_q[turn_q]  <= start_i.slot;
        ctx_q[turn_q]   <= start_i.ctx;
      end
    end
  end

  // Launch the step
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_q <= '0;
    end else begin
      s1_q.valid <= s0_visit || s0_start;
      s1_q.start <= s0_start;
      s1_q.path <= turn_q;
      s1_q.ctx <= s0_start ? start_i.ctx : ctx_q[turn_q];
      s1_q.level <= s0_level;
      s1_q.low <= s0_start ? LayerW'(layers - 1'b1) : s0_level - 1'b1;
      s1_q.leaf <= s0_start ? (layers == LayerCountW'(1)) : (s0_level == LayerW'(1));
      s1_q.metric <= s0_start ? '0 : next_metric_q[turn_q][s0_level];
      s1_q.symbol <= next_symbol_q[turn_q][s0_level];
      s1_q.row <= next_row_q[turn_q][s0_level];
    end
  end

  always_ff @(posedge clk_i) begin
    if (s0_start) begin
      s1_z_q <= start_i.z;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: cancel the visited symbol from every lower row
  // ---------------------------------------------------------------------------

  res_cplx_t [MaxLayers-1:0] s1_above;
  res_cplx_t [MaxLayers-1:0] s1_res;
  res_cplx_t s1_low;
  res_cplx_t s1_sib;
  mod_e s1_mod;

  assign s1_mod = ctx_mods[s1_q.ctx][s1_q.level];

  always_comb begin
    logic signed [5:0] value_i;
    logic signed [5:0] value_q;
    s1_above = res_above[int'(s1_q.level)+1];
    value_i  = pam_value(s1_mod, s1_q.symbol.index_i);
    value_q  = pam_value(s1_mod, s1_q.symbol.index_q);
    for (int k = 0; k < MaxLayers; k++) begin
      logic signed [ResW-1:0] prod_re;
      logic signed [ResW-1:0] prod_im;
      prod_re = ResW'(column[k].re) * ResW'(value_i) - ResW'(column[k].im) * ResW'(value_q);
      prod_im = ResW'(column[k].re) * ResW'(value_q) + ResW'(column[k].im) * ResW'(value_i);
      s1_res[k].re = s1_above[k].re - prod_re;
      s1_res[k].im = s1_above[k].im - prod_im;
    end
    s1_sib = s1_above[s1_q.level];
    if (s1_q.start) begin
      s1_low.re = ResW'(s1_z_q[s1_q.low].re);
      s1_low.im = ResW'(s1_z_q[s1_q.low].im);
    end else begin
      s1_low = s1_res[s1_q.low];
    end
  end

  // Residual rows, one array per row
  for (genvar r = 1; r <= MaxLayers; r++) begin : gen_res
    res_cplx_t [r-1:0] row_q[Paths];

    always_ff @(posedge clk_i) begin
      if (s1_q.valid && s1_q.start && (int'(layers) == r)) begin
        for (int k = 0; k < r; k++) begin
          row_q[s1_q.path][k].re <= ResW'(s1_z_q[k].re);
          row_q[s1_q.path][k].im <= ResW'(s1_z_q[k].im);
        end
      end else if (s1_q.valid && !s1_q.start && (int'(s1_q.level) == r)) begin
        row_q[s1_q.path] <= s1_res[r-1:0];
      end
    end

    always_comb begin
      res_above[r] = '0;
      res_above[r][r-1:0] = row_q[s1_q.path];
    end
  end

  assign res_above[0] = '0;

  // Visited symbols and staircases
  always_ff @(posedge clk_i) begin
    if (s1_q.valid && s1_q.start) begin
      ptrs_q[s1_q.path][s1_q.low] <= '0;
    end else if (s1_q.valid) begin
      symbol_q[s1_q.path][s1_q.level] <= s1_q.symbol;
      ptrs_q[s1_q.path][s1_q.level][s1_q.row] <= ptrs_q[s1_q.path][s1_q.level][s1_q.row] + 1'b1;
      ptrs_q[s1_q.path][s1_q.low] <= '0;
    end
  end

  // Counter differences, one array per level
  for (genvar l = 0; l < MaxLayers; l++) begin : gen_diff
    logic [7:0][DiffW-1:0] diff_q[Paths];

    always_ff @(posedge clk_i) begin
      if (s5_leaf) begin
        diff_q[s5_q.path] <= s5_diff[l];
      end
    end

    assign diff_turn[l] = diff_q[turn_q];
    assign diff_s1[l]   = diff_q[s1_q.path];
    assign diff_s5[l]   = diff_q[s5_q.path];
  end

  // Largest stored difference per level, a missing counter counting as the clip
  logic [DiffW-1:0] s1_dmax_part[MaxLayers];
  logic [DiffW-1:0] s1_clip;
  mod_e [MaxLayers-1:0] s1_mods;

  always_comb begin
    s1_mods = ctx_mods[s1_q.ctx];
    s1_clip = ctx_clip[s1_q.ctx];
    for (int l = 0; l < MaxLayers; l++) begin
      s1_dmax_part[l] = '0;
      for (int s = 0; s < 8; s++) begin
        logic [DiffW-1:0] value;
        value = has_q[s1_q.path][l][s] ? diff_s1[l][s] : s1_clip;
        if ((l < int'(layers)) && (s < 2 * pam_bits(s1_mods[l])) && (value > s1_dmax_part[l])) begin
          s1_dmax_part[l] = value;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_q <= '0;
    end else begin
      s2_q <= s1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s2_sib_q <= s1_sib;
    s2_low_q <= s1_low;
    s2_dmax_part_q <= s1_dmax_part;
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

  kur_tse_cost u_sib_cost_i (
      .clk_i(clk_i),
      .a_i(s2_sib_q.re),
      .level_i(sib_const),
      .cost_o(sib_cost_i)
  );

  kur_tse_cost u_sib_cost_q (
      .clk_i(clk_i),
      .a_i(s2_sib_q.im),
      .level_i(sib_const),
      .cost_o(sib_cost_q)
  );

  kur_tse_cost u_low_cost_i (
      .clk_i(clk_i),
      .a_i(s2_low_q.re),
      .level_i(low_const),
      .cost_o(low_cost_i)
  );

  kur_tse_cost u_low_cost_q (
      .clk_i(clk_i),
      .a_i(s2_low_q.im),
      .level_i(low_const),
      .cost_o(low_cost_q)
  );

  kur_tse_slice u_slice_i (
      .a_i(s2_low_q.re),
      .level_i(low_const),
      .slice_o(s2_slice_i)
  );

  kur_tse_slice u_slice_q (
      .a_i(s2_low_q.im),
      .level_i(low_const),
      .slice_o(s2_slice_q)
  );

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
    s3_low_mod_q <= low_const.mod;
    s3_dmax_q <= s2_dmax;
  end

  // Counter radius term from the state at the start of the step
  metric_t s3_count_radius;

  assign s3_count_radius = hyp_valid_q[s3_q.path] ?
      hyp_metric_q[s3_q.path] + TseMetricW'(s3_dmax_q) : MetricInf;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_q <= '0;
    end else begin
      s4_q <= s3_q;
    end
  end

  cost_t [MaxPam-1:0] s4_sib_cost_i_q;
  cost_t [MaxPam-1:0] s4_sib_cost_q_q;
  cost_t [MaxPam-1:0] s4_low_cost_i_q;
  cost_t [MaxPam-1:0] s4_low_cost_q_q;

  always_ff @(posedge clk_i) begin
    s4_sib_cost_i_q <= sib_cost_i;
    s4_sib_cost_q_q <= sib_cost_q;
    s4_low_cost_i_q <= low_cost_i;
    s4_low_cost_q_q <= low_cost_q;
    s4_low_order_q <= s3_low_order_q;
    s4_low_mod_q <= s3_low_mod_q;
    s4_count_radius_q <= s3_count_radius;
  end

  // ---------------------------------------------------------------------------
  // Stage 4: corners, first child and leaf candidates
  // ---------------------------------------------------------------------------

  logic sib_found;
  metric_t sib_metric;
  pam_idx_t sib_row;
  pam_idx_t sib_index_i;
  pam_idx_t sib_index_q;

  kur_tse_corner u_corner (
      .clk_i(clk_i),
      .mod_i(step_mods[s4_q.level]),
      .slice_i_i(order_q[s4_q.path][s4_q.level].i),
      .slice_q_i(order_q[s4_q.path][s4_q.level].q),
      .pointers_i(ptrs_q[s4_q.path][s4_q.level]),
      .cost_i_i(s4_sib_cost_i_q),
      .cost_q_i(s4_sib_cost_q_q),
      .parent_i(parent_q[s4_q.path][s4_q.level]),
      .found_o(sib_found),
      .metric_o(sib_metric),
      .row_o(sib_row),
      .index_i_o(sib_index_i),
      .index_q_o(sib_index_q)
  );

  // Nearest child of the lower level, and for the leaf level every counter leaf
  metric_t s4_near_metric;
  metric_t s4_leaf_metric[8];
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
    cost_t near_i;
    cost_t near_q;
    int unsigned bits;
    metric_t hyp_metric;
    near_i = s4_low_cost_i_q[s4_low_order_q.i.nearest];
    near_q = s4_low_cost_q_q[s4_low_order_q.q.nearest];
    s4_near_metric = s4_q.metric + TseMetricW'(near_i) + TseMetricW'(near_q);
    bits = pam_bits(s4_low_mod_q);
    for (int b = 0; b < 8; b++) begin
      s4_leaf_metric[b] = MetricInf;
    end
    for (int b = 0; b < 4; b++) begin
      pam_idx_t flip_i;
      pam_idx_t flip_q;
      flip_i = kur_pam_tables_pkg::PamFlip[s4_low_mod_q][s4_low_order_q.i.nearest][s4_low_order_q.i.up][b];
      flip_q = kur_pam_tables_pkg::PamFlip[s4_low_mod_q][s4_low_order_q.q.nearest][s4_low_order_q.q.up][b];
      if (b < bits) begin
        s4_leaf_metric[b] = s4_q.metric + TseMetricW'(s4_low_cost_i_q[flip_i]) + TseMetricW'(near_q);
        s4_leaf_metric[bits+b] = s4_q.metric + TseMetricW'(near_i) + TseMetricW'(s4_low_cost_q_q[flip_q]);
      end
    end
    hyp_metric = hyp_metric_q[s4_q.path];
    s4_new_hyp = !hyp_valid_q[s4_q.path] || (s4_near_metric < hyp_metric);
    s4_delta = sat_diff(hyp_metric, s4_near_metric, step_clip);
    s4_near_diff = sat_diff(s4_near_metric, hyp_metric, step_clip);
    for (int b = 0; b < 8; b++) begin
      s4_leaf_diff[b] =
          sat_diff(s4_leaf_metric[b], s4_new_hyp ? s4_near_metric : hyp_metric, step_clip);
    end
    for (int t = 0; t < MaxTuple; t++) begin
      s4_above[t] = (t < int'(tuple_count_q[s4_q.path])) && (tuple_q[s4_q.path][t] > s4_near_metric);
    end
  end

  metric_t s5_near_metric_q;
  logic s5_new_hyp_q;
  logic [DiffW-1:0] s5_delta_q;
  logic [DiffW-1:0] s5_near_diff_q;
  logic [7:0][DiffW-1:0] s5_leaf_diff_q;
  logic [MaxTuple-1:0] s5_above_q;
  metric_t s5_clip_near_q;
  metric_t s5_clip_hyp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s5_q <= '0;
    end else begin
      s5_q <= s4_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s5_near_metric_q <= s4_near_metric;
    s5_new_hyp_q <= s4_new_hyp;
    s5_delta_q <= s4_delta;
    s5_near_diff_q <= s4_near_diff;
    s5_leaf_diff_q <= s4_leaf_diff;
    s5_above_q <= s4_above;
    s5_low_order_q <= s4_low_order_q;
    s5_clip_near_q <= s4_near_metric + TseMetricW'(step_clip);
    s5_clip_hyp_q <= hyp_metric_q[s4_q.path] + TseMetricW'(step_clip);
    s5_count_radius_q <= s4_count_radius_q;
  end

  // ---------------------------------------------------------------------------
  // Stage 5: write back levels, tuple, counters and radius
  // ---------------------------------------------------------------------------

  bits_t s5_bits;
  bits_t s5_hyp;
  bits_t s5_has;
  mod_e [MaxLayers-1:0] s5_mods;

  assign s5_leaf = s5_q.valid && s5_q.leaf;

  assign s5_mods = ctx_mods[s5_q.ctx];

  // Bits of the nearest leaf: visited symbols above, the nearest leaf symbol below
  always_comb begin
    for (int l = 0; l < MaxLayers; l++) begin
      s5_bits[l] =
          symbol_bits(s5_mods[l], symbol_q[s5_q.path][l].index_i, symbol_q[s5_q.path][l].index_q);
    end
    s5_bits[0] = symbol_bits(s5_mods[0], s5_low_order_q.i.nearest, s5_low_order_q.q.nearest);
  end

  kur_tse_leaf u_leaf (
      .layers_i(layers),
      .mods_i(s5_mods),
      .new_hyp_i(s5_new_hyp_q),
      .bits_i(s5_bits),
      .clip_i(ctx_clip[s5_q.ctx]),
      .delta_i(s5_delta_q),
      .nearest_diff_i(s5_near_diff_q),
      .leaf_diff_i(s5_leaf_diff_q),
      .hyp_valid_i(hyp_valid_q[s5_q.path]),
      .hyp_i(hyp_q[s5_q.path]),
      .has_i(has_q[s5_q.path]),
      .diff_i(diff_s5),
      .hyp_o(s5_hyp),
      .has_o(s5_has),
      .diff_o(s5_diff)
  );

  // Insert the nearest leaf into the tuple
  metric_t s5_tuple[MaxTuple];
  logic [TupleCountW-1:0] s5_tuple_count;
  logic s5_full;

  always_comb begin
    logic inserted;
    s5_full  = (tuple_count_q[s5_q.path] == tuple_size);
    inserted = !s5_full || s5_above_q[PamIdxW'(tuple_size-1'b1)];
    for (int t = 0; t < MaxTuple; t++) begin
      s5_tuple[t] = tuple_q[s5_q.path][t];
      if (inserted && s5_above_q[t]) begin
        s5_tuple[t] = (t == 0 || !s5_above_q[t-1]) ? s5_near_metric_q : tuple_q[s5_q.path][t-1];
      end else if (inserted && (t == int'(tuple_count_q[s5_q.path]))) begin
        s5_tuple[t] = (t == 0 || !s5_above_q[t-1]) ? s5_near_metric_q : tuple_q[s5_q.path][t-1];
      end
    end
    s5_tuple_count = s5_full ? tuple_count_q[s5_q.path] : tuple_count_q[s5_q.path] + 1'b1;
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
      tuple_radius = (count == tuple_size) ? s5_tuple[PamIdxW'(tuple_size-1'b1)] : MetricInf;
    end else begin
      hyp_valid = hyp_valid_q[s5_q.path];
      clip_radius = s5_clip_hyp_q;
      count = tuple_count_q[s5_q.path];
      tuple_radius = (count == tuple_size) ? tuple_q[s5_q.path][PamIdxW'(tuple_size - 1'b1)] : MetricInf;
    end
    if (!hyp_valid) begin
      clip_radius = MetricInf;
    end
    s5_radius = (tuple_radius < clip_radius) ? tuple_radius : clip_radius;
    if (tuple_size == TupleCountW'(MaxTuple)) begin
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
        next_metric_q[s5_q.path][s5_q.level] <= sib_metric;
        next_symbol_q[s5_q.path][s5_q.level] <= '{index_i: sib_index_i, index_q: sib_index_q};
        next_row_q[s5_q.path][s5_q.level] <= sib_row;
      end
      for (int l = 0; l < MaxLayers; l++) begin
        if (l < int'(s5_q.low)) begin
          level_valid_q[s5_q.path][l] <= 1'b0;
        end
      end
      if (!s5_q.leaf) begin
        level_valid_q[s5_q.path][s5_q.low] <= 1'b1;
        next_metric_q[s5_q.path][s5_q.low] <= s5_near_metric_q;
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
      if (s0_start) begin
        hyp_valid_q[turn_q] <= 1'b0;
        tuple_count_q[turn_q] <= '0;
        has_q[turn_q] <= '0;
      end
      if (s5_q.valid) begin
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
      hyp_metric_q[s5_q.path] <= s5_new_hyp_q ? s5_near_metric_q : hyp_metric_q[s5_q.path];
      hyp_q[s5_q.path] <= s5_hyp;
      tuple_q[s5_q.path] <= s5_tuple;
    end
  end

  // ---------------------------------------------------------------------------
  // Result FIFO and beats
  // ---------------------------------------------------------------------------

  // Three FIFOs in lockstep keep every storage array under 4,096 bits
  logic [1:0] half_in_ready;
  logic [1:0] half_out_valid;

  kur_fifo #(
      .type_t(record_head_t),
      .Depth (Cfg.result_fifo_depth)
  ) u_fifo_head (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(1'b0),
      .in_valid_i(fifo_in_valid),
      .in_ready_o(fifo_in_ready),
      .in_i(fifo_in.head),
      .out_valid_o(fifo_out_valid),
      .out_ready_i(fifo_out_ready),
      .out_o(fifo_out.head)
  );

  for (genvar h = 0; h < 2; h++) begin : gen_fifo_diff
    kur_fifo #(
        .type_t(record_half_t),
        .Depth (Cfg.result_fifo_depth)
    ) u_fifo_diff (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .flush_i(1'b0),
        .in_valid_i(fifo_in_valid),
        .in_ready_o(half_in_ready[h]),
        .in_i(fifo_in.diff[h]),
        .out_valid_o(half_out_valid[h]),
        .out_ready_i(fifo_out_ready),
        .out_o(fifo_out.diff[h])
    );
  end

  always_comb begin
    res_o = '0;
    res_o.slot = fifo_out.head.slot;
    res_o.ctx = fifo_out.head.ctx;
    res_o.nodes = fifo_out.head.nodes;
    res_o.first = (beat_q == '0);
    res_o.last = (beat_q == fifo_out.head.beats - 1'b1);
    for (int e = 0; e < ResultBitsPerBeat; e++) begin
      res_o.hyp[e] = fifo_out.head.hyp[{beat_q[1:0], 4'(e)}];
      res_o.has_counter[e] = fifo_out.head.has_counter[{beat_q[1:0], 4'(e)}];
      res_o.diff[e] = fifo_out.diff[beat_q[1]][{beat_q[0], 4'(e)}];
    end
  end

  assign res_valid_o = fifo_out_valid;
  assign fifo_out_ready = res_ready_i && res_o.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
    end else if (res_valid_o && res_ready_i) begin
      beat_q <= res_o.last ? '0 : beat_q + 1'b1;
    end
  end

  assign idle_o = !(|busy_q) && !fifo_out_valid && !s1_q.valid && !s2_q.valid && !s3_q.valid
      && !s4_q.valid && !s5_q.valid;

`ifndef SYNTHESIS
  // Tuple stays sorted
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   s5_leaf |-> (s5_tuple_count <= tuple_size))
  else $error("kur_tse: tuple holds more than T entries");

  for (genvar t = 0; t + 1 < MaxTuple; t++) begin : gen_sorted
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     s5_leaf && (t + 1 < int'(s5_tuple_count)) |-> (s5_tuple[t] <= s5_tuple[t+1]))
    else $error("kur_tse: tuple out of order at entry %0d", t);
  end

  // Radius never grows within a vector
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   s5_q.valid && !s5_q.start |-> (s5_radius <= radius_q[s5_q.path]))
  else $error("kur_tse: radius grew");

  // Children come in order of metric, so nothing below the radius is passed over
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   s5_q.valid && !s5_q.start && sib_found |-> (sib_metric >= s5_q.metric))
  else $error("kur_tse: next sibling better than the visited child");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   s5_q.valid && !s5_q.leaf |-> (s5_near_metric_q >= s5_q.metric))
  else $error("kur_tse: first child better than its parent");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   s0_visit |-> (next_metric_q[turn_q][s0_level] >= parent_q[turn_q][s0_level]))
  else $error("kur_tse: selected child below its parent");

  // Step count never passes the cap
  for (genvar p = 0; p < Paths; p++) begin : gen_cap
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     busy_q[p] && (nodes_q[p] > BudgetW'(1)) |-> (nodes_q[p] <= cap_q[p]))
    else $error("kur_tse: path %0d passed its cap", p);
  end

  // Hand-off only to a ready engine, result beats held while stalled
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_valid_i |-> start_ready_o)
  else $error("kur_tse: start offered while not ready");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   res_valid_o && !res_ready_i |=> res_valid_o && $stable(
      res_o
  ))
  else $error("kur_tse: result beat changed while stalled");

  // The three result FIFOs move together
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (half_in_ready == {2{fifo_in_ready}}) && (half_out_valid == {2{fifo_out_valid}}))
  else $error("kur_tse: result FIFOs out of step");
`endif

endmodule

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
  // Per-bit state in record order (bit j in entry j mod 8 of group j div 8)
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

  // Received vector, and the dimension value each level was activated with
  z_cplx_t [MaxLayers-1:0] z_q[Paths];
  res_cplx_t level_a_q[Paths][MaxLayers];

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
    logic [BitW:0] total;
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

  res_cplx_t s2_sib_q;
  res_cplx_t s2_low_q;

  order_t s3_low_order_q;
  order_t s4_low_order_q;
  pam_idx_t s4_near_pos_i_q;
  pam_idx_t s4_near_pos_q_q;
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
  logic s0_end;
  logic s0_held;
  logic s0_found;
  logic [LayerW-1:0] s0_level;
  logic s0_free;
  logic s0_start;
  logic s0_visit;
  logic [CtxW-1:0] s0_ctx;
  logic [LayerW-1:0] s0_low;

  // Result FIFO
  logic fifo_in_valid;
  logic fifo_in_ready;
  record_t fifo_in;
  logic hold_valid_q;
  path_t hold_path_q;
  path_t record_path;
  logic fifo_out_valid;
  logic fifo_out_ready;
  record_t fifo_out;
  logic [BeatCountW-1:0] beat_q;

  // Register the job constants to keep the port off the step's paths. They
  // hold for the whole job, which must be set a cycle before its first hand-off.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      layers <= '0;
      tuple_size <= '0;
    end else begin
      layers <= job_i.layers;
      tuple_size <= job_i.tuple;
    end
  end

  // ---------------------------------------------------------------------------
  // Context copy
  // ---------------------------------------------------------------------------

  r_cplx_t [MaxLayers-1:0] s1_row;
  level_const_t sib_const;
  level_const_t low_const;
  logic [NumContexts-1:0][DiffW-1:0] ctx_clip;
  mod_e [NumContexts-1:0][MaxLayers-1:0] ctx_mods;
  mod_e [MaxLayers-1:0] rec_mods;
  logic [DiffW-1:0] step_clip;
  mod_e [MaxLayers-1:0] step_mods;

  assign rec_mods  = ctx_mods[ctx_q[record_path]];
  assign step_clip = ctx_clip[s4_q.ctx];
  assign step_mods = ctx_mods[s4_q.ctx];

  kur_tse_ctx u_ctx (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .bcast_valid_i(bcast_valid_i),
      .bcast_i(bcast_i),
      .row_valid_i(s0_visit || s0_start),
      .row_ctx_i(s0_ctx),
      .row_level_i(s0_low),
      .row_o(s1_row),
      .sib_ctx_i(s1_q.ctx),
      .sib_level_i(s1_q.level),
      .sib_o(sib_const),
      .low_ctx_i(s1_q.ctx),
      .low_level_i(s1_q.low),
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

  // An ending path offers its record only while no earlier record is held
  assign s0_end = s0_ending && !hold_valid_q;
  assign s0_held = hold_valid_q && (hold_path_q == turn_q);
  assign s0_free = (!s0_busy && !s0_held) || ((s0_end || s0_held) && fifo_in_ready);
  assign start_ready_o = s0_free;
  assign s0_start = s0_free && start_valid_i;

  // A record the FIFO refused stays offered from the ended path's state until
  // it is taken, because the turn moves on every cycle. The path is not
  // restarted before that, so its state cannot change under the offer.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_valid_q <= 1'b0;
      hold_path_q  <= '0;
    end else if (hold_valid_q) begin
      hold_valid_q <= !fifo_in_ready;
    end else if (s0_end && !fifo_in_ready) begin
      hold_valid_q <= 1'b1;
      hold_path_q  <= turn_q;
    end
  end

  assign record_path   = hold_valid_q ? hold_path_q : turn_q;
  assign fifo_in_valid = hold_valid_q || s0_end;

  // Copy the ending path's record, which is kept in record order
  always_comb begin
    logic [BitW:0] total;
    logic has_leaf;
    has_leaf = hyp_valid_q[record_path];
    total = vector_bits(rec_mods, layers);
    fifo_in = '0;
    fifo_in.head.slot = slot_q[record_path];
    fifo_in.head.ctx = ctx_q[record_path];
    fifo_in.head.nodes = nodes_q[record_path];
    for (int j = 0; j < MaxBits; j++) begin
      if (j < int'(total)) begin
        if (has_leaf) begin
          fifo_in.head.hyp[j] = hyp_q[record_path][j/8][j%8];
          fifo_in.head.has_counter[j] = has_q[record_path][j/8][j%8];
          fifo_in.diff[j/32][j%32] = has_q[record_path][j/8][j%8] ? diff_turn[j/8][j%8] : '0;
        end else begin
          fifo_in.head.has_counter[j] = 1'b1;
        end
      end
    end
    fifo_in.head.beats = BeatCountW'((32'(total) + 15) >> 4);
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
      if (s0_end) begin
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

  // Launch the step, and read the context row of the lower level at once
  assign s0_ctx = s0_start ? start_i.ctx : ctx_q[turn_q];
  assign s0_low = s0_start ? LayerW'(layers - 1'b1) : s0_level - 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_q <= '0;
    end else begin
      s1_q.valid <= s0_visit || s0_start;
      s1_q.start <= s0_start;
      s1_q.path <= turn_q;
      s1_q.ctx <= s0_ctx;
      s1_q.level <= s0_level;
      s1_q.low <= s0_low;
      s1_q.leaf <= s0_start ? (layers == LayerCountW'(1)) : (s0_level == LayerW'(1));
      s1_q.total <= vector_bits(ctx_mods[s0_ctx], layers);
      s1_q.metric <= s0_start ? '0 : next_metric_q[turn_q][s0_level];
      s1_q.symbol <= next_symbol_q[turn_q][s0_level];
      s1_q.row <= next_row_q[turn_q][s0_level];
    end
  end

  always_ff @(posedge clk_i) begin
    if (s0_start) begin
      z_q[turn_q] <= start_i.z;
    end
  end

  // Decode the symbol of every level for the cancellation a stage early: the
  // visited symbols above, and the child visited in this step
  logic signed [MaxLayers-1:0][5:0] s1_value_i_q;
  logic signed [MaxLayers-1:0][5:0] s1_value_q_q;

  always_ff @(posedge clk_i) begin
    for (int m = 0; m < MaxLayers; m++) begin
      symbol_t symbol;
      mod_e mod;
      mod = ctx_mods[s0_ctx][m];
      symbol = (m == int'(s0_level)) ? next_symbol_q[turn_q][s0_level] : symbol_q[turn_q][m];
      s1_value_i_q[m] <= pam_value(mod, symbol.index_i);
      s1_value_q_q[m] <= pam_value(mod, symbol.index_q);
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
    s1_low.re = ResW'(z_q[s1_q.path][s1_q.low].re);
    s1_low.im = ResW'(z_q[s1_q.path][s1_q.low].im);
    for (int m = 0; m < MaxLayers; m++) begin
      logic signed [5:0] value_i;
      logic signed [5:0] value_q;
      logic signed [ResW-1:0] prod_re;
      logic signed [ResW-1:0] prod_im;
      value_i = s1_value_i_q[m];
      value_q = s1_value_q_q[m];
      prod_re = ResW'(s1_row[m].re) * ResW'(value_i) - ResW'(s1_row[m].im) * ResW'(value_q);
      prod_im = ResW'(s1_row[m].re) * ResW'(value_q) + ResW'(s1_row[m].im) * ResW'(value_i);
      if (!s1_q.start && (m >= int'(s1_q.level)) && (m < int'(layers))) begin
        s1_low.re = s1_low.re - prod_re;
        s1_low.im = s1_low.im - prod_im;
      end
    end
    s1_sib = level_a_q[s1_q.path][s1_q.level];
  end

  // Keep the value the lower level starts with, for its later siblings. It is
  // written from its stage 2 register to keep the fan-out off the sum.
  always_ff @(posedge clk_i) begin
    if (s2_q.valid) begin
      level_a_q[s2_q.path][s2_q.low] <= s2_low_q;
    end
  end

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

    assign diff_turn[l] = diff_q[record_path];
    assign diff_s1[l]   = diff_q[s1_q.path];
    assign diff_s5[l]   = diff_q[s5_q.path];
  end

  // Largest stored difference per group of eight bits, a missing counter
  // counting as the clip
  logic [DiffW-1:0] s1_dmax_part[MaxLayers];
  logic [DiffW-1:0] s1_clip;

  always_comb begin
    s1_clip = ctx_clip[s1_q.ctx];
    for (int g = 0; g < MaxLayers; g++) begin
      s1_dmax_part[g] = '0;
      for (int e = 0; e < 8; e++) begin
        logic [DiffW-1:0] value;
        value = has_q[s1_q.path][g][e] ? diff_s1[g][e] : s1_clip;
        if ((8 * g + e < int'(s1_q.total)) && (value > s1_dmax_part[g])) begin
          s1_dmax_part[g] = value;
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
    s4_near_pos_i_q <= cost_pos(s3_low_mod_q, s3_low_order_q.i.nearest);
    s4_near_pos_q_q <= cost_pos(s3_low_mod_q, s3_low_order_q.q.nearest);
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

  // Read the sibling's enumeration state a stage early, to keep the path and
  // level select off the corner stage. Nothing writes it in between: its
  // pointers change in stage 1 and its order in stage 5 of the path's steps.
  mod_e s4_sib_mod_q;
  order_t s4_sib_order_q;
  ptrs_t s4_sib_ptrs_q;

  always_ff @(posedge clk_i) begin
    s4_sib_mod_q   <= ctx_mods[s3_q.ctx][s3_q.level];
    s4_sib_order_q <= order_q[s3_q.path][s3_q.level];
    s4_sib_ptrs_q  <= ptrs_q[s3_q.path][s3_q.level];
  end

  kur_tse_corner u_corner (
      .clk_i(clk_i),
      .mod_i(s4_sib_mod_q),
      .slice_i_i(s4_sib_order_q.i),
      .slice_q_i(s4_sib_order_q.q),
      .pointers_i(s4_sib_ptrs_q),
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
    near_i = s4_low_cost_i_q[s4_near_pos_i_q];
    near_q = s4_low_cost_q_q[s4_near_pos_q_q];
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
        s4_leaf_metric[b] = s4_q.metric +
            TseMetricW'(s4_low_cost_i_q[cost_pos(s4_low_mod_q, flip_i)]) + TseMetricW'(near_q);
        s4_leaf_metric[bits+b] = s4_q.metric + TseMetricW'(near_i)
            + TseMetricW'(s4_low_cost_q_q[cost_pos(s4_low_mod_q, flip_q)]);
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

  // Pack the bits of the visited symbols of levels 1 and up behind the leaf bits
  bits_t s4_upper_bits;
  bits_t s5_upper_bits_q;

  always_comb begin
    logic [BitW:0] offset;
    s4_upper_bits = '0;
    offset = (BitW + 1)'(2 * pam_bits(step_mods[0]));
    for (int l = 1; l < MaxLayers; l++) begin
      logic [7:0] bits;
      bits =
          symbol_bits(step_mods[l], symbol_q[s4_q.path][l].index_i, symbol_q[s4_q.path][l].index_q);
      for (int s = 0; s < 8; s++) begin
        logic [BitW:0] index;
        logic used;
        index = offset + (BitW + 1)'(s);
        used  = (l < int'(layers)) && (s < 2 * pam_bits(step_mods[l]));
        if (used && (index < (BitW + 1)'(MaxBits))) begin
          s4_upper_bits[index[BitW-1:3]][index[2:0]] = bits[s];
        end
      end
      if (l < int'(layers)) begin
        offset = offset + (BitW + 1)'(2 * pam_bits(step_mods[l]));
      end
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
    s5_upper_bits_q <= s4_upper_bits;
  end

  // ---------------------------------------------------------------------------
  // Stage 5: write back levels, tuple, counters and radius
  // ---------------------------------------------------------------------------

  bits_t s5_bits;
  bits_t s5_hyp;
  bits_t s5_has;
  mod_e  s5_leaf_mod;

  assign s5_leaf = s5_q.valid && s5_q.leaf;

  assign s5_leaf_mod = ctx_mods[s5_q.ctx][0];

  // Bits of the nearest leaf: the visited symbols packed one stage earlier,
  // and the nearest leaf symbol in the first bits
  logic [BitW:0] s5_total;
  logic [3:0] s5_leaf_bits;

  always_comb begin
    logic [7:0] leaf_symbol;
    s5_total = s5_q.total;
    s5_leaf_bits = 4'(2 * pam_bits(s5_leaf_mod));
    leaf_symbol = symbol_bits(s5_leaf_mod, s5_low_order_q.i.nearest, s5_low_order_q.q.nearest);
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

  assign idle_o = !(|busy_q) && !hold_valid_q && !fifo_out_valid && !s1_q.valid && !s2_q.valid && !s3_q.valid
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

  // A refused record stays offered, unchanged, until the FIFO takes it
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   fifo_in_valid && !fifo_in_ready |=> fifo_in_valid && $stable(
      fifo_in
  ))
  else $error("kur_tse: result record withdrawn before the FIFO took it");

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

  // The three result FIFOs move together
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (half_in_ready == {2{fifo_in_ready}}) && (half_out_valid == {2{fifo_out_valid}}))
  else $error("kur_tse: result FIFOs out of step");
`endif

endmodule

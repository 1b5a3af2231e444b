// Engine step selection and path control

module kur_tse_step
  import kur_pkg::*;
  import kur_tse_pkg::*;
#(
    parameter type start_t = kur_pkg::tse_start_t
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // The reset also disables the assertions, which Verilator counts as a synchronous use
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic [LayerCountW-1:0] layers_i,
    input logic widen_i,
    input logic abort_i,
    input pair_count_t [NumContexts-1:0] ctx_pairs_i,
    input logic [NumContexts-1:0][DiffW-1:0] ctx_clip_i,
    input logic [NumContexts-1:0][PriorWeightW-1:0] ctx_prior_w_i,

    input logic start_valid_i,
    output logic start_ready_o,
    input start_t start_i,
    output z_cplx_t [MaxLayers-1:0] start_z_o,
    output logic [MaxBits-1:0][LlrW-1:0] start_la_o,

    // Clip distance C' = C + Wa and widening Wa of every path
    output logic [PathSlots-1:0][DiffW-1:0] path_clip_o,
    output widening_t [PathSlots-1:0] path_widen_o,

    // Level state of the path whose turn it is
    input logic [MaxLayers-1:0] turn_level_valid_i,
    input metric_t [MaxLayers-1:0] turn_next_dist_i,
    input metric_t [MaxLayers-1:0] turn_next_full_i,
    input symbol_t [MaxLayers-1:0] turn_next_symbol_i,
    input pam_idx_t [MaxLayers-1:0] turn_next_row_i,
    input metric_t turn_radius_i,

    // Step launch
    output path_t turn_o,
    output logic start_o,
    output logic visit_o,
    output logic [LayerW-1:0] level_o,
    output logic [CtxW-1:0] ctx_o,
    output logic [LayerW-1:0] low_o,
    output symbol_t symbol_o,
    output step_t step_o,

    // Record of the ending path
    output logic record_valid_o,
    input logic record_ready_i,
    output path_t record_path_o,
    output logic [SlotW-1:0] record_slot_o,
    output logic [CtxW-1:0] record_ctx_o,
    output logic [BudgetW-1:0] record_nodes_o,

    output logic idle_o
);

  localparam logic [PathIdxW-1:0] LastPath = PathIdxW'(Paths - 1);
  localparam logic [PathIdxW-1:0] WrapPath = PathIdxW'(Paths - 2);

  logic [Paths-1:0] busy_q;
  logic [Paths-1:0] abort_q;
  logic [BudgetW-1:0] nodes_q[Paths];
  logic [BudgetW-1:0] cap_q[Paths];
  logic [SlotW-1:0] slot_q[Paths];
  logic [CtxW-1:0] ctx_q[Paths];
  logic [DiffW-1:0] clip_q[Paths];
  widening_t widen_q[Paths];

  path_t turn_q;
  step_t s1_q;

  // Read views of the path state; the unused index values read as idle
  logic [PathSlots-1:0] busy_rd;
  logic [PathSlots-1:0] abort_rd;
  logic [BudgetW-1:0] nodes_rd[PathSlots];
  logic [BudgetW-1:0] cap_rd[PathSlots];
  logic [SlotW-1:0] slot_rd[PathSlots];
  logic [CtxW-1:0] ctx_rd[PathSlots];

  for (genvar p = 0; p < PathSlots; p++) begin : gen_read
    if (p < Paths) begin : gen_path
      assign busy_rd[p] = busy_q[p];
      assign abort_rd[p] = abort_q[p];
      assign nodes_rd[p] = nodes_q[p];
      assign cap_rd[p] = cap_q[p];
      assign slot_rd[p] = slot_q[p];
      assign ctx_rd[p] = ctx_q[p];
      assign path_clip_o[p] = clip_q[p];
      assign path_widen_o[p] = widen_q[p];
    end else begin : gen_unused
      assign busy_rd[p] = 1'b0;
      assign abort_rd[p] = 1'b0;
      assign nodes_rd[p] = '0;
      assign cap_rd[p] = '0;
      assign slot_rd[p] = '0;
      assign ctx_rd[p] = '0;
      assign path_clip_o[p] = '0;
      assign path_widen_o[p] = '0;
    end
  end

  logic s0_busy;
  logic s0_ending;
  logic s0_end;
  logic s0_held;
  logic s0_found;
  logic [LayerW-1:0] s0_level;
  logic [MaxLayers-1:0] s0_inside;
  logic s0_skip;
  logic s0_free;
  logic s0_start;
  logic s0_visit;
  logic [CtxW-1:0] s0_ctx;
  logic [LayerW-1:0] s0_low;
  pair_count_t s0_pairs;

  logic hold_valid_q;
  path_t hold_path_q;
  path_t record_path;

  // Hand-off register and the ready announced a cycle ahead
  logic start_pending_q;
  // verilator lint_off UNUSEDSIGNAL
  // The engine keeps no sequence number
  start_t start_q;
  // verilator lint_on UNUSEDSIGNAL
  logic start_pending_next;
  logic start_ready_q;
  path_t ahead_path;
  logic ahead_idle;
  logic ahead_capped;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_q <= '0;
    end else begin
      turn_q <= (turn_q == LastPath) ? '0 : turn_q + 1'b1;
    end
  end

  // Pick the deepest level whose next child's distance lies inside the
  // radius. Its full metric is compared on every level alongside, so that
  // the skip is only a select behind the level.
  always_comb begin
    s0_found  = 1'b0;
    s0_level  = '0;
    s0_inside = '0;
    for (int l = MaxLayers - 1; l >= 1; l--) begin
      s0_inside[l] = (turn_next_full_i[l] < turn_radius_i);
      if ((l < int'(layers_i)) && turn_level_valid_i[l]
          && (turn_next_dist_i[l] < turn_radius_i)) begin
        s0_found = 1'b1;
        s0_level = LayerW'(l);
      end
    end
  end

  assign s0_skip = !s0_inside[s0_level];

  assign s0_busy = busy_rd[turn_q];
  assign s0_ending = s0_busy && (abort_rd[turn_q] || abort_i || !s0_found
                                 || (nodes_rd[turn_q] == cap_rd[turn_q]));
  assign s0_visit = s0_busy && !s0_ending;

  // An ending path offers its record only while no earlier record is held
  assign s0_end = s0_ending && !hold_valid_q;
  assign s0_held = hold_valid_q && (hold_path_q == turn_q);
  assign s0_free = (!s0_busy && !s0_held) || ((s0_end || s0_held) && record_ready_i);
  assign s0_start = s0_free && start_pending_q;

  // Hold the hand-off until a path is free at its turn. A start normally goes
  // to the path announced by the ready, but one whose record the FIFO refuses
  // is not free, so the start then waits for the next free path.
  assign start_pending_next = start_valid_i || (start_pending_q && !s0_free);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_pending_q <= 1'b0;
    end else begin
      start_pending_q <= start_pending_next;
    end
  end

  // The hand-off register follows the start vector while the engine
  // announces ready, and holds from the cycle after the grant until the
  // path has taken the start: a grant comes only while ready, and ready
  // stays low while the start waits and in the cycle that takes it. Its
  // enable so leaves a register of the engine, and the grant drives only
  // the waiting flag and the ready register.
  always_ff @(posedge clk_i) begin
    if (start_ready_q) begin
      start_q <= start_i;
    end
  end

  // Announce the path whose step begins after the next cycle, when it will be
  // idle or end at its cap, so a start taken now reaches it from the register
  assign ahead_path = (turn_q >= WrapPath) ? turn_q - WrapPath : turn_q + PathIdxW'(2);
  assign ahead_idle = !busy_rd[ahead_path] && !(hold_valid_q && (hold_path_q == ahead_path));
  assign ahead_capped = busy_rd[ahead_path] && (nodes_rd[ahead_path] == cap_rd[ahead_path])
                        && !hold_valid_q && record_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_ready_q <= 1'b0;
    end else begin
      start_ready_q <= !start_pending_next && (ahead_idle || ahead_capped);
    end
  end

  assign start_ready_o = start_ready_q;
  assign start_z_o = start_q.z;
  assign start_la_o = start_q.la;

  // Widen the clip distance of a vector by the penalty of its largest a
  // priori LLR, saturated, when the job returns extrinsic LLRs
  widening_t start_widen;
  logic [DiffW-1:0] start_clip;

  assign start_widen = widen_i ? prior_widening(start_q.a_max, ctx_prior_w_i[start_q.ctx]) : '0;
  assign start_clip  = ctx_clip_i[start_q.ctx] + DiffW'(start_widen);

  // A record the FIFO refused stays offered from the ended path's state until
  // it is taken, because the turn moves on every cycle. The path is not
  // restarted before that, so its state cannot change under the offer.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_valid_q <= 1'b0;
      hold_path_q  <= '0;
    end else if (hold_valid_q) begin
      hold_valid_q <= !record_ready_i;
    end else if (s0_end && !record_ready_i) begin
      hold_valid_q <= 1'b1;
      hold_path_q  <= turn_q;
    end
  end

  assign record_path = hold_valid_q ? hold_path_q : turn_q;
  assign record_valid_o = hold_valid_q || s0_end;
  assign record_path_o = record_path;
  assign record_slot_o = slot_rd[record_path];
  assign record_ctx_o = ctx_rd[record_path];
  assign record_nodes_o = nodes_rd[record_path];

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
        clip_q[p]  <= '0;
        widen_q[p] <= '0;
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
        nodes_q[turn_q] <= nodes_rd[turn_q] + 1'b1;
      end
      if (s0_start) begin
        busy_q[turn_q]  <= 1'b1;
        abort_q[turn_q] <= 1'b0;
        nodes_q[turn_q] <= (layers_i == LayerCountW'(1)) ? BudgetW'(1) : '0;
        cap_q[turn_q]   <= start_q.cap;
        slot_q[turn_q]  <= start_q.slot;
        ctx_q[turn_q]   <= start_q.ctx;
        clip_q[turn_q]  <= start_clip;
        widen_q[turn_q] <= start_widen;
      end
    end
  end

  // Launch the step, and read the context row of the lower level at once
  assign s0_ctx   = s0_start ? start_q.ctx : ctx_rd[turn_q];
  assign s0_pairs = s0_start ? ctx_pairs_i[start_q.ctx] : ctx_pairs_i[ctx_rd[turn_q]];
  assign s0_low   = s0_start ? LayerW'(layers_i - 1'b1) : s0_level - 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_q <= '0;
    end else begin
      s1_q.valid <= s0_visit || s0_start;
      s1_q.start <= s0_start;
      s1_q.skip <= s0_visit && s0_skip;
      s1_q.path <= turn_q;
      s1_q.ctx <= s0_ctx;
      s1_q.level <= s0_level;
      s1_q.low <= s0_low;
      s1_q.leaf <= s0_start ? (layers_i == LayerCountW'(1)) : (s0_level == LayerW'(1));
      s1_q.pairs <= s0_pairs;
      s1_q.metric <= s0_start ? '0 : turn_next_full_i[s0_level];
      s1_q.symbol <= turn_next_symbol_i[s0_level];
      s1_q.row <= turn_next_row_i[s0_level];
    end
  end

  assign turn_o = turn_q;
  assign start_o = s0_start;
  assign visit_o = s0_visit;
  assign level_o = s0_level;
  assign ctx_o = s0_ctx;
  assign low_o = s0_low;
  assign symbol_o = turn_next_symbol_i[s0_level];
  assign step_o = s1_q;
  assign idle_o = !(|busy_q) && !hold_valid_q && !s1_q.valid && !start_pending_q;

`ifndef SYNTHESIS
  // Step count never passes the cap
  for (genvar p = 0; p < Paths; p++) begin : gen_cap
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     busy_q[p] && (nodes_q[p] > BudgetW'(1)) |-> (nodes_q[p] <= cap_q[p]))
    else $error("kur_tse: path %0d passed its cap", p);
  end

  // Path indices stay inside the path state
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (turn_q < PathIdxW'(Paths)) && (hold_path_q < PathIdxW'(Paths)))
  else $error("kur_tse: path index past the last path");

  // Hand-off only to a ready engine, never over a waiting start
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_valid_i |-> start_ready_o)
  else $error("kur_tse: start offered while not ready");

  assert property (@(posedge clk_i) disable iff (!rst_ni) start_ready_o |-> !start_pending_q)
  else $error("kur_tse: ready announced over a waiting start");

  // The path takes the vector of the grant
  start_t granted_q;

  always_ff @(posedge clk_i) begin
    if (start_valid_i) begin
      granted_q <= start_i;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) s0_start |-> (start_q == granted_q))
  else $error("kur_tse: start taken with another vector than the granted one");

  // Every staged start is taken exactly once: never before it is staged,
  // and before the next one is staged
  int unsigned starts_staged;
  int unsigned starts_taken;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      starts_staged <= 0;
      starts_taken  <= 0;
    end else begin
      if (start_valid_i) begin
        starts_staged <= starts_staged + 1;
      end
      if (s0_start) begin
        starts_taken <= starts_taken + 1;
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) s0_start |-> (starts_taken < starts_staged))
  else $error("kur_tse: start taken twice or before it was staged");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   start_valid_i |-> (starts_taken == starts_staged))
  else $error("kur_tse: start staged over one not yet taken");

  assert property (@(posedge clk_i) disable iff (!rst_ni) idle_o |-> (starts_taken == starts_staged))
  else $error("kur_tse: idle with a staged start");

  // The announced path takes the start unless it ends with its record refused
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   start_valid_i |=> s0_start || (s0_ending && (hold_valid_q || !record_ready_i)))
  else $error("kur_tse: announced path not free for its start");
`endif

endmodule

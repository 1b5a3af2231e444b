// Engine step selection and path control

module kur_tse_step
  import kur_pkg::*;
  import kur_tse_pkg::*;
(
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // The reset also disables the assertions, which Verilator counts as a synchronous use
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic [LayerCountW-1:0] layers_i,
    input logic abort_i,
    input mod_e [NumContexts-1:0][MaxLayers-1:0] mods_i,

    input  logic       start_valid_i,
    output logic       start_ready_o,
    // verilator lint_off UNUSEDSIGNAL
    // The sequence number and the received vector are not path control state
    input  tse_start_t start_i,
    // verilator lint_on UNUSEDSIGNAL

    // Level state of the path whose turn it is
    input logic [MaxLayers-1:0] turn_level_valid_i,
    input metric_t [MaxLayers-1:0] turn_next_metric_i,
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

  logic [Paths-1:0] busy_q;
  logic [Paths-1:0] abort_q;
  logic [BudgetW-1:0] nodes_q[Paths];
  logic [BudgetW-1:0] cap_q[Paths];
  logic [SlotW-1:0] slot_q[Paths];
  logic [CtxW-1:0] ctx_q[Paths];

  path_t turn_q;
  step_t s1_q;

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

  logic hold_valid_q;
  path_t hold_path_q;
  path_t record_path;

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
      if ((l < int'(layers_i)) && turn_level_valid_i[l]
          && (turn_next_metric_i[l] < turn_radius_i)) begin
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
  assign s0_free = (!s0_busy && !s0_held) || ((s0_end || s0_held) && record_ready_i);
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
      hold_valid_q <= !record_ready_i;
    end else if (s0_end && !record_ready_i) begin
      hold_valid_q <= 1'b1;
      hold_path_q  <= turn_q;
    end
  end

  assign record_path = hold_valid_q ? hold_path_q : turn_q;
  assign record_valid_o = hold_valid_q || s0_end;
  assign record_path_o = record_path;
  assign record_slot_o = slot_q[record_path];
  assign record_ctx_o = ctx_q[record_path];
  assign record_nodes_o = nodes_q[record_path];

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
        nodes_q[turn_q] <= (layers_i == LayerCountW'(1)) ? BudgetW'(1) : '0;
        cap_q[turn_q]   <= start_i.cap;
        slot_q[turn_q]  <= start_i.slot;
        ctx_q[turn_q]   <= start_i.ctx;
      end
    end
  end

  // Launch the step, and read the context row of the lower level at once
  assign s0_ctx = s0_start ? start_i.ctx : ctx_q[turn_q];
  assign s0_low = s0_start ? LayerW'(layers_i - 1'b1) : s0_level - 1'b1;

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
      s1_q.leaf <= s0_start ? (layers_i == LayerCountW'(1)) : (s0_level == LayerW'(1));
      s1_q.total <= vector_bits(mods_i[s0_ctx], layers_i);
      s1_q.metric <= s0_start ? '0 : turn_next_metric_i[s0_level];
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
  assign idle_o = !(|busy_q) && !hold_valid_q && !s1_q.valid;

`ifndef SYNTHESIS
  // Step count never passes the cap
  for (genvar p = 0; p < Paths; p++) begin : gen_cap
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     busy_q[p] && (nodes_q[p] > BudgetW'(1)) |-> (nodes_q[p] <= cap_q[p]))
    else $error("kur_tse: path %0d passed its cap", p);
  end

  // Hand-off only to a ready engine
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_valid_i |-> start_ready_o)
  else $error("kur_tse: start offered while not ready");
`endif

endmodule

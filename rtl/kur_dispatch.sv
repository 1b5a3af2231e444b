// Vector dispatcher

module kur_dispatch
  import kur_pkg::*;
#(
    parameter cfg_t Cfg = DefaultCfg,
    parameter type vec_t = kur_pkg::zvec_t,
    parameter type start_t = kur_pkg::tse_start_t,
    parameter type res_t = kur_pkg::res_beat_t,
    parameter type wr_t = kur_pkg::rob_wr_t,
    parameter type beat_t = kur_pkg::out_beat_t,
    parameter type head_t = kur_pkg::prior_head_t,
    parameter type prior_wr_t = kur_pkg::prior_wr_t,
    localparam int unsigned Engines = Cfg.num_engines
) (
    input logic clk_i,
    input logic rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    // Only the budget, modulation and a priori fields of the shared job struct are used
    input job_t job_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic job_start_i,

    input  logic zvec_valid_i,
    output logic zvec_ready_o,
    input  vec_t zvec_i,

    output logic [Engines-1:0] start_valid_o,
    input logic [Engines-1:0] start_ready_i,
    output start_t start_o,

    input logic prior_head_valid_i,
    input head_t prior_head_i,
    output logic prior_pop_o,
    output logic prior_wr_valid_o,
    output prior_wr_t prior_wr_o,

    input  logic [Engines-1:0] eng_res_valid_i,
    output logic [Engines-1:0] eng_res_ready_o,
    input  res_t [Engines-1:0] eng_res_i,

    output logic res_valid_o,
    input  logic res_ready_i,
    output res_t res_o,

    input logic rob_wr_valid_i,
    input wr_t  rob_wr_i,

    output logic  out_valid_o,
    input  logic  out_ready_i,
    output beat_t out_o,

    output logic nodes_valid_o,
    output logic [BudgetW-1:0] nodes_used_o,
    output logic idle_o
);

  localparam int unsigned Depth = Cfg.rob_depth;
  localparam int unsigned SlotIdxW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned HeldW = $clog2(Depth + 1);
  localparam int unsigned VecW = $bits(vec_t);
  localparam int unsigned VecLowW = VecW / 2;
  localparam int unsigned VecHighW = VecW - VecLowW;

  logic head_valid;
  vec_t head;
  logic cap_valid;
  logic [BudgetW-1:0] cap;
  logic [SlotIdxW-1:0] slot;

  logic offer;
  logic handoff;
  logic prior_ready;
  logic prior_handoff;
  logic [MaxBits-1:0][LlrW-1:0] prior_la;
  logic [LlrMagW-1:0] prior_a_max;
  logic [Engines-1:0] last_engine_q;
  logic [VecIdxW-1:0] handoff_count_q;
  logic [HeldW-1:0] held_q;

  logic release_slot;
  logic [SlotIdxW-1:0] release_pointer;
  logic [SlotIdxW-1:0] cap_rd_slot;
  logic [BudgetW-1:0] cap_rd;
  logic arb_empty;
  logic rob_empty;

  // Vector queue, holding no slot. The storage is split in two FIFOs that
  // move in lockstep, because one array of the whole queue would exceed the
  // 4,096-bit limit for flop arrays.
  logic [VecLowW-1:0] head_low;
  logic [VecHighW-1:0] head_high;
  logic queue_low_ready;
  logic queue_high_ready;
  logic head_low_valid;
  logic head_high_valid;

  kur_fifo #(
      .type_t(logic [VecLowW-1:0]),
      .Depth (Cfg.queue_depth)
  ) u_queue_low (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(job_start_i),
      .in_valid_i(zvec_valid_i),
      .in_ready_o(queue_low_ready),
      .in_i(zvec_i[VecLowW-1:0]),
      .out_valid_o(head_low_valid),
      .out_ready_i(handoff),
      .out_o(head_low)
  );

  kur_fifo #(
      .type_t(logic [VecHighW-1:0]),
      .Depth (Cfg.queue_depth)
  ) u_queue_high (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(job_start_i),
      .in_valid_i(zvec_valid_i),
      .in_ready_o(queue_high_ready),
      .in_i(zvec_i[VecW-1:VecLowW]),
      .out_valid_o(head_high_valid),
      .out_ready_i(handoff),
      .out_o(head_high)
  );

  assign zvec_ready_o = queue_low_ready;
  assign head_valid = head_low_valid;
  assign head = vec_t'({head_high, head_low});

  kur_ledger #(
      .Cfg(Cfg)
  ) u_ledger (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .job_start_i(job_start_i),
      .base_budget_i(job_i.base_budget),
      .credit_limit_i(job_i.credit_limit),
      .cap_valid_o(cap_valid),
      .cap_o(cap),
      .slot_o(slot),
      .handoff_i(handoff),
      .release_i(release_slot),
      .credit_wr_valid_i(rob_wr_valid_i),
      .credit_wr_slot_i(SlotIdxW'(rob_wr_i.slot)),
      .credit_wr_i(rob_wr_i.credit),
      .cap_rd_slot_i(cap_rd_slot),
      .cap_rd_o(cap_rd)
  );

  // Hand off an a priori vector only together with its FIFO head
  assign prior_ready = !job_i.prior || prior_head_valid_i;

  // Grant the head to one ready engine, round robin
  assign offer = head_valid && cap_valid && prior_ready && !job_start_i;

  // Lowest ready engine after the last one served, else the lowest overall
  function automatic logic [Engines-1:0] round_robin(logic [Engines-1:0] requests,
                                                     logic [Engines-1:0] last);
    logic [Engines-1:0] after = '0;
    logic [Engines-1:0] masked;
    logic [Engines-1:0] candidates;
    for (int engine = 1; engine < Engines; engine++) begin
      after[engine] = after[engine-1] | last[engine-1];
    end
    masked = requests & after;
    candidates = (masked != '0) ? masked : requests;
    return candidates & (~candidates + 1'b1);
  endfunction

  assign start_valid_o = offer ? round_robin(start_ready_i, last_engine_q) : '0;
  assign handoff = |start_valid_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_engine_q <= '0;
      last_engine_q[Engines-1] <= 1'b1;
    end else if (handoff) begin
      last_engine_q <= start_valid_o;
    end
  end

  // Take the a priori from the FIFO head, zero in a plain job
  assign prior_la = job_i.prior ? prior_head_i.la : '0;
  assign prior_a_max = job_i.prior ? prior_head_i.a_max : '0;

  always_comb begin
    start_o = '0;
    start_o.seq = head.seq;
    start_o.slot = SlotW'(slot);
    start_o.ctx = head.ctx;
    start_o.cap = cap;
    start_o.z = head.z;
    start_o.la = prior_la;
    start_o.a_max = prior_a_max;
  end

  // Pop the FIFO head and write the slot store at an a priori hand-off. Take
  // the hand-off from the readies rather than from the grant: the same
  // condition, but clear of the round robin, so that both reach their units
  // early in the cycle.
  assign prior_handoff = offer && job_i.prior && (start_ready_i != '0);
  assign prior_pop_o = prior_handoff;
  assign prior_wr_valid_o = prior_handoff;

  always_comb begin
    prior_wr_o = '0;
    prior_wr_o.slot = SlotW'(slot);
    prior_wr_o.la = prior_la;
  end

  // Count hand-offs and vectors holding a slot
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      handoff_count_q <= '0;
      held_q <= '0;
    end else if (job_start_i) begin
      handoff_count_q <= '0;
      held_q <= '0;
    end else begin
      if (handoff) begin
        handoff_count_q <= handoff_count_q + 1'b1;
      end
      if (handoff && !release_slot) begin
        held_q <= held_q + 1'b1;
      end else if (release_slot && !handoff) begin
        held_q <= held_q - 1'b1;
      end
    end
  end

  kur_result_arb #(
      .Cfg  (Cfg),
      .res_t(res_t)
  ) u_result_arb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .eng_valid_i(eng_res_valid_i),
      .eng_ready_o(eng_res_ready_o),
      .eng_i(eng_res_i),
      .res_valid_o(res_valid_o),
      .res_ready_i(res_ready_i),
      .res_o(res_o),
      .cap_rd_slot_o(cap_rd_slot),
      .cap_rd_i(cap_rd),
      .release_slot_i(release_pointer),
      .nodes_valid_o(nodes_valid_o),
      .nodes_used_o(nodes_used_o),
      .empty_o(arb_empty)
  );

  kur_rob #(
      .Cfg(Cfg),
      .beat_t(beat_t)
  ) u_rob (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .job_start_i(job_start_i),
      .layers_i(job_i.layers),
      .mods_i(job_i.mods),
      .wr_valid_i(rob_wr_valid_i),
      .wr_slot_i(SlotIdxW'(rob_wr_i.slot)),
      .wr_row_i(rob_wr_i.llr),
      .release_o(release_slot),
      .release_slot_o(release_pointer),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_o(out_o),
      .empty_o(rob_empty)
  );

  assign idle_o = !head_valid && (held_q == '0) && arb_empty && rob_empty;

`ifndef SYNTHESIS
  initial
    assert (Engines >= 1 && Depth >= 2 && (Depth & (Depth - 1)) == 0)
    else $fatal(1, "kur_dispatch: bad configuration");

  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(start_valid_o))
  else $error("kur_dispatch: vector handed to more than one engine");

  assert property (@(posedge clk_i) disable iff (!rst_ni) (start_valid_o & ~start_ready_i) == '0)
  else $error("kur_dispatch: hand-off to an engine that is not ready");

  assert property (@(posedge clk_i) disable iff (!rst_ni) handoff |-> head.seq == handoff_count_q)
  else $error("kur_dispatch: vectors out of order at hand-off");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   handoff |-> SlotIdxW'(handoff_count_q) == slot)
  else $error("kur_dispatch: slot is not the vector index modulo the depth");

  assert property (@(posedge clk_i) disable iff (!rst_ni) handoff |-> held_q != HeldW'(Depth))
  else $error("kur_dispatch: hand-off into an occupied slot");

  assert property (@(posedge clk_i) disable iff (!rst_ni) release_slot |-> held_q != '0)
  else $error("kur_dispatch: release with no slot held");

  assert property (@(posedge clk_i) disable iff (!rst_ni) offer && start_ready_i != '0 |-> handoff)
  else $error("kur_dispatch: ready engine left waiting with a vector offered");

  assert property (@(posedge clk_i) disable iff (!rst_ni) job_start_i |-> idle_o)
  else $error("kur_dispatch: job started while busy");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   head_valid && job_i.prior && !job_start_i |-> prior_head_valid_i)
  else $error("kur_dispatch: vector waiting without its a priori at the FIFO head");

  assert property (@(posedge clk_i) disable iff (!rst_ni) prior_pop_o == (handoff && job_i.prior))
  else $error("kur_dispatch: a priori pop apart from an a priori hand-off");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !job_i.prior |-> start_o.la == '0 && start_o.a_max == '0)
  else $error("kur_dispatch: a priori LLRs handed off in a plain job");

  // Pops of the job, one for each a priori hand-off
  logic [VecIdxW-1:0] prior_pops_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prior_pops_q <= '0;
    end else if (job_start_i) begin
      prior_pops_q <= '0;
    end else if (prior_pop_o) begin
      prior_pops_q <= prior_pops_q + 1'b1;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) prior_pop_o |-> prior_head_valid_i)
  else $error("kur_dispatch: a priori FIFO popped with no head");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !job_start_i |-> prior_pops_q == (job_i.prior ? handoff_count_q : '0))
  else $error("kur_dispatch: %0d a priori pops after %0d hand-offs", prior_pops_q, handoff_count_q);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   handoff && job_i.prior |-> start_o.la == prior_head_i.la
                                              && start_o.a_max == prior_head_i.a_max)
  else $error("kur_dispatch: vector %0d handed off without the FIFO head", handoff_count_q);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   prior_wr_valid_o == (handoff && job_i.prior))
  else $error("kur_dispatch: slot store write apart from an a priori hand-off");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   prior_wr_valid_o |-> prior_wr_o.slot == start_o.slot
                                        && prior_wr_o.la == start_o.la)
  else $error("kur_dispatch: slot store write unlike the hand-off of vector %0d", handoff_count_q);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   queue_low_ready == queue_high_ready && head_low_valid == head_high_valid)
  else $error("kur_dispatch: queue halves out of step");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   zvec_valid_i && !zvec_ready_o |=> zvec_valid_i && $stable(
      zvec_i
  ))
  else $error("kur_dispatch: solver changed a waiting vector");
`endif

endmodule

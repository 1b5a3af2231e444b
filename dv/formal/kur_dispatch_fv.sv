// Formal harness of the dispatcher

module kur_dispatch_fv
  import kur_pkg::*;
(
    input logic clk_i,
    input logic source_offer_i,
    input logic [1:0] engine_ready_i,
    input logic [1:0] engine_claim_i,
    input logic [1:0][1:0] engine_pick_i,
    input logic [1:0] engine_two_beats_i,
    input logic [1:0] engine_beat_i,
    input logic [1:0][BudgetW-1:0] engine_nodes_i,
    input logic res_ready_i,
    input logic out_ready_i,
    input logic [BudgetW-1:0] base_budget_i,
    input logic [BudgetW-1:0] credit_limit_i,
    input logic [LayerCountW-1:0] layers_i,
    input mod_e [MaxLayers-1:0] mods_i,
    input logic prior_i,
    input logic prior_arrive_i,
    input logic prior_head_valid_i,
    input prior_head_t prior_head_i
);

  localparam cfg_t FvCfg = '{
      num_engines: 2,
      num_paths: 6,
      max_layers: 8,
      max_antennas: 32,
      max_tuple: 16,
      rob_depth: 4,
      ingress_vectors: 128,
      num_contexts: 4,
      array_macs: 64,
      gram_macs: 16,
      max_reads: 16,
      result_fifo_depth: 4,
      queue_depth: 2
  };
  localparam int unsigned Engines = 2;
  localparam int unsigned Depth = 4;
  localparam int unsigned TagW = 24;
  localparam int unsigned PoolW = VecIdxW + BudgetW;
  localparam int unsigned HandoffBound = 6;
  localparam int unsigned ReleaseBound = 5;
  localparam logic [TagW-1:0] SourceLimit = TagW'(1) << (TagW - 1);

  // ---------------------------------------------------------------------------
  // Reset, job start and job constants
  // ---------------------------------------------------------------------------

  logic [3:0] age_q = '0;
  logic rst_n;
  logic job_start;
  logic running;
  job_t job;

  always_ff @(posedge clk_i) begin
    if (age_q != 4'hF) age_q <= age_q + 1'b1;
  end

  assign rst_n = (age_q != '0);
  assign job_start = (age_q == 4'd1);
  assign running = (age_q >= 4'd2);

  // Hold the job constants for the whole run
  logic [BudgetW-1:0] base_q;
  logic [BudgetW-1:0] limit_q;
  logic [LayerCountW-1:0] layers_q;
  mod_e [MaxLayers-1:0] mods_q;
  logic prior_q;

  always_ff @(posedge clk_i) begin
    base_q   <= base_budget_i;
    limit_q  <= credit_limit_i;
    layers_q <= layers_i;
    mods_q   <= mods_i;
    prior_q  <= prior_i;
  end

  always_comb begin
    if (rst_n) begin
      assume (base_budget_i == base_q && credit_limit_i == limit_q);
      assume (layers_i == layers_q && mods_i == mods_q);
      assume (prior_i == prior_q);
    end
    assume (layers_i >= 1 && layers_i <= MaxLayers);
    // Small budgets keep the proof short; every ledger case still occurs
    assume (base_budget_i < 16 && credit_limit_i < 16);
    assume (engine_nodes_i[0] < 32 && engine_nodes_i[1] < 32);
  end

  always_comb begin
    job = '0;
    job.dir = DirUplink;
    job.layers = layers_i;
    job.mods = mods_i;
    job.base_budget = base_budget_i;
    job.credit_limit = credit_limit_i;
    job.prior = prior_i;
  end

  logic [6:0] vector_bytes;
  logic two_beat_vectors;

  always_comb begin
    vector_bytes = '0;
    for (int layer = 0; layer < MaxLayers; layer++) begin
      if (LayerCountW'(layer) < layers_i) begin
        vector_bytes = vector_bytes + 7'(bits_per_symbol(mods_i[layer]));
      end
    end
  end

  assign two_beat_vectors = vector_bytes > 7'd32;

  // ---------------------------------------------------------------------------
  // Design under proof
  // ---------------------------------------------------------------------------

  logic zvec_valid;
  logic zvec_ready;
  zvec_t zvec;
  logic [Engines-1:0] start_valid;
  tse_start_t start;
  logic prior_pop;
  logic prior_wr_valid;
  prior_wr_t prior_wr;
  logic [Engines-1:0] eng_res_valid;
  logic [Engines-1:0] eng_res_ready;
  res_beat_t [Engines-1:0] eng_res;
  logic res_valid;
  res_beat_t res;
  logic rob_wr_valid_q;
  rob_wr_t rob_wr_q;
  logic out_valid;
  out_beat_t out_beat;
  logic nodes_valid;
  logic [BudgetW-1:0] nodes_used;
  logic idle;

  kur_dispatch #(
      .Cfg(FvCfg)
  ) u_dispatch (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .job_i(job),
      .job_start_i(job_start),
      .zvec_valid_i(zvec_valid),
      .zvec_ready_o(zvec_ready),
      .zvec_i(zvec),
      .start_valid_o(start_valid),
      .start_ready_i(engine_ready_i),
      .start_o(start),
      .prior_head_valid_i(prior_head_valid_i),
      .prior_head_i(prior_head_i),
      .prior_pop_o(prior_pop),
      .prior_wr_valid_o(prior_wr_valid),
      .prior_wr_o(prior_wr),
      .eng_res_valid_i(eng_res_valid),
      .eng_res_ready_o(eng_res_ready),
      .eng_res_i(eng_res),
      .res_valid_o(res_valid),
      .res_ready_i(res_ready_i),
      .res_o(res),
      .rob_wr_valid_i(rob_wr_valid_q),
      .rob_wr_i(rob_wr_q),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready_i),
      .out_o(out_beat),
      .nodes_valid_o(nodes_valid),
      .nodes_used_o(nodes_used),
      .idle_o(idle)
  );

  // ---------------------------------------------------------------------------
  // A priori FIFO stand-in: whole vectors, a show-ahead head held until popped
  // ---------------------------------------------------------------------------

  // The prior unit may still show the last job's head in the cycle of the
  // job start, which the dispatcher ignores. Only the unbounded proofs leave
  // the head free there, because it made the bounded safety task about two
  // thirds slower.
`ifdef LAST_JOB_HEAD
  localparam bit LastJobHead = 1'b1;
`else
  localparam bit LastJobHead = 1'b0;
`endif

  logic [TagW-1:0] whole_q;
  logic [TagW-1:0] pops_q;
  logic head_valid_past_q;
  logic pop_past_q;
  prior_head_t head_past_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      whole_q <= '0;
      pops_q <= '0;
      head_valid_past_q <= 1'b0;
      pop_past_q <= 1'b0;
    end else begin
      if (running && prior_arrive_i && whole_q != SourceLimit) whole_q <= whole_q + 1'b1;
      if (prior_pop) pops_q <= pops_q + 1'b1;
      head_valid_past_q <= prior_head_valid_i && !(LastJobHead && job_start);
      pop_past_q <= prior_pop;
    end
    head_past_q <= prior_head_i;
  end

  // In an a priori job the head is the next vector to pop, and only once it
  // is whole; the vector's index plus one stands in its first LLR bytes. In a
  // plain job the head is left free. Each assumption is an assertion of
  // kur_prior, except that the bounded tasks keep the head invalid in the
  // first cycle of an a priori job.
  always_comb begin
    if (rst_n) begin
      if (head_valid_past_q && !pop_past_q) begin
        assume (prior_head_valid_i && prior_head_i == head_past_q);
      end
      if (prior_i && prior_head_valid_i && !(LastJobHead && job_start)) begin
        assume (running && pops_q < whole_q);
        assume (prior_head_i.la[TagW-1:0] == pops_q + 1'b1);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Vector source: indices in order, valid held until taken
  // ---------------------------------------------------------------------------

  logic source_pending_q;
  logic [TagW-1:0] source_count_q;

  // A job holds at most 2^23 vectors, so no tag wraps. An a priori vector is
  // admitted only once its a priori is whole.
  assign zvec_valid = running
                    && (source_pending_q || (source_offer_i && source_count_q != SourceLimit
                                             && (!prior_i || source_count_q < whole_q)));

  always_comb begin
    zvec = '0;
    zvec.seq = VecIdxW'(source_count_q);
  end

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      source_pending_q <= 1'b0;
      source_count_q   <= '0;
    end else begin
      source_pending_q <= zvec_valid && !zvec_ready;
      if (zvec_valid && zvec_ready) source_count_q <= source_count_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Hand-off checks and the reference ledger
  // ---------------------------------------------------------------------------

  logic handoff;
  logic [TagW-1:0] handoff_count_q;
  logic [1:0] handoff_slot;
  logic [Depth-1:0] awaiting_q;
  logic [Depth-1:0][TagW-1:0] slot_seq_q;
  logic [Depth-1:0][BudgetW-1:0] slot_cap_q;
  logic [Depth-1:0][BudgetW-1:0] slot_credit_q;
  logic [Depth-1:0][BudgetW-1:0] slot_nodes_q;
  logic [PoolW-1:0] pool_q;
  logic [PoolW-1:0] available;
  logic [PoolW-1:0] grant;
  logic [BudgetW:0] cap_sum;
  logic [BudgetW-1:0] expected_cap;

  assign handoff = |start_valid;
  assign handoff_slot = handoff_count_q[1:0];

  assign available = pool_q + ((handoff_count_q >= TagW'(Depth))
                                 ? PoolW'(slot_credit_q[handoff_slot]) : '0);
  assign grant = (available < PoolW'(credit_limit_i)) ? available : PoolW'(credit_limit_i);
  assign cap_sum = {1'b0, base_budget_i} + (BudgetW + 1)'(grant);
  assign expected_cap = cap_sum[BudgetW] ? '1 : cap_sum[BudgetW-1:0];

  always_comb begin
    if (rst_n) begin
      assert ((start_valid & (start_valid - 1'b1)) == '0);
      assert ((start_valid & ~engine_ready_i) == '0);
      if (handoff) begin
        assert (start.seq == VecIdxW'(handoff_count_q));
        assert (start.slot == SlotW'(handoff_slot));
        assert (start.cap == expected_cap);
        assert (!awaiting_q[handoff_slot]);
      end
    end
  end

  // A priori hand-off: one pop per vector with the head's LLRs, which also go
  // to the slot store at the vector's slot; zeros and no pop in a plain job
  always_comb begin
    if (rst_n) begin
      assert (prior_pop == (handoff && prior_i));
      assert (prior_wr_valid == (handoff && prior_i));
      assert (pops_q == (prior_i ? handoff_count_q : '0));
      if (prior_pop) assert (prior_head_valid_i);
      if (handoff && prior_i) begin
        assert (start.la == prior_head_i.la && start.a_max == prior_head_i.a_max);
        assert (start.la[TagW-1:0] == handoff_count_q + 1'b1);
      end
      if (!prior_i) assert (start.la == '0 && start.a_max == '0);
      if (prior_wr_valid) begin
        assert (prior_wr.slot == SlotW'(handoff_slot) && prior_wr.la == prior_head_i.la);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      handoff_count_q <= '0;
      pool_q <= '0;
    end else if (handoff) begin
      handoff_count_q <= handoff_count_q + 1'b1;
      pool_q <= available - grant;
      slot_seq_q[handoff_slot] <= handoff_count_q;
      slot_cap_q[handoff_slot] <= start.cap;
    end
  end

  // ---------------------------------------------------------------------------
  // Engines: claim a waiting vector, return its record in one or two beats
  // ---------------------------------------------------------------------------

  logic [Engines-1:0] busy_q;
  logic [Engines-1:0] present_q;
  logic [Engines-1:0] second_q;
  logic [Engines-1:0] two_beats_q;
  logic [Engines-1:0][1:0] engine_slot_q;
  logic [Engines-1:0][BudgetW-1:0] engine_nodes_q;
  logic [Engines-1:0] claim;

  always_comb begin
    for (int engine = 0; engine < Engines; engine++) begin
      claim[engine] = running && !busy_q[engine] && engine_claim_i[engine];
      if (claim[engine]) assume (awaiting_q[engine_pick_i[engine]]);
    end
    if (claim[0] && claim[1]) assume (engine_pick_i[0] != engine_pick_i[1]);
  end

  always_comb begin
    for (int engine = 0; engine < Engines; engine++) begin
      eng_res_valid[engine] = present_q[engine];
      eng_res[engine] = '0;
      eng_res[engine].slot = SlotW'(engine_slot_q[engine]);
      eng_res[engine].nodes = engine_nodes_q[engine];
      eng_res[engine].first = !second_q[engine];
      eng_res[engine].last = !two_beats_q[engine] || second_q[engine];
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      busy_q <= '0;
      present_q <= '0;
      second_q <= '0;
      awaiting_q <= '0;
    end else begin
      for (int engine = 0; engine < Engines; engine++) begin
        if (claim[engine]) begin
          busy_q[engine] <= 1'b1;
          present_q[engine] <= engine_beat_i[engine];
          second_q[engine] <= 1'b0;
          two_beats_q[engine] <= engine_two_beats_i[engine];
          engine_slot_q[engine] <= engine_pick_i[engine];
          engine_nodes_q[engine] <= engine_nodes_i[engine];
          awaiting_q[engine_pick_i[engine]] <= 1'b0;
          slot_nodes_q[engine_pick_i[engine]] <= engine_nodes_i[engine];
        end else if (present_q[engine] && eng_res_ready[engine]) begin
          if (eng_res[engine].last) begin
            busy_q[engine] <= 1'b0;
            present_q[engine] <= 1'b0;
          end else begin
            second_q[engine]  <= 1'b1;
            present_q[engine] <= engine_beat_i[engine];
          end
        end else if (busy_q[engine] && !present_q[engine]) begin
          present_q[engine] <= engine_beat_i[engine];
        end
      end
      if (handoff) awaiting_q[handoff_slot] <= 1'b1;
    end
  end

  // Serve the oldest waiting record first
  logic [Engines-1:0][TagW-1:0] engine_seq;

  always_comb begin
    for (int engine = 0; engine < Engines; engine++) begin
      engine_seq[engine] = slot_seq_q[engine_slot_q[engine]];
    end
    if (rst_n) begin
      for (int engine = 0; engine < Engines; engine++) begin
        if (eng_res_valid[engine] && eng_res_ready[engine] && eng_res[engine].first
            && eng_res_valid[1-engine]) begin
          assert (engine_seq[engine] < engine_seq[1-engine]);
        end
      end
      cover (eng_res_valid == '1 && eng_res[0].first && eng_res[1].first
             && engine_seq[1] < engine_seq[0]);
    end
  end

  // ---------------------------------------------------------------------------
  // Soft-output stand-in: check the credit, write the slot with its index
  // ---------------------------------------------------------------------------

  logic [TagW-1:0] out_count_q;
  logic out_second_q;
  logic [1:0] out_slot;
  logic [BudgetW-1:0] credit_hold_q;
  logic [1:0] result_slot;
  logic [BudgetW-1:0] expected_credit;

  assign result_slot = res.slot[1:0];
  assign out_slot = out_count_q[1:0];

  assign expected_credit = (slot_nodes_q[result_slot] > slot_cap_q[result_slot])
      ? '0 : slot_cap_q[result_slot] - slot_nodes_q[result_slot];

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      rob_wr_valid_q <= 1'b0;
    end else begin
      rob_wr_valid_q <= res_valid && res_ready_i && res.last;
      if (res_valid && res_ready_i && res.first) credit_hold_q <= res.nodes;
      if (res_valid && res_ready_i && res.last) begin
        rob_wr_q <= '0;
        rob_wr_q.slot <= res.slot;
        rob_wr_q.credit <= res.first ? res.nodes : credit_hold_q;
        rob_wr_q.llr[TagW-1:0] <= slot_seq_q[result_slot] + 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n && res_valid && res.first) assert (res.nodes == expected_credit);
  end

  // Every beat of an a priori record finds its own vector's row in the store
  logic [Depth-1:0][TagW-1:0] store_tag_q;

  always_ff @(posedge clk_i) begin
    if (rst_n && prior_wr_valid) store_tag_q[prior_wr.slot[1:0]] <= prior_wr.la[TagW-1:0];
  end

  always_comb begin
    if (rst_n && prior_i && res_valid) begin
      assert (store_tag_q[result_slot] == slot_seq_q[result_slot] + 1'b1);
    end
  end

  // No slot written again before its release, no grant above the limit
  always_comb begin
    if (rst_n) begin
      if (rob_wr_valid_q) assert (!u_dispatch.u_rob.done_q[rob_wr_q.slot[1:0]]);
      assert (u_dispatch.u_ledger.grant <= credit_limit_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      slot_credit_q <= '0;
    end else if (rob_wr_valid_q) begin
      slot_credit_q[rob_wr_q.slot[1:0]] <= rob_wr_q.credit;
    end
  end

  // ---------------------------------------------------------------------------
  // Egress: every vector once, in order, with the right beats
  // ---------------------------------------------------------------------------


  always_comb begin
    if (rst_n && out_valid) begin
      assert (out_count_q < handoff_count_q);
      assert (out_beat.last == (!two_beat_vectors || out_second_q));
      if (!out_second_q) assert (out_beat.data[TagW-1:0] == out_count_q + 1'b1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      out_count_q  <= '0;
      out_second_q <= 1'b0;
    end else if (out_valid && out_ready_i) begin
      out_second_q <= !out_beat.last;
      if (out_beat.last) out_count_q <= out_count_q + 1'b1;
    end
  end

  // Track whether every record so far took two beats and every vector two egress beats
  logic slow_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      slow_q <= 1'b1;
    end else begin
      if (!two_beat_vectors || (claim & ~engine_two_beats_i) != '0) slow_q <= 1'b0;
    end
  end

  // Show how far the proof depth reaches: vectors out, a hand-off into a
  // reused slot with the credit of its earlier vector, and the same reuse
  // with two-beat records and vectors
  always_comb begin
    if (rst_n) begin
      cover (slow_q && handoff && handoff_count_q == TagW'(Depth));
      cover (out_count_q == 1);
      cover (out_count_q == 2);
      cover (out_count_q == 3);
      cover (handoff && handoff_count_q == TagW'(Depth));
      cover (handoff && handoff_count_q == TagW'(Depth) && slot_credit_q[0] != '0);
      cover (handoff && handoff_count_q == TagW'(Depth + 1));
      cover (prior_i && prior_pop && handoff_count_q == TagW'(Depth));
    end
  end

  // ---------------------------------------------------------------------------
  // Invariants that make the safety checks inductive
  // ---------------------------------------------------------------------------

`ifdef INVARIANTS
  localparam logic [TagW-1:0] TagDepth = TagW'(Depth);

  logic [TagW-1:0] released;
  logic [TagW-1:0] queued;
  logic [TagW-1:0] stepped;
  logic [Depth-1:0] used;
  logic [Depth-1:0] held;
  logic [Depth:0][PoolW-1:0] chain_pool;
  logic [Depth-1:0][BudgetW-1:0] chain_grant;
  logic [Depth-1:0][BudgetW-1:0] slot_credit_expected;
  logic [1:0] lock_slot;

  // Vectors read out of the reorder buffer, and vectors given a grant
  assign released = out_count_q + TagW'(u_dispatch.u_rob.buffer_count_q);
  assign queued = TagW'(u_dispatch.u_queue_low.count_q);
  assign stepped = handoff_count_q + TagW'(u_dispatch.u_ledger.u_grant_fifo.count_q);

  always_comb begin
    for (int slot = 0; slot < Depth; slot++) begin
      used[slot] = handoff_count_q > TagW'(slot);
      held[slot] = used[slot] && slot_seq_q[slot] >= released;
      slot_credit_expected[slot] = (slot_nodes_q[slot] > slot_cap_q[slot])
          ? '0 : slot_cap_q[slot] - slot_nodes_q[slot];
    end
  end

  // Slot of the engine the result arbiter is locked to
  always_comb begin
    lock_slot = '0;
    for (int engine = 0; engine < Engines; engine++) begin
      if (u_dispatch.u_result_arb.lock_engine_q[engine]) lock_slot = engine_slot_q[engine];
    end
  end

  // Grants the reference ledger gives the vectors already stepped
  always_comb begin
    chain_pool[0] = pool_q;
    for (int index = 0; index < Depth; index++) begin
      automatic logic [TagW-1:0] vector = handoff_count_q + TagW'(index);
      automatic logic [PoolW-1:0] total = chain_pool[index]
          + ((vector >= TagDepth) ? PoolW'(slot_credit_q[vector[1:0]]) : '0);
      automatic logic [PoolW-1:0] given = (total < PoolW'(credit_limit_i))
          ? total : PoolW'(credit_limit_i);
      chain_grant[index] = BudgetW'(given);
      chain_pool[index+1] = total - given;
    end
  end

  always_comb begin
    if (age_q == 4'd1) begin
      assert (source_count_q == '0 && handoff_count_q == '0 && out_count_q == '0);
      assert (whole_q == '0 && pops_q == '0);
      assert (pool_q == '0 && awaiting_q == '0 && busy_q == '0 && present_q == '0);
      assert (!rob_wr_valid_q && !out_second_q);
      assert (!u_dispatch.u_result_arb.pipe_valid_q);
      assert (!u_dispatch.u_result_arb.locked_q);
    end
    if (running) begin
      // Vector queue
      assert (u_dispatch.u_queue_low.count_q == u_dispatch.u_queue_high.count_q);
      assert (u_dispatch.u_queue_low.rd_ptr_q == u_dispatch.u_queue_high.rd_ptr_q);
      assert (u_dispatch.u_queue_low.wr_ptr_q == u_dispatch.u_queue_high.wr_ptr_q);
      assert (u_dispatch.u_queue_low.count_q <= 2);
      assert (u_dispatch.u_queue_low.wr_ptr_q
              == u_dispatch.u_queue_low.rd_ptr_q + u_dispatch.u_queue_low.count_q[0]);
      assert (source_count_q <= SourceLimit);
      if (source_pending_q) assert (source_count_q != SourceLimit);
      assert (whole_q <= SourceLimit);
      if (prior_i) assert (source_count_q <= whole_q);
      if (prior_i && source_pending_q) assert (source_count_q < whole_q);
      assert (source_count_q == handoff_count_q + queued);
      for (int index = 0; index < 2; index++) begin
        automatic logic pointer = u_dispatch.u_queue_low.rd_ptr_q + 1'(index);
        automatic zvec_t entry = zvec_t'({u_dispatch.u_queue_high.entries_q[pointer],
                                          u_dispatch.u_queue_low.entries_q[pointer]});
        if (TagW'(index) < queued) assert (entry.seq == handoff_count_q + TagW'(index));
      end

      // Counters and pointers of the ledger
      assert (u_dispatch.handoff_count_q == handoff_count_q);
      assert (u_dispatch.u_ledger.handoff_slot_q == handoff_count_q[1:0]);
      assert (u_dispatch.u_ledger.u_grant_fifo.count_q <= 4);
      assert (u_dispatch.u_ledger.u_grant_fifo.wr_ptr_q
              == u_dispatch.u_ledger.u_grant_fifo.rd_ptr_q
                 + 2'(u_dispatch.u_ledger.u_grant_fifo.count_q));
      assert (u_dispatch.u_ledger.step_slot_q == stepped[1:0]);
      assert (u_dispatch.u_ledger.wrapped_q == (stepped >= TagDepth));
      assert (released <= handoff_count_q && stepped - released <= TagDepth);
      assert (TagW'(u_dispatch.u_ledger.ahead_q) == stepped - released);
      for (int index = 0; index < Depth; index++) begin
        automatic logic [1:0] pointer = u_dispatch.u_ledger.u_grant_fifo.rd_ptr_q + 2'(index);
        if (TagW'(index) < stepped - handoff_count_q) begin
          assert (u_dispatch.u_ledger.u_grant_fifo.entries_q[pointer] == chain_grant[index]);
        end
      end
      assert (u_dispatch.u_ledger.pool_q
              == chain_pool[u_dispatch.u_ledger.u_grant_fifo.count_q]);
      // Each step adds less than 2^16 of credit, so the pool never wraps
      assert (pool_q <= {handoff_count_q, BudgetW'(0)});
      assert (u_dispatch.u_ledger.pool_q <= {stepped, BudgetW'(0)});

      // Each slot holds its latest vector; caps until the write, then credits
      for (int slot = 0; slot < Depth; slot++) begin
        if (used[slot]) begin
          if (prior_i) assert (store_tag_q[slot] == slot_seq_q[slot] + 1'b1);
          assert (slot_seq_q[slot][1:0] == 2'(slot));
          assert (slot_seq_q[slot] < handoff_count_q);
          assert (slot_seq_q[slot] + TagDepth >= handoff_count_q);
        end
        if (u_dispatch.u_rob.done_q[slot]) begin
          assert (held[slot]);
          assert (u_dispatch.u_rob.u_ram.gen_flops.mem_q[slot][TagW-1:0]
                  == slot_seq_q[slot] + 1'b1);
        end
        if (held[slot] && !u_dispatch.u_rob.done_q[slot]) begin
          assert (u_dispatch.u_ledger.slot_value_q[slot] == slot_cap_q[slot]);
        end
        if (used[slot] && (!held[slot] || u_dispatch.u_rob.done_q[slot])) begin
          assert (u_dispatch.u_ledger.slot_value_q[slot] == slot_credit_q[slot]);
        end
        if (awaiting_q[slot]) begin
          assert (held[slot] && !u_dispatch.u_rob.done_q[slot]);
          for (int engine = 0; engine < Engines; engine++) begin
            assert (!busy_q[engine] || engine_slot_q[engine] != 2'(slot));
          end
        end
      end

      // Engines
      for (int engine = 0; engine < Engines; engine++) begin
        if (present_q[engine]) assert (busy_q[engine]);
        if (busy_q[engine] && second_q[engine]) assert (two_beats_q[engine]);
        if (busy_q[engine]) begin
          assert (held[engine_slot_q[engine]]);
          assert (!u_dispatch.u_rob.done_q[engine_slot_q[engine]]);
          assert (slot_nodes_q[engine_slot_q[engine]] == engine_nodes_q[engine]);
        end
      end
      if (busy_q == '1) assert (engine_slot_q[0] != engine_slot_q[1]);

      // Result arbiter: a record stays locked to its engine until its last beat
      if (u_dispatch.u_result_arb.locked_q) begin
        assert (u_dispatch.u_result_arb.lock_engine_q == 2'b01
                || u_dispatch.u_result_arb.lock_engine_q == 2'b10);
        for (int engine = 0; engine < Engines; engine++) begin
          if (u_dispatch.u_result_arb.lock_engine_q[engine]) begin
            assert (busy_q[engine] && second_q[engine]);
          end
        end
      end
      for (int engine = 0; engine < Engines; engine++) begin
        if (busy_q[engine] && second_q[engine]) begin
          assert (u_dispatch.u_result_arb.locked_q
                  && u_dispatch.u_result_arb.lock_engine_q[engine]);
        end
      end
      if (u_dispatch.u_result_arb.pipe_valid_q) begin
        automatic res_beat_t beat = u_dispatch.u_result_arb.pipe_q;
        assert (held[beat.slot[1:0]] && !u_dispatch.u_rob.done_q[beat.slot[1:0]]);
        assert (!awaiting_q[beat.slot[1:0]]);
        if (beat.first) assert (beat.nodes == slot_nodes_q[beat.slot[1:0]]);
        if (!beat.first) assert (credit_hold_q == slot_credit_expected[beat.slot[1:0]]);
        for (int engine = 0; engine < Engines; engine++) begin
          if (busy_q[engine]) assert (engine_slot_q[engine] != beat.slot[1:0] || !beat.last);
        end
        if (!beat.last) assert (u_dispatch.u_result_arb.locked_q && lock_slot == beat.slot[1:0]);
      end
      for (int engine = 0; engine < Engines; engine++) begin
        if (busy_q[engine] && second_q[engine] && !u_dispatch.u_result_arb.pipe_valid_q) begin
          assert (credit_hold_q == slot_credit_expected[engine_slot_q[engine]]);
        end
        // The first beat of a record whose second beat waits is the latest beat taken
        if (busy_q[engine] && second_q[engine] && u_dispatch.u_result_arb.pipe_valid_q) begin
          assert (u_dispatch.u_result_arb.pipe_q.first && !u_dispatch.u_result_arb.pipe_q.last);
          assert (u_dispatch.u_result_arb.pipe_q.slot[1:0] == engine_slot_q[engine]);
        end
      end

      // Reorder write in flight
      if (rob_wr_valid_q) begin
        assert (held[rob_wr_q.slot[1:0]] && !u_dispatch.u_rob.done_q[rob_wr_q.slot[1:0]]);
        assert (!awaiting_q[rob_wr_q.slot[1:0]]);
        assert (rob_wr_q.llr[TagW-1:0] == slot_seq_q[rob_wr_q.slot[1:0]] + 1'b1);
        assert (rob_wr_q.credit == slot_credit_expected[rob_wr_q.slot[1:0]]);
        for (int engine = 0; engine < Engines; engine++) begin
          assert (!busy_q[engine] || engine_slot_q[engine] != rob_wr_q.slot[1:0]);
        end
        if (u_dispatch.u_result_arb.pipe_valid_q) begin
          assert (u_dispatch.u_result_arb.pipe_q.slot[1:0] != rob_wr_q.slot[1:0]);
        end
      end

      // Reorder buffer: release pointer, rows read, egress buffer
      assert (u_dispatch.u_rob.release_slot_q == released[1:0]);
      assert (u_dispatch.u_rob.two_beats_q == two_beat_vectors);
      assert (u_dispatch.u_rob.buffer_count_q <= 2);
      assert (u_dispatch.u_rob.buffer_count_q
              == u_dispatch.u_rob.u_buffer.count_q + 2'(u_dispatch.u_rob.read_pending_q));
      assert (u_dispatch.u_rob.u_buffer.wr_ptr_q
              == u_dispatch.u_rob.u_buffer.rd_ptr_q + u_dispatch.u_rob.u_buffer.count_q[0]);
      assert (u_dispatch.u_rob.second_beat_q == out_second_q);
      if (out_second_q) assert (two_beat_vectors && u_dispatch.u_rob.u_buffer.count_q != '0);
      for (int index = 0; index < 2; index++) begin
        automatic logic pointer = u_dispatch.u_rob.u_buffer.rd_ptr_q + 1'(index);
        if (2'(index) < u_dispatch.u_rob.u_buffer.count_q) begin
          assert (u_dispatch.u_rob.u_buffer.entries_q[pointer][TagW-1:0]
                  == out_count_q + TagW'(index) + 1'b1);
        end
      end
      if (u_dispatch.u_rob.read_pending_q) begin
        assert (u_dispatch.u_rob.buffer_in[TagW-1:0]
                == out_count_q + TagW'(u_dispatch.u_rob.u_buffer.count_q) + 1'b1);
      end
    end
  end
`endif

  // ---------------------------------------------------------------------------
  // Progress within a bound, with a prompt environment
  // ---------------------------------------------------------------------------

`ifdef PROGRESS
  logic [3:0] handoff_wait_q;
  logic [3:0] release_wait_q;
  logic [Depth-1:0][TagW-1:0] written_tag_q;
  logic [TagW-1:0] whole_past_q;
  logic [TagW-1:0] whole_settled_q;
  logic oldest_written;

  // Note the latest row written into each slot by its vector index plus
  // one. A plain flag per slot, cleared as the older vector of the slot
  // leaves, would drop the write of a newer vector that came first.
  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      written_tag_q <= '0;
    end else if (rob_wr_valid_q) begin
      written_tag_q[rob_wr_q.slot[1:0]] <= rob_wr_q.llr[TagW-1:0];
    end
  end

  assign oldest_written = written_tag_q[out_slot] == out_count_q + 1'b1;

  // Delay the whole count by the prior unit's two cycles to its head
  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      whole_past_q <= '0;
      whole_settled_q <= '0;
    end else begin
      whole_past_q <= whole_q;
      whole_settled_q <= whole_past_q;
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (engine_ready_i == '1 && engine_beat_i == '1);
      // An idle engine takes a waiting vector at once
      if (!busy_q[0] && awaiting_q != '0) assume (engine_claim_i[0]);
      if (!busy_q[1] && (awaiting_q & (awaiting_q - 1'b1)) != '0) assume (engine_claim_i[1]);
      if (!busy_q[1] && awaiting_q != '0 && !claim[0]) assume (engine_claim_i[1]);
      assume (res_ready_i && out_ready_i);
      // A priori vectors arrive every cycle, and the head shows two cycles
      // after its vector is whole, as kur_prior asserts
      if (running) assume (prior_arrive_i);
      if (prior_i && pops_q < whole_settled_q) assume (prior_head_valid_i);
      handoff_bound: assert (handoff_wait_q < 4'(HandoffBound));
      release_bound: assert (release_wait_q < 4'(ReleaseBound));
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      handoff_wait_q <= '0;
      release_wait_q <= '0;
    end else begin
      if (running && source_count_q != handoff_count_q && !handoff
          && (handoff_count_q - out_count_q) < TagW'(Depth)) begin
        handoff_wait_q <= handoff_wait_q + 1'b1;
      end else begin
        handoff_wait_q <= '0;
      end
      if (oldest_written && !(out_valid && out_ready_i)) begin
        release_wait_q <= release_wait_q + 1'b1;
      end else begin
        release_wait_q <= '0;
      end
    end
  end

`ifdef INVARIANTS
  logic [Depth-1:0] tag_in_range;
  logic [Depth-1:0] tag_matches_done;

  // Each slot's tag is of a vector handed off into it, and a held slot's
  // tag is its own vector's exactly while the reorder buffer marks it done
  always_comb begin
    for (int slot = 0; slot < Depth; slot++) begin
      tag_in_range[slot] = used[slot] ? written_tag_q[slot] <= slot_seq_q[slot] + 1'b1
                                      : written_tag_q[slot] == '0;
      tag_matches_done[slot] = !held[slot]
          || ((written_tag_q[slot] == slot_seq_q[slot] + 1'b1) == u_dispatch.u_rob.done_q[slot]);
    end
    if (running) begin
      written_tags: assert (tag_in_range == '1 && tag_matches_done == '1);
    end
  end
`endif
`endif

endmodule

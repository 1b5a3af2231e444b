// Node-budget ledger

module kur_ledger
  import kur_pkg::*;
#(
    parameter cfg_t Cfg = DefaultCfg,
    localparam int unsigned Depth = Cfg.rob_depth,
    localparam int unsigned SlotIdxW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic job_start_i,
    input logic [BudgetW-1:0] base_budget_i,
    input logic [BudgetW-1:0] credit_limit_i,

    // Cap of the next vector to hand off
    output logic cap_valid_o,
    output logic [BudgetW-1:0] cap_o,
    output logic [SlotIdxW-1:0] slot_o,
    input logic handoff_i,

    // Oldest slot read out of the reorder buffer
    input logic release_i,

    // Unused credit stored with the reorder write
    input logic credit_wr_valid_i,
    input logic [SlotIdxW-1:0] credit_wr_slot_i,
    input logic [BudgetW-1:0] credit_wr_i,

    // Cap lookup for the result path
    input  logic [SlotIdxW-1:0] cap_rd_slot_i,
    output logic [ BudgetW-1:0] cap_rd_o
);

  localparam int unsigned PoolW = VecIdxW + BudgetW;
  localparam int unsigned AheadW = $clog2(Depth + 1);
  localparam int unsigned GrantDepth = 4;
  localparam logic [SlotIdxW-1:0] LastSlot = SlotIdxW'(Depth - 1);
  localparam logic [AheadW-1:0] AheadLimit = AheadW'(Depth);
  localparam logic [BudgetW:0] MaxCap = {1'b0, {BudgetW{1'b1}}};

  // Each entry holds the cap from hand-off until the reorder write, and the
  // unused credit from then until the next hand-off into the same slot.
  logic [BudgetW-1:0] slot_value_q[Depth];

  logic [PoolW-1:0] pool_q;
  logic [SlotIdxW-1:0] step_slot_q;
  logic [SlotIdxW-1:0] handoff_slot_q;
  logic wrapped_q;
  logic [AheadW-1:0] ahead_q;

  logic step;
  logic [BudgetW-1:0] added_credit;
  logic [BudgetW-1:0] available;
  logic signed [PoolW+1:0] excess;
  logic [BudgetW-1:0] grant;
  logic [PoolW-1:0] pool_next;

  logic grant_in_ready;
  logic grant_valid;
  logic [BudgetW-1:0] grant_head;
  logic [BudgetW:0] cap_sum;

  // Step one vector once the slot it will take has been released
  assign step = (ahead_q != AheadLimit) && grant_in_ready && !job_start_i;

  assign added_credit = wrapped_q ? slot_value_q[step_slot_q] : '0;
  // Below the limit the available credit fits the budget width
  assign available = pool_q[BudgetW-1:0] + added_credit;
  assign excess = $signed(
      {2'b00, pool_q}
  ) + $signed(
      (PoolW + 2)'(added_credit)
  ) - $signed(
      (PoolW + 2)'(credit_limit_i)
  );
  assign grant = excess[PoolW+1] ? available : credit_limit_i;
  assign pool_next = excess[PoolW+1] ? '0 : excess[PoolW-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pool_q <= '0;
      step_slot_q <= '0;
      wrapped_q <= 1'b0;
    end else if (job_start_i) begin
      pool_q <= '0;
      step_slot_q <= '0;
      wrapped_q <= 1'b0;
    end else if (step) begin
      pool_q <= pool_next;
      step_slot_q <= (step_slot_q == LastSlot) ? '0 : step_slot_q + 1'b1;
      if (step_slot_q == LastSlot) begin
        wrapped_q <= 1'b1;
      end
    end
  end

  // Count slots stepped but not yet released
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ahead_q <= '0;
    end else if (job_start_i) begin
      ahead_q <= '0;
    end else if (step && !release_i) begin
      ahead_q <= ahead_q + 1'b1;
    end else if (release_i && !step) begin
      ahead_q <= ahead_q - 1'b1;
    end
  end

  // Queue grants ahead of the hand-off
  kur_fifo #(
      .type_t(logic [BudgetW-1:0]),
      .Depth (GrantDepth)
  ) u_grant_fifo (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(job_start_i),
      .in_valid_i(step),
      .in_ready_o(grant_in_ready),
      .in_i(grant),
      .out_valid_o(grant_valid),
      .out_ready_i(handoff_i),
      .out_o(grant_head)
  );

  // Add the base budget at the head, saturating
  assign cap_sum = {1'b0, base_budget_i} + {1'b0, grant_head};
  assign cap_o = (cap_sum > MaxCap) ? MaxCap[BudgetW-1:0] : cap_sum[BudgetW-1:0];
  assign cap_valid_o = grant_valid;
  assign slot_o = handoff_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      handoff_slot_q <= '0;
    end else if (job_start_i) begin
      handoff_slot_q <= '0;
    end else if (handoff_i) begin
      handoff_slot_q <= (handoff_slot_q == LastSlot) ? '0 : handoff_slot_q + 1'b1;
    end
  end

  // Write caps at hand-off and credits at the reorder write; the two never
  // address the same slot in one cycle
  always_ff @(posedge clk_i) begin
    for (int slot = 0; slot < Depth; slot++) begin
      if (handoff_i && (handoff_slot_q == SlotIdxW'(slot))) begin
        slot_value_q[slot] <= cap_o;
      end else if (credit_wr_valid_i && (credit_wr_slot_i == SlotIdxW'(slot))) begin
        slot_value_q[slot] <= credit_wr_i;
      end
    end
  end

  assign cap_rd_o = slot_value_q[cap_rd_slot_i];

`ifndef SYNTHESIS
  initial
    assert (Depth >= 2 && (Depth & (Depth - 1)) == 0)
    else $fatal(1, "kur_ledger: reorder depth must be a power of two");

  assert property (@(posedge clk_i) disable iff (!rst_ni) handoff_i |-> cap_valid_o)
  else $error("kur_ledger: hand-off without a cap");

  assert property (@(posedge clk_i) disable iff (!rst_ni) release_i |-> ahead_q != '0 || step)
  else $error("kur_ledger: release of a slot that was never stepped");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   handoff_i && credit_wr_valid_i |-> handoff_slot_q != credit_wr_slot_i)
  else $error("kur_ledger: cap and credit written to one slot");

  // The sampled reset in the antecedent keeps an attempt that starts in the
  // last reset cycle from being checked by simulators that do not abort it
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rst_ni && !cap_valid_o && ahead_q != AheadLimit && !job_start_i |=> cap_valid_o)
  else $error("kur_ledger: no cap one cycle after a slot became available");

  assert property (@(posedge clk_i) disable iff (!rst_ni) grant <= credit_limit_i)
  else $error("kur_ledger: grant above the credit limit");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !wrapped_q |-> pool_q == '0)
  else $error("kur_ledger: credit in the pool before the first wrap");
`endif

endmodule

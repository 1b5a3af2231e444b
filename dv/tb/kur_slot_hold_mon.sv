// Reorder slot hold monitor

module kur_slot_hold_mon
  import kur_pkg::*;
  import kur_tb_pkg::*;
#(
    parameter cfg_t Cfg = DefaultCfg,
    parameter type start_t = kur_pkg::tse_start_t,
    localparam int unsigned Engines = Cfg.num_engines,
    localparam int unsigned Slots = Cfg.rob_depth,
    localparam int unsigned SlotIdxW = (Slots > 1) ? $clog2(Slots) : 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic job_start_i,
    input logic [Engines-1:0] start_valid_i,
    input logic [Engines-1:0] start_ready_i,
    input start_t start_i,
    input logic release_i,
    input logic [SlotIdxW-1:0] release_slot_i
);

  // Per-slot owner and hand-off cycle
  bit held[Slots];
  longint unsigned handoff_cycle[Slots];
  longint unsigned owner[Slots];

  // Results over the run
  longint unsigned handoffs = 0;
  longint unsigned releases = 0;
  longint unsigned jobs = 0;
  longint unsigned longest = 0;
  longint unsigned longest_vector = 0;
  longint unsigned longest_job = 0;
  longint unsigned longest_release_cycle = 0;

  logic handoff;
  assign handoff = |(start_valid_i & start_ready_i);

  // Update the held flags with non-blocking assignments, so that the
  // assertions below see the flags of the cycle before the edge
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      // A reset drops every held slot with the vectors in flight
      foreach (held[slot]) held[slot] <= 0;
    end else begin
      if (job_start_i) jobs++;

      // Release before hand-off, so that a slot freed and taken again in
      // one cycle is measured for both vectors
      if (release_i) begin
        longint unsigned hold;
        hold = cycle - handoff_cycle[release_slot_i];
        releases++;
        if (hold > longest) begin
          longest = hold;
          longest_vector = owner[release_slot_i];
          longest_job = jobs;
          longest_release_cycle = cycle;
        end
        held[release_slot_i] <= 0;
      end

      if (handoff) begin
        handoffs++;
        held[start_i.slot] <= 1;
        handoff_cycle[start_i.slot] = cycle;
        owner[start_i.slot] = longint'(start_i.seq);
      end
    end
  end

  // Report the longest hold against a bound in cycles; bound 0 gives no
  // comparison, and a requested check without a bound or a hand-off fails
  function automatic void report(real bound, bit check);
    if (handoffs == 0) begin
      note("slot hold", "no vector was handed off to an engine, so no reorder slot was held");
      if (check) check_failed("slot hold", "no hand-off to measure");
      return;
    end
    note("slot hold", $sformatf(
         "%0d vectors handed off, %0d released; longest hold %0d cycles, vector %0d in job %0d of the run, released in cycle %0d",
         handoffs,
         releases,
         longest,
         longest_vector,
         longest_job,
         longest_release_cycle
         ));
    if (bound <= 0.0) begin
      if (check) check_failed("slot hold", "the case gives no slot_hold_bound");
      return;
    end
    note("slot hold", $sformatf(
         "longest hold %0d cycles against a bound of %.2f cycles: %0s",
         longest,
         bound,
         real'(longest) > bound ? "above" : "within"
         ));
    if (!check) return;
    if (real'(longest) > bound)
      check_failed("slot hold", $sformatf(
                   "vector %0d held its reorder slot %0d cycles, above the bound of %.2f",
                   longest_vector,
                   longest,
                   bound
                   ));
    check_passed();
  endfunction

`ifndef SYNTHESIS
  HandoffSlot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      handoff |-> start_i.slot == SlotIdxW'(start_i.seq))
  else check_failed("slot hold", "hand-off slot is not the vector index modulo the buffer depth");

  HandoffFree :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      handoff && !(release_i && release_slot_i == start_i.slot) |-> !held[start_i.slot])
  else check_failed("slot hold", $sformatf("hand-off into held slot %0d", start_i.slot));

  ReleaseHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni) release_i |-> held[release_slot_i])
  else check_failed("slot hold", $sformatf("release of free slot %0d", release_slot_i));
`endif

endmodule

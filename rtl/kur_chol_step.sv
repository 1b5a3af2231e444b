// Cholesky factorization step

module kur_chol_step
  import kur_pkg::*;
  import kur_chol_pkg::*;
#(
    parameter int unsigned StepW = 4
) (
    input  logic                                  clk_i,
    // verilator lint_off SYNCASYNCNET
    // The reset also gates the assertions at the end of the module
    input  logic                                  rst_ni,
    // verilator lint_on SYNCASYNCNET
    // verilator lint_off UNUSEDSIGNAL
    // Only the pivot threshold of the job is used
    input  job_t                                  job_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                  step_i,
    input  logic       [  StepW-1:0]              cycle_i,
    input  logic                                  second_i,
    input  logic       [ Layers-1:0]              candidate_i,
    input  logic       [ Layers-1:0]              remaining_i,
    input  work_t      [ Layers-1:0]              diag_i,
    input  work_cplx_t [ Layers-1:0]              srow_i,
    input  work_cplx_t [ Layers-1:0]              trow_i,
    input  logic       [ Layers-1:0][WeightW-1:0] weight_i,
    output logic                                  pivot_fail_o,
    output logic       [ LayerW-1:0]              pivot_o,
    output logic                                  issue_o,
    output logic       [ PhaseW-1:0]              phase_o,
    output r_cplx_t    [ Layers-1:0]              vec_o,
    output r_cplx_t    [ Layers-1:0]              inv_row_o,
    output logic                                  square_valid_o,
    output logic                                  square_inv_o,
    output logic       [     RW-1:0]              diag_r_o,
    output logic       [  InvRW-1:0]              inv_r_o,
    output logic       [WeightW-1:0]              weight_o,
    output logic       [     RW-1:0]              corr_o
);

  localparam int unsigned RootW = 24;
  localparam int unsigned InvF = 20;
  localparam int unsigned InvRShift = InvF - InvRF;
  localparam int unsigned InvW = InvRW + InvRShift;
  localparam int unsigned WorkF = 20;
  localparam int unsigned RowShift = WorkF + InvF - RF;
  localparam int unsigned WeightShift = WeightF + InvF - RF;
  localparam int unsigned RowProdW = WorkW + InvW + 1;
  localparam int unsigned ThresholdW = 21;

  typedef logic signed [RW-1:0] r_t;
  typedef logic signed [RowProdW-1:0] row_prod_t;
  typedef logic [WeightW+InvW-1:0] weight_prod_t;

  logic [ThresholdW-1:0] threshold;

  // Bring the job's threshold to Q.20
  assign threshold = ThresholdW'((job_i.pivot_threshold == '0) ? 16'd1 : job_i.pivot_threshold) << 4;

  // Select the smallest pivot, lowest layer on a tie
  typedef struct packed {
    logic valid;
    work_t value;
    logic [LayerW-1:0] layer;
  } pick_t;

  function automatic pick_t pick_min(pick_t first, pick_t second);
    if (!second.valid) return first;
    if (!first.valid) return second;
    if ($signed(second.value) < $signed(first.value)) return second;
    return first;
  endfunction

  pick_t [3:0] pick_q;
  pick_t pivot_pick_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned pair = 0; pair < 4; pair++) begin
      pick_q[pair] <= pick_min(
          '{valid: candidate_i[2*pair], value: diag_i[2*pair], layer: LayerW'(2 * pair)},
          '{valid: candidate_i[2*pair+1], value: diag_i[2*pair+1], layer: LayerW'(2 * pair + 1)}
      );
    end
    pivot_pick_q <= pick_min(pick_min(pick_q[0], pick_q[1]), pick_min(pick_q[2], pick_q[3]));
  end

  // Check the pivot against the threshold
  assign pivot_fail_o = step_i && (cycle_i == StepW'(2)) && ($signed(
      pivot_pick_q.value
  ) < $signed(
      {3'b0, threshold}
  ));

  // Normalize the pivot for the square root
  logic [4:0] pivot_lead;
  logic [3:0] root_shift_q;
  logic [21:0] root_mant_q;
  logic [LayerW-1:0] pivot_q;
  logic [RootW-1:0] root;
  logic [InvW-1:0] inv_q;

  always_comb begin
    pivot_lead = '0;
    for (int unsigned bit_index = 0; bit_index < 22; bit_index++) begin
      if (pivot_pick_q.value[bit_index]) pivot_lead = 5'(bit_index);
    end
  end

  always_ff @(posedge clk_i) begin
    if (cycle_i == StepW'(2)) begin
      root_shift_q <= 4'((5'd21 - pivot_lead) >> 1);
      root_mant_q  <= 22'(pivot_pick_q.value) << (2 * ((5'd21 - pivot_lead) >> 1));
      pivot_q      <= pivot_pick_q.layer;
    end
  end

  kur_pivot_rsqrt u_rsqrt (
      .clk_i(clk_i),
      .mant_i(root_mant_q),
      .result_o(root)
  );

  // Scale back, fetch the pivot row
  work_cplx_t [Layers-1:0] srow_q;
  work_cplx_t [Layers-1:0] trow_q;
  logic [WeightW-1:0] weight_pivot_q;
  logic [31:0] inv_wide;

  assign inv_wide = ((32'(root) << root_shift_q) + 32'd8) >> 4;

  always_ff @(posedge clk_i) begin
    if (cycle_i == StepW'(6)) begin
      inv_q <= InvW'(inv_wide);
      srow_q <= srow_i;
      trow_q <= trow_i;
      weight_pivot_q <= weight_i[pivot_q];
    end
  end

  // Multiply the row by the reciprocal
  row_prod_t [Layers-1:0][1:0] srow_prod_q;
  row_prod_t [Layers-1:0][1:0] trow_prod_q;
  weight_prod_t weight_prod_q;

  always_ff @(posedge clk_i) begin
    if (cycle_i == StepW'(7)) begin
      for (int unsigned layer = 0; layer < Layers; layer++) begin
        srow_prod_q[layer][1] <= row_prod_t'(srow_q[layer].re) * row_prod_t'({1'b0, inv_q});
        srow_prod_q[layer][0] <= row_prod_t'(srow_q[layer].im) * row_prod_t'({1'b0, inv_q});
        trow_prod_q[layer][1] <= row_prod_t'(trow_q[layer].re) * row_prod_t'({1'b0, inv_q});
        trow_prod_q[layer][0] <= row_prod_t'(trow_q[layer].im) * row_prod_t'({1'b0, inv_q});
      end
    end
  end

  function automatic r_t round_row(row_prod_t value, int unsigned shift);
    row_prod_t rounded;
    rounded = (value + (row_prod_t'(1) <<< (shift - 1))) >>> shift;
    if (rounded > row_prod_t'((1 << (RW - 1)) - 1)) return r_t'((1 << (RW - 1)) - 1);
    if (rounded < -row_prod_t'(1 << (RW - 1))) return r_t'(-(1 << (RW - 1)));
    return r_t'(rounded);
  endfunction

  // Round w / r_ll to Q2.16, the format of e_ll
  function automatic r_t round_weight(weight_prod_t value);
    weight_prod_t rounded;
    rounded = (value + (weight_prod_t'(1) << (WeightShift - 1))) >> WeightShift;
    if (rounded > weight_prod_t'((1 << (RW - 1)) - 1)) return r_t'((1 << (RW - 1)) - 1);
    return r_t'(rounded);
  endfunction

  r_cplx_t [Layers-1:0] vec_q;
  r_cplx_t [Layers-1:0] inv_row_q;
  r_t diag_r_q;
  r_t weight_inv_q;
  logic [InvW-1:0] inv_level_q;

  logic [Layers-1:0] pivot_onehot;
  assign pivot_onehot = Layers'(1) << pivot_q;

  // Scale the weight by its own copy of the reciprocal, a cycle behind the
  // rows. Sharing inv_q loads it further and makes the row multipliers the
  // critical path.
  always_ff @(posedge clk_i) begin
    if (cycle_i == StepW'(7)) begin
      inv_level_q <= inv_q;
    end
    if (cycle_i == StepW'(8)) begin
      weight_prod_q <= weight_prod_t'(weight_pivot_q) * weight_prod_t'(inv_level_q);
    end
    if (cycle_i == StepW'(9)) begin
      weight_inv_q <= round_weight(weight_prod_q);
    end
  end

  // Round the row, the inverse row and r_ll
  always_ff @(posedge clk_i) begin
    if (step_i && cycle_i == StepW'(8)) begin
      for (int unsigned layer = 0; layer < Layers; layer++) begin
        if (remaining_i[layer] && !pivot_onehot[layer]) begin
          vec_q[layer].re <= round_row(srow_prod_q[layer][1], RowShift);
          vec_q[layer].im <= round_row(srow_prod_q[layer][0], RowShift);
        end else begin
          vec_q[layer] <= '0;
        end
        inv_row_q[layer].re <= round_row(trow_prod_q[layer][1], RowShift);
        inv_row_q[layer].im <= round_row(trow_prod_q[layer][0], RowShift);
      end
      diag_r_q <= round_row(srow_prod_q[pivot_q][1], RowShift);
    end
  end

  // Form e_ll from r_ll and w / r_ll, valid from the last cycle of the step
  assign corr_o = sat_r(RW'(diag_r_q) - RW'(weight_inv_q), diag_r_q, weight_inv_q);

  function automatic r_t sat_r(r_t difference, r_t first, r_t second);
    if (first[RW-1] == 1'b0 && second[RW-1] == 1'b1 && difference[RW-1] == 1'b1) begin
      return r_t'((1 << (RW - 1)) - 1);
    end
    if (first[RW-1] == 1'b1 && second[RW-1] == 1'b0 && difference[RW-1] == 1'b0) begin
      return r_t'(-(1 << (RW - 1)));
    end
    return difference;
  endfunction

  // Issue the update phases after the row is ready
  logic step_issue_q;
  logic [PhaseW-1:0] step_phase_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_issue_q <= 1'b0;
      step_phase_q <= '0;
    end else if (step_i && cycle_i == StepW'(8)) begin
      step_issue_q <= 1'b1;
      step_phase_q <= '0;
    end else if (step_issue_q) begin
      step_issue_q <= (step_phase_q != PhaseW'(Phases - 1));
      step_phase_q <= step_phase_q + 1'b1;
    end
  end

  // Square the row with phase zero and the inverse row one cycle later
  assign square_valid_o = step_issue_q && ((step_phase_q == '0) || ((step_phase_q == PhaseW'(1)) && !second_i));
  assign square_inv_o = step_issue_q && (step_phase_q == PhaseW'(1));

  // Step results
  assign pivot_o = pivot_q;
  assign issue_o = step_issue_q;
  assign phase_o = step_phase_q;
  assign vec_o = vec_q;
  assign inv_row_o = inv_row_q;
  assign diag_r_o = diag_r_q;
  assign inv_r_o = InvRW'(((InvW + 1)'(inv_level_q) + (InvW + 1)'(1 << (InvRShift - 1)))
      >> InvRShift);
  assign weight_o = weight_pivot_q;

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   step_i && cycle_i == StepW'(2) |-> pivot_pick_q.valid)
  else $error("kur_chol_step: no pivot candidate left");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   step_i && cycle_i == StepW'(6) && root_shift_q <= 4'd8
                   |-> inv_wide < (32'd1 << InvW))
  else $error("kur_chol_step: pivot reciprocal wider than Q8.20");
`endif

endmodule

// Staircase corner minimum of one level

module kur_tse_corner
  import kur_pkg::*;
  import kur_tse_pkg::*;
(
    input logic clk_i,

    // First stage: cost tables by level index, enumeration state and pointers
    input mod_e mod_i,
    input slice_t slice_i_i,
    input slice_t slice_q_i,
    input ptr_t [MaxPam-1:0] pointers_i,
    input cost_t [MaxPam-1:0] cost_i_i,
    input cost_t [MaxPam-1:0] cost_q_i,
    input metric_t parent_i,

    // Second stage, one cycle later: the next child
    output logic found_o,
    output metric_t metric_o,
    output pam_idx_t row_o,
    output pam_idx_t index_i_o,
    output pam_idx_t index_q_o
);

  localparam int unsigned Groups = 4;
  localparam int unsigned SumW = CostW + 1;

  typedef struct packed {
    logic valid;
    logic [SumW-1:0] sum;
    pam_idx_t row;
    pam_idx_t index_i;
    pam_idx_t index_q;
  } cand_t;

  cand_t [MaxPam-1:0] rows;
  cand_t [Groups-1:0] group_best;
  cand_t [Groups-1:0] group_best_q;
  metric_t parent_q;
  cand_t best;

  function automatic cand_t pick(cand_t first, cand_t second);
    if (!first.valid) begin
      return second;
    end
    if (second.valid && (second.sum < first.sum)) begin
      return second;
    end
    return first;
  endfunction

  // Score every corner of the staircase
  always_comb begin
    int unsigned size;
    size = pam_size(mod_i);
    for (int r = 0; r < MaxPam; r++) begin
      pam_idx_t index_i;
      pam_idx_t index_q;
      logic corner;
      index_i = kur_pam_tables_pkg::PamSeq[mod_i][slice_i_i.nearest][slice_i_i.up][r];
      index_q = kur_pam_tables_pkg::PamSeq[mod_i][slice_q_i.nearest][slice_q_i.up][pointers_i[r][PamIdxW-1:0]];
      corner = (r < size) && (pointers_i[r] < PtrW'(size));
      if (r > 0) begin
        corner = corner && (pointers_i[r-1] > pointers_i[r]);
      end
      rows[r].valid = corner;
      rows[r].sum = SumW'(cost_i_i[cost_pos(mod_i, index_i)]) +
          SumW'(cost_q_i[cost_pos(mod_i, index_q)]);
      rows[r].row = PamIdxW'(r);
      rows[r].index_i = index_i;
      rows[r].index_q = index_q;
    end
  end

  // Reduce each group of four rows, lowest row first on ties
  always_comb begin
    for (int g = 0; g < Groups; g++) begin
      cand_t low;
      cand_t high;
      low = pick(rows[4*g], rows[4*g+1]);
      high = pick(rows[4*g+2], rows[4*g+3]);
      group_best[g] = pick(low, high);
    end
  end

  always_ff @(posedge clk_i) begin
    group_best_q <= group_best;
    parent_q <= parent_i;
  end

  // Reduce the groups and add the parent metric
  assign best = pick(
      pick(group_best_q[0], group_best_q[1]), pick(group_best_q[2], group_best_q[3])
  );
  assign found_o = best.valid;
  assign metric_o = parent_q + TseMetricW'(best.sum);
  assign row_o = best.row;
  assign index_i_o = best.index_i;
  assign index_q_o = best.index_q;

endmodule

// Staircase corner minimum of one level

module kur_tse_corner
  import kur_pkg::*;
  import kur_tse_pkg::*;
(
    input logic clk_i,

    // Stage 3: enumeration state and pointers of the sibling's level
    input mod_e mod_i,
    input slice_t slice_i_i,
    input slice_t slice_q_i,
    input ptr_t [MaxPam-1:0] pointers_i,
    input dim_penalty_t [MaxPam-1:0] penalty_i_i,
    input dim_penalty_t [MaxPam-1:0] penalty_q_i,

    // Stage 4: cost tables by level index and the parent metric
    input cost_t [MaxPam-1:0] cost_i_i,
    input cost_t [MaxPam-1:0] cost_q_i,
    input metric_t parent_i,

    // Stage 5: the next child, its distance-only and its full metric
    output logic found_o,
    output metric_t metric_o,
    output metric_t full_o,
    output pam_idx_t row_o,
    output pam_idx_t index_i_o,
    output pam_idx_t index_q_o
);

  localparam int unsigned Groups = 4;
  localparam int unsigned GroupRowW = $clog2(MaxPam / Groups);
  localparam int unsigned SumW = CostW + 1;
  localparam int unsigned FullW = CostW + 2;

  // A candidate carries its full sum for the metric, but only its distance
  // sum takes part in the comparisons
  typedef struct packed {
    logic valid;
    logic [SumW-1:0] sum;
    logic [FullW-1:0] full;
    pam_idx_t row;
    pam_idx_t index_i;
    pam_idx_t index_q;
  } cand_t;

  // Best corner of a group, its row counted from the group's first row
  typedef struct packed {
    logic valid;
    logic [SumW-1:0] sum;
    logic [FullW-1:0] full;
    logic [GroupRowW-1:0] row;
    pam_idx_t index_i;
    pam_idx_t index_q;
  } group_cand_t;

  // Corner of one staircase row, with the places of its two costs and the
  // penalties of its two indices
  typedef struct packed {
    logic valid;
    pam_idx_t index_i;
    pam_idx_t index_q;
    pam_idx_t pos_i;
    pam_idx_t pos_q;
    dim_penalty_t penalty_i;
    dim_penalty_t penalty_q;
  } corner_t;

  corner_t [MaxPam-1:0] corners;
  corner_t [MaxPam-1:0] corners_q;
  cand_t [MaxPam-1:0] rows;
  group_cand_t [Groups-1:0] group_best;
  group_cand_t [Groups-1:0] group_best_q;
  cand_t [Groups-1:0] group_rows;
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

  // Find the corners of the staircase and their cost places a stage ahead of
  // the costs. The enumeration state and pointers are read in stage 3, so the
  // table lookups stay off the cost sums. The two penalties of a corner are
  // added with its costs in stage 4, to keep a carry chain behind the table
  // lookups out of stage 3.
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
      corners[r].valid = corner;
      corners[r].index_i = index_i;
      corners[r].index_q = index_q;
      corners[r].pos_i = cost_pos(mod_i, index_i);
      corners[r].pos_q = cost_pos(mod_i, index_q);
      corners[r].penalty_i = penalty_i_i[index_i];
      corners[r].penalty_q = penalty_q_i[index_q];
    end
  end

  always_ff @(posedge clk_i) begin
    corners_q <= corners;
  end

  // Score every corner
  always_comb begin
    for (int r = 0; r < MaxPam; r++) begin
      rows[r].valid = corners_q[r].valid;
      rows[r].sum = SumW'(cost_i_i[corners_q[r].pos_i]) + SumW'(cost_q_i[corners_q[r].pos_q]);
      rows[r].full = FullW'(cost_i_i[corners_q[r].pos_i]) + FullW'(cost_q_i[corners_q[r].pos_q])
          + FullW'(corners_q[r].penalty_i) + FullW'(corners_q[r].penalty_q);
      rows[r].row = PamIdxW'(r);
      rows[r].index_i = corners_q[r].index_i;
      rows[r].index_q = corners_q[r].index_q;
    end
  end

  // Reduce each group of four rows, lowest row first on ties
  always_comb begin
    for (int g = 0; g < Groups; g++) begin
      cand_t low;
      cand_t high;
      cand_t winner;
      low = pick(rows[4*g], rows[4*g+1]);
      high = pick(rows[4*g+2], rows[4*g+3]);
      winner = pick(low, high);
      group_best[g] = '{
          valid: winner.valid,
          sum: winner.sum,
          full: winner.full,
          row: winner.row[GroupRowW-1:0],
          index_i: winner.index_i,
          index_q: winner.index_q
      };
    end
  end

  always_ff @(posedge clk_i) begin
    group_best_q <= group_best;
    parent_q <= parent_i;
  end

  // Prefix each group row with its group
  always_comb begin
    for (int g = 0; g < Groups; g++) begin
      group_rows[g] = '{
          valid: group_best_q[g].valid,
          sum: group_best_q[g].sum,
          full: group_best_q[g].full,
          row: {(PamIdxW - GroupRowW)'(g), group_best_q[g].row},
          index_i: group_best_q[g].index_i,
          index_q: group_best_q[g].index_q
      };
    end
  end

  // Reduce the groups and add the parent metric
  assign best = pick(pick(group_rows[0], group_rows[1]), pick(group_rows[2], group_rows[3]));
  assign found_o = best.valid;
  assign metric_o = parent_q + TseMetricW'(best.sum);
  assign full_o = parent_q + TseMetricW'(best.full);
  assign row_o = best.row;
  assign index_i_o = best.index_i;
  assign index_q_o = best.index_q;

endmodule

// Leaf resolution bookkeeping of one path

module kur_tse_leaf
  import kur_pkg::*;
  import kur_tse_pkg::*;
(
    // Leaf candidates prepared one stage earlier, bits in record order
    input logic [BitW:0] total_i,
    input logic [3:0] leaf_bits_i,
    input logic new_hyp_i,
    input logic [MaxLayers-1:0][7:0] bits_i,
    input logic [DiffW-1:0] clip_i,
    input logic [DiffW-1:0] delta_i,
    input logic [DiffW-1:0] nearest_diff_i,
    input logic [7:0][DiffW-1:0] leaf_diff_i,

    // Hypothesis and counters before and after
    input logic hyp_valid_i,
    input logic [MaxLayers-1:0][7:0] hyp_i,
    input logic [MaxLayers-1:0][7:0] has_i,
    input logic [MaxLayers-1:0][7:0][DiffW-1:0] diff_i,
    output logic [MaxLayers-1:0][7:0] hyp_o,
    output logic [MaxLayers-1:0][7:0] has_o,
    output logic [MaxLayers-1:0][7:0][DiffW-1:0] diff_o
);

  function automatic logic [DiffW-1:0] min_diff(logic [DiffW-1:0] first, logic [DiffW-1:0] second);
    return (second < first) ? second : first;
  endfunction

  // Add with saturation at the clip distance
  function automatic logic [DiffW-1:0] add_sat(logic [DiffW-1:0] value, logic [DiffW-1:0] delta,
                                               logic [DiffW-1:0] clip);
    logic [DiffW:0] sum;
    sum = {1'b0, value} + {1'b0, delta};
    return (sum > {1'b0, clip}) ? clip : sum[DiffW-1:0];
  endfunction

  always_comb begin
    for (int l = 0; l < MaxLayers; l++) begin
      for (int s = 0; s < 8; s++) begin
        logic used;
        logic differ;
        logic has;
        logic [DiffW-1:0] value;
        used = (8 * l + s < int'(total_i));
        differ = hyp_valid_i && (bits_i[l][s] != hyp_i[l][s]);
        has = has_i[l][s];
        value = diff_i[l][s];
        if (used && new_hyp_i) begin
          // The old hypothesis becomes a counter where the bits differ
          if (differ) begin
            has   = 1'b1;
            value = delta_i;
          end else if (has) begin
            value = add_sat(value, delta_i, clip_i);
          end
          if ((l == 0) && (s < int'(leaf_bits_i))) begin
            value = has ? min_diff(value, leaf_diff_i[s]) : leaf_diff_i[s];
            has   = 1'b1;
          end
        end else if (used) begin
          if (bits_i[l][s] != hyp_i[l][s]) begin
            value = has ? min_diff(value, nearest_diff_i) : nearest_diff_i;
            has   = 1'b1;
          end else if ((l == 0) && (s < int'(leaf_bits_i))) begin
            value = has ? min_diff(value, leaf_diff_i[s]) : leaf_diff_i[s];
            has   = 1'b1;
          end
        end
        has_o[l][s]  = has;
        diff_o[l][s] = value;
        hyp_o[l][s]  = new_hyp_i ? bits_i[l][s] : hyp_i[l][s];
      end
    end
  end

endmodule

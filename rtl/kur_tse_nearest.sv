// Nearest and flipped leaf indices of one dimension

module kur_tse_nearest
  import kur_pkg::*;
  import kur_tse_pkg::*;
(
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // The reset also disables the assertions, which Verilator counts as a synchronous use
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Stage 3: slicing and leaf costs with penalties, by cost_pos()
    input logic valid_i,
    input mod_e mod_i,
    input slice_t slice_i,
    input cost_t [MaxPam-1:0] cost_i,

    // Stage 4: index of the smallest leaf cost, its cost, and for each bit,
    // most significant first, the smallest leaf cost with that bit flipped
    output pam_idx_t index_o,
    output cost_t cost_o,
    output cost_t [3:0] flip_cost_o
);

  // Order leaf costs by value, then by rank, which keeps the release order
  // when every penalty is zero
  function automatic leaf_key_t lower(leaf_key_t first, leaf_key_t second);
    return ({second.cost, second.rank} < {first.cost, first.rank}) ? second : first;
  endfunction

  // Take the leaf costs where the cost tables hold them, with the rank of
  // their index, and order them by the Gray code of their place. A smaller
  // PAM fills the middle places, where its index bits are the code's top bit
  // and its low bits, some inverted, and the bits between stay constant.
  // Splitting by a code bit therefore splits the PAM by one of its own bits,
  // and no mux on the PAM size comes before the comparisons. Places outside
  // the PAM take the largest key, which no leaf cost reaches.
  leaf_key_t [MaxPam-1:0] keys;

  always_comb begin
    int size;
    size = int'(pam_size(mod_i));
    for (int e = 0; e < MaxPam; e++) begin
      logic [3:0] code;
      leaf_key_t key;
      code = 4'(e) ^ (4'(e) >> 1);
      key.cost = cost_i[e];
      key.rank = kur_pam_tables_pkg::PamRank[mod_i][slice_i.nearest][slice_i.up][e];
      key.place = pam_idx_t'(e);
      keys[code] = ((e >= MaxPam / 2 - size / 2) && (e < MaxPam / 2 + size / 2)) ? key : '1;
    end
  end

  // Find the smallest key of each half of the codes, split by each code bit,
  // sharing the tree of the whole set. Every half takes three levels.
  leaf_key_t [7:0] pairs;
  leaf_key_t [3:0] quads;
  leaf_key_t [1:0] octets;
  leaf_key_t [3:0][1:0] halves;

  always_comb begin
    for (int i = 0; i < 8; i++) begin
      pairs[i] = lower(keys[2*i], keys[2*i+1]);
    end
    for (int j = 0; j < 4; j++) begin
      quads[j] = lower(pairs[2*j], pairs[2*j+1]);
    end
    for (int h = 0; h < 2; h++) begin
      octets[h] = lower(quads[2*h], quads[2*h+1]);
    end
    for (int v = 0; v < 2; v++) begin
      halves[3][v] = octets[v];
      halves[2][v] = lower(quads[v], quads[v+2]);
      halves[1][v] = lower(lower(pairs[v], pairs[v+2]), lower(pairs[v+4], pairs[v+6]));
      halves[0][v] = lower(
        lower(
          lower(keys[v], keys[v+2]), lower(keys[v+4], keys[v+6])
        ),
        lower(
          lower(keys[v+8], keys[v+10]), lower(keys[v+12], keys[v+14]))
      );
    end
  end

  leaf_key_t [3:0][1:0] halves_q;
  mod_e mod_q;

  always_ff @(posedge clk_i) begin
    halves_q <= halves;
    mod_q <= mod_i;
  end

  // ---------------------------------------------------------------------------
  // Stage 4: the smaller half holds the nearest index, the larger the flipped
  // one. The PAM's top bit splits by the code's top bit, and its bit at
  // position q from the least significant by the code's bit q.
  // ---------------------------------------------------------------------------

  leaf_key_t [3:0] near;
  cost_t [3:0] far_cost;

  always_comb begin
    for (int q = 0; q < 4; q++) begin
      logic upper;
      upper = ({halves_q[q][1].cost, halves_q[q][1].rank}
               < {halves_q[q][0].cost, halves_q[q][0].rank});
      near[q] = halves_q[q][upper];
      far_cost[q] = halves_q[q][!upper].cost;
    end
  end

  always_comb begin
    int bits;
    bits = int'(pam_bits(mod_q));
    flip_cost_o = '0;
    for (int b = 0; b < 4; b++) begin
      logic [1:0] code_bit;
      code_bit = 2'(bits - 1 - b);
      if (b == 0) begin
        flip_cost_o[b] = far_cost[3];
      end else if (b < bits) begin
        flip_cost_o[b] = far_cost[code_bit];
      end
    end
  end

  assign index_o = near[0].place - pam_idx_t'(MaxPam / 2 - pam_size(mod_q) / 2);
  assign cost_o  = near[0].cost;

`ifndef SYNTHESIS
  // Leaf costs stay below a cost's bound plus a dimension's largest penalty,
  // and so below the key of a missing index
  localparam cost_t LeafCostLimit = (cost_t'(1) << (CostW - 1)) + (cost_t'(1) << DimPenaltyW);

  logic wrapped;
  logic valid_q;

  always_comb begin
    wrapped = 1'b0;
    for (int k = 0; k < MaxPam; k++) begin
      if ((k < int'(pam_size(
              mod_i
          ))) && (cost_i[cost_pos(
              mod_i, pam_idx_t'(k)
          )] >= LeafCostLimit)) begin
        wrapped = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= valid_i;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> !wrapped)
  else $error("kur_tse: leaf cost out of range");

  // Either half of every code bit holds the smallest key
  for (genvar q = 1; q < 4; q++) begin : gen_same
    assert property (@(posedge clk_i) disable iff (!rst_ni) valid_q |-> (near[q] == near[0]))
    else $error("kur_tse: nearest leaf place differs between code bit %0d and bit 0", q);
  end
`endif

endmodule

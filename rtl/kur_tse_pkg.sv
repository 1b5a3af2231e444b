// Tuple-search engine definitions

package kur_tse_pkg;

  import kur_pkg::*;

  // Search widths; every metric of an 8-level tree, penalties included,
  // stays below 2^39 + 2^37
  localparam int unsigned TseMetricW = 40;
  localparam logic [TseMetricW-1:0] MetricInf = '1;
  localparam int unsigned ResW = 28;
  localparam int unsigned CostW = 36;
  localparam int unsigned SquareW = 2 * ResW;
  localparam int unsigned QuadW = 2 * RW;
  localparam int unsigned OffsetW = QuadW + 8;

  localparam int unsigned MaxPam = 16;
  localparam int unsigned PamIdxW = 4;
  localparam int unsigned PtrW = 5;
  localparam int unsigned BeatCountW = 3;

  // Every level carries as many Q bits as I bits, so the bit count of a
  // vector is even and is registered as a count of bit pairs
  localparam int unsigned PairCountW = $clog2(MaxBits / 2 + 1);

  typedef logic [TseMetricW-1:0] metric_t;
  typedef logic [CostW-1:0] cost_t;
  typedef logic [PamIdxW-1:0] pam_idx_t;
  typedef logic [PtrW-1:0] ptr_t;
  typedef logic [PairCountW-1:0] pair_count_t;

  // A priori penalties of one bit, of one dimension of a symbol (up to four
  // bits) and of a symbol, in the metric format
  localparam int unsigned DimPenaltyW = PenaltyW + 2;
  localparam int unsigned SymPenaltyW = PenaltyW + 3;
  typedef logic [PenaltyW-1:0] penalty_t;
  typedef logic [DimPenaltyW-1:0] dim_penalty_t;
  typedef logic [WideningW-1:0] widening_t;
  localparam int unsigned PriorProductW = LlrMagW + PriorWeightW;

  // Place of a level's first a priori byte, counted in byte pairs, because
  // every symbol carries an even number of bits
  localparam int unsigned LlrPairW = $clog2(MaxBits / 2);
  typedef logic [LlrPairW-1:0] llr_pair_t;

  // Paths interleaved on the six-stage step pipeline. Path state is read
  // through views of PathSlots entries, one for every value of the index.
  localparam int unsigned Paths = 6;
  localparam int unsigned PathIdxW = 3;
  localparam int unsigned PathSlots = 2 ** PathIdxW;

  typedef logic [PathIdxW-1:0] path_t;

  // Per-bit state in record order (bit j in entry j mod 8 of group j div 8)
  typedef logic [MaxLayers-1:0][7:0] bits_t;
  typedef logic [MaxLayers-1:0][7:0][DiffW-1:0] diffs_t;
  typedef ptr_t [MaxPam-1:0] ptrs_t;

  typedef struct packed {
    pam_idx_t index_i;
    pam_idx_t index_q;
  } symbol_t;

  typedef struct packed {
    logic signed [ResW-1:0] re;
    logic signed [ResW-1:0] im;
  } res_cplx_t;

  // Level constants kept per context
  typedef struct packed {
    mod_e mod;
    logic signed [RW-1:0] diag;
    logic signed [RW-1:0] slice;
    logic [QuadW-1:0] quad;
    logic [OffsetW-1:0] offset;
  } level_const_t;

  // Slicer result for one dimension
  typedef struct packed {
    pam_idx_t nearest;
    logic up;
  } slice_t;

  typedef struct packed {
    slice_t i;
    slice_t q;
  } order_t;

  // Step as it moves down the pipeline
  typedef struct packed {
    logic valid;
    logic start;
    logic skip;
    path_t path;
    logic [CtxW-1:0] ctx;
    logic [LayerW-1:0] level;
    logic [LayerW-1:0] low;
    logic leaf;
    pair_count_t pairs;
    metric_t metric;
    symbol_t symbol;
    pam_idx_t row;
  } step_t;

  // A priori LLRs of one dimension of a level by Gray code position (0 = least
  // significant), and their penalties with the bit value that disagrees
  typedef logic [3:0][LlrW-1:0] dim_llrs_t;

  typedef struct packed {
    penalty_t [3:0] penalty;
    logic [3:0] against;
  } dim_prior_t;

  // Penalty of a dimension in two parts, by the two upper and by the two
  // lower Gray code bits of an index
  localparam int unsigned PenaltyPartW = PenaltyW + 1;
  typedef logic [PenaltyPartW-1:0] penalty_part_t;

  typedef struct packed {
    penalty_part_t [3:0] upper;
    penalty_part_t [3:0] lower;
  } penalty_parts_t;

  // Leaf cost at one cost place, ordered by cost and then by rank
  typedef struct packed {
    cost_t cost;
    pam_idx_t rank;
    pam_idx_t place;
  } leaf_key_t;

  // Result record as it waits in the FIFO, bits already packed
  typedef struct packed {
    logic [SlotW-1:0] slot;
    logic [CtxW-1:0] ctx;
    logic [BudgetW-1:0] nodes;
    logic empty;
    logic [BeatCountW-1:0] beats;
    logic [MaxBits-1:0] hyp;
    logic [MaxBits-1:0] has_counter;
  } record_head_t;

  typedef logic [MaxBits/2-1:0][DiffW-1:0] record_half_t;

  typedef struct packed {
    record_head_t head;
    record_half_t [1:0] diff;
  } record_t;

  // Magnitude of an a priori LLR, -128 read as -127
  function automatic logic [LlrMagW-1:0] llr_magnitude(logic [LlrW-1:0] llr);
    if (!llr[LlrW-1]) begin
      return llr[LlrMagW-1:0];
    end
    return (llr[LlrMagW-1:0] == '0) ? '1 : -llr[LlrMagW-1:0];
  endfunction

  // Penalty of an LLR magnitude a: rnd(a * w, 8), rounding half up, never
  // saturated. It fits PenaltyW bits, because a is at most 127.
  function automatic penalty_t prior_penalty(logic [LlrMagW-1:0] magnitude,
                                             logic [PriorWeightW-1:0] weight);
    logic [PriorProductW-1:0] product;
    product = PriorProductW'(magnitude) * PriorProductW'(weight);
    return PenaltyW'((product + PriorProductW'(128)) >> 8);
  endfunction

  // Widening Wa of the largest magnitude: its penalty, saturated at 2^24 - 1
  function automatic widening_t prior_widening(logic [LlrMagW-1:0] magnitude,
                                               logic [PriorWeightW-1:0] weight);
    penalty_t rounded;
    rounded = prior_penalty(magnitude, weight);
    return (rounded > PenaltyW'({WideningW{1'b1}})) ? '1 : rounded[WideningW-1:0];
  endfunction

  function automatic int unsigned pam_size(mod_e mod);
    unique case (mod)
      ModQpsk:  return 2;
      Mod16Qam: return 4;
      Mod64Qam: return 8;
      default:  return 16;
    endcase
  endfunction

  function automatic int unsigned pam_bits(mod_e mod);
    unique case (mod)
      ModQpsk:  return 1;
      Mod16Qam: return 2;
      Mod64Qam: return 3;
      default:  return 4;
    endcase
  endfunction

  // Odd PAM level of an index: 2k - (M - 1)
  function automatic logic signed [5:0] pam_value(mod_e mod, pam_idx_t index);
    return 6'(signed'({2'b00, index} << 1)) - 6'(pam_size(mod) - 1);
  endfunction

  // Place of a level index in a cost table: magnitude and sign, so that the
  // table itself does not depend on the PAM size
  function automatic pam_idx_t cost_pos(mod_e mod, pam_idx_t index);
    return index + pam_idx_t'(MaxPam / 2 - pam_size(mod) / 2);
  endfunction

  // Gray bits of a PAM index, most significant in bit 0 of the result
  function automatic logic [3:0] pam_gray(mod_e mod, pam_idx_t index);
    logic [3:0] code;
    code = index ^ (index >> 1);
    unique case (mod)
      ModQpsk:  return {3'b000, code[0]};
      Mod16Qam: return {2'b00, code[0], code[1]};
      Mod64Qam: return {1'b0, code[0], code[1], code[2]};
      default:  return {code[0], code[1], code[2], code[3]};
    endcase
  endfunction

  // Bit pairs of a vector: the I bits of every level
  function automatic pair_count_t vector_pairs(mod_e [MaxLayers-1:0] mods,
                                               logic [LayerCountW-1:0] layers);
    pair_count_t pairs;
    pairs = '0;
    for (int l = 0; l < MaxLayers; l++) begin
      if (l < int'(layers)) begin
        pairs = pairs + PairCountW'(pam_bits(mods[l]));
      end
    end
    return pairs;
  endfunction

  // Bit count of a pair count
  function automatic logic [BitW:0] pair_bits(pair_count_t pairs);
    return (BitW + 1)'({pairs, 1'b0});
  endfunction

  // Bits of a vector: the symbol bits of every level, packed leaf level first
  function automatic logic [BitW:0] vector_bits(mod_e [MaxLayers-1:0] mods,
                                                logic [LayerCountW-1:0] layers);
    return pair_bits(vector_pairs(mods, layers));
  endfunction

  // Symbol bits in symbol order (I bits, then Q bits), entry 0 first
  function automatic logic [7:0] symbol_bits(mod_e mod, pam_idx_t index_i, pam_idx_t index_q);
    logic [3:0] gray_i;
    logic [3:0] gray_q;
    logic [7:0] bits;
    gray_i = pam_gray(mod, index_i);
    gray_q = pam_gray(mod, index_q);
    bits   = '0;
    for (int b = 0; b < 4; b++) begin
      if (b < pam_bits(mod)) begin
        bits[b] = gray_i[b];
        bits[pam_bits(mod)+b] = gray_q[b];
      end
    end
    return bits;
  endfunction

endpackage

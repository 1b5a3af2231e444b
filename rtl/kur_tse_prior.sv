// Engine a priori LLRs and penalty tables

module kur_tse_prior
  import kur_pkg::*;
  import kur_tse_pkg::*;
(
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // The reset also disables the assertions, which Verilator counts as a synchronous use
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic prior_i,
    input mod_e [NumContexts-1:0][MaxLayers-1:0] mods_i,
    input logic [NumContexts-1:0][PriorWeightW-1:0] prior_w_i,
    input llr_pair_t [NumContexts-1:0][MaxLayers-1:0] llr_pairs_i,

    // A priori LLRs of a starting path
    input path_t turn_i,
    input logic turn_start_i,
    input logic [MaxBits-1:0][LlrW-1:0] la_i,

    // Stage 1 step
    // verilator lint_off UNUSEDSIGNAL
    // The penalties need only the path, the context and the two levels
    input step_t s1_i,
    // verilator lint_on UNUSEDSIGNAL

    // Stage 3: penalty of every index of the sibling's dimensions, and the
    // two parts of the lower level's penalties
    output dim_penalty_t [MaxPam-1:0] sib_penalty_i_o,
    output dim_penalty_t [MaxPam-1:0] sib_penalty_q_o,
    output penalty_parts_t low_parts_i_o,
    output penalty_parts_t low_parts_q_o
);

  localparam int unsigned Pairs = MaxBits / 2;

  // A priori LLRs of every path in byte pairs, original layer order
  logic [Pairs-1:0][2*LlrW-1:0] la_q[Paths];
  logic [Pairs-1:0][2*LlrW-1:0] la_rd[PathSlots];

  for (genvar p = 0; p < PathSlots; p++) begin : gen_read
    if (p < Paths) begin : gen_path
      assign la_rd[p] = la_q[p];
    end else begin : gen_unused
      assign la_rd[p] = '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (turn_start_i) begin
      la_q[turn_i] <= la_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: take the bytes of the sibling and the lower level
  // ---------------------------------------------------------------------------

  // Bytes of one dimension by Gray code position. Bit b of a symbol, most
  // significant first, is byte b of the level for I and byte m + b for Q.
  function automatic dim_llrs_t dim_llrs(mod_e mod, logic [7:0][LlrW-1:0] level_llrs,
                                         logic quadrature);
    dim_llrs_t llrs;
    int bits;
    int last;
    bits = int'(pam_bits(mod));
    last = quadrature ? 2 * bits - 1 : bits - 1;
    llrs = '0;
    for (int q = 0; q < 4; q++) begin
      logic [2:0] place;
      place = 3'(last - q);
      if (q < bits) begin
        llrs[q] = level_llrs[place];
      end
    end
    return llrs;
  endfunction

  function automatic logic [7:0][LlrW-1:0] level_llrs(logic [Pairs-1:0][2*LlrW-1:0] llrs,
                                                      llr_pair_t first);
    logic [7:0][LlrW-1:0] window;
    for (int t = 0; t < 4; t++) begin
      logic [LlrPairW:0] pair;
      pair = (LlrPairW + 1)'(first) + (LlrPairW + 1)'(t);
      window[2*t+1-:2] = (pair < (LlrPairW + 1)'(Pairs)) ? llrs[pair[LlrPairW-1:0]] : '0;
    end
    return window;
  endfunction

  logic [CtxW-1:0] s2_ctx_q;
  dim_llrs_t s2_sib_i_q;
  dim_llrs_t s2_sib_q_q;
  dim_llrs_t s2_low_i_q;
  dim_llrs_t s2_low_q_q;

  always_ff @(posedge clk_i) begin
    logic [7:0][LlrW-1:0] sib;
    logic [7:0][LlrW-1:0] low;
    mod_e sib_mod;
    mod_e low_mod;
    sib = level_llrs(la_rd[s1_i.path], llr_pairs_i[s1_i.ctx][s1_i.level]);
    low = level_llrs(la_rd[s1_i.path], llr_pairs_i[s1_i.ctx][s1_i.low]);
    sib_mod = mods_i[s1_i.ctx][s1_i.level];
    low_mod = mods_i[s1_i.ctx][s1_i.low];
    s2_sib_i_q <= dim_llrs(sib_mod, sib, 1'b0);
    s2_sib_q_q <= dim_llrs(sib_mod, sib, 1'b1);
    s2_low_i_q <= dim_llrs(low_mod, low, 1'b0);
    s2_low_q_q <= dim_llrs(low_mod, low, 1'b1);
    s2_ctx_q   <= s1_i.ctx;
  end

  // ---------------------------------------------------------------------------
  // Stage 2: penalty of every bit
  // ---------------------------------------------------------------------------

  // A job without a priori LLRs takes a zero weight, so that every penalty is
  // zero whatever its hand-off carried
  logic [PriorWeightW-1:0] s2_weight;

  assign s2_weight = prior_i ? prior_w_i[s2_ctx_q] : '0;

  function automatic dim_prior_t dim_prior(dim_llrs_t llrs, logic [PriorWeightW-1:0] weight);
    dim_prior_t bits;
    for (int q = 0; q < 4; q++) begin
      bits.penalty[q] = prior_penalty(llr_magnitude(llrs[q]), weight);
      bits.against[q] = !llrs[q][LlrW-1];
    end
    return bits;
  endfunction

  dim_prior_t s3_sib_i_q;
  dim_prior_t s3_sib_q_q;
  dim_prior_t s3_low_i_q;
  dim_prior_t s3_low_q_q;

  always_ff @(posedge clk_i) begin
    s3_sib_i_q <= dim_prior(s2_sib_i_q, s2_weight);
    s3_sib_q_q <= dim_prior(s2_sib_q_q, s2_weight);
    s3_low_i_q <= dim_prior(s2_low_i_q, s2_weight);
    s3_low_q_q <= dim_prior(s2_low_q_q, s2_weight);
  end

  // ---------------------------------------------------------------------------
  // Stage 3: penalty of every level index
  // ---------------------------------------------------------------------------

  // Sum the penalties of the disagreeing bits of the two upper and of the
  // two lower Gray code bits, for every value of those two bits
  function automatic penalty_parts_t penalty_parts(dim_prior_t bits);
    penalty_parts_t parts;
    for (int h = 0; h < 4; h++) begin
      parts.upper[h] = '0;
      parts.lower[h] = '0;
      for (int q = 0; q < 2; q++) begin
        if (h[q] == bits.against[q+2]) begin
          parts.upper[h] = parts.upper[h] + PenaltyPartW'(bits.penalty[q+2]);
        end
        if (h[q] == bits.against[q]) begin
          parts.lower[h] = parts.lower[h] + PenaltyPartW'(bits.penalty[q]);
        end
      end
    end
    return parts;
  endfunction

  // Penalty of every level index: the parts of its Gray code
  function automatic dim_penalty_t [MaxPam-1:0] index_penalties(penalty_parts_t parts);
    dim_penalty_t [MaxPam-1:0] penalties;
    for (int k = 0; k < MaxPam; k++) begin
      logic [3:0] code;
      code = 4'(k) ^ (4'(k) >> 1);
      penalties[k] = DimPenaltyW'(parts.upper[code[3:2]]) + DimPenaltyW'(parts.lower[code[1:0]]);
    end
    return penalties;
  endfunction

  assign sib_penalty_i_o = index_penalties(penalty_parts(s3_sib_i_q));
  assign sib_penalty_q_o = index_penalties(penalty_parts(s3_sib_q_q));
  assign low_parts_i_o   = penalty_parts(s3_low_i_q);
  assign low_parts_q_o   = penalty_parts(s3_low_q_q);

`ifndef SYNTHESIS
  // A path's LLRs are replaced only while none of its steps reads them
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   turn_start_i |-> !(s1_i.valid && (s1_i.path == turn_i)))
  else $error("kur_tse: a priori LLRs of path %0d replaced under its step", turn_i);
`endif

endmodule

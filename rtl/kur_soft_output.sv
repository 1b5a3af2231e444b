// Soft-output unit

module kur_soft_output
  import kur_pkg::*;
#(
    parameter cfg_t Cfg = DefaultCfg,
    parameter type bcast_t = kur_pkg::ctx_bcast_t,
    parameter type res_t = kur_pkg::res_beat_t,
    parameter type wr_t = kur_pkg::rob_wr_t,
    parameter type prior_t = kur_pkg::prior_wr_t
) (
    input logic clk_i,
    input logic rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    // Only the modulation, layer, clip and a priori fields of the shared structs are used
    input job_t job_i,

    input logic   bcast_valid_i,
    input bcast_t bcast_i,
    // verilator lint_on UNUSEDSIGNAL

    input  logic res_valid_i,
    output logic res_ready_o,
    input  res_t res_i,

    input logic   prior_wr_valid_i,
    input prior_t prior_wr_i,

    output logic rob_wr_valid_o,
    output wr_t  rob_wr_o,

    output logic release_valid_o,
    output logic [CtxW-1:0] release_ctx_o
);

  localparam int unsigned Lanes = ResultBitsPerBeat;
  localparam int unsigned LanePairs = Lanes / 2;
  localparam int unsigned RowPairs = MaxBits / 2;
  localparam int unsigned PairW = $clog2(RowPairs);
  localparam int unsigned LanePairW = $clog2(LanePairs);
  localparam int unsigned BeatW = PairW - LanePairW;
  localparam int unsigned HalfBitsW = 3;
  localparam int unsigned ProductW = DiffW + ScaleMantW;
  localparam int unsigned MaxLeftShift = 8;
  localparam int unsigned MaxRightShift = ProductW + 1;
  localparam int unsigned LeftW = $clog2(MaxLeftShift + 1);
  localparam int unsigned RightW = $clog2(MaxRightShift + 1);
  localparam int unsigned ShiftedW = ProductW + MaxLeftShift + 1;
  localparam int unsigned Contexts = Cfg.num_contexts;
  localparam int unsigned ExponentW = ScaleExpW + 1;
  localparam int unsigned ScaleFractionBits = 31;
  localparam int unsigned Slots = Cfg.rob_depth;
  localparam int unsigned SlotIdxW = (Slots > 1) ? $clog2(Slots) : 1;
  localparam int unsigned LowW = LlrW + 1;
  localparam int unsigned BiasW = LlrW + 2;
  localparam int unsigned SumW = BiasW + 1;
  localparam int unsigned ValueW = SumW - 1;
  localparam logic [LlrW-1:0] LlrLowest = {1'b1, {(LlrW - 1) {1'b0}}};

  // ---------------------------------------------------------------------------
  // Context tables
  // ---------------------------------------------------------------------------

  logic [Contexts-1:0][ScaleMantW-1:0] scale_mant_q;
  logic [Contexts-1:0][LeftW-1:0] left_shift_q;
  logic [Contexts-1:0][RightW-1:0] right_shift_q;
  logic [Contexts-1:0][MaxLayers-1:0][LayerW-1:0] level_layer_q;
  mod_e [Contexts-1:0][MaxLayers-1:0] level_mod_q;

  logic signed [ExponentW-1:0] exponent;
  logic [ExponentW-1:0] exponent_negated;
  logic [LeftW-1:0] left_shift;
  logic [RightW-1:0] right_shift;

  // Fold in the difference's fraction bits and the mantissa's binary point,
  // then split the exponent into a bounded left or right shift
  assign exponent = $signed(
      {bcast_i.scale_exp[ScaleExpW-1], bcast_i.scale_exp}
  ) - $signed(
      ExponentW'(ScaleFractionBits)
  );
  assign exponent_negated = ExponentW'(-exponent);

  always_comb begin
    left_shift  = '0;
    right_shift = '0;
    if (!exponent[ExponentW-1]) begin
      if (ExponentW'(exponent) < ExponentW'(MaxLeftShift)) begin
        left_shift = LeftW'(exponent);
      end else begin
        left_shift = LeftW'(MaxLeftShift);
      end
    end else if (exponent_negated > ExponentW'(MaxRightShift)) begin
      right_shift = RightW'(MaxRightShift);
    end else begin
      right_shift = RightW'(exponent_negated);
    end
  end

  // Tables need no reset: a context is broadcast before any record uses it
  always_ff @(posedge clk_i) begin
    if (bcast_valid_i) begin
      scale_mant_q[bcast_i.ctx] <= bcast_i.scale_mant;
      left_shift_q[bcast_i.ctx] <= left_shift;
      right_shift_q[bcast_i.ctx] <= right_shift;
      level_layer_q[bcast_i.ctx][bcast_i.level] <= bcast_i.layer;
      level_mod_q[bcast_i.ctx][bcast_i.level] <= bcast_i.mod;
    end
  end

  // Pair offset of each layer in the output row, fixed for the job. A start
  // counts the pairs of the layers below, fewer than RowPairs, so layer 0
  // needs no register.
  logic [MaxLayers-1:1][PairW-1:0] layer_start_q;
  logic [MaxLayers-1:0][PairW-1:0] layer_start;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      layer_start_q <= '0;
    end else begin
      for (int layer = 1; layer < MaxLayers; layer++) begin
        automatic logic [PairW-1:0] start = '0;
        for (int lower = 0; lower < layer; lower++) begin
          start = start + PairW'(bits_per_symbol(job_i.mods[lower]) >> 1);
        end
        layer_start_q[layer] <= start;
      end
    end
  end

  assign layer_start = {layer_start_q, PairW'(0)};

  // ---------------------------------------------------------------------------
  // Stage 0: accept a beat, multiply, place the levels, read the slot store
  // ---------------------------------------------------------------------------

  logic ready_q;
  logic accept;
  logic [BeatW-1:0] beat_count_q;
  logic [BeatW-1:0] beat_index;
  logic [SlotW-1:0] slot_hold_q;
  logic [CtxW-1:0] ctx_hold_q;
  logic [BudgetW-1:0] credit_hold_q;
  logic [SlotW-1:0] beat_slot;
  logic [CtxW-1:0] beat_ctx;
  logic [BudgetW-1:0] beat_credit;
  logic extrinsic;
  logic prior_read;
  logic [RobDataW-1:0] prior_row;

  logic [MaxLayers-1:0][HalfBitsW-1:0] level_pairs;
  // verilator lint_off UNUSEDSIGNAL
  // Level 0 starts the record, at pair 0
  logic [MaxLayers-1:0][PairW-1:0] level_tree_start;
  // verilator lint_on UNUSEDSIGNAL
  logic [MaxLayers-1:0][PairW-1:0] level_row_start;

  // Ready once out of reset; the unit never stalls
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  assign res_ready_o = ready_q;
  assign accept = res_valid_i && ready_q;

  // Track the beat index and the first beat's fields
  assign beat_index = res_i.first ? '0 : beat_count_q;
  assign beat_slot = res_i.first ? res_i.slot : slot_hold_q;
  assign beat_ctx = res_i.first ? res_i.ctx : ctx_hold_q;
  assign beat_credit = res_i.first ? res_i.nodes : credit_hold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_count_q <= '0;
      slot_hold_q <= '0;
      ctx_hold_q <= '0;
      credit_hold_q <= '0;
    end else if (accept) begin
      beat_count_q <= beat_index + 1'b1;
      slot_hold_q <= beat_slot;
      ctx_hold_q <= beat_ctx;
      credit_hold_q <= beat_credit;
    end
  end

  // Take the LLRs off the posterior only in extrinsic output
  assign extrinsic  = job_i.prior && !job_i.posterior;
  assign prior_read = accept && extrinsic;

  // A priori LLRs of each reorder slot, written at hand-off
  kur_ram_1r1w #(
      .Width(RobDataW),
      .Depth(Slots)
  ) u_prior_store (
      .clk_i(clk_i),
      .wr_en_i(prior_wr_valid_i),
      .wr_addr_i(SlotIdxW'(prior_wr_i.slot)),
      .wr_data_i(prior_wr_i.la),
      .rd_en_i(prior_read),
      .rd_addr_i(SlotIdxW'(beat_slot)),
      .rd_data_o(prior_row)
  );

  // Find where each level sits in the record and in the row
  always_comb begin
    automatic logic [PairW-1:0] tree_start = '0;
    for (int level = 0; level < MaxLayers; level++) begin
      if (LayerCountW'(level) < job_i.layers) begin
        level_pairs[level] = HalfBitsW'(bits_per_symbol(level_mod_q[beat_ctx][level]) >> 1);
      end else begin
        level_pairs[level] = '0;
      end
      level_tree_start[level] = tree_start;
      level_row_start[level] = layer_start[level_layer_q[beat_ctx][level]];
      tree_start = tree_start + PairW'(level_pairs[level]);
    end
  end

  logic s1_valid_q;
  logic s1_first_q;
  logic s1_last_q;
  logic s1_empty_q;
  logic s1_extrinsic_q;
  logic [BeatW-1:0] s1_beat_q;
  logic [SlotW-1:0] s1_slot_q;
  logic [CtxW-1:0] s1_ctx_q;
  logic [BudgetW-1:0] s1_credit_q;
  logic [Lanes-1:0] s1_hyp_q;
  logic [Lanes-1:0] s1_counter_q;
  logic [Lanes-1:0][ProductW-1:0] s1_product_q;
  logic [LeftW-1:0] s1_left_q;
  logic [RightW-1:0] s1_right_q;
  logic [MaxLayers-1:0][HalfBitsW-1:0] s1_level_pairs_q;
  logic [MaxLayers-1:1][PairW-1:0] s1_level_tree_q;
  logic [MaxLayers-1:0][PairW-1:0] s1_level_tree;
  logic [MaxLayers-1:0][PairW-1:0] s1_level_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= accept;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      s1_first_q <= res_i.first;
      s1_last_q <= res_i.last;
      s1_empty_q <= res_i.empty;
      s1_extrinsic_q <= extrinsic;
      s1_beat_q <= beat_index;
      s1_slot_q <= beat_slot;
      s1_ctx_q <= beat_ctx;
      s1_credit_q <= beat_credit;
      s1_hyp_q <= res_i.hyp;
      s1_counter_q <= res_i.has_counter;
      for (int lane = 0; lane < Lanes; lane++) begin
        s1_product_q[lane] <= ProductW'(res_i.diff[lane]) * ProductW'(scale_mant_q[beat_ctx]);
      end
      s1_left_q <= left_shift_q[beat_ctx];
      s1_right_q <= right_shift_q[beat_ctx];
      s1_level_pairs_q <= level_pairs;
      s1_level_tree_q <= level_tree_start[MaxLayers-1:1];
      s1_level_row_q <= level_row_start;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: scale by the exponent, map row pairs to lanes, pick the a priori
  // LLR of each lane
  // ---------------------------------------------------------------------------

  logic [Lanes-1:0] scaled_over;
  logic [Lanes-1:0][LowW-1:0] scaled_low;
  logic [RowPairs-1:0] pair_take;
  logic [RowPairs-1:0][LanePairW-1:0] pair_lane;
  logic [LanePairs-1:0][PairW-1:0] lane_row_pair;
  logic [RowPairs-1:0][1:0][LlrW-1:0] prior_pairs;
  logic [Lanes-1:0][BiasW-1:0] bias;

  // Keep one fraction bit below the result for rounding, and magnitudes up
  // to 256, since an a priori LLR can bring a D of up to 253 back inside the
  // clip
  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      automatic logic [ShiftedW-2:0] widened = (ShiftedW - 1)'(s1_product_q[lane]) << s1_left_q;
      automatic logic [ShiftedW-1:0] shifted = {widened, 1'b0} >> s1_right_q;
      scaled_over[lane] = |shifted[ShiftedW-1:LowW];
      scaled_low[lane]  = shifted[LowW-1:0];
    end
  end

  assign s1_level_tree = {s1_level_tree_q, PairW'(0)};

  // Each row pair takes its byte pair from the level that covers it
  always_comb begin
    for (int pair = 0; pair < RowPairs; pair++) begin
      automatic logic [PairW:0] source = '0;
      automatic logic hit = 1'b0;
      for (int level = 0; level < MaxLayers; level++) begin
        automatic logic [PairW:0] row_start = (PairW + 1)'(s1_level_row_q[level]);
        automatic logic [PairW:0] offset = (PairW + 1)'(pair) - row_start;
        if ((PairW + 1)'(pair) >= row_start && offset < (PairW + 1)'(s1_level_pairs_q[level])) begin
          hit = 1'b1;
          source = source | (s1_level_tree[level] + offset);
        end
      end
      pair_take[pair] = hit && (source[PairW-1:LanePairW] == s1_beat_q);
      pair_lane[pair] = source[LanePairW-1:0];
    end
  end

  // Find the row pair of each lane pair; lanes past the record find none
  always_comb begin
    for (int lane_pair = 0; lane_pair < LanePairs; lane_pair++) begin
      automatic logic [  PairW:0] entry = (PairW + 1)'({s1_beat_q, LanePairW'(lane_pair)});
      automatic logic [PairW-1:0] target = '0;
      for (int level = 0; level < MaxLayers; level++) begin
        automatic logic [PairW:0] tree_start = (PairW + 1)'(s1_level_tree[level]);
        automatic logic [PairW:0] offset = entry - tree_start;
        if (entry >= tree_start && offset < (PairW + 1)'(s1_level_pairs_q[level])) begin
          target = target | (s1_level_row_q[level] + PairW'(offset));
        end
      end
      lane_row_pair[lane_pair] = target;
    end
  end

  assign prior_pairs = prior_row;

  // Fold the rounding half, the sign and the a priori LLR into one addend,
  // 1 - 2 g La. With the scaled value in half LSBs, their sum halved and
  // rounded down is D - g La. The store's rows may be unknown, so zero stands
  // in for them outside extrinsic output.
  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      automatic logic [ LlrW-1:0] prior = '0;
      automatic logic [BiasW-1:0] twice;
      if (s1_extrinsic_q) begin
        prior = prior_pairs[lane_row_pair[lane/2]][lane%2];
      end
      if (prior == LlrLowest) begin
        prior = LlrLowest + 1'b1;
      end
      twice = {prior[LlrW-1], prior, 1'b0};
      bias[lane] = s1_hyp_q[lane] ? BiasW'(1) + twice : BiasW'(1) - twice;
    end
  end

  logic s2_valid_q;
  logic s2_first_q;
  logic s2_last_q;
  logic s2_empty_q;
  logic [SlotW-1:0] s2_slot_q;
  logic [CtxW-1:0] s2_ctx_q;
  logic [BudgetW-1:0] s2_credit_q;
  logic [Lanes-1:0] s2_hyp_q;
  logic [Lanes-1:0] s2_counter_q;
  logic [Lanes-1:0] s2_over_q;
  logic [Lanes-1:0][LowW-1:0] s2_low_q;
  logic [Lanes-1:0][BiasW-1:0] s2_bias_q;
  logic [RowPairs-1:0] s2_take_q;
  logic [RowPairs-1:0][LanePairW-1:0] s2_lane_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_first_q <= s1_first_q;
      s2_last_q <= s1_last_q;
      s2_empty_q <= s1_empty_q;
      s2_slot_q <= s1_slot_q;
      s2_ctx_q <= s1_ctx_q;
      s2_credit_q <= s1_credit_q;
      s2_hyp_q <= s1_hyp_q;
      s2_counter_q <= s1_counter_q;
      s2_over_q <= scaled_over;
      s2_low_q <= scaled_low;
      s2_bias_q <= bias;
      s2_take_q <= pair_take;
      s2_lane_q <= pair_lane;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: round, take off the a priori LLR, clip, sign, gather into the row
  // ---------------------------------------------------------------------------

  logic [LlrW-1:0] clip;
  logic signed [ValueW-1:0] clip_high;
  logic signed [ValueW-1:0] clip_low;
  logic [Lanes-1:0][LlrW-1:0] llr;
  logic [RowPairs-1:0][2*LlrW-1:0] row_q;
  logic [RowPairs-1:0][2*LlrW-1:0] row_next;

  assign clip = LlrW'(job_i.llr_clip);
  assign clip_high = ValueW'(clip);
  assign clip_low = -clip_high;

  // Clip D - g La and give it the sign g. A D of 256 or more or a missing
  // counter-hypothesis lies beyond the clip whatever the a priori LLR.
  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      automatic logic signed [SumW-1:0] low = SumW'(s2_low_q[lane]);
      automatic logic signed [SumW-1:0] addend = SumW'($signed(s2_bias_q[lane]));
      automatic logic signed [SumW-1:0] sum = low + addend;
      automatic logic signed [ValueW-1:0] value = ValueW'(sum >>> 1);
      automatic logic [LlrW-1:0] clipped;
      if (!s2_counter_q[lane] || s2_over_q[lane] || (value > clip_high)) begin
        clipped = clip;
      end else if (value < clip_low) begin
        clipped = -clip;
      end else begin
        clipped = value[LlrW-1:0];
      end
      if (s2_empty_q) begin
        llr[lane] = '0;
      end else begin
        llr[lane] = s2_hyp_q[lane] ? -clipped : clipped;
      end
    end
  end

  always_comb begin
    for (int pair = 0; pair < RowPairs; pair++) begin
      if (s2_take_q[pair]) begin
        row_next[pair] = {llr[2*s2_lane_q[pair]+1], llr[2*s2_lane_q[pair]]};
      end else if (s2_first_q) begin
        row_next[pair] = '0;
      end else begin
        row_next[pair] = row_q[pair];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_q) begin
      row_q <= row_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Reorder write and context release
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rob_wr_valid_o  <= 1'b0;
      release_valid_o <= 1'b0;
      release_ctx_o   <= '0;
    end else begin
      rob_wr_valid_o  <= s2_valid_q && s2_last_q;
      release_valid_o <= s2_valid_q && s2_last_q;
      if (s2_valid_q && s2_last_q) begin
        release_ctx_o <= s2_ctx_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_q && s2_last_q) begin
      rob_wr_o <= '0;
      rob_wr_o.slot <= s2_slot_q;
      rob_wr_o.credit <= s2_credit_q;
      rob_wr_o.llr <= row_next;
    end
  end

`ifndef SYNTHESIS
  logic in_record_q;
  logic empty_hold_q;
  logic [SlotW-1:0] read_slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_record_q  <= 1'b0;
      empty_hold_q <= 1'b0;
    end else if (accept) begin
      in_record_q  <= !res_i.last;
      empty_hold_q <= res_i.empty;
    end
  end

  assign read_slot = in_record_q ? slot_hold_q : res_i.slot;

  initial
    assert (Lanes % 2 == 0 && MaxBits % Lanes == 0)
    else $fatal(1, "kur_soft_output: bad lane geometry");

  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |-> res_i.first == !in_record_q)
  else $error("kur_soft_output: record beats out of sequence");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   accept && !res_i.first |-> res_i.slot == slot_hold_q && res_i.ctx == ctx_hold_q)
  else $error("kur_soft_output: record beats from two vectors");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   bcast_valid_i && job_i.dir == DirUplink |-> bcast_i.mod == job_i.mods[bcast_i.layer])
  else $error("kur_soft_output: broadcast modulation differs from the job's");

  assert property (@(posedge clk_i) disable iff (!rst_ni) clip <= 8'd127)
  else $error("kur_soft_output: clip above the 8-bit range");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   accept && !res_i.first |-> res_i.empty == empty_hold_q)
  else $error("kur_soft_output: empty flag differs between beats of a record");

  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |-> job_i.prior || !job_i.posterior)
  else $error("kur_soft_output: posterior output in a job without a priori LLRs");

  // A store write lands after the read of the same cycle
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   extrinsic && prior_wr_valid_i && (accept || in_record_q)
                   |-> SlotIdxW'(prior_wr_i.slot) != SlotIdxW'(read_slot))
  else $error("kur_soft_output: slot store written at the slot of the record being read");

  // Shadow slot store: each row is pending from its write at hand-off until
  // the last beat of that slot's record, which reads it in extrinsic output
  logic [Slots-1:0] store_pending_q;
  logic [RobDataW-1:0] store_row_q[Slots];
  logic store_read_q;
  logic [SlotW-1:0] store_read_slot_q;
  logic [RobDataW-1:0] store_expected_q;
  logic [SlotIdxW-1:0] write_slot;
  logic [SlotIdxW-1:0] record_slot;

  assign write_slot  = SlotIdxW'(prior_wr_i.slot);
  assign record_slot = SlotIdxW'(beat_slot);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_pending_q <= '0;
      store_read_q <= 1'b0;
    end else begin
      if (accept && res_i.last) begin
        store_pending_q[record_slot] <= 1'b0;
      end
      if (prior_wr_valid_i) begin
        store_pending_q[write_slot] <= 1'b1;
      end
      store_read_q <= prior_read;
    end
  end

  always_ff @(posedge clk_i) begin
    if (prior_wr_valid_i) begin
      store_row_q[write_slot] <= prior_wr_i.la;
    end
    if (prior_read) begin
      store_read_slot_q <= beat_slot;
      store_expected_q  <= store_row_q[record_slot];
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) prior_wr_valid_i |-> job_i.prior)
  else $error("kur_soft_output: slot store written in a job without a priori LLRs");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   prior_wr_valid_i |-> !store_pending_q[write_slot])
  else $error("kur_soft_output: slot store row %0d written again before its record", write_slot);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   accept && res_i.first && job_i.prior |-> store_pending_q[record_slot])
  else $error("kur_soft_output: record of slot %0d with no slot store row", record_slot);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   accept && !job_i.prior |-> !store_pending_q[record_slot])
  else $error("kur_soft_output: slot %0d has a slot store row in a plain job", record_slot);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   store_read_q |-> prior_row == store_expected_q)
  else $error("kur_soft_output: slot store row %0d differs from its write", store_read_slot_q);
`endif

endmodule

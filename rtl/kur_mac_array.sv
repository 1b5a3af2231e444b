// Beamforming MAC array

module kur_mac_array
  import kur_pkg::*;
#(
    parameter cfg_t Cfg = DefaultCfg
) (
    input  logic                   clk_i,
    // verilator lint_off SYNCASYNCNET
    // The reset also gates the assertions at the end of the module
    input  logic                   rst_ni,
    // verilator lint_on SYNCASYNCNET
    // verilator lint_off UNUSEDSIGNAL
    // Only the direction, layer and antenna counts and beta of the job are used
    input  job_t                   job_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                   job_start_i,
    input  logic                   bcast_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    // Only the context, level, last, layer, modulation and exponent fields are used
    input  ctx_bcast_t             bcast_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic                   h_rd_valid_o,
    input  logic                   h_rd_ready_i,
    output h_rd_req_t              h_rd_o,
    input  logic                   h_data_valid_i,
    input  logic       [HRowW-1:0] h_data_i,
    output logic                   load_idle_o,
    input  logic                   vec_valid_i,
    output logic                   vec_ready_o,
    input  vec_beat_t              vec_i,
    output logic                   bvec_valid_o,
    input  logic                   bvec_ready_i,
    output bvec_t                  bvec_o,
    input  logic                   wvec_valid_i,
    output logic                   wvec_ready_o,
    input  wvec_t                  wvec_i,
    output logic                   out_valid_o,
    input  logic                   out_ready_i,
    output out_beat_t              out_o,
    output logic                   release_valid_o,
    output logic       [ CtxW-1:0] release_ctx_o,
    output logic                   sat_valid_o,
    output logic       [      5:0] sat_count_o
);

  localparam int unsigned Rows = MaxLayers;
  localparam int unsigned Cols = Cfg.array_macs / Rows;
  localparam int unsigned Phases = MaxAntennas / Cols;
  localparam int unsigned PhaseW = $clog2(Phases);
  localparam int unsigned HalfRows = Rows / 2;

  // Arithmetic widths; the multipliers take a 16-bit h and an operand of up
  // to 24 bits, and uplink products fit in the lower 32 bits
  localparam int unsigned TermW = SampleW + WW;
  localparam int unsigned UlTermW = 2 * SampleW;
  localparam int unsigned PartW = UlTermW + 3;
  localparam int unsigned LayerSumW = PartW + 2;
  localparam int unsigned ColPartW = TermW + 3;
  localparam int unsigned ColSumW = ColPartW + 1;
  localparam int unsigned AccW = 44;

  typedef struct packed {
    logic signed [SampleW-1:0] im;
    logic signed [SampleW-1:0] re;
  } sample_t;

  typedef struct packed {
    logic signed [TermW-1:0] rr;
    logic signed [TermW-1:0] ii;
    logic signed [TermW-1:0] ri;
    logic signed [TermW-1:0] ir;
  } prod_t;

  typedef struct packed {
    logic signed [PartW-1:0] re;
    logic signed [PartW-1:0] im;
  } part_t;

  typedef struct packed {
    logic signed [LayerSumW-1:0] re;
    logic signed [LayerSumW-1:0] im;
  } layer_sum_t;

  typedef struct packed {
    logic signed [ColPartW-1:0] re;
    logic signed [ColPartW-1:0] im;
  } col_part_t;

  typedef struct packed {
    logic signed [ColSumW-1:0] re;
    logic signed [ColSumW-1:0] im;
  } col_sum_t;

  typedef struct packed {
    logic signed [AccW-1:0] re;
    logic signed [AccW-1:0] im;
  } acc_t;

  logic en;
  logic [AntennaCountW-1:0] antennas;
  logic [LayerCountW-1:0] layers;

  assign antennas = job_i.antennas;
  assign layers   = job_i.layers;

  // ---------------------------------------------------------------------------
  // Job shape and slot map
  // ---------------------------------------------------------------------------

  // A slot is one row in one cycle of a vector, and multiplies one layer by
  // one group of eight antennas. The map gives the group, the layer and
  // whether that layer is below N, for every row and cycle.
  logic quad;
  logic spill;
  logic [PhaseW-1:0] last_cycle;
  logic [Rows-1:0][Phases-1:0][PhaseW-1:0] map_group;
  logic [Rows-1:0][Phases-1:0][LayerW-1:0] map_layer;
  logic [Rows-1:0][Phases-1:0] map_live;

  // Layer and group of a slot when the E = 8 - N idle rows of a job with
  // `count` layers share the work: row N + j of cycle c takes layer cE + j in
  // group c + 1, so the layer's own row moves one group ahead after that cycle
  function automatic int spill_layer(int count, int row, int phase);
    return (row < count) ? row : (Rows - count) * phase + row - count;
  endfunction

  function automatic int spill_group(int count, int row, int phase);
    if (row >= count) begin
      return phase + 1;
    end
    return (phase > row / (Rows - count)) ? phase + 1 : phase;
  endfunction

  // Register the shape of the job
  logic spill5;
  logic spill6;
  logic [LayerCountW-1:0] shape_layers;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quad         <= 1'b0;
      spill5       <= 1'b0;
      spill6       <= 1'b0;
      shape_layers <= '0;
      last_cycle   <= '0;
    end else begin
      automatic logic uplink = (job_i.dir == DirUplink);
      automatic logic [PhaseW-1:0] last_group = PhaseW'((job_i.antennas - 1'b1) >> 3);
      automatic logic next_quad = uplink && (job_i.layers <= LayerCountW'(HalfRows));
      automatic logic next_spill5;
      automatic logic next_spill6;
      next_spill5 = uplink && (job_i.layers == LayerCountW'(5)) && (last_group >= 2);
      next_spill6 = uplink && (job_i.layers == LayerCountW'(6)) && (last_group == 3);
      quad <= next_quad;
      spill5 <= next_spill5;
      spill6 <= next_spill6;
      shape_layers <= job_i.layers;
      if (next_quad) begin
        last_cycle <= PhaseW'((job_i.antennas - 1'b1) >> 4);
      end else begin
        last_cycle <= last_group - PhaseW'(next_spill5 || next_spill6);
      end
    end
  end

  assign spill = spill5 || spill6;

  // Decode the map from the shape, so that synthesis keeps only the layer
  // and group choices that some shape can make
  always_comb begin
    for (int row = 0; row < Rows; row++) begin
      for (int phase = 0; phase < Phases; phase++) begin
        automatic int layer = row;
        automatic logic [PhaseW-1:0] group = PhaseW'(phase);
        if (quad) begin
          layer = row % HalfRows;
          group = PhaseW'(2 * phase + row / HalfRows);
        end else if (spill5) begin
          layer = spill_layer(5, row, phase);
          group = PhaseW'(spill_group(5, row, phase));
        end else if (spill6) begin
          layer = spill_layer(6, row, phase);
          group = PhaseW'(spill_group(6, row, phase));
        end
        map_group[row][phase] = group;
        map_layer[row][phase] = LayerW'(layer);
        map_live[row][phase]  = (layer < int'(shape_layers));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Context tables from the broadcast
  // ---------------------------------------------------------------------------

  logic [NumContexts-1:0][MaxLayers-1:0][LayerW-1:0] perm_q;
  mod_e [NumContexts-1:0][MaxLayers-1:0] mod_q;
  logic [NumContexts-1:0][BlockExpW-1:0] exp_q;

  // Capture permutation, modulation and exponent
  always_ff @(posedge clk_i) begin
    if (bcast_valid_i) begin
      perm_q[bcast_i.ctx][bcast_i.level] <= bcast_i.layer;
      mod_q[bcast_i.ctx][bcast_i.level]  <= bcast_i.mod;
      exp_q[bcast_i.ctx]                 <= bcast_i.block_exp;
    end
  end

  // ---------------------------------------------------------------------------
  // Weight banks
  // ---------------------------------------------------------------------------

  logic [CtxW-1:0] lookup_ctx;
  logic bank_hit;
  logic issue_bank;
  logic issue;
  logic [PhaseW-1:0] issue_phase;
  logic [Rows-1:0][Cols-1:0][ComplexW-1:0] weight;

  kur_mac_bank #(
      .Cfg(Cfg)
  ) u_bank (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .job_start_i(job_start_i),
      .antennas_i(antennas),
      .map_group_i(map_group),
      .map_layer_i(map_layer),
      .map_live_i(map_live),
      .publish_i(bcast_valid_i && bcast_i.last),
      .publish_ctx_i(bcast_i.ctx),
      .load_idle_o(load_idle_o),
      .h_rd_valid_o(h_rd_valid_o),
      .h_rd_ready_i(h_rd_ready_i),
      .h_rd_o(h_rd_o),
      .h_data_valid_i(h_data_valid_i),
      .h_data_i(h_data_i),
      .lookup_ctx_i(lookup_ctx),
      .lookup_hit_o(bank_hit),
      .lookup_bank_o(issue_bank),
      .issue_i(issue),
      .issue_bank_i(issue_bank),
      .read_valid_i(issue),
      .read_bank_i(issue_bank),
      .read_phase_i(issue_phase),
      .weight_o(weight)
  );

  // ---------------------------------------------------------------------------
  // Downlink input: w into layer order
  // ---------------------------------------------------------------------------

  logic dl_valid_q;
  logic [VecIdxW-1:0] dl_seq_q;
  logic [CtxW-1:0] dl_ctx_q;
  w_cplx_t [Rows-1:0] dl_w_q;
  logic [PhaseW-1:0] dl_beat_q;
  logic dl_last_beat;
  logic dl_issue;
  logic ul_issue;

  assign dl_last_beat = (AntennaCountW'({dl_beat_q, 3'b000}) + AntennaCountW'(Cols)) >= antennas;
  assign wvec_ready_o = !dl_valid_q || (dl_issue && dl_last_beat);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dl_valid_q <= 1'b0;
      dl_beat_q  <= '0;
    end else if (job_start_i) begin
      dl_valid_q <= 1'b0;
      dl_beat_q  <= '0;
    end else if (wvec_valid_i && wvec_ready_o) begin
      dl_valid_q <= 1'b1;
      dl_beat_q  <= '0;
    end else if (dl_issue) begin
      dl_valid_q <= !dl_last_beat;
      dl_beat_q  <= dl_beat_q + 1'b1;
    end
  end

  // Row l takes w of the level whose layer is l
  always_ff @(posedge clk_i) begin
    if (wvec_valid_i && wvec_ready_o) begin
      dl_seq_q <= wvec_i.seq;
      dl_ctx_q <= wvec_i.ctx;
      for (int row = 0; row < Rows; row++) begin
        automatic w_cplx_t w = '0;
        for (int level = 0; level < MaxLayers; level++) begin
          if ((LayerCountW'(level) < layers) && (perm_q[wvec_i.ctx][level] == LayerW'(row))) begin
            w = wvec_i.w[level];
          end
        end
        dl_w_q[row] <= w;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Issue
  // ---------------------------------------------------------------------------

  logic [PhaseW-1:0] cycle_q;
  logic last_now;
  logic [PhaseW-1:0] group_low;
  logic [PhaseW-1:0] group_high;
  logic take_beat;
  logic beat_done;
  sample_t [Cols-1:0] held_q;

  // Each cycle reads a low and a high antenna group, the high one always from
  // the current beat. The beat is accepted when the next cycle's high group
  // lies in the next beat, or when the vector ends.
  assign last_now = (cycle_q == last_cycle);
  assign group_low = quad ? {cycle_q[0], 1'b0} : cycle_q;
  assign group_high = quad ? {cycle_q[0], 1'b1} : cycle_q + PhaseW'(spill);
  assign take_beat = last_now || group_high[0];

  // Uplink beats go first; a job never mixes the two directions
  assign lookup_ctx = vec_valid_i ? vec_i.ctx : dl_ctx_q;
  assign ul_issue = en && vec_valid_i && bank_hit;
  assign dl_issue = en && !vec_valid_i && dl_valid_q && bank_hit;
  assign issue = ul_issue || dl_issue;
  assign issue_phase = vec_valid_i ? cycle_q : dl_beat_q;
  assign beat_done = ul_issue && take_beat;
  assign vec_ready_o = beat_done;

  // Count the cycles of a vector
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q <= '0;
    end else if (job_start_i) begin
      cycle_q <= '0;
    end else if (ul_issue) begin
      cycle_q <= last_now ? '0 : cycle_q + 1'b1;
    end
  end

  // Keep the upper half of an accepted beat for a cycle whose low group is
  // still in it
  always_ff @(posedge clk_i) begin
    if (beat_done) begin
      held_q <= vec_i.data[ComplexW*Cols+:ComplexW*Cols];
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: operands
  // ---------------------------------------------------------------------------

  logic s1_valid;
  logic s1_dl;
  logic s1_first;
  logic s1_last;
  logic [CtxW-1:0] s1_ctx;
  logic [VecIdxW-1:0] s1_seq;
  logic [PhaseW-1:0] s1_phase;
  sample_t [Rows-1:0][Cols-1:0] s1_h;
  w_cplx_t [Rows-1:0][Cols-1:0] s1_op;
  logic [Cols-1:0] s1_keep;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid <= 1'b0;
    end else if (job_start_i) begin
      s1_valid <= 1'b0;
    end else if (en) begin
      s1_valid <= issue;
    end
  end

  // Read the weights at issue. The bank and phase select is too slow to sit
  // in front of the multipliers.
  always_ff @(posedge clk_i) begin
    if (issue) begin
      s1_h <= weight;
    end
  end

  // Select the two antenna groups, drop antennas at or past A and give each
  // multiplier its operand, so the product stage starts from registers
  always_ff @(posedge clk_i) begin
    if (ul_issue) begin
      automatic sample_t [1:0][Cols-1:0] y;
      s1_dl    <= 1'b0;
      s1_first <= (cycle_q == '0);
      s1_last  <= last_now;
      s1_phase <= cycle_q;
      s1_ctx   <= vec_i.ctx;
      s1_seq   <= vec_i.seq;
      s1_keep  <= '1;
      for (int slot = 0; slot < 2; slot++) begin
        automatic logic [PhaseW-1:0] group = (slot == 0) ? group_low : group_high;
        automatic logic held = (group[PhaseW-1:1] != group_high[PhaseW-1:1]);
        for (int col = 0; col < Cols; col++) begin
          automatic logic [AntennaCountW-1:0] antenna;
          automatic sample_t sample;
          antenna = AntennaCountW'({group, 3'b000}) + AntennaCountW'(col);
          sample  = vec_i.data[ComplexW*(Cols*32'(group[0])+col)+:ComplexW];
          if (held) begin
            sample = held_q[col];
          end
          y[slot][col] = (antenna < antennas) ? sample : '0;
        end
      end
      for (int row = 0; row < Rows; row++) begin
        automatic logic high = (map_group[row][cycle_q] != group_low);
        for (int col = 0; col < Cols; col++) begin
          s1_op[row][col].re <= WW'(y[high][col].re);
          s1_op[row][col].im <= WW'(y[high][col].im);
        end
      end
    end else if (dl_issue) begin
      s1_dl    <= 1'b1;
      s1_first <= (dl_beat_q == '0);
      s1_last  <= dl_last_beat;
      s1_phase <= dl_beat_q;
      s1_ctx   <= dl_ctx_q;
      s1_seq   <= dl_seq_q;
      for (int row = 0; row < Rows; row++) begin
        for (int col = 0; col < Cols; col++) begin
          s1_op[row][col] <= dl_w_q[row];
        end
      end
      for (int col = 0; col < Cols; col++) begin
        s1_keep[col] <= (AntennaCountW'({dl_beat_q, 3'b000}) + AntennaCountW'(col)) < antennas;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: the four real products of each multiplier
  // ---------------------------------------------------------------------------

  logic s2_valid;
  logic s2_dl;
  logic s2_first;
  logic s2_last;
  logic [CtxW-1:0] s2_ctx;
  logic [VecIdxW-1:0] s2_seq;
  logic [Cols-1:0] s2_keep;
  logic [PhaseW-1:0] s2_phase;
  prod_t [Rows-1:0][Cols-1:0] s2_prod;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid <= 1'b0;
    end else if (job_start_i) begin
      s2_valid <= 1'b0;
    end else if (en) begin
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (en && s1_valid) begin
      s2_dl    <= s1_dl;
      s2_first <= s1_first;
      s2_last  <= s1_last;
      s2_ctx   <= s1_ctx;
      s2_seq   <= s1_seq;
      s2_keep  <= s1_keep;
      s2_phase <= s1_phase;
      for (int row = 0; row < Rows; row++) begin
        for (int col = 0; col < Cols; col++) begin
          automatic sample_t h = s1_h[row][col];
          automatic w_cplx_t op = s1_op[row][col];
          s2_prod[row][col].rr <= TermW'(h.re * op.re);
          s2_prod[row][col].ii <= TermW'(h.im * op.im);
          s2_prod[row][col].ri <= TermW'(h.re * op.im);
          s2_prod[row][col].ir <= TermW'(h.im * op.re);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: conj(h) y over four antennas per row, h w over four layers per
  // column
  // ---------------------------------------------------------------------------

  logic s3_valid;
  logic s3_dl;
  logic s3_first;
  logic s3_last;
  logic [CtxW-1:0] s3_ctx;
  logic [VecIdxW-1:0] s3_seq;
  logic [Cols-1:0] s3_keep;
  logic [PhaseW-1:0] s3_phase;
  logic [Rows-1:0] s3_own;
  // Rows of the upper half that each layer sums
  logic [Rows-1:0][HalfRows-1:0] s3_upper;
  part_t [Rows-1:0][1:0] s3_part;
  col_part_t [Cols-1:0][1:0] s3_col;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid <= 1'b0;
    end else if (job_start_i) begin
      s3_valid <= 1'b0;
    end else if (en) begin
      s3_valid <= s2_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (en && s2_valid) begin
      s3_dl    <= s2_dl;
      s3_first <= s2_first;
      s3_last  <= s2_last;
      s3_ctx   <= s2_ctx;
      s3_seq   <= s2_seq;
      s3_keep  <= s2_keep;
      s3_phase <= s2_phase;

      // Decode the rows that each layer sums in the next stage
      for (int layer = 0; layer < Rows; layer++) begin
        s3_own[layer] <= map_live[layer][s2_phase] &&
            (map_layer[layer][s2_phase] == LayerW'(layer));
        for (int row = HalfRows; row < Rows; row++) begin
          s3_upper[layer][row-HalfRows] <= (row != layer) && map_live[row][s2_phase] &&
              (map_layer[row][s2_phase] == LayerW'(layer));
        end
      end

      for (int row = 0; row < Rows; row++) begin
        for (int group = 0; group < 2; group++) begin
          automatic logic signed [PartW-1:0] sum_re = '0;
          automatic logic signed [PartW-1:0] sum_im = '0;
          for (int col = 0; col < Cols / 2; col++) begin
            automatic prod_t prod = s2_prod[row][Cols/2*group+col];
            sum_re = sum_re + PartW'($signed(prod.rr[UlTermW-1:0])) +
                PartW'($signed(prod.ii[UlTermW-1:0]));
            sum_im = sum_im + PartW'($signed(prod.ri[UlTermW-1:0])) -
                PartW'($signed(prod.ir[UlTermW-1:0]));
          end
          s3_part[row][group].re <= sum_re;
          s3_part[row][group].im <= sum_im;
        end
      end
      for (int col = 0; col < Cols; col++) begin
        for (int group = 0; group < 2; group++) begin
          automatic logic signed [ColPartW-1:0] sum_re = '0;
          automatic logic signed [ColPartW-1:0] sum_im = '0;
          for (int row = 0; row < Rows / 2; row++) begin
            automatic prod_t prod = s2_prod[Rows/2*group+row][col];
            sum_re = sum_re + ColPartW'(prod.rr) - ColPartW'(prod.ii);
            sum_im = sum_im + ColPartW'(prod.ri) + ColPartW'(prod.ir);
          end
          s3_col[col][group].re <= sum_re;
          s3_col[col][group].im <= sum_im;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 4: layer sums and antenna sums
  // ---------------------------------------------------------------------------

  logic s4_valid;
  logic s4_dl;
  logic s4_first;
  logic s4_last;
  logic [CtxW-1:0] s4_ctx;
  logic [VecIdxW-1:0] s4_seq;
  logic [Cols-1:0] s4_keep;
  layer_sum_t [Rows-1:0] s4_sum;
  col_sum_t [Cols-1:0] s4_col;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_valid <= 1'b0;
    end else if (job_start_i) begin
      s4_valid <= 1'b0;
    end else if (en) begin
      s4_valid <= s3_valid;
    end
  end

  // Sum each layer over its own row and at most one upper row, which holds
  // the second group of a beat with four or fewer layers, or a shared slot
  // with 5 or 6 layers
  always_ff @(posedge clk_i) begin
    if (en && s3_valid) begin
      s4_dl    <= s3_dl;
      s4_first <= s3_first;
      s4_last  <= s3_last;
      s4_ctx   <= s3_ctx;
      s4_seq   <= s3_seq;
      s4_keep  <= s3_keep;
      for (int layer = 0; layer < Rows; layer++) begin
        automatic part_t [1:0] own = '0;
        automatic part_t [1:0] upper = '0;
        if (s3_own[layer]) begin
          own = s3_part[layer];
        end
        for (int row = HalfRows; row < Rows; row++) begin
          if (s3_upper[layer][row-HalfRows]) begin
            upper = upper | s3_part[row];
          end
        end
        s4_sum[layer].re <= LayerSumW'(own[0].re) + LayerSumW'(own[1].re) +
            LayerSumW'(upper[0].re) + LayerSumW'(upper[1].re);
        s4_sum[layer].im <= LayerSumW'(own[0].im) + LayerSumW'(own[1].im) +
            LayerSumW'(upper[0].im) + LayerSumW'(upper[1].im);
      end
      for (int col = 0; col < Cols; col++) begin
        s4_col[col].re <= ColSumW'(s3_col[col][0].re) + ColSumW'(s3_col[col][1].re);
        s4_col[col].im <= ColSumW'(s3_col[col][0].im) + ColSumW'(s3_col[col][1].im);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 5: accumulate an uplink vector, or pass a downlink beat
  // ---------------------------------------------------------------------------

  logic s5_done;
  logic s5_dl;
  logic s5_first;
  logic s5_last;
  logic [CtxW-1:0] s5_ctx;
  logic [VecIdxW-1:0] s5_seq;
  logic [Cols-1:0] s5_keep;
  acc_t [Rows-1:0] s5_acc;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s5_done <= 1'b0;
    end else if (job_start_i) begin
      s5_done <= 1'b0;
    end else if (en) begin
      s5_done <= s4_valid && (s4_dl || s4_last);
    end
  end

  always_ff @(posedge clk_i) begin
    if (en && s4_valid) begin
      s5_dl    <= s4_dl;
      s5_first <= s4_first;
      s5_last  <= s4_last;
      s5_ctx   <= s4_ctx;
      s5_seq   <= s4_seq;
      s5_keep  <= s4_keep;
      for (int row = 0; row < Rows; row++) begin
        if (s4_dl) begin
          s5_acc[row].re <= AccW'(s4_col[row].re);
          s5_acc[row].im <= AccW'(s4_col[row].im);
        end else if (s4_first) begin
          s5_acc[row].re <= AccW'(s4_sum[row].re);
          s5_acc[row].im <= AccW'(s4_sum[row].im);
        end else begin
          s5_acc[row].re <= s5_acc[row].re + AccW'(s4_sum[row].re);
          s5_acc[row].im <= s5_acc[row].im + AccW'(s4_sum[row].im);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stages 6 to 10: scale, round, saturate and queue
  // ---------------------------------------------------------------------------

  kur_mac_output #(
      .Cfg (Cfg),
      .AccW(AccW)
  ) u_output (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .job_start_i(job_start_i),
      .layers_i(layers),
      .beta_i(job_i.beta),
      .perm_i(perm_q),
      .mod_i(mod_q),
      .exp_i(exp_q),
      .en_o(en),
      .in_valid_i(s5_done),
      .in_downlink_i(s5_dl),
      .in_first_i(s5_first),
      .in_last_i(s5_last),
      .in_keep_i(s5_keep),
      .in_ctx_i(s5_ctx),
      .in_seq_i(s5_seq),
      .in_acc_i(s5_acc),
      .bvec_valid_o(bvec_valid_o),
      .bvec_ready_i(bvec_ready_i),
      .bvec_o(bvec_o),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_o(out_o),
      .release_valid_o(release_valid_o),
      .release_ctx_o(release_ctx_o),
      .sat_valid_o(sat_valid_o),
      .sat_count_o(sat_count_o)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  initial begin
    assert (Cfg.array_macs == Rows * Cols && Cols == 8)
    else $fatal(1, "kur_mac_array: the array is built for 64 MACs in 8 rows");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   vec_valid_i && !vec_ready_o |=> vec_valid_i && $stable(
      vec_i
  ))
  else $error("kur_mac_array: vector beat changed while stalled");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   wvec_valid_i && !wvec_ready_o |=> wvec_valid_i && $stable(
      wvec_i
  ))
  else $error("kur_mac_array: weight vector changed while stalled");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ul_issue && (cycle_q == '0) |-> vec_i.first)
  else $error("kur_mac_array: first beat flag out of step");

  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_done |-> (vec_i.last == last_now))
  else $error("kur_mac_array: last beat flag out of step");

  // Every layer takes its own row and at most one upper row in a cycle
  for (genvar layer = 0; layer < Rows; layer++) begin : gen_layer_check
    logic [Rows-1:0] upper_match;
    for (genvar row = 0; row < Rows; row++) begin : gen_row
      assign upper_match[row] = (row >= HalfRows) && (row != layer) && map_live[row][s3_phase] &&
          (map_layer[row][s3_phase] == LayerW'(layer));
    end
    assert property (@(posedge clk_i) disable iff (!rst_ni) s3_valid && !s3_dl |-> $onehot0(
        upper_match
    ))
    else $error("kur_mac_array: layer %0d summed from two upper rows", layer);

    assert property (@(posedge clk_i) disable iff (!rst_ni) s3_valid |->
                     (s3_upper[layer] == upper_match[Rows-1:HalfRows]))
    else $error("kur_mac_array: row select of layer %0d differs from the slot map", layer);
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) !(vec_valid_i && dl_valid_q))
  else $error("kur_mac_array: uplink and downlink vectors at once");
`endif

endmodule

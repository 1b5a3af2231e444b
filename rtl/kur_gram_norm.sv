// Gram matrix normalization

module kur_gram_norm
  import kur_pkg::*;
  import kur_chol_pkg::*;
(
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    // Only the layer count, direction, modulations and regularization are used
    input  job_t                                        job_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                        diag_pass_i,
    input  logic                                        entry_pass_i,
    input  logic                                        clear_i,
    input  logic                                        exp_first_i,
    input  logic                                        exp_second_i,
    input  float_t                                      scale_job_i,
    input  float_t                                      weight_job_i,
    input  float_t                                      clip_job_i,
    output logic        [      EntryW-1:0]              read_index_o,
    input  acc_cplx_t                                   read_entry_i,
    output logic                                        last_o,
    output logic                                        load_valid_o,
    output logic        [      EntryW-1:0]              load_index_o,
    output work_cplx_t                                  load_data_o,
    output logic        [      Layers-1:0][WeightW-1:0] weight_o,
    output logic signed [   BlockExpW-1:0]              block_exp_o,
    output logic        [  ScaleMantW-1:0]              scale_mant_o,
    output logic signed [   ScaleExpW-1:0]              scale_exp_o,
    output logic        [       ClipW-1:0]              clip_dist_o,
    output logic        [PriorWeightW-1:0]              prior_w_o
);

  localparam int unsigned QW = AccW + 9;
  localparam int unsigned LowW = 25;
  localparam int unsigned PartW = LowW + PairW;
  localparam int unsigned PW = QW + PairW + 1;
  localparam int unsigned ShiftW = 7;

  typedef logic signed [QW-1:0] q_t;
  typedef logic signed [PW-1:0] p_t;
  typedef logic signed [PartW-1:0] part_t;

  logic [LayerCountW-1:0] layers;

  assign layers = job_i.layers;


  logic [EntryW-1:0] norm_index_q;
  logic [LayerW-1:0] norm_row_q;
  logic [LayerW-1:0] norm_col_q;
  logic norm_issue;
  logic [EntryW-1:0] norm_count;

  // Stage one: regularize and pick the scale constant
  logic n1_valid_q;
  logic n1_diag_q;
  logic [EntryW-1:0] n1_index_q;
  logic [LayerW-1:0] n1_layer_q;
  q_t n1_re_q;
  q_t n1_im_q;
  logic [PairW-1:0] n1_scale_q;
  // Stage two: partial products
  logic n2_valid_q;
  logic n2_diag_q;
  logic [EntryW-1:0] n2_index_q;
  logic [LayerW-1:0] n2_layer_q;
  logic [PartW-1:0] n2_re_low_q;
  part_t n2_re_high_q;
  logic [PartW-1:0] n2_im_low_q;
  part_t n2_im_high_q;
  // Stage three: full products
  logic n3_valid_q;
  logic n3_diag_q;
  logic [EntryW-1:0] n3_index_q;
  logic [LayerW-1:0] n3_layer_q;
  p_t n3_re_q;
  p_t n3_im_q;
  // Stage four: shifted products
  logic n4_valid_q;
  logic n4_diag_q;
  logic [EntryW-1:0] n4_index_q;
  logic [LayerW-1:0] n4_layer_q;
  p_t n4_re_q;
  p_t n4_im_q;

  p_t pmax_q;
  logic signed [ShiftW-1:0] shift_q;
  logic signed [ShiftW-1:0] weight_shift_q;

  assign norm_count = diag_pass_i ? EntryW'(layers)
                    : EntryW'((32'(layers) * (32'(layers) + 1)) >> 1);
  assign norm_issue = (diag_pass_i || entry_pass_i) && (norm_index_q < norm_count);
  assign last_o = (norm_index_q == norm_count) && !n1_valid_q && !n2_valid_q && !n3_valid_q
                   && !n4_valid_q && !load_valid_o;
  assign read_index_o = diag_pass_i
                    ? EntryW'((32'(norm_index_q) * (32'(norm_index_q) + 3)) >> 1) : norm_index_q;

  // Walk the entries in column order
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      norm_index_q <= '0;
      norm_row_q   <= '0;
      norm_col_q   <= '0;
    end else if (norm_issue) begin
      norm_index_q <= norm_index_q + 1'b1;
      if (diag_pass_i || norm_row_q == norm_col_q) begin
        norm_row_q <= diag_pass_i ? norm_row_q + 1'b1 : '0;
        norm_col_q <= norm_col_q + 1'b1;
      end else begin
        norm_row_q <= norm_row_q + 1'b1;
      end
    end else if (!diag_pass_i && !entry_pass_i) begin
      norm_index_q <= '0;
      norm_row_q   <= '0;
      norm_col_q   <= '0;
    end else if (diag_pass_i && last_o) begin
      norm_index_q <= '0;
      norm_row_q   <= '0;
      norm_col_q   <= '0;
    end
  end

  function automatic logic [PairW-1:0] gram_scale(logic [LayerW-1:0] row, logic [LayerW-1:0] col);
    if (job_i.dir == DirDownlink) return PairW'(1 << 24);
    return pair_const(job_i.mods[row], job_i.mods[col]);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      n1_valid_q <= 1'b0;
      n2_valid_q <= 1'b0;
      n3_valid_q <= 1'b0;
      n4_valid_q <= 1'b0;
    end else begin
      n1_valid_q <= norm_issue;
      n2_valid_q <= n1_valid_q;
      n3_valid_q <= n2_valid_q;
      n4_valid_q <= n3_valid_q && entry_pass_i;
    end
  end

  always_ff @(posedge clk_i) begin
    n1_diag_q  <= diag_pass_i || (norm_row_q == norm_col_q);
    n1_index_q <= read_index_o;
    n1_layer_q <= norm_col_q;
    n1_scale_q <= gram_scale(norm_row_q, norm_col_q);
    if (diag_pass_i || (norm_row_q == norm_col_q)) begin
      n1_re_q <= (QW'(read_entry_i.re) <<< 8) + QW'(job_i.rho);
      n1_im_q <= QW'(job_i.rho);
    end else begin
      n1_re_q <= QW'(read_entry_i.re) <<< 8;
      n1_im_q <= QW'(read_entry_i.im) <<< 8;
    end

    n2_diag_q    <= n1_diag_q;
    n2_index_q   <= n1_index_q;
    n2_layer_q   <= n1_layer_q;
    n2_re_low_q  <= PartW'(n1_re_q[LowW-1:0]) * PartW'(n1_scale_q);
    n2_re_high_q <= PartW'($signed(n1_re_q[QW-1:LowW])) * PartW'($signed({1'b0, n1_scale_q}));
    n2_im_low_q  <= PartW'(n1_im_q[LowW-1:0]) * PartW'(n1_scale_q);
    n2_im_high_q <= PartW'($signed(n1_im_q[QW-1:LowW])) * PartW'($signed({1'b0, n1_scale_q}));

    n3_diag_q  <= n2_diag_q;
    n3_index_q <= n2_index_q;
    n3_layer_q <= n2_layer_q;
    n3_re_q    <= (p_t'(n2_re_high_q) <<< LowW) + p_t'(n2_re_low_q);
    n3_im_q    <= (p_t'(n2_im_high_q) <<< LowW) + p_t'(n2_im_low_q);

    n4_diag_q  <= n3_diag_q;
    n4_index_q <= n3_index_q;
    n4_layer_q <= n3_layer_q;
    n4_re_q    <= pre_shift(n3_re_q, shift_q);
    n4_im_q    <= pre_shift(n3_im_q, n3_diag_q ? weight_shift_q : shift_q);
  end

  // Shift to one bit above the result, so one add finishes the rounding
  function automatic p_t pre_shift(p_t value, logic signed [ShiftW-1:0] shift);
    if (shift > 0) return value >>> (shift - 1);
    return value <<< (1 - shift);
  endfunction

  function automatic p_t round_half(p_t value);
    return (value + p_t'(1)) >>> 1;
  endfunction

  // Saturate and write the normalized entry
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_valid_o <= 1'b0;
    end else begin
      load_valid_o <= n4_valid_q;
    end
  end

  localparam p_t DiagMax = (p_t'(1) <<< 22) - p_t'(1);
  localparam p_t WeightMax = (p_t'(1) <<< WeightW) - p_t'(1);

  always_ff @(posedge clk_i) begin
    load_index_o <= n4_index_q;
    if (n4_diag_q) begin
      load_data_o.re <= work_t'(clamp(round_half(n4_re_q), '0, DiagMax));
      load_data_o.im <= '0;
    end else begin
      load_data_o.re <= work_t'(clamp(round_half(n4_re_q), -DiagMax, DiagMax));
      load_data_o.im <= work_t'(clamp(round_half(n4_im_q), -DiagMax, DiagMax));
    end
    if (n4_valid_q && n4_diag_q) begin
      weight_o[n4_layer_q] <= WeightW'(clamp(round_half(n4_im_q), '0, WeightMax));
    end
  end

  function automatic p_t clamp(p_t value, p_t low, p_t high);
    if (value < low) return low;
    if (value > high) return high;
    return value;
  endfunction

  // Largest diagonal and the block exponent
  logic [7:0] pmax_lead;

  always_comb begin
    pmax_lead = '0;
    for (int unsigned bit_index = 0; bit_index < PW - 1; bit_index++) begin
      if (pmax_q[bit_index]) pmax_lead = 8'(bit_index);
    end
  end

  always_ff @(posedge clk_i) begin
    if (clear_i) begin
      pmax_q <= '0;
    end else if (diag_pass_i && n3_valid_q && n3_re_q > pmax_q) begin
      pmax_q <= n3_re_q;
    end
  end

  logic signed [ExpW:0] clip_shift;
  logic signed [ExpW:0] prior_shift;
  logic signed [ExpW:0] scale_exp_wide;

  assign clip_shift = (ExpW + 1)'(2 * block_exp_o) - (ExpW + 1)'(clip_job_i.exp) - (ExpW + 1)'(1);
  assign prior_shift = (ExpW + 1)'(2 * block_exp_o) - (ExpW + 1)'(weight_job_i.exp) - (ExpW + 1)'(9);
  assign scale_exp_wide = (ExpW + 1)'(scale_job_i.exp) + (ExpW + 1)'(2 * block_exp_o);

  always_ff @(posedge clk_i) begin
    if (exp_first_i) begin
      if (pmax_q == '0) begin
        block_exp_o <= '0;
      end else begin
        block_exp_o <= BlockExpW'((signed'({1'b0, pmax_lead}) - 9'sd32) >>> 1);
      end
    end
    if (exp_second_i) begin
      shift_q <= ShiftW'(12 + 2 * block_exp_o);
      weight_shift_q <= ShiftW'(32 - WeightF + 2 * block_exp_o);
      scale_mant_o <= scale_job_i.mant;
      if (scale_job_i.mant == '0) begin
        scale_exp_o <= '0;
      end else if (scale_exp_wide > 127) begin
        scale_exp_o <= 8'sd127;
      end else if (scale_exp_wide < -128) begin
        scale_exp_o <= -8'sd128;
      end else begin
        scale_exp_o <= ScaleExpW'(scale_exp_wide);
      end
      clip_dist_o <= clip_convert(clip_job_i.mant, clip_shift);
      prior_w_o   <= prior_convert(weight_job_i.mant, prior_shift);
    end
  end

  // Clip distance in Q8.16 from the job's float
  function automatic logic [ClipW-1:0] clip_convert(logic [15:0] mant, logic signed [ExpW:0] shift);
    logic [63:0] wide;
    if (shift > 0) begin
      wide = (64'(mant) + ((64'd1 << shift) >> 1)) >> shift;
    end else if (shift < -8) begin
      wide = (mant == '0) ? '0 : 64'hffff_ffff;
    end else begin
      wide = 64'(mant) << (-shift);
    end
    if (wide > 64'((1 << ClipW) - 1)) return '1;
    return ClipW'(wide);
  endfunction

  // A priori weight in Q8.24 from the job's float. A normalized mantissa
  // rounds to zero past a right shift of 16 and overflows 32 bits past a
  // left shift of 16, so only those shifts reach the shifter.
  function automatic logic [PriorWeightW-1:0] prior_convert(logic [15:0] mant,
                                                            logic signed [ExpW:0] shift);
    logic [16:0] rounded;
    if (mant == '0 || shift > 16) return '0;
    if (shift < -16) return '1;
    if (shift > 0) begin
      rounded = (17'(mant) + (17'd1 << (shift - 1))) >> shift;
      return PriorWeightW'(rounded);
    end
    return PriorWeightW'(mant) << (-shift);
  endfunction

endmodule

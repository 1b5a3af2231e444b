// Per-dimension cost table of one level

module kur_tse_cost
  import kur_pkg::*;
  import kur_tse_pkg::*;
(
    input logic clk_i,

    // Stage one: dimension value and level constants
    input logic signed [ResW-1:0] a_i,
    input level_const_t level_i,

    // Stage two, one cycle later: cost of every level index
    output cost_t [MaxPam-1:0] cost_o
);

  localparam int unsigned SumW = SquareW + 4;
  localparam int unsigned Half = 8;

  logic [SquareW-1:0] square;
  logic signed [ResW+RW-1:0] linear;

  logic [SquareW-1:0] square_q;
  logic signed [ResW+RW-1:0] linear_q;
  // verilator lint_off UNUSEDSIGNAL
  // Only the modulation and the offset of the level are used after the products
  level_const_t level_q;
  // verilator lint_on UNUSEDSIGNAL

  logic signed [SumW-1:0] linear_terms[Half];
  logic signed [SumW-1:0] quad_terms[Half];
  logic signed [SumW-1:0] quad_terms_q[Half];
  logic signed [SumW-1:0] base;

  // Form a^2 and a * r_ll
  assign square = SquareW'(unsigned'(SquareW'(a_i) * SquareW'(a_i)));
  assign linear = (ResW + RW)'(a_i) * (ResW + RW)'(level_i.diag);

  // Scale the quadratic term by the odd squares ahead of the sums
  always_comb begin
    for (int t = 0; t < Half; t++) begin
      quad_terms[t] = SumW'(level_i.quad) * SumW'((2 * t + 1) * (2 * t + 1));
    end
  end

  always_ff @(posedge clk_i) begin
    square_q <= square;
    linear_q <= linear;
    level_q <= level_i;
    quad_terms_q <= quad_terms;
  end

  // Scale the linear term by the odd magnitudes 1 to 15
  assign base = SumW'(square_q) + SumW'(level_q.offset);

  always_comb begin
    for (int t = 0; t < Half; t++) begin
      linear_terms[t] = (SumW'(linear_q) * SumW'(2 * t + 1)) <<< 1;
    end
  end

  // Place each level index on its magnitude and sign for the PAM size
  always_comb begin
    int unsigned half;
    half = pam_size(level_q.mod) >> 1;
    for (int k = 0; k < MaxPam; k++) begin
      // verilator lint_off UNUSEDSIGNAL
      // The sum is exact in Q.32 and the cost keeps its Q.16 part, below 2^36
      logic signed [SumW-1:0] total;
      // verilator lint_on UNUSEDSIGNAL
      logic [2:0] t;
      t = '0;
      if (k >= 2 * half) begin
        total = '0;
      end else if (k >= half) begin
        t = 3'(k - half);
        total = base + quad_terms_q[t] - linear_terms[t];
      end else begin
        t = 3'(half - 1 - k);
        total = base + quad_terms_q[t] + linear_terms[t];
      end
      cost_o[k] = total[16+:CostW];
    end
  end

endmodule

// Per-dimension cost table of one level

module kur_tse_cost
  import kur_pkg::*;
  import kur_tse_pkg::*;
(
    input logic clk_i,

    // Stage one: dimension value and level constants
    input logic signed [ResW-1:0] a_i,
    // verilator lint_off UNUSEDSIGNAL
    // The cost needs the diagonal, the quadratic weight and the offset of the level
    input level_const_t level_i,
    // verilator lint_on UNUSEDSIGNAL

    // Stage two, one cycle later: penalty of every level in two parts, and
    // the cost of every level with its penalty, by cost_pos()
    input penalty_part_t [MaxPam-1:0] penalty_upper_i,
    input penalty_part_t [MaxPam-1:0] penalty_lower_i,
    output cost_t [MaxPam-1:0] cost_o
);

  localparam int unsigned SumW = SquareW + 4;
  localparam int unsigned Half = 8;

  // The quadratic weight times an odd square below 2^8 fits OffsetW bits, as
  // does the offset
  localparam int unsigned TermW = OffsetW + 1;

  // verilator lint_off UNUSEDSIGNAL
  // A square is 0 or 1 modulo 4, so its bit 1 is always zero and is not stored
  logic [SquareW-1:0] square;
  // verilator lint_on UNUSEDSIGNAL
  logic signed [RW+1:0] diag3;
  logic signed [ResW+RW-1:0] linear;
  logic signed [ResW+RW+1:0] linear3;

  logic signed [ResW+RW-1:0] linear_q;
  logic signed [ResW+RW+1:0] linear3_q;

  logic signed [SumW-1:0] linear_first[Half];
  logic signed [SumW-1:0] linear_second[Half];
  logic [TermW-1:0] level_terms[Half];
  logic [TermW-1:0] level_terms_q[Half];
  logic [SquareW-2:0] square_q;
  logic [SquareW-1:0] square_full;

  // Form a^2, a * r_ll and 3 * a * r_ll. Tripling the narrow diagonal ahead
  // of its product is shorter than tripling the wide product.
  assign square  = SquareW'(unsigned'(SquareW'(a_i) * SquareW'(a_i)));
  assign diag3   = (RW + 2)'(level_i.diag) + ((RW + 2)'(level_i.diag) <<< 1);
  assign linear  = (ResW + RW)'(a_i) * (ResW + RW)'(level_i.diag);
  assign linear3 = (ResW + RW + 2)'(a_i) * (ResW + RW + 2)'(diag3);

  // Add the offset to the quadratic term scaled by the odd squares. Adding
  // a^2 waits for the second stage, which keeps a sum off the square.
  always_comb begin
    for (int t = 0; t < Half; t++) begin
      level_terms[t] = TermW'(level_i.quad) * TermW'((2 * t + 1) * (2 * t + 1))
          + TermW'(level_i.offset);
    end
  end

  always_ff @(posedge clk_i) begin
    linear_q <= linear;
    linear3_q <= linear3;
    square_q <= {square[SquareW-1:2], square[0]};
    level_terms_q <= level_terms;
  end

  assign square_full = {square_q[SquareW-2:1], 1'b0, square_q[0]};

  // Scale the linear term by the odd magnitudes 1 to 15, as two shifted
  // copies of a * r_ll or 3 * a * r_ll each
  always_comb begin
    logic signed [SumW-1:0] one;
    logic signed [SumW-1:0] three;
    one   = SumW'(linear_q);
    three = SumW'(linear3_q);
    for (int t = 0; t < Half; t++) begin
      logic signed [SumW-1:0] first;
      logic signed [SumW-1:0] second;
      unique case (t)
        0: begin
          first  = one;
          second = '0;
        end
        1: begin
          first  = three;
          second = '0;
        end
        2: begin
          first  = one <<< 2;
          second = one;
        end
        3: begin
          first  = one <<< 3;
          second = -one;
        end
        4: begin
          first  = one <<< 3;
          second = one;
        end
        5: begin
          first  = one <<< 3;
          second = three;
        end
        6: begin
          first  = one <<< 4;
          second = -three;
        end
        default: begin
          first  = one <<< 4;
          second = -one;
        end
      endcase
      linear_first[t]  = first <<< 1;
      linear_second[t] = second <<< 1;
    end
  end

  // Lay the costs out by magnitude and sign, the same for every PAM size.
  // Leaving the size out keeps a mux off this stage's critical path, and the
  // readers fold the size into their index with cost_pos(). The penalty
  // enters the sum above the fraction bits, which the floor of the cost
  // leaves untouched, so it costs an operand of the sum and no adder of its own.
  always_comb begin
    for (int e = 0; e < MaxPam; e++) begin
      // verilator lint_off UNUSEDSIGNAL
      // The sum is exact in Q.32 and the cost keeps its Q.16 part, below 2^36
      logic signed [SumW-1:0] total;
      // verilator lint_on UNUSEDSIGNAL
      logic signed [SumW-1:0] penalty_upper;
      logic signed [SumW-1:0] penalty_lower;
      penalty_upper = SumW'({penalty_upper_i[e], 16'h0000});
      penalty_lower = SumW'({penalty_lower_i[e], 16'h0000});
      if (e >= Half) begin
        total = SumW'(square_full) + SumW'(level_terms_q[e-Half]) - linear_first[e-Half]
            - linear_second[e-Half] + penalty_upper + penalty_lower;
      end else begin
        total = SumW'(square_full) + SumW'(level_terms_q[Half-1-e]) + linear_first[Half-1-e]
            + linear_second[Half-1-e] + penalty_upper + penalty_lower;
      end
      cost_o[e] = total[16+:CostW];
    end
  end

endmodule

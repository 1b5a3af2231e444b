// Pivot reciprocal square root core

module kur_pivot_rsqrt
  import kur_rsqrt_table_pkg::*;
#(
    localparam int unsigned MantW   = 22,
    localparam int unsigned ResultW = 24
) (
    input  logic               clk_i,
    input  logic [  MantW-1:0] mant_i,
    output logic [ResultW-1:0] result_o
);

  localparam int unsigned DeltaW = 14;
  localparam int unsigned LinearProdW = PivotSlopeW + 1 + DeltaW;
  localparam int unsigned LinearW = 17;
  localparam int unsigned LinearShift = 18;
  localparam int unsigned SquareShift = 14;
  localparam int unsigned SquareW = 2 * DeltaW - SquareShift - 1;
  localparam int unsigned CurveProdW = PivotCurveW + SquareW;
  localparam int unsigned CurveShift = 14;
  localparam int unsigned SumW = ResultW + 1;

  typedef logic signed [LinearProdW-1:0] linear_prod_t;
  typedef logic signed [2*DeltaW-1:0] square_prod_t;

  logic signed [DeltaW-1:0] delta_q;
  logic [PivotValueW-1:0] value_q;
  logic [PivotSlopeW-1:0] slope_q;
  logic [PivotCurveW-1:0] curve_q;

  // Look up the polynomial of this interval. Inverting bit 13 of the mantissa
  // gives its signed offset from the middle of the interval.
  always_ff @(posedge clk_i) begin
    delta_q <= {~mant_i[DeltaW-1], mant_i[DeltaW-2:0]};
    value_q <= pivot_value(mant_i[MantW-1-:IndexW]);
    slope_q <= pivot_slope(mant_i[MantW-1-:IndexW]);
    curve_q <= pivot_curve(mant_i[MantW-1-:IndexW]);
  end

  // Form the linear term and the rounded square
  linear_prod_t linear_prod;
  square_prod_t square_prod;
  logic signed [LinearW-1:0] linear_q;
  logic [SquareW-1:0] square_q;
  logic [PivotValueW-1:0] value_p_q;
  logic [PivotCurveW-1:0] curve_p_q;

  assign linear_prod = linear_prod_t'($signed({1'b0, slope_q})) * linear_prod_t'(delta_q);
  assign square_prod = square_prod_t'(delta_q) * square_prod_t'(delta_q);

  always_ff @(posedge clk_i) begin
    value_p_q <= value_q;
    curve_p_q <= curve_q;
    linear_q  <= LinearW'((linear_prod + linear_prod_t'(1 << (LinearShift - 1))) >>> LinearShift);
    square_q  <= SquareW'((square_prod + square_prod_t'(1 << (SquareShift - 1))) >> SquareShift);
  end

  // Sum the terms. Every mantissa from 2^20 up gives 2^23 < y2 < 2^24, so the
  // register holds y2 - 2^23 and the top bit is added back at the output.
  logic [CurveProdW-1:0] curve_prod;
  logic signed [SumW-1:0] sum;
  logic [PivotValueW-1:0] result_q;

  assign curve_prod = CurveProdW'(curve_p_q) * CurveProdW'(square_q);
  assign sum = SumW'(value_p_q) - SumW'(linear_q)
      + SumW'((curve_prod + CurveProdW'(1 << (CurveShift - 1))) >> CurveShift);

  always_ff @(posedge clk_i) begin
    result_q <= sum[PivotValueW-1:0];
  end

  assign result_o = {1'b1, result_q};

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) $past(
      mant_i[MantW-1-:2] != '0, 2
  ) |-> sum[SumW-1:PivotValueW] == '0)
  else $error("kur_pivot_rsqrt: y2 outside [2^23, 2^24)");
`endif

endmodule

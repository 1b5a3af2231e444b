// Reciprocal square root core

module kur_rsqrt
  import kur_rsqrt_table_pkg::*;
#(
    localparam int unsigned MantW   = 22,
    localparam int unsigned ResultW = 21
) (
    input  logic               clk_i,
    input  logic [  MantW-1:0] mant_i,
    output logic [ResultW-1:0] result_o
);

  localparam int unsigned ProductW = SlopeW + MantW;
  localparam int unsigned SlopeShift = 18;

  logic [MantW-1:0] mant_q;
  logic [OffsetW-1:0] offset_q;
  logic [SlopeW-1:0] slope_q;
  logic [OffsetW-1:0] offset_p_q;
  logic [ProductW-1:0] product_q;
  logic [ResultW-1:0] product_rounded;

  // Look up the tangent of this interval
  always_ff @(posedge clk_i) begin
    mant_q   <= mant_i;
    offset_q <= offset(mant_i[MantW-1-:IndexW]);
    slope_q  <= slope(mant_i[MantW-1-:IndexW]);
  end

  // Multiply slope by mantissa
  always_ff @(posedge clk_i) begin
    offset_p_q <= offset_q;
    product_q  <= ProductW'(slope_q) * ProductW'(mant_q);
  end

  // Subtract the rounded product
  assign product_rounded = ResultW'((product_q + ProductW'(1 << (SlopeShift - 1))) >> SlopeShift);

  always_ff @(posedge clk_i) begin
    result_o <= offset_p_q - product_rounded;
  end

endmodule

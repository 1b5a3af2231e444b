// Float normalization for the job constants

module kur_float_norm
  import kur_chol_pkg::*;
(
    input  logic                   clk_i,
    input  logic        [    31:0] value_i,
    input  logic signed [ExpW-1:0] frac_i,
    input  logic                   zero_i,
    output float_t                 result_o
);

  logic [4:0] lead;
  logic [31:0] norm_q;
  logic signed [ExpW-1:0] exp_q;
  logic zero_q;
  logic [16:0] rounded;

  // Find the leading one
  always_comb begin
    lead = '0;
    for (int unsigned bit_index = 0; bit_index < 32; bit_index++) begin
      if (value_i[bit_index]) lead = 5'(bit_index);
    end
  end

  // Shift the leading one to the top
  always_ff @(posedge clk_i) begin
    norm_q <= value_i << (5'd31 - lead);
    exp_q  <= ExpW'(signed'({1'b0, lead})) - frac_i;
    zero_q <= zero_i || (value_i == '0);
  end

  // Round to 16 bits
  assign rounded = 17'((33'(norm_q) + 33'(1 << 15)) >> 16);

  always_comb begin
    if (zero_q) begin
      result_o = '0;
    end else if (rounded[16]) begin
      result_o.mant = 16'h8000;
      result_o.exp  = exp_q + 1'b1;
    end else begin
      result_o.mant = rounded[15:0];
      result_o.exp  = exp_q;
    end
  end

endmodule

// Nearest level and side of one dimension

module kur_tse_slice
  import kur_pkg::*;
  import kur_tse_pkg::*;
(
    input logic signed [ResW-1:0] a_i,
    // verilator lint_off UNUSEDSIGNAL
    // Slicing needs only the modulation and the slicing scale
    input level_const_t level_i,
    // verilator lint_on UNUSEDSIGNAL
    output slice_t slice_o
);

  localparam int unsigned ProdW = RW + 6;

  // The even thresholds e * (2j - M) and the odd levels e * (2j - M + 1) are
  // the multiples e * k with |k| below M. Compare a with every multiple up to
  // the largest PAM and let the size pick only which results count, which
  // keeps the modulation off the products. The side is up when a lies above
  // e * x0, that is when more than k0 odd levels lie below a.
  always_comb begin
    int size;
    logic [PamIdxW:0] count;
    logic [PamIdxW:0] odd_count;
    size = int'(pam_size(level_i.mod));
    count = '0;
    odd_count = '0;
    for (int k = 1 - int'(MaxPam); k < int'(MaxPam); k++) begin
      logic signed [ProdW-1:0] multiple;
      logic above;
      multiple = ProdW'(level_i.slice) * ProdW'(k);
      above = (ResW'(a_i) > ResW'(multiple));
      if ((k % 2) == 0) begin
        if (above && (k >= 2 - size) && (k <= size - 2)) begin
          count = count + 1'b1;
        end
      end else if (above && (k >= 1 - size) && (k <= size - 1)) begin
        odd_count = odd_count + 1'b1;
      end
    end
    slice_o.nearest = count[PamIdxW-1:0];
    slice_o.up = (odd_count > count);
  end

endmodule

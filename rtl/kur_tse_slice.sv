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

  always_comb begin
    int unsigned size;
    logic [PamIdxW:0] count;
    logic signed [ProdW-1:0] center;
    size  = pam_size(level_i.mod);
    count = '0;

    // Count the even thresholds e * (2j - M) below a
    for (int j = 1; j < MaxPam; j++) begin
      logic signed [ProdW-1:0] threshold;
      threshold = ProdW'(level_i.slice) * ProdW'(2 * j - int'(size));
      if ((j < size) && (ResW'(a_i) > ResW'(threshold))) begin
        count = count + 1'b1;
      end
    end
    slice_o.nearest = count[PamIdxW-1:0];

    // Compare with e * x0 for the side
    center = ProdW'(level_i.slice) * ProdW'(pam_value(level_i.mod, count[PamIdxW-1:0]));
    slice_o.up = (a_i > ResW'(center));
  end

endmodule

// Single-port RAM wrapper

module kur_ram_1p #(
    parameter int unsigned Width = 64,
    parameter int unsigned Depth = 128,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             en_i,
    input  logic             wr_en_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wr_data_i,
    output logic [Width-1:0] rd_data_o
);

  // One port on the two-port array: a write cycle returns the old word
  kur_ram_1r1w #(
      .Width(Width),
      .Depth(Depth)
  ) u_ram (
      .clk_i(clk_i),
      .wr_en_i(en_i && wr_en_i),
      .wr_addr_i(addr_i),
      .wr_data_i(wr_data_i),
      .rd_en_i(en_i),
      .rd_addr_i(addr_i),
      .rd_data_o(rd_data_o)
  );

endmodule

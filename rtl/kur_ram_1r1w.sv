// One-read one-write RAM wrapper

module kur_ram_1r1w #(
    parameter int unsigned Width = 64,
    parameter int unsigned Depth = 128,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             wr_en_i,
    input  logic [AddrW-1:0] wr_addr_i,
    input  logic [Width-1:0] wr_data_i,
    input  logic             rd_en_i,
    input  logic [AddrW-1:0] rd_addr_i,
    output logic [Width-1:0] rd_data_o
);

  // Arrays above the flop limit map to macros when the build asks for them
`ifdef KUR_RAM_MACROS
  localparam int unsigned MaxFlopBits = 4096;
  localparam bit MacroMapped = (Width * Depth > MaxFlopBits);
`else
  localparam bit MacroMapped = 1'b0;
`endif

  if (MacroMapped) begin : gen_macro
`ifdef KUR_RAM_MACROS
    localparam int unsigned MacroWidth = 64;
    localparam int unsigned MacroDepth = 128;
    localparam int unsigned MacroAddrW = 7;
    localparam int unsigned Columns = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned PaddedW = Columns * MacroWidth;

    logic [PaddedW-1:0] wr_data_padded;
    logic [Rows-1:0][PaddedW-1:0] rd_data_rows;
    logic [RowW-1:0] wr_row;
    logic [RowW-1:0] rd_row;
    logic [MacroAddrW-1:0] wr_index;
    logic [MacroAddrW-1:0] rd_index;

    assign wr_data_padded = PaddedW'(wr_data_i);

    // Split the address into macro row and index
    if (Rows > 1) begin : gen_rows
      assign wr_row   = wr_addr_i[AddrW-1:MacroAddrW];
      assign rd_row   = rd_addr_i[AddrW-1:MacroAddrW];
      assign wr_index = wr_addr_i[MacroAddrW-1:0];
      assign rd_index = rd_addr_i[MacroAddrW-1:0];
    end else begin : gen_one_row
      assign wr_row   = '0;
      assign rd_row   = '0;
      assign wr_index = MacroAddrW'(wr_addr_i);
      assign rd_index = MacroAddrW'(rd_addr_i);
    end

    for (genvar row = 0; row < Rows; row++) begin : gen_row
      for (genvar column = 0; column < Columns; column++) begin : gen_column
        fakeregfile_128x64 u_macro (
            .rclk(clk_i),
            .wclk(clk_i),
            .ren_in(rd_en_i && (rd_row == RowW'(row))),
            .raddr_in(rd_index),
            .rdata_out(rd_data_rows[row][column*MacroWidth+:MacroWidth]),
            .wen_in(wr_en_i && (wr_row == RowW'(row))),
            .waddr_in(wr_index),
            .wdata_in(wr_data_padded[column*MacroWidth+:MacroWidth]),
            .wmask_in({MacroWidth{1'b1}})
        );
      end
    end

    if (Rows > 1) begin : gen_read_mux
      logic [RowW-1:0] rd_row_q;

      // Hold the row select for the read mux; no reset, it only steers data
      always_ff @(posedge clk_i) begin
        if (rd_en_i) begin
          rd_row_q <= rd_row;
        end
      end

      assign rd_data_o = rd_data_rows[rd_row_q][Width-1:0];
    end else begin : gen_read_direct
      assign rd_data_o = rd_data_rows[0][Width-1:0];
    end
`endif
  end else begin : gen_flops
    logic [Width-1:0] mem_q[Depth];

    // Storage and registered read; a read of the address being written
    // returns the old word
    always_ff @(posedge clk_i) begin
      if (wr_en_i) begin
        mem_q[wr_addr_i] <= wr_data_i;
      end
      if (rd_en_i) begin
        rd_data_o <= mem_q[rd_addr_i];
      end
    end
  end

`ifndef SYNTHESIS
  initial assert (Depth >= 2 && Width >= 1)
  else $fatal(1, "kur_ram_1r1w: bad geometry");

  assert property (@(posedge clk_i) wr_en_i |-> !$isunknown(wr_addr_i))
  else $error("kur_ram_1r1w: unknown write address");

  assert property (@(posedge clk_i) rd_en_i |-> !$isunknown(rd_addr_i))
  else $error("kur_ram_1r1w: unknown read address");

  assert property (@(posedge clk_i) wr_en_i |-> 32'(wr_addr_i) < Depth)
  else $error("kur_ram_1r1w: write address out of range");

  assert property (@(posedge clk_i) rd_en_i |-> 32'(rd_addr_i) < Depth)
  else $error("kur_ram_1r1w: read address out of range");
`endif

endmodule

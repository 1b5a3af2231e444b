// Flop-based FIFO

module kur_fifo #(
    parameter type type_t = logic,
    parameter int unsigned Depth = 2
) (
    input  logic  clk_i,
    input  logic  rst_ni,
    input  logic  flush_i,
    input  logic  in_valid_i,
    output logic  in_ready_o,
    input  type_t in_i,
    output logic  out_valid_o,
    input  logic  out_ready_i,
    output type_t out_o
);

  localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam logic [PtrW-1:0] LastPtr = PtrW'(Depth - 1);
  localparam logic [CountW-1:0] FullCount = CountW'(Depth);

  type_t entries_q[Depth];
  logic [PtrW-1:0] wr_ptr_q;
  logic [PtrW-1:0] rd_ptr_q;
  logic [CountW-1:0] count_q;
  logic push;
  logic pop;

  assign in_ready_o = (count_q != FullCount);
  assign out_valid_o = (count_q != '0);
  assign out_o = entries_q[rd_ptr_q];
  assign push = in_valid_i && in_ready_o;
  assign pop = out_valid_o && out_ready_i;

  // Pointers and occupancy
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else if (flush_i) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (push) begin
        wr_ptr_q <= (wr_ptr_q == LastPtr) ? '0 : wr_ptr_q + 1'b1;
      end
      if (pop) begin
        rd_ptr_q <= (rd_ptr_q == LastPtr) ? '0 : rd_ptr_q + 1'b1;
      end
      if (push && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !push) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  // Storage needs no reset: an entry is read only after it was written
  always_ff @(posedge clk_i) begin
    if (push) begin
      entries_q[wr_ptr_q] <= in_i;
    end
  end

`ifndef SYNTHESIS
  initial assert (Depth >= 1)
  else $fatal(1, "kur_fifo depth must be at least one");

  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= FullCount)
  else $error("kur_fifo: occupancy above depth");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   out_valid_o && !out_ready_i && !flush_i |=> out_valid_o && $stable(out_o))
  else $error("kur_fifo: output changed while stalled");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   in_valid_i && !in_ready_o && !flush_i |=> in_valid_i)
  else $error("kur_fifo: input valid dropped before it was accepted");
`endif

endmodule

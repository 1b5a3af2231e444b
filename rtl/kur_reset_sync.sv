// Reset synchronizer

module kur_reset_sync #(
    parameter int unsigned Stages = 2
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  // The synchronized reset also disables assertions (disable iff), which
  // the linter counts as a synchronous use of an asynchronous reset net
  // verilator lint_off SYNCASYNCNET
  logic [Stages-1:0] sync_q;
  // verilator lint_on SYNCASYNCNET

  // Assert at once, release after Stages clock edges
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[Stages-2:0], 1'b1};
    end
  end

  assign rst_no = sync_q[Stages-1];

`ifndef SYNTHESIS
  initial assert (Stages >= 2)
  else $fatal(1, "kur_reset_sync needs at least two stages");
`endif

endmodule

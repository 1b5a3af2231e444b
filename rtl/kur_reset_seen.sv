// Reset history for assertions

module kur_reset_seen (
    input  logic clk_i,
    input  logic rst_ni,
    output logic seen_o
);

`ifndef SYNTHESIS
  // A reset that is already low at time zero gives simulation no falling edge,
  // so the flops take it only at the first clock edge. Assertions on outputs
  // in reset skip that edge with this flag, which is high from the second edge
  // in reset on.
  // verilator lint_off PROCASSINIT
  // Simulation-only flag, so its start value is given where it is declared
  bit seen_q = 1'b0;
  // verilator lint_on PROCASSINIT
  always @(posedge clk_i) seen_q <= !rst_ni;

  assign seen_o = seen_q;
`else
  assign seen_o = 1'b0;
`endif

endmodule

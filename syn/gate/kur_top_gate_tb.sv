// Block netlist reset check

module kur_top_gate_tb;
  import kur_pkg::*;

  localparam time ClockPeriod = 3ns;
  localparam int unsigned ResetCycles = 8;
  localparam int unsigned SettleCycles = 2;
  localparam int unsigned IdleCycles = 64;
  localparam int unsigned Controls = 11;

  logic clk;
  logic rst_n;
  apb_req_t apb_req;
  apb_rsp_t apb_rsp;
  axi_req_t axi_req;
  axi_rsp_t axi_rsp;
  ingress_req_t ingress_req;
  ingress_rsp_t ingress_rsp;
  prior_req_t prior_req;
  prior_rsp_t prior_rsp;
  egress_req_t egress_req;
  egress_rsp_t egress_rsp;
  logic irq;

  bit hold_reset_off;
  int unsigned checks;
  int unsigned failures;

  kur_top dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .s_apb_req_i(apb_req),
      .s_apb_rsp_o(apb_rsp),
      .m_axi_req_o(axi_req),
      .m_axi_rsp_i(axi_rsp),
      .s_axis_req_i(ingress_req),
      .s_axis_rsp_o(ingress_rsp),
      .s_axis_prior_req_i(prior_req),
      .s_axis_prior_rsp_o(prior_rsp),
      .m_axis_req_o(egress_req),
      .m_axis_rsp_i(egress_rsp),
      .irq_o(irq)
  );

  // Free-running clock
  initial begin
    clk = 1'b0;
    forever #(ClockPeriod / 2) clk = ~clk;
  end

  // Compare every control output with its value at rest
  task automatic check_controls(input string phase);
    logic [Controls-1:0] observed;
    logic [Controls-1:0] expected;
    observed = {
      apb_rsp.pready,
      apb_rsp.pslverr,
      axi_req.aw_valid,
      axi_req.w_valid,
      axi_req.b_ready,
      axi_req.ar_valid,
      axi_req.r_ready,
      ingress_rsp.tready,
      prior_rsp.tready,
      egress_req.tvalid,
      irq
    };
    // Readies may take either value, valids and the interrupt must be low.
    // The a priori ready is low as well, in reset and with no job active.
    expected = {1'bx, 1'bx, 1'b0, 1'b0, 1'bx, 1'b0, 1'bx, 1'bx, 1'b0, 1'b0, 1'b0};
    checks++;
    for (int bit_index = 0; bit_index < Controls; bit_index++) begin
      logic unknown;
      logic wrong;
      unknown = $isunknown(observed[bit_index]);
      wrong   = !$isunknown(expected[bit_index]) && (observed[bit_index] !== expected[bit_index]);
      if (unknown || wrong) begin
        failures++;
        if (failures <= 8) begin
          $display("FAIL %s at %0t: control outputs %b, expected %b", phase, $time, observed,
                   expected);
        end
        break;
      end
    end
  endtask

  initial begin
    checks = 0;
    failures = 0;
    hold_reset_off = $test$plusargs("no_reset");

    // Hold every request low and leave payloads unknown
    rst_n = hold_reset_off ? 1'b1 : 1'b0;
    apb_req = 'x;
    apb_req.psel = 1'b0;
    apb_req.penable = 1'b0;
    axi_rsp = 'x;
    axi_rsp.aw_ready = 1'b1;
    axi_rsp.w_ready = 1'b1;
    axi_rsp.b_valid = 1'b0;
    axi_rsp.ar_ready = 1'b1;
    axi_rsp.r_valid = 1'b0;
    ingress_req = 'x;
    ingress_req.tvalid = 1'b0;
    prior_req = 'x;
    prior_req.tvalid = 1'b0;
    egress_rsp.tready = 1'b1;

    // Let the asynchronous reset reach every register first
    $display("reset: %0d cycles from unknown state%s", ResetCycles,
             hold_reset_off ? ", reset held off" : "");
    repeat (SettleCycles) @(negedge clk);
    repeat (ResetCycles) begin
      @(negedge clk);
      check_controls("in reset");
    end

    // Release reset away from the clock edge and check while idle
    rst_n = 1'b1;
    $display("idle: %0d cycles after reset", IdleCycles);
    repeat (IdleCycles) begin
      @(negedge clk);
      check_controls("after reset");
    end

    $display("%0d checks, %0d with unknown or wrong control outputs", checks, failures);
    $display("%0d passed, %0d failed", checks - failures, failures);
    if (failures != 0) begin
      $error("control outputs unknown or active after reset");
    end
    $finish;
  end

endmodule

// Block netlist reset check

module kur_top_gate_tb;
  import kur_pkg::*;

  localparam realtime ClockPeriod = 3ns;
  localparam int unsigned ResetCycles = 8;
  localparam int unsigned SettleCycles = 2;
  localparam int unsigned IdleCycles = 64;
  localparam int unsigned ApbControls = 2;
  localparam int unsigned AxiControls = 5;
  localparam int unsigned IngressControls = $bits(ingress_rsp_t);
  localparam int unsigned PriorControls = $bits(prior_rsp_t);
  localparam int unsigned Controls = ApbControls + AxiControls + IngressControls + PriorControls + 2;
  localparam int unsigned ReportLimit = 8;

  typedef logic [Controls-1:0] controls_t;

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
  int unsigned failed_cycles;
  int unsigned failures_by_control[Controls];
  string control_names[Controls];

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

  // Gather the control outputs, most significant first. The two stream
  // responses are taken whole, so that a field added to them is checked too.
  function automatic controls_t control_outputs();
    return {
      apb_rsp.pready,
      apb_rsp.pslverr,
      axi_req.aw_valid,
      axi_req.w_valid,
      axi_req.b_ready,
      axi_req.ar_valid,
      axi_req.r_ready,
      ingress_rsp,
      prior_rsp,
      egress_req.tvalid,
      irq
    };
  endfunction

  // Name each bit for the report
  function automatic void name_controls();
    string names[$];
    names = '{
        "s_apb pready",
        "s_apb pslverr",
        "m_axi aw_valid",
        "m_axi w_valid",
        "m_axi b_ready",
        "m_axi ar_valid",
        "m_axi r_ready"
    };
    for (int field = IngressControls - 1; field >= 0; field--) begin
      names.push_back($sformatf("s_axis_rsp_o[%0d]", field));
    end
    for (int field = PriorControls - 1; field >= 0; field--) begin
      names.push_back($sformatf("s_axis_prior_rsp_o[%0d]", field));
    end
    names.push_back("m_axis tvalid");
    names.push_back("irq_o");
    foreach (names[position]) control_names[Controls-1-position] = names[position];
  endfunction

  // Value at rest after reset: valids, the interrupt and the a priori ready
  // low, the other readies and pslverr known. The a priori ready is low
  // because no job is active.
  function automatic controls_t rest_after_reset();
    return {2'bxx, 5'b00x0x, {IngressControls{1'bx}}, {PriorControls{1'b0}}, 1'b0, 1'b0};
  endfunction

  // Check every control bit against its expected value; x there means known
  task automatic check_controls(input string phase, input controls_t expected);
    controls_t observed;
    bit cycle_failed;
    observed = control_outputs();
    cycle_failed = 0;
    for (int bit_index = 0; bit_index < Controls; bit_index++) begin
      logic unknown;
      logic wrong;
      checks++;
      unknown = $isunknown(observed[bit_index]);
      wrong   = !$isunknown(expected[bit_index]) && (observed[bit_index] !== expected[bit_index]);
      if (unknown || wrong) begin
        failures++;
        failures_by_control[bit_index]++;
        cycle_failed = 1;
      end
    end
    if (cycle_failed) begin
      failed_cycles++;
      if (failed_cycles <= ReportLimit) begin
        $display("FAIL %s at %0t: control outputs %b, expected %b", phase, $time, observed,
                 expected);
      end
    end
  endtask

  initial begin
    checks = 0;
    failures = 0;
    failed_cycles = 0;
    foreach (failures_by_control[bit_index]) failures_by_control[bit_index] = 0;
    name_controls();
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

    // Let the asynchronous reset reach every register, then expect every
    // control low
    $display("reset: %0d cycles from unknown state, %0d control outputs%s", ResetCycles, Controls,
             hold_reset_off ? ", reset held off" : "");
    repeat (SettleCycles) @(negedge clk);
    repeat (ResetCycles) begin
      @(negedge clk);
      check_controls("in reset", '0);
    end

    // Release reset away from the clock edge. The synchronizer holds the
    // block in reset over the first edge, so every control stays low there.
    rst_n = 1'b1;
    $display("idle: %0d cycles after reset", IdleCycles);
    @(negedge clk);
    check_controls("first edge after reset", '0);
    repeat (IdleCycles - 1) begin
      @(negedge clk);
      check_controls("after reset", rest_after_reset());
    end

    // Summarize by output
    for (int bit_index = Controls - 1; bit_index >= 0; bit_index--) begin
      if (failures_by_control[bit_index] != 0) begin
        $display("  %s: %0d of %0d cycles failed", control_names[bit_index],
                 failures_by_control[bit_index], ResetCycles + IdleCycles);
      end
    end
    $display("%0d cycles, %0d with unknown or wrong control outputs", ResetCycles + IdleCycles,
             failed_cycles);
    $display("%0d passed, %0d failed", checks - failures, failures);
    if (failures != 0) begin
      $error("control outputs unknown or active after reset");
    end
    $finish;
  end

endmodule

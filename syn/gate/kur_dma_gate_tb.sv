// DMA netlist reset check

module kur_dma_gate_tb;
  import kur_pkg::*;

  localparam time ClockPeriod = 3ns;
  localparam int unsigned ResetCycles = 8;
  localparam int unsigned IdleCycles = 64;

  logic clk;
  logic rst_n;

  logic desc_rd_req_valid;
  logic desc_rd_req_ready;
  dma_rd_req_t desc_rd_req;
  logic desc_rd_beat_valid;
  logic desc_rd_beat_ready;
  dma_rd_beat_t desc_rd_beat;
  logic chan_rd_req_valid;
  logic chan_rd_req_ready;
  dma_rd_req_t chan_rd_req;
  logic chan_rd_beat_valid;
  logic chan_rd_beat_ready;
  dma_rd_beat_t chan_rd_beat;
  logic cpl_wr_req_valid;
  logic cpl_wr_req_ready;
  dma_wr_req_t cpl_wr_req;
  logic cpl_wr_rsp_valid;
  dma_wr_rsp_t cpl_wr_rsp;
  logic rd_idle;
  axi_req_t axi_req;
  axi_rsp_t axi_rsp;

  int unsigned checks;
  int unsigned failures;

  kur_dma u_dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .desc_rd_req_valid_i(desc_rd_req_valid),
      .desc_rd_req_ready_o(desc_rd_req_ready),
      .desc_rd_req_i(desc_rd_req),
      .desc_rd_beat_valid_o(desc_rd_beat_valid),
      .desc_rd_beat_ready_i(desc_rd_beat_ready),
      .desc_rd_beat_o(desc_rd_beat),
      .chan_rd_req_valid_i(chan_rd_req_valid),
      .chan_rd_req_ready_o(chan_rd_req_ready),
      .chan_rd_req_i(chan_rd_req),
      .chan_rd_beat_valid_o(chan_rd_beat_valid),
      .chan_rd_beat_ready_i(chan_rd_beat_ready),
      .chan_rd_beat_o(chan_rd_beat),
      .cpl_wr_req_valid_i(cpl_wr_req_valid),
      .cpl_wr_req_ready_o(cpl_wr_req_ready),
      .cpl_wr_req_i(cpl_wr_req),
      .cpl_wr_rsp_valid_o(cpl_wr_rsp_valid),
      .cpl_wr_rsp_o(cpl_wr_rsp),
      .rd_idle_o(rd_idle),
      .axi_req_o(axi_req),
      .axi_rsp_i(axi_rsp)
  );

  // Free-running clock
  initial begin
    clk = 1'b0;
    forever #(ClockPeriod / 2) clk = ~clk;
  end

  // Compare every control output with its value at rest
  task automatic check_controls(input string phase, input logic in_reset);
    logic [11:0] observed;
    logic [11:0] expected;
    observed = {
      desc_rd_req_ready,
      desc_rd_beat_valid,
      chan_rd_req_ready,
      chan_rd_beat_valid,
      cpl_wr_req_ready,
      cpl_wr_rsp_valid,
      rd_idle,
      axi_req.aw_valid,
      axi_req.w_valid,
      axi_req.b_ready,
      axi_req.ar_valid,
      axi_req.r_ready
    };
    // Readies must be low in reset, so no transfer is taken there
    expected = in_reset ? {1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'bx, 1'b0, 1'b0, 1'bx, 1'b0, 1'bx} :
        {1'bx, 1'b0, 1'bx, 1'b0, 1'bx, 1'b0, 1'b1, 1'b0, 1'b0, 1'bx, 1'b0, 1'bx};
    checks++;
    for (int bit_index = 0; bit_index < $bits(observed); bit_index++) begin
      logic unknown;
      logic wrong;
      unknown = $isunknown(observed[bit_index]);
      wrong   = !$isunknown(expected[bit_index]) && (observed[bit_index] !== expected[bit_index]);
      if (unknown || wrong) begin
        failures++;
        $display("FAIL %s at %0t: control outputs %b, expected %b", phase, $time, observed,
                 expected);
        break;
      end
    end
  endtask

  initial begin
    checks = 0;
    failures = 0;

    // Hold every request low and leave payloads unknown
    rst_n = 1'b0;
    desc_rd_req_valid = 1'b0;
    desc_rd_req = 'x;
    desc_rd_beat_ready = 1'b1;
    chan_rd_req_valid = 1'b0;
    chan_rd_req = 'x;
    chan_rd_beat_ready = 1'b1;
    cpl_wr_req_valid = 1'b0;
    cpl_wr_req = 'x;
    axi_rsp = 'x;
    axi_rsp.aw_ready = 1'b1;
    axi_rsp.w_ready = 1'b1;
    axi_rsp.b_valid = 1'b0;
    axi_rsp.ar_ready = 1'b1;
    axi_rsp.r_valid = 1'b0;

    // Check during reset
    $display("reset: %0d cycles from unknown state", ResetCycles);
    repeat (ResetCycles) begin
      @(negedge clk);
      check_controls("in reset", 1'b1);
    end

    // Release reset away from the clock edge and check while idle
    rst_n = 1'b1;
    $display("idle: %0d cycles after reset", IdleCycles);
    repeat (IdleCycles) begin
      @(negedge clk);
      check_controls("after reset", 1'b0);
    end

    $display("%0d checks, %0d with unknown or wrong control outputs", checks, failures);
    $display("%0d passed, %0d failed", checks - failures, failures);
    if (failures != 0) begin
      $error("control outputs unknown after reset");
    end
    $finish;
  end

endmodule

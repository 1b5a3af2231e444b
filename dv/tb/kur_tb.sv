// Top-level testbench

module kur_tb;
  import kur_pkg::*;
  import kur_tb_pkg::*;

  localparam int unsigned InitialResetCycles = 10;
  localparam longint unsigned DefaultTimeoutCycles = 1_000_000;

  typedef struct {
    string name;
    bit limited;
    real max_cycles_per_vector;
    int unsigned vectors;
  } rate_check_t;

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

  string folder;
  longint unsigned timeout_cycles = DefaultTimeoutCycles;
  rate_check_t rate_checks[$];
  real slot_hold_bound = 0.0;
  int unsigned resets = 0;
  int unsigned irq_edges = 0;
  logic irq_before;
  longint unsigned case_seed = 1;

  // -------------------------------------------------------------------------
  // Clock, cycle count and watchdog
  // -------------------------------------------------------------------------

  initial begin
    clk = 1'b0;
    forever #1.5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= timeout_cycles)
      check_failed("watchdog", $sformatf("timeout_cycles (%0d) expired", timeout_cycles));
  end

  // -------------------------------------------------------------------------
  // Block and models
  // -------------------------------------------------------------------------

`ifdef KUR_TB_STUB
  kur_tb_stub_top dut (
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
`else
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
`endif

`ifdef KUR_TB_STUB
  localparam int unsigned NoWaitAfter = 0;
`else
  localparam int unsigned NoWaitAfter = 4;
`endif

// The slot-hold monitor and the dispatcher checker look inside the RTL, so a
// netlist run (KUR_NETLIST) leaves them out
`ifndef KUR_TB_STUB
`ifndef KUR_NETLIST
`define KUR_TB_RTL_MONITORS
`endif
`endif

`ifdef KUR_TB_RTL_MONITORS
  // Reorder slot hold times at the dispatcher's hand-off and release ports
  kur_slot_hold_mon slot_hold (
      .clk_i(clk),
      .rst_ni(rst_n),
      .job_start_i(dut.u_dispatch.job_start_i),
      .start_valid_i(dut.u_dispatch.start_valid_o),
      .start_ready_i(dut.u_dispatch.start_ready_i),
      .start_i(dut.u_dispatch.start_o),
      .release_i(dut.u_dispatch.u_rob.release_o),
      .release_slot_i(dut.u_dispatch.u_rob.release_slot_o)
  );
`endif

  // -------------------------------------------------------------------------
  // Result path stalls
  // -------------------------------------------------------------------------

  int unsigned result_stall_percent = 0;
  int unsigned result_stall_hold = 0;
  int unsigned result_stall_period = 0;
  int unsigned result_stall_phase = 0;
  longint unsigned result_stall_left = 0;
  longint unsigned result_stall_length = 0;
  longint unsigned result_stall_random;
  bit result_path_closed = 0;
  longint unsigned result_closed_cycles = 0;
  longint unsigned result_closed_waiting = 0;
  longint unsigned stall_closed_cycles = 0;

`ifdef KUR_TB_RTL_MONITORS
  // Pick closed cycles at random or by phase
  function automatic bit result_stall_closes();
    bit closes;
    if (result_stall_period == 0) return chance(result_stall_random, result_stall_percent);
    closes = result_stall_phase < result_stall_hold;
    result_stall_phase = (result_stall_phase + 1) % result_stall_period;
    return closes;
  endfunction

  // Close the hand-off between the dispatcher's result output and the
  // soft-output unit on both sides at once, so that no beat is lost or taken
  // twice. Force the input port of each side rather than the shared nets,
  // because the dispatcher's output is its own pipeline register.
  always @(negedge clk) begin
    if (result_stall_left > 0 && result_stall_closes()) begin
      force dut.u_soft_output.res_valid_i = 1'b0;
      force dut.u_dispatch.res_ready_i = 1'b0;
      result_path_closed = 1;
      stall_closed_cycles++;
    end else if (result_path_closed) begin
      release dut.u_soft_output.res_valid_i;
      release dut.u_dispatch.res_ready_i;
      result_path_closed = 0;
    end

    // Count down and report the end
    if (result_stall_left > 0) begin
      result_stall_left--;
      if (result_stall_left == 0)
        note("tb", $sformatf(
             "result path stall ends at cycle %0d: closed %0d of %0d cycles",
             cycle,
             stall_closed_cycles,
             result_stall_length
             ));
    end
  end

  // Check that both sides see the path closed
  always @(posedge clk) begin
    if (result_path_closed) begin
      result_closed_cycles++;
      if (dut.res_valid === 1'b1) result_closed_waiting++;
      if (dut.u_soft_output.res_valid_i !== 1'b0 || dut.u_dispatch.res_ready_i !== 1'b0)
        check_failed("tb", $sformatf(
                     "result path stall: soft-output valid %b, dispatcher ready %b while closed",
                     dut.u_soft_output.res_valid_i,
                     dut.u_dispatch.res_ready_i
                     ));
    end
  end
`endif

  // -------------------------------------------------------------------------
  // Engine starts waiting on a refused record
  // -------------------------------------------------------------------------

  // Count the first cycle of a pending start whose path is not free, as the
  // engines' cover point does
  int unsigned waiting_starts = 0;

`ifdef KUR_TB_RTL_MONITORS
  localparam int unsigned Engines = DefaultCfg.num_engines;

  logic [Engines-1:0] start_pending;
  logic [Engines-1:0] start_pending_before;
  logic [Engines-1:0] turn_free;
  logic [Engines-1:0] engine_reset_n;

  for (genvar engine = 0; engine < Engines; engine++) begin : gen_engine_watch
    assign start_pending[engine] = dut.gen_tse[engine].u_tse.u_step.start_pending_q;
    assign turn_free[engine] = dut.gen_tse[engine].u_tse.u_step.s0_free;
    assign engine_reset_n[engine] = dut.gen_tse[engine].u_tse.rst_ni;
  end

  always @(posedge clk) begin
    for (int engine = 0; engine < Engines; engine++) begin
      if (engine_reset_n[engine] && start_pending[engine] && !start_pending_before[engine] &&
          !turn_free[engine])
        waiting_starts++;
    end
    start_pending_before <= start_pending;
  end
`endif

  kur_apb_master #(
      .NoWaitAfter(NoWaitAfter)
  ) apb (
      .clk_i(clk),
      .rst_ni(rst_n),
      .apb_req_o(apb_req),
      .apb_rsp_i(apb_rsp)
  );

  kur_axi_mem axi_memory (
      .clk_i(clk),
      .rst_ni(rst_n),
      .axi_req_i(axi_req),
      .axi_rsp_o(axi_rsp)
  );

  kur_axis_source source (
      .clk_i(clk),
      .rst_ni(rst_n),
      .axis_req_o(ingress_req),
      .axis_rsp_i(ingress_rsp)
  );

  kur_axis_source #(
      .axis_req_t(prior_req_t),
      .axis_rsp_t(prior_rsp_t),
      .DataW(PriorDataW),
      .Name("prior source"),
      .Port("s_axis_prior"),
      .RandomStream(5),
      .ReadyNeedsJob(1)
  ) prior_source (
      .clk_i(clk),
      .rst_ni(rst_n),
      .axis_req_o(prior_req),
      .axis_rsp_i(prior_rsp)
  );

  kur_axis_sink sink (
      .clk_i(clk),
      .rst_ni(rst_n),
      .axis_req_i(egress_req),
      .axis_rsp_o(egress_rsp)
  );

  // Interrupt checks and edges
  always @(posedge clk) begin
    if (!rst_n && reset_checks_armed && irq !== 1'b0)
      check_failed("tb", $sformatf("irq_o is %b while rst_ni is low", irq));
    if (rst_n && $isunknown(irq)) check_failed("tb", "irq_o unknown");
    if (rst_n && irq && !irq_before) irq_edges++;
    irq_before <= rst_n && irq;
  end

  // -------------------------------------------------------------------------
  // Case folder
  // -------------------------------------------------------------------------

  function automatic string base_name(string path);
    int stop = path.len() - 1;
    int first;
    while (stop > 0 && path[stop] == "/") stop--;
    first = stop;
    while (first > 0 && path[first-1] != "/") first--;
    return path.substr(first, stop);
  endfunction

  task automatic print_notes();
    string lines[$];
    bit found;
    read_lines(case_path(folder, "notes.txt"), lines, found);
    if (!found) begin
      note("tb", "no notes.txt");
      return;
    end
    foreach (lines[i]) $display("  notes: %s", lines[i]);
  endtask

  task automatic read_config();
    string lines[$];
    bit found;
    string key;
    longint unsigned seed = 1;
    longint unsigned seed_override;
    int unsigned read_min = 1;
    int unsigned read_max = 1;
    int unsigned write_min = 1;
    int unsigned write_max = 1;
    int unsigned gap_percent = 0;
    int unsigned prior_gap_percent = 0;
    int unsigned stall_percent = 0;
    int unsigned axi_stall_percent = 0;
    bit parsed;
    rate_check_t rate;
    string path = case_path(folder, "config.txt");

    read_lines(path, lines, found);
    if (!found) check_failed("tb", $sformatf("%s is missing", path));
    foreach (lines[i]) begin
      key = first_word(lines[i]);
      case (key)
        "seed": parsed = $sscanf(lines[i], "seed %d", seed) == 1 && word_count(lines[i]) == 2;
        "rd_latency":
        parsed = $sscanf(lines[i], "rd_latency %d %d", read_min, read_max) == 2 &&
            word_count(lines[i]) == 3;
        "wr_latency":
        parsed = $sscanf(lines[i], "wr_latency %d %d", write_min, write_max) == 2 &&
            word_count(lines[i]) == 3;
        "ingress_gap_pct":
        parsed = $sscanf(lines[i], "ingress_gap_pct %d", gap_percent) == 1 &&
            word_count(lines[i]) == 2;
        "prior_gap_pct":
        parsed = $sscanf(lines[i], "prior_gap_pct %d", prior_gap_percent) == 1 &&
            word_count(lines[i]) == 2;
        "egress_stall_pct":
        parsed = $sscanf(lines[i], "egress_stall_pct %d", stall_percent) == 1 &&
            word_count(lines[i]) == 2;
        "axi_stall_pct":
        parsed = $sscanf(lines[i], "axi_stall_pct %d", axi_stall_percent) == 1 &&
            word_count(lines[i]) == 2;
        "timeout_cycles":
        parsed = $sscanf(lines[i], "timeout_cycles %d", timeout_cycles) == 1 &&
            word_count(lines[i]) == 2;
        "rate_check": begin
          parsed = $sscanf(lines[i], "rate_check %s %f %d", rate.name, rate.max_cycles_per_vector,
                           rate.vectors) == 3 && word_count(lines[i]) == 4 && rate.vectors > 0;
          rate.limited = 1'b1;
          if (parsed) rate_checks.push_back(rate);
        end
        "rate_report": begin
          parsed = $sscanf(lines[i], "rate_report %s %d", rate.name, rate.vectors) == 2 &&
              word_count(lines[i]) == 3 && rate.vectors > 0;
          rate.limited = 1'b0;
          rate.max_cycles_per_vector = 0.0;
          if (parsed) rate_checks.push_back(rate);
        end
        "slot_hold_bound":
        parsed = $sscanf(lines[i], "slot_hold_bound %f", slot_hold_bound) == 1 &&
            word_count(lines[i]) == 2 && slot_hold_bound > 0.0;
        default: parsed = 0;
      endcase
      if (!parsed) check_failed("tb", $sformatf("%s: cannot parse '%s'", path, lines[i]));
    end

    // Take a seed from the command line over the case's own
    if ($value$plusargs("seed=%d", seed_override)) seed = seed_override;
    case_seed = seed;
    note("tb", $sformatf(
         "seed %0d, read latency %0d..%0d, write latency %0d..%0d, AXI ready stalls %0d%%, ingress gaps %0d%%, prior gaps %0d%%, egress stalls %0d%%, timeout %0d cycles",
         seed,
         read_min,
         read_max,
         write_min,
         write_max,
         axi_stall_percent,
         gap_percent,
         prior_gap_percent,
         stall_percent,
         timeout_cycles
         ));
    axi_memory.configure(seed, read_min, read_max, write_min, write_max);
    axi_memory.set_ready_stalls(axi_stall_percent);
    source.configure(seed, gap_percent);
    prior_source.configure(seed, prior_gap_percent);
    sink.configure(seed, stall_percent);
  endtask

  task automatic load_case();
    int count;
    count = axi_memory.load_memory(case_path(folder, "memory.txt"));
    note("tb", count < 0 ? "no memory.txt" : $sformatf("memory.txt: %0d words", count));
    count = axi_memory.load_errors(case_path(folder, "axi_errors.txt"));
    note("tb", count < 0 ? "no axi_errors.txt" : $sformatf("axi_errors.txt: %0d ranges", count));
    count = source.load(case_path(folder, "ingress.txt"));
    note("tb", count < 0 ? "no ingress.txt" : $sformatf("ingress.txt: %0d beats", count));
    count = prior_source.load(case_path(folder, "prior.txt"));
    note("tb", count < 0 ? "no prior.txt" : $sformatf("prior.txt: %0d beats", count));
    count = sink.load(case_path(folder, "egress.txt"));
    note("tb", count < 0 ? "no egress.txt, no egress beat expected" : $sformatf(
         "egress.txt: %0d beats", count));
  endtask

  // -------------------------------------------------------------------------
  // Script commands
  // -------------------------------------------------------------------------

  function automatic void bad_command(string line);
    check_failed("script", $sformatf("cannot parse '%s'", line));
  endfunction

  task automatic command_write(string line);
    logic [ApbAddrW-1:0] address;
    logic [ApbDataW-1:0] data;
    logic error;
    if (word_count(line) != 3 || $sscanf(line, "write %h %h", address, data) != 2)
      bad_command(line);
    apb.write(address, data, error);
    if (error) check_failed("apb", $sformatf("write %h: pslverr", address));
    check_passed();
  endtask

  task automatic command_read(string line);
    logic [ApbAddrW-1:0] address;
    logic [ApbDataW-1:0] expected;
    logic [ApbDataW-1:0] mask;
    logic [ApbDataW-1:0] data;
    logic error;
    if (word_count(line) != 4 || $sscanf(line, "read %h %h %h", address, expected, mask) != 3)
      bad_command(line);
    apb.read(address, data, error);
    if (error) check_failed("apb", $sformatf("read %h: pslverr", address));
    if ((data & mask) !== expected)
      check_failed("apb", $sformatf(
                   "read %h: expected %h under mask %h, seen %h", address, expected, mask, data));
    check_passed();
  endtask

  // Accesses that must be refused with pslverr; a refused read returns zero
  task automatic command_write_slverr(string line);
    logic [ApbAddrW-1:0] address;
    logic [ApbDataW-1:0] data;
    logic error;
    if (word_count(line) != 3 || $sscanf(line, "write_slverr %h %h", address, data) != 2)
      bad_command(line);
    apb.write(address, data, error);
    if (error !== 1'b1) check_failed("apb", $sformatf("write %h: no pslverr", address));
    check_passed();
  endtask

  task automatic command_read_slverr(string line);
    logic [ApbAddrW-1:0] address;
    logic [ApbDataW-1:0] data;
    logic error;
    if (word_count(line) != 2 || $sscanf(line, "read_slverr %h", address) != 1) bad_command(line);
    apb.read(address, data, error);
    if (error !== 1'b1) check_failed("apb", $sformatf("read %h: no pslverr", address));
    if (data !== '0)
      check_failed("apb", $sformatf("read %h: refused read returned %h", address, data));
    check_passed();
  endtask

  task automatic command_poll(string line);
    logic [ApbAddrW-1:0] address;
    logic [ApbDataW-1:0] expected;
    logic [ApbDataW-1:0] mask;
    logic [ApbDataW-1:0] data;
    longint unsigned limit;
    longint unsigned start;
    logic error;
    if (word_count(
            line
        ) != 5 || $sscanf(
            line, "poll %h %h %h %d", address, expected, mask, limit
        ) != 4)
      bad_command(line);
    start = cycle;
    forever begin
      apb.read(address, data, error);
      if (error) check_failed("apb", $sformatf("poll %h: pslverr", address));
      if ((data & mask) === expected) break;
      if (cycle - start >= limit)
        check_failed("apb", $sformatf(
                     "poll %h: no %h under mask %h within %0d cycles, last seen %h",
                     address,
                     expected,
                     mask,
                     limit,
                     data
                     ));
    end
    check_passed();
  endtask

  task automatic command_wait(string line);
    int unsigned cycles;
    if (word_count(line) != 2 || $sscanf(line, "wait %d", cycles) != 1) bad_command(line);
    repeat (cycles) @(posedge clk);
  endtask

  // Beats of the egress or the prior stream since the last reset, as a time
  // reference that no register delay can shift
  task automatic command_wait_beats(string line, bit prior);
    string command = prior ? "wait_prior" : "wait_egress";
    string unit = prior ? "prior source" : "sink";
    string counted = prior ? "beats accepted since the last reset" : "beats since the last reset";
    int unsigned beats;
    int unsigned seen;
    int parsed;
    longint unsigned limit;
    longint unsigned start;
    if (prior) parsed = $sscanf(line, "wait_prior %d %d", beats, limit);
    else parsed = $sscanf(line, "wait_egress %d %d", beats, limit);
    if (word_count(line) != 3 || parsed != 2) bad_command(line);
    start = cycle;
    forever begin
      seen = prior ? prior_source.beats_since_reset : sink.beats_since_reset;
      if (seen >= beats) break;
      if (cycle - start >= limit)
        check_failed(unit, $sformatf(
                     "%s: %0d of %0d %s after %0d cycles", command, seen, beats, counted, limit));
      @(posedge clk);
    end
    check_passed();
  endtask

  // Start the prior source; at_once offers its next beat without a random idle
  task automatic command_prior_start(string line);
    string option;
    if (word_count(line) == 1) begin
      prior_source.start();
    end else if (word_count(line) == 2 && $sscanf(line, "prior_start %s", option) == 1 &&
                 option == "at_once") begin
      prior_source.start(1);
    end else begin
      bad_command(line);
    end
  endtask

  // Prior beats accepted since the last reset, checked exactly
  task automatic command_check_prior(string line);
    int unsigned beats;
    if (word_count(line) != 2 || $sscanf(line, "check_prior %d", beats) != 1) bad_command(line);
    note("prior source", $sformatf(
         "%0d beats accepted since the last reset, %0d expected", prior_source.beats_since_reset, beats));
    if (prior_source.beats_since_reset != beats)
      check_failed("prior source", $sformatf(
                   "check_prior: %0d beats accepted since the last reset, expected exactly %0d",
                   prior_source.beats_since_reset,
                   beats
                   ));
    check_passed();
  endtask

  // Egress tready held low for a stretch, while the script goes on
  task automatic command_egress_hold(string line);
    int unsigned cycles;
    if (word_count(line) != 2 || $sscanf(line, "egress_hold %d", cycles) != 1) bad_command(line);
    sink.hold(cycles);
  endtask

  // Result path closed for a stretch, while the script goes on, either at
  // random in PERCENT of cycles or for HOLD cycles out of every PERIOD
  task automatic command_result_stall(string line);
    int unsigned percent = 0;
    int unsigned hold = 0;
    int unsigned period = 0;
    longint unsigned cycles;
    string pattern;
    if (word_count(line) == 3) begin
      if ($sscanf(line, "result_stall %d %d", percent, cycles) != 2 || percent > 100) bad_command(line);
      pattern = $sformatf("%0d%% at random", percent);
    end else if (word_count(line) == 4) begin
      if ($sscanf(line, "result_stall %d %d %d", hold, period, cycles) != 3 || hold > period ||
          period == 0)
        bad_command(line);
      pattern = $sformatf("%0d of every %0d cycles", hold, period);
    end else begin
      bad_command(line);
    end
    if (cycles == 0) bad_command(line);
`ifdef KUR_TB_RTL_MONITORS
    if (result_stall_left > 0) check_failed("script", "result_stall while a stall runs");
    result_stall_random = seed_state(case_seed, 4);
    result_stall_percent = percent;
    result_stall_hold = hold;
    result_stall_period = period;
    result_stall_phase = 0;
    result_stall_length = cycles;
    result_stall_left = cycles;
    stall_closed_cycles = 0;
    note("tb", $sformatf(
         "result path stall starts at cycle %0d: closed %s for %0d cycles", cycle, pattern, cycles));
`else
    check_failed("script", "result_stall needs the RTL of the dispatcher and the soft-output unit");
`endif
  endtask

  task automatic command_wait_irq(string line);
    longint unsigned limit;
    longint unsigned start;
    if (word_count(line) != 2 || $sscanf(line, "wait_irq %d", limit) != 1) bad_command(line);
    start = cycle;
    @(posedge clk);
    while (irq !== 1'b1) begin
      if (cycle - start >= limit)
        check_failed("tb", $sformatf("no interrupt within %0d cycles", limit));
      @(posedge clk);
    end
    check_passed();
  endtask

  // Assert reset between falling edges, so that the next command can start
  // an access in the first cycle after the release
  task automatic command_reset(string line);
    int unsigned cycles;
    if (word_count(line) != 2 || $sscanf(line, "reset %d", cycles) != 1 || cycles == 0)
      bad_command(line);
    @(negedge clk);
    rst_n = 1'b0;
    resets++;
    repeat (cycles) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic command_drain(string line);
    longint unsigned limit;
    longint unsigned start;
    if (word_count(line) != 2 || $sscanf(line, "drain %d", limit) != 1) bad_command(line);
    start = cycle;
    while (!sink.segment_complete()) begin
      if (cycle - start >= limit)
        check_failed("sink", $sformatf(
                     "drain: %0d of %0d beats still missing after %0d cycles",
                     sink.beats_left(),
                     sink.total_beats,
                     limit
                     ));
      @(posedge clk);
    end
    note("sink", $sformatf("drained, %0d beats", sink.beats_seen));
    check_passed();
  endtask

  // Frames checked since the last check_frame_spread, by whether the group
  // held data beats
  int unsigned frames_without_data = 0;
  int unsigned frames_with_data = 0;

  // Completion record of a job whose frame an 'any_frame' group took: the
  // code must be 0 when the frame closed on a data beat and CODE when it
  // closed on the error beat, and emitted must count the frame's vectors
  task automatic command_check_frame(string line);
    logic [AxiAddrW-1:0] address;
    int unsigned base;
    int unsigned beats_per_vector;
    int unsigned error_code;
    logic [AxiDataW-1:0] record;
    int unsigned code;
    int unsigned emitted;
    int unsigned expected_code;
    int unsigned expected_emitted;
    int line_number;
    int unsigned data_beats;
    bit error_beat;
    string closing;
    if (word_count(
            line
        ) != 5 || $sscanf(
            line, "check_frame %h %d %d %d", address, base, beats_per_vector, error_code
        ) != 4 || beats_per_vector == 0)
      bad_command(line);
    if (sink.frame_outcomes.size() == 0)
      check_failed("tb", "check_frame: no any_frame group has closed yet");
    line_number = sink.frame_outcomes[0].line;
    data_beats  = sink.frame_outcomes[0].data_beats;
    error_beat  = sink.frame_outcomes[0].error_beat;
    void'(sink.frame_outcomes.pop_front());
    if (data_beats == 0) frames_without_data++;
    else frames_with_data++;
    record = axi_memory.peek(address);
    code = int'(record[55:48]);
    emitted = int'(record[127:96]);
    expected_code = error_beat ? error_code : 0;
    expected_emitted = base + data_beats / beats_per_vector;
    closing = "a data beat";
    if (error_beat) closing = "the error beat";
    note("tb", $sformatf(
         "egress.txt line %0d: frame closed by %s after %0d data beats, record %h: code %0d, emitted %0d",
         line_number,
         closing,
         data_beats,
         address,
         code,
         emitted
         ));
    if (data_beats % beats_per_vector != 0)
      check_failed("tb", $sformatf(
                   "check_frame %h: %0d data beats are not whole vectors of %0d beats",
                   address,
                   data_beats,
                   beats_per_vector
                   ));
    if (code != expected_code || emitted != expected_emitted)
      check_failed("tb", $sformatf(
                   "check_frame %h: expected code %0d and emitted %0d, seen code %0d and emitted %0d",
                   address,
                   expected_code,
                   expected_emitted,
                   code,
                   emitted
                   ));
    check_passed();
  endtask

  // A sweep must see both outcomes, so that its window is known to cross
  // the admission of the group's first vector
  task automatic command_check_frame_spread(string line);
    if (word_count(line) != 1) bad_command(line);
    note("tb", $sformatf(
         "check_frame since the last spread check: %0d frames closed without data beats, %0d with",
         frames_without_data,
         frames_with_data
         ));
    if (frames_without_data == 0 || frames_with_data == 0)
      check_failed("tb", $sformatf(
                   "check_frame_spread: %0d frames closed without data beats and %0d with, expected some of each",
                   frames_without_data,
                   frames_with_data
                   ));
    frames_without_data = 0;
    frames_with_data = 0;
    check_passed();
  endtask

  task automatic command_check_memory();
    int count;
    count = axi_memory.check_memory(case_path(folder, "expect_memory.txt"));
    note("memory", $sformatf("%0d words match", count));
  endtask

  // Rate over the case: first ingress beat to last egress beat. A rate_report
  // line has no limit, so it prints the rate and adds no passed check.
  function automatic void check_rates();
    longint unsigned cycles;
    real per_vector;
    foreach (rate_checks[i]) begin
      if (!source.beat_seen || sink.beats_seen == 0 ||
          sink.last_beat_cycle < source.first_beat_cycle)
        check_failed("rate", $sformatf(
                     "%s: no ingress or egress beat to measure", rate_checks[i].name));
      cycles = sink.last_beat_cycle - source.first_beat_cycle + 1;
      per_vector = real'(cycles) / real'(rate_checks[i].vectors);
      if (!rate_checks[i].limited) begin
        note("rate", $sformatf(
             "%s: %0d cycles for %0d vectors, %.3f cycles a vector, no limit",
             rate_checks[i].name,
             cycles,
             rate_checks[i].vectors,
             per_vector
             ));
        continue;
      end
      note("rate", $sformatf(
           "%s: %0d cycles for %0d vectors, %.3f cycles a vector, limit %.3f",
           rate_checks[i].name,
           cycles,
           rate_checks[i].vectors,
           per_vector,
           rate_checks[i].max_cycles_per_vector
           ));
      if (per_vector > rate_checks[i].max_cycles_per_vector)
        check_failed("rate", $sformatf(
                     "%s: %.3f cycles a vector is above %.3f",
                     rate_checks[i].name,
                     per_vector,
                     rate_checks[i].max_cycles_per_vector
                     ));
      check_passed();
    end
  endfunction

  function automatic void print_cover();
    $display("cover: apb wait states %0d, pslverr %0d, access in first cycle after reset %0d",
             apb.wait_states, apb.errors, apb.first_cycle_accesses);
    $display("cover: axi read bursts %0d, write bursts %0d, peak reads %0d, reads full %0d",
             axi_memory.read_bursts, axi_memory.write_bursts_done, axi_memory.peak_reads,
             axi_memory.reads_full);
    $display("cover: axi reordered bursts %0d, read errors %0d, write errors %0d",
             axi_memory.reads_reordered, axi_memory.read_errors, axi_memory.write_errors);
    $display("cover: axi address stalls %0d", axi_memory.address_stalls);
    $display("cover: axi rready stalls %0d, bready stalls %0d, W before AW %0d",
             axi_memory.read_stalls, axi_memory.write_response_stalls,
             axi_memory.write_before_address);
    $display("cover: ingress beats %0d of %0d, idles %0d, stalls %0d, start markers %0d",
             source.beats_sent, source.total_beats, source.random_idles, source.stalls,
             source.start_markers);
    $display("cover: prior beats %0d of %0d, idles %0d, stalls %0d, start markers %0d",
             prior_source.beats_sent, prior_source.total_beats, prior_source.random_idles,
             prior_source.stalls, prior_source.start_markers);
    $display("cover: prior beats offered in the first cycle after reset %0d, taken %0d",
             prior_source.first_cycle_beats, prior_source.first_cycle_taken);
    $display("cover: egress beats %0d, frames %0d, error beats %0d, partial keep %0d, any %0d",
             sink.beats_seen, sink.frames, sink.error_beats, sink.partial_keeps, sink.any_beats);
    $display("cover: egress stalls %0d, interrupts %0d, resets %0d", sink.stalls, irq_edges,
             resets);
    $display("cover: resets in traffic: axi %0d, ingress %0d, prior %0d, egress %0d",
             axi_memory.resets_in_traffic, source.resets_in_traffic, prior_source.resets_in_traffic,
             sink.resets_in_traffic);
    $display("cover: result path closed %0d cycles, %0d with a record waiting",
             result_closed_cycles, result_closed_waiting);
    $display("cover: engine starts waiting on a refused record %0d", waiting_starts);
  endfunction

  // Longest reorder slot hold; +slot_hold_check makes the bound a check,
  // which a separate regression entry runs so that it masks no other check
  function automatic void report_slot_hold();
`ifdef KUR_TB_RTL_MONITORS
    slot_hold.report(slot_hold_bound, $test$plusargs("slot_hold_check"));
`endif
  endfunction

  // +min_waiting_starts=N keeps a case aimed at engine starts that wait on
  // a refused record
  function automatic void check_waiting_starts();
    int unsigned minimum;
    if (!$value$plusargs("min_waiting_starts=%d", minimum)) return;
`ifdef KUR_TB_RTL_MONITORS
    note("tb", $sformatf(
         "engine starts waiting on a refused record: %0d, minimum %0d", waiting_starts, minimum));
    if (waiting_starts < minimum)
      check_failed("tb", $sformatf(
                   "%0d engine starts waited on a refused record, fewer than %0d",
                   waiting_starts,
                   minimum
                   ));
    check_passed();
`else
    check_failed("tb", "+min_waiting_starts needs the RTL of the engines");
`endif
  endfunction

  task automatic finish_case();
    // Let the monitors take the last cycle before the tallies are read
    @(posedge clk);
    check_rates();
    report_slot_hold();
    check_waiting_starts();
    prior_source.check_first_cycle_taken();
    if (!source.finished())
      note("source", $sformatf(
           "%0d of %0d ingress beats were not taken",
           source.total_beats - source.beats_sent,
           source.total_beats
           ));
    if (!prior_source.finished())
      note("prior source", $sformatf(
           "%0d of %0d prior beats were not taken",
           prior_source.total_beats - prior_source.beats_sent,
           prior_source.total_beats
           ));
    print_cover();
    note("tb", $sformatf("case %s done", case_name));
    print_summary();
    $finish;
  endtask

  // Count a run stopped from elsewhere, such as an assertion in the design,
  // as a failed check, and leave with a non-zero exit code
  final begin
    if (!summary_printed) begin
      checks_failed++;
      $display("ERROR: [tb] case %s, cycle %0d: the run stopped before the end command", case_name,
               cycle);
      print_summary();
      stop_is_fatal(1);
      $fatal(1, "tb: run stopped early");
    end
  end

  // -------------------------------------------------------------------------
  // Sequencer
  // -------------------------------------------------------------------------

  initial begin : sequencer
    static string lines[$];
    static bit found;
    static string command;
    static string path;
    static bit ended;

    // Give the asynchronous reset a falling edge before the first clock edge,
    // because a random initial state may already hold rst_n low
    ended = 0;
    stop_is_fatal(0);
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    if (!$value$plusargs("case=%s", folder)) check_failed("tb", "no +case=DIR given");
    case_name = base_name(folder);
    note("tb", $sformatf("case %s (%s)", case_name, folder));
    print_notes();
    read_config();
    load_case();
    path = case_path(folder, "script.txt");
    read_lines(path, lines, found);
    if (!found) check_failed("tb", $sformatf("%s is missing", path));

    // Bring the block and the models out of reset together
    @(posedge clk);
    @(negedge clk);
    reset_checks_armed = 1;
    repeat (InitialResetCycles - 1) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    foreach (lines[i]) begin
      command = first_word(lines[i]);
      note("script", lines[i]);
      case (command)
        "write": command_write(lines[i]);
        "read": command_read(lines[i]);
        "write_slverr": command_write_slverr(lines[i]);
        "read_slverr": command_read_slverr(lines[i]);
        "poll": command_poll(lines[i]);
        "wait": command_wait(lines[i]);
        "wait_irq": command_wait_irq(lines[i]);
        "wait_egress": command_wait_beats(lines[i], 0);
        "egress_hold": command_egress_hold(lines[i]);
        "result_stall": command_result_stall(lines[i]);
        "reset": command_reset(lines[i]);
        "stream_start": source.start();
        "prior_start": command_prior_start(lines[i]);
        "wait_prior": command_wait_beats(lines[i], 1);
        "check_prior": command_check_prior(lines[i]);
        "drain": command_drain(lines[i]);
        "check_memory": command_check_memory();
        "check_frame": command_check_frame(lines[i]);
        "check_frame_spread": command_check_frame_spread(lines[i]);
        "end": begin
          finish_case();
          ended = 1;
        end
        default: bad_command(lines[i]);
      endcase
      if (ended) break;
    end
    if (!ended) check_failed("script", "script.txt has no end command");
  end

endmodule

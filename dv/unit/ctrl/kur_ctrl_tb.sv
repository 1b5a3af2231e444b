// Control path testbench

module kur_ctrl_tb;
  import kur_ctrl_tb_pkg::*;

  localparam longint unsigned DescRingBase = 64'h0000_0002_0000_1000;
  localparam longint unsigned CplRingBase = 64'h0000_0003_0000_2000;
  localparam int unsigned Timeout = 20000;

  // ---------------------------------------------------------------------------
  // Clock, reset and the units under test
  // ---------------------------------------------------------------------------

  logic clk = 1'b0;
  logic rst_pin_n = 1'b0;
  logic rst_n;

  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // End a hung run as a failed check
  localparam longint unsigned WatchdogCycles = 400_000;

  always @(posedge clk) begin
    if (cycle == WatchdogCycles) begin
      check(0, $sformatf("watchdog: still running after %0d cycles", WatchdogCycles));
      $display("%0d passed, %0d failed", checks_passed, checks_failed);
      $fatal(1, "control bench hung");
    end
  end

  kur_reset_sync u_reset_sync (
      .clk_i (clk),
      .rst_ni(rst_pin_n),
      .rst_no(rst_n)
  );

  kur_pkg::apb_req_t apb_req = '0;
  kur_pkg::apb_rsp_t apb_rsp;
  logic irq;

  kur_ctrl_pkg::regs_to_job_t regs_to_job;
  kur_ctrl_pkg::job_to_regs_t job_to_regs;

  kur_pkg::job_t job;
  logic job_start;
  logic job_active;
  logic job_abort;
  kur_pkg::code_e job_code;
  logic [kur_pkg::VecIdxW-1:0] job_stop;
  logic [kur_pkg::VecIdxW-1:0] job_fetch_limit;

  logic desc_rd_req_valid;
  logic desc_rd_req_ready;
  kur_pkg::dma_rd_req_t desc_rd_req;
  logic desc_rd_beat_valid;
  logic desc_rd_beat_ready;
  kur_pkg::dma_rd_beat_t desc_rd_beat;
  logic cpl_wr_req_valid;
  logic cpl_wr_req_ready;
  kur_pkg::dma_wr_req_t cpl_wr_req;
  logic cpl_wr_rsp_valid;
  kur_pkg::dma_wr_rsp_t cpl_wr_rsp;
  logic dma_rd_idle;

  // Datapath stand-in outputs
  logic chan_err_valid;
  kur_pkg::err_evt_t chan_err;
  logic pivot_err_valid;
  kur_pkg::err_evt_t pivot_err;
  logic stream_err_valid;
  kur_pkg::err_evt_t stream_err;
  logic prior_err_valid;
  kur_pkg::err_evt_t prior_err;
  logic egress_commit;
  logic egress_done;
  logic [kur_pkg::VecIdxW-1:0] vectors_admitted;
  logic [kur_pkg::VecIdxW-1:0] vectors_emitted;
  logic chan_idle;
  logic preproc_idle;
  logic detect_idle;
  logic nodes_valid;
  logic [kur_pkg::BudgetW-1:0] nodes_used;
  logic sat_valid;
  logic [5:0] sat_count;

  kur_regs u_regs (
      .clk_i(clk),
      .rst_ni(rst_n),
      .apb_req_i(apb_req),
      .apb_rsp_o(apb_rsp),
      .regs_to_job_o(regs_to_job),
      .job_to_regs_i(job_to_regs),
      .irq_o(irq)
  );

  kur_job u_job (
      .clk_i(clk),
      .rst_ni(rst_n),
      .regs_to_job_i(regs_to_job),
      .job_to_regs_o(job_to_regs),
      .desc_rd_req_valid_o(desc_rd_req_valid),
      .desc_rd_req_ready_i(desc_rd_req_ready),
      .desc_rd_req_o(desc_rd_req),
      .desc_rd_beat_valid_i(desc_rd_beat_valid),
      .desc_rd_beat_ready_o(desc_rd_beat_ready),
      .desc_rd_beat_i(desc_rd_beat),
      .cpl_wr_req_valid_o(cpl_wr_req_valid),
      .cpl_wr_req_ready_i(cpl_wr_req_ready),
      .cpl_wr_req_o(cpl_wr_req),
      .cpl_wr_rsp_valid_i(cpl_wr_rsp_valid),
      .cpl_wr_rsp_i(cpl_wr_rsp),
      .job_o(job),
      .job_start_o(job_start),
      .job_active_o(job_active),
      .job_abort_o(job_abort),
      .job_code_o(job_code),
      .job_stop_o(job_stop),
      .job_fetch_limit_o(job_fetch_limit),
      .chan_err_valid_i(chan_err_valid),
      .chan_err_i(chan_err),
      .pivot_err_valid_i(pivot_err_valid),
      .pivot_err_i(pivot_err),
      .stream_err_valid_i(stream_err_valid),
      .stream_err_i(stream_err),
      .prior_err_valid_i(prior_err_valid),
      .prior_err_i(prior_err),
      .egress_commit_i(egress_commit),
      .egress_done_i(egress_done),
      .vectors_admitted_i(vectors_admitted),
      .vectors_emitted_i(vectors_emitted),
      .dma_rd_idle_i(dma_rd_idle && chan_idle),
      .preproc_idle_i(preproc_idle),
      .detect_idle_i(detect_idle),
      .nodes_valid_i(nodes_valid),
      .nodes_used_i(nodes_used),
      .sat_valid_i(sat_valid),
      .sat_count_i(sat_count)
  );

  kur_ctrl_dma_model u_dma (
      .clk_i(clk),
      .rst_ni(rst_n),
      .desc_rd_req_valid_i(desc_rd_req_valid),
      .desc_rd_req_ready_o(desc_rd_req_ready),
      .desc_rd_req_i(desc_rd_req),
      .desc_rd_beat_valid_o(desc_rd_beat_valid),
      .desc_rd_beat_ready_i(desc_rd_beat_ready),
      .desc_rd_beat_o(desc_rd_beat),
      .cpl_wr_req_valid_i(cpl_wr_req_valid),
      .cpl_wr_req_ready_o(cpl_wr_req_ready),
      .cpl_wr_req_i(cpl_wr_req),
      .cpl_wr_rsp_valid_o(cpl_wr_rsp_valid),
      .cpl_wr_rsp_o(cpl_wr_rsp),
      .rd_idle_o(dma_rd_idle)
  );

  // ---------------------------------------------------------------------------
  // Datapath stand-in: admits, emits and ends each job's frame
  // ---------------------------------------------------------------------------

  localparam int unsigned MaxEvents = 6;
  localparam int unsigned SourceChan = 0;
  localparam int unsigned SourcePivot = 1;
  localparam int unsigned SourceStream = 2;
  localparam int unsigned SourcePrior = 3;

  typedef struct {
    int unsigned source;
    int unsigned code;
    int unsigned stop;
    int unsigned fault;
    bit after_commit;
    int unsigned offset;
  } stub_event_t;

  typedef struct {
    int unsigned admit_percent;
    int unsigned emit_percent;
    int unsigned min_cycles;
    int unsigned commit_delay;
    int unsigned done_delay;
    int unsigned idle_hold;
    bit hold_commit;
    int unsigned num_events;
    stub_event_t events[MaxEvents];
  } plan_t;

  typedef enum {
    StubIdle,
    StubRun,
    StubDrain,
    StubPresent,
    StubTail
  } stub_state_e;

  plan_t plans[$];
  plan_t plan;
  stub_state_e stub_state = StubIdle;
  int unsigned admitted_q;
  int unsigned emitted_q;
  int unsigned job_cycle;
  int unsigned stub_timer;
  bit [MaxEvents-1:0] fired;
  bit admit_roll;
  longint unsigned commit_target = 0;
  longint unsigned stub_nodes;
  longint unsigned stub_saturated;
  logic admit;

  function automatic plan_t default_plan();
    plan_t value;
    value.admit_percent = 40;
    value.emit_percent = 50;
    value.min_cycles = 4;
    value.commit_delay = 2;
    value.done_delay = 2;
    value.idle_hold = 3;
    value.hold_commit = 0;
    value.num_events = 0;
    return value;
  endfunction

  function automatic void add_event(inout plan_t value, input int unsigned source,
                                    input int unsigned code, input int unsigned stop,
                                    input int unsigned fault, input bit after_commit,
                                    input int unsigned offset);
    value.events[value.num_events] = '{source, code, stop, fault, after_commit, offset};
    value.num_events++;
  endfunction

  assign admit = (stub_state == StubRun) && admit_roll && (admitted_q < job_stop);
  // As the stream unit gives them, the admitted count is registered and the
  // emitted count reads zero in the start cycle
  assign vectors_admitted = kur_pkg::VecIdxW'(admitted_q);
  assign vectors_emitted = job_start ? '0 : kur_pkg::VecIdxW'(emitted_q);

  // Raise the planned events that fall due in this step
  task automatic fire_events(bit at_commit, int unsigned when);
    for (int unsigned e = 0; e < plan.num_events; e++) begin
      if (!fired[e] && plan.events[e].after_commit == at_commit && plan.events[e].offset == when)
      begin
        kur_pkg::err_evt_t report;
        report.code = kur_pkg::code_e'(plan.events[e].code);
        report.stop = kur_pkg::VecIdxW'(plan.events[e].stop);
        report.fault = kur_pkg::VecIdxW'(plan.events[e].fault);
        fired[e] = 1'b1;
        case (plan.events[e].source)
          SourceChan: begin
            chan_err_valid <= 1'b1;
            chan_err <= report;
          end
          SourcePivot: begin
            pivot_err_valid <= 1'b1;
            pivot_err <= report;
          end
          SourcePrior: begin
            prior_err_valid <= 1'b1;
            prior_err <= report;
          end
          default: begin
            stream_err_valid <= 1'b1;
            stream_err <= report;
          end
        endcase
      end
    end
  endtask

  function automatic bit start_events_fired();
    for (int unsigned e = 0; e < plan.num_events; e++) begin
      if (!plan.events[e].after_commit && !fired[e]) return 0;
    end
    return 1;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stub_state <= StubIdle;
      admitted_q <= 0;
      emitted_q <= 0;
      admit_roll <= 1'b0;
      egress_commit <= 1'b0;
      egress_done <= 1'b0;
      chan_err_valid <= 1'b0;
      pivot_err_valid <= 1'b0;
      stream_err_valid <= 1'b0;
      prior_err_valid <= 1'b0;
      chan_err <= '0;
      pivot_err <= '0;
      stream_err <= '0;
      prior_err <= '0;
      nodes_valid <= 1'b0;
      nodes_used <= '0;
      sat_valid <= 1'b0;
      sat_count <= '0;
      chan_idle <= 1'b1;
      preproc_idle <= 1'b1;
      detect_idle <= 1'b1;
    end else begin
      egress_commit <= 1'b0;
      egress_done <= 1'b0;
      chan_err_valid <= 1'b0;
      pivot_err_valid <= 1'b0;
      stream_err_valid <= 1'b0;
      prior_err_valid <= 1'b0;
      nodes_valid <= 1'b0;
      sat_valid <= 1'b0;
      admit_roll <= chance(plan.admit_percent);

      if (job_start) begin
        plan  = (plans.size() != 0) ? plans.pop_front() : default_plan();
        fired = '0;
        admit_roll <= 1'b0;
        admitted_q <= 0;
        emitted_q  <= 0;
        job_cycle = 0;
        stub_nodes = 0;
        stub_saturated = 0;
        chan_idle <= 1'b0;
        preproc_idle <= 1'b0;
        detect_idle <= 1'b0;
        stub_state <= StubRun;
      end else begin
        case (stub_state)
          StubRun: begin
            admitted_q <= admitted_q + 32'(admit);
            if (emitted_q < admitted_q && chance(plan.emit_percent)) begin
              int unsigned nodes;
              nodes = random_range(1, 300);
              emitted_q   <= emitted_q + 1;
              nodes_valid <= 1'b1;
              nodes_used  <= kur_pkg::BudgetW'(nodes);
              stub_nodes += nodes;
              if (job.dir == kur_pkg::DirDownlink) begin
                int unsigned saturated;
                saturated = random_range(0, 63);
                sat_valid <= 1'b1;
                sat_count <= 6'(saturated);
                stub_saturated += saturated;
              end
            end
            fire_events(0, job_cycle);
            job_cycle++;
            if (admitted_q + 32'(admit) == 32'(job_stop) && emitted_q == admitted_q && !admit &&
                start_events_fired() && job_cycle >= plan.min_cycles) begin
              stub_timer = plan.commit_delay;
              stub_state <= StubDrain;
            end
          end
          StubDrain: begin
            if (plan.hold_commit ? (cycle + 1 == commit_target) : (stub_timer == 0)) begin
              egress_commit <= 1'b1;
              fire_events(1, 0);
              job_cycle  = 1;
              stub_timer = plan.done_delay;
              stub_state <= StubPresent;
            end else if (stub_timer != 0) begin
              stub_timer--;
            end
          end
          StubPresent: begin
            fire_events(1, job_cycle);
            job_cycle++;
            if (stub_timer == 0) begin
              egress_done <= 1'b1;
              stub_timer = plan.idle_hold;
              stub_state <= StubTail;
            end else begin
              stub_timer--;
            end
          end
          StubTail: begin
            fire_events(1, job_cycle);
            job_cycle++;
            if (stub_timer == 0) begin
              chan_idle <= 1'b1;
              preproc_idle <= 1'b1;
              detect_idle <= 1'b1;
              stub_state <= StubIdle;
            end else begin
              stub_timer--;
            end
          end
          default: ;
        endcase
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Software view: descriptors posted, expected jobs and results
  // ---------------------------------------------------------------------------

  // The model's code and record flags, where the flag table gave them
  typedef struct {
    desc_t desc;
    bit read_error;
    int unsigned seq;
    int model_code;
    int model_flags;
  } posted_t;

  typedef struct {
    int unsigned cycle;
    int unsigned source;
    int unsigned code;
    int unsigned stop;
    int unsigned fault;
  } seen_event_t;

  typedef struct {
    longint unsigned start_cycle;
    longint unsigned commit_cycle;
    longint unsigned close_cycle;
    seen_event_t events[$];
    bit abort_seen;
    bit abort_high_at_commit;
    int unsigned stop_at_commit;
    int unsigned fetch_limit_at_close;
    int unsigned emitted;
    longint unsigned nodes;
    longint unsigned saturated;
    kur_pkg::job_t job;
    int unsigned start_code;
    int unsigned start_stop;
  } observed_t;

  typedef struct {
    longint unsigned cycle;
    int unsigned data;
    int unsigned admitted;
  } abort_write_t;

  posted_t posted[$];
  observed_t observed[$];
  abort_write_t abort_writes[$];
  int unsigned next_seq;
  int unsigned sw_desc_tail;
  int unsigned sw_cpl_head;
  int unsigned desc_size;
  int unsigned cpl_size;
  int unsigned jobs_started;
  int unsigned jobs_checked;
  int unsigned records_checked;
  longint unsigned total_emitted;
  longint unsigned total_nodes;
  longint unsigned total_saturated;
  int unsigned total_done;
  int unsigned total_failed;
  int unsigned irq_rises;
  int unsigned code_seen[NumCodes];
  int unsigned aborts_effective;
  int unsigned aborts_at_start;
  longint unsigned irq_rise_cycle;
  logic irq_before;
  logic commit_seen;

  // Observe the units at every edge
  always @(posedge clk) begin
    if (rst_n) begin
      if (irq && !irq_before) begin
        irq_rises++;
        irq_rise_cycle = cycle;
      end
      irq_before <= irq;

      if (job_start) begin
        observed_t entry;
        entry.start_cycle = cycle;
        entry.commit_cycle = 0;
        entry.close_cycle = 0;
        entry.abort_seen = 0;
        entry.abort_high_at_commit = 0;
        entry.job = job;
        entry.start_code = 32'(job_code);
        entry.start_stop = 32'(job_stop);
        observed.push_back(entry);
        jobs_started++;
        commit_seen <= 1'b0;
      end
      if (observed.size() != 0 && observed[$].close_cycle == 0) begin
        if (chan_err_valid)
          observed[$].events.push_back('{cycle, SourceChan, chan_err.code, chan_err.stop,
                                       chan_err.fault});
        if (pivot_err_valid)
          observed[$].events.push_back('{cycle, SourcePivot, pivot_err.code, pivot_err.stop,
                                       pivot_err.fault});
        if (stream_err_valid)
          observed[$].events.push_back('{cycle, SourceStream, stream_err.code, stream_err.stop,
                                       stream_err.fault});
        if (prior_err_valid)
          observed[$].events.push_back('{cycle, SourcePrior, prior_err.code, prior_err.stop,
                                       prior_err.fault});
        if (egress_commit && observed[$].commit_cycle == 0) begin
          observed[$].commit_cycle = cycle;
          observed[$].abort_high_at_commit = job_abort;
          observed[$].stop_at_commit = 32'(job_stop);
        end
        if (cpl_wr_rsp_valid) begin
          observed[$].close_cycle = cycle;
          observed[$].fetch_limit_at_close = 32'(job_fetch_limit);
          observed[$].emitted = emitted_q;
          observed[$].nodes = stub_nodes;
          observed[$].saturated = stub_saturated;
        end
      end
    end else begin
      irq_before <= 1'b0;
    end
  end

  // While the block is in reset no port may start a transfer
  always @(negedge clk) begin
    if (!rst_n) begin
      if (apb_rsp.pready !== 1'b0 || irq !== 1'b0 || desc_rd_req_valid !== 1'b0 ||
          cpl_wr_req_valid !== 1'b0)
        check(0, "an output is active while the block is in reset");
    end
  end

  // ---------------------------------------------------------------------------
  // APB access
  // ---------------------------------------------------------------------------

  int unsigned wait_states;
  bit allow_wait_states;

  task automatic apb_access(input bit write, input int unsigned address, input int unsigned data,
                            input logic [3:0] strobe, output int unsigned read_data,
                            output bit error);
    kur_pkg::apb_req_t request = '0;
    request.paddr  = 12'(address);
    request.pwrite = write;
    request.pwdata = write ? data : '0;
    request.pstrb  = write ? strobe : '0;
    request.psel   = 1'b1;
    apb_req <= request;
    @(posedge clk);
    request.penable = 1'b1;
    apb_req <= request;
    @(negedge clk);
    while (apb_rsp.pready !== 1'b1) begin
      wait_states++;
      if (!allow_wait_states) check(0, $sformatf("wait state on access to 0x%03h", address));
      @(negedge clk);
    end
    read_data = apb_rsp.prdata;
    error = apb_rsp.pslverr;
    // The stop of an abort counts the vectors admitted up to its own cycle
    if (write && address == Abort) abort_writes.push_back('{cycle, data, admitted_q + 32'(admit)});
    @(posedge clk);
    apb_req <= '0;
  endtask

  task automatic write_reg(int unsigned address, int unsigned data, bit expect_error = 0);
    int unsigned unused;
    bit error;
    apb_access(1, address, data, 4'hF, unused, error);
    check(error == expect_error, $sformatf(
          "write 0x%08h to 0x%03h answered pslverr %0d", data, address, error));
  endtask

  task automatic read_reg(int unsigned address, output int unsigned data);
    bit error;
    apb_access(0, address, 0, 4'h0, data, error);
    check(!error, $sformatf("read of 0x%03h answered pslverr", address));
  endtask

  task automatic expect_reg(int unsigned address, int unsigned expected, string name);
    int unsigned data;
    read_reg(address, data);
    check_eq(data, expected, name);
  endtask

  // Start the setup phase so that the access phase falls in the given cycle
  task automatic write_at(longint unsigned access_cycle, int unsigned address, int unsigned data);
    while (cycle + 2 < access_cycle) @(posedge clk);
    check(cycle + 2 == access_cycle, "write could not be placed in its cycle");
    write_reg(address, data);
  endtask

  // ---------------------------------------------------------------------------
  // Software tasks
  // ---------------------------------------------------------------------------

  task automatic reset_block(int unsigned hold = 4);
    rst_pin_n <= 1'b0;
    apb_req   <= '0;
    repeat (hold) @(posedge clk);
    u_dma.clear();
    u_dma.stall_percent = 20;
    u_dma.latency_min   = 2;
    u_dma.latency_max   = 12;
    u_dma.hold_response = 0;
    u_dma.release_response <= 0;
    plans.delete();
    posted.delete();
    observed.delete();
    abort_writes.delete();
    next_seq = 0;
    sw_desc_tail = 0;
    sw_cpl_head = 0;
    jobs_started = 0;
    jobs_checked = 0;
    total_emitted = 0;
    total_nodes = 0;
    total_saturated = 0;
    total_done = 0;
    total_failed = 0;
    irq_rises = 0;
    rst_pin_n <= 1'b1;
    allow_wait_states = 1;
    // Leave time for the reset synchronizer
    repeat (3) @(posedge clk);
    allow_wait_states = 0;
  endtask

  task automatic setup_rings(int unsigned descriptors, int unsigned completions,
                             int unsigned irq_enable = 7);
    desc_size = descriptors;
    cpl_size  = completions;
    write_reg(DescBaseLo, 32'(DescRingBase));
    write_reg(DescBaseHi, 32'(DescRingBase >> 32));
    write_reg(DescSize, descriptors);
    write_reg(CplBaseLo, 32'(CplRingBase));
    write_reg(CplBaseHi, 32'(CplRingBase >> 32));
    write_reg(CplSize, completions);
    write_reg(IrqEnable, irq_enable);
    write_reg(Ctrl, 1);
  endtask

  // Write a descriptor into the next free slot; the doorbell is separate
  task automatic post(desc_t desc, bit read_error = 0, int unsigned error_beat = 0,
                      int model_code = -1, int model_flags = -1);
    longint unsigned address = DescRingBase + 64 * sw_desc_tail;
    logic [511:0] image = pack_desc(desc);
    u_dma.poke(address, image[255:0]);
    u_dma.poke(address + 32, image[511:256]);
    u_dma.read_error.delete(address >> 5);
    u_dma.read_error.delete((address + 32) >> 5);
    if (read_error) u_dma.read_error[(address+32*error_beat)>>5] = 1;
    posted.push_back('{desc, read_error, next_seq, model_code, model_flags});
    next_seq++;
    sw_desc_tail = (sw_desc_tail + 1) % desc_size;
  endtask

  task automatic doorbell();
    write_reg(DescTail, sw_desc_tail);
  endtask

  // Expected code, stop and fault: the smallest stop wins, a tie goes to the lower code
  task automatic expected_outcome(input int unsigned index, output int unsigned code,
                                  output int unsigned stop, output int unsigned fault,
                                  output bit aborted);
    posted_t entry = posted[index];
    observed_t seen = observed[index];
    bit kept = 0;
    code = CodeOk;
    fault = 0;
    aborted = 0;
    stop = entry.read_error ? 0 : (entry.desc.vectors & 24'hFF_FFFF);
    if (entry.read_error) begin
      kept = 1;
      code = CodeDescReadError;
    end else if (malformed(entry.desc)) begin
      kept = 1;
      code = CodeMalformed;
      stop = 0;
    end

    // Events count only before the cycle in which the last beat is presented
    for (longint unsigned c = seen.start_cycle; c < seen.commit_cycle; c++) begin
      foreach (seen.events[e]) begin
        if (seen.events[e].cycle == c) begin
          if (seen.events[e].stop < stop ||
              (seen.events[e].stop == stop && (!kept || seen.events[e].code < code))) begin
            kept  = 1;
            code  = seen.events[e].code;
            stop  = seen.events[e].stop;
            fault = seen.events[e].fault;
          end
        end
      end
      foreach (abort_writes[a]) begin
        if (abort_writes[a].cycle == c && abort_writes[a].data[31] &&
            abort_writes[a].data[15:0] == entry.seq[15:0]) begin
          int unsigned at = (c == seen.start_cycle) ? 0 : abort_writes[a].admitted;
          if (c == seen.start_cycle) aborts_at_start++;
          aborted = 1;
          if (at < stop || (at == stop && (!kept || CodeAborted < code))) begin
            kept  = 1;
            code  = CodeAborted;
            stop  = at;
            fault = 0;
          end
        end
      end
    end

    // After the last beat, a channel error still takes a tie from a code above 4
    foreach (seen.events[e]) begin
      if (seen.events[e].cycle >= seen.commit_cycle &&
          seen.events[e].source inside {SourceChan, SourcePivot} &&
          kept && code > CodePivot && seen.events[e].stop == stop) begin
        code  = seen.events[e].code;
        fault = seen.events[e].fault;
      end
    end
  endtask

  // Check one job's start and its completion record
  task automatic check_record(int unsigned index, int unsigned slot);
    posted_t entry = posted[index];
    observed_t seen = observed[index];
    record_t record = unpack_record(u_dma.peek(CplRingBase + 32 * slot));
    int unsigned code;
    int unsigned stop;
    int unsigned fault;
    bit aborted;
    bit uplink = (entry.desc.flags & 1) == 0;
    expected_outcome(index, code, stop, fault, aborted);

    check_eq(record.seq, entry.seq, $sformatf("job %0d record seq", index));
    check_eq(record.tag, entry.read_error ? 0 : entry.desc.tag, $sformatf("job %0d tag", index));
    check_eq(record.code, code, $sformatf("job %0d code", index));
    check_eq(record.flags, record_flags(entry.desc, entry.read_error), $sformatf(
             "job %0d flags", index));
    if (entry.model_code >= 0) begin
      check_eq(record.code, entry.model_code, $sformatf("job %0d code against the model", index));
      check_eq(record.flags, entry.model_flags, $sformatf("job %0d flags against the model", index
               ));
    end
    check_eq(record.fault, fault, $sformatf("job %0d fault", index));
    check_eq(record.emitted, seen.emitted, $sformatf("job %0d emitted", index));
    check_eq(seen.stop_at_commit, stop, $sformatf("job %0d stop position", index));
    check_eq(seen.fetch_limit_at_close,
             (code > CodePivot && stop != (entry.desc.vectors & 24'hFF_FFFF)) ? stop + 1 : stop,
             $sformatf("job %0d fetch limit", index));
    if (code != CodeAborted) check_eq(seen.emitted, stop, $sformatf("job %0d emitted", index));
    else check(seen.emitted <= stop, $sformatf("job %0d emitted past its abort stop", index));
    check_eq(record.nodes, 32'(seen.nodes), $sformatf("job %0d nodes", index));
    check_eq(record.saturated, 32'(seen.saturated), $sformatf("job %0d saturated", index));
    check_eq(record.reserved, 0, $sformatf("job %0d reserved", index));
    check(seen.abort_high_at_commit == aborted, $sformatf(
          "job %0d abort output %0d, expected %0d", index, seen.abort_high_at_commit, aborted));

    // Job constants at the start
    check_eq(seen.job.seq, entry.seq, $sformatf("job %0d seq at start", index));
    if (!entry.read_error && !malformed(entry.desc)) begin
      check_eq(seen.start_code, CodeOk, $sformatf("job %0d code at start", index));
      check_eq(seen.start_stop, entry.desc.vectors, $sformatf("job %0d stop at start", index));
      check_eq(seen.job.tag, entry.desc.tag, $sformatf("job %0d tag at start", index));
      check_eq(32'(seen.job.dir), entry.desc.flags & 1, $sformatf("job %0d dir", index));
      check_eq(seen.job.prior, (entry.desc.flags >> 1) & 1, $sformatf("job %0d prior", index));
      check_eq(seen.job.posterior, (entry.desc.flags >> 2) & 1, $sformatf("job %0d posterior", index
               ));
      check_eq(seen.job.layers, entry.desc.layers, $sformatf("job %0d layers", index));
      check_eq(seen.job.antennas, entry.desc.antennas, $sformatf("job %0d antennas", index));
      check_eq(seen.job.vectors, entry.desc.vectors, $sformatf("job %0d vectors", index));
      check_eq(seen.job.group, entry.desc.group, $sformatf("job %0d group", index));
      check_eq(seen.job.chan_base, entry.desc.chan_base, $sformatf("job %0d chan_base", index));
      check_eq(seen.job.chan_stride, entry.desc.chan_stride, $sformatf("job %0d chan_stride", index
               ));
      check_eq(seen.job.rho, entry.desc.rho, $sformatf("job %0d rho", index));
      check_eq(seen.job.pivot_threshold, entry.desc.pivot_threshold, $sformatf(
               "job %0d pivot_threshold", index));
      if (uplink) begin
        check_eq(seen.job.tuple, entry.desc.tuple, $sformatf("job %0d tuple", index));
        check_eq(32'(seen.job.mods), entry.desc.mods, $sformatf("job %0d mods", index));
        check_eq(seen.job.n0, entry.desc.n0, $sformatf("job %0d n0", index));
        check_eq(seen.job.llr_scale, entry.desc.llr_scale, $sformatf("job %0d scale", index));
        check_eq(seen.job.llr_clip, entry.desc.llr_clip, $sformatf("job %0d clip", index));
        check_eq(seen.job.base_budget, entry.desc.base_budget, $sformatf("job %0d budget", index));
        check_eq(seen.job.credit_limit, entry.desc.credit_limit, $sformatf("job %0d credit", index
                 ));
      end else begin
        check_eq(seen.job.beta, entry.desc.beta, $sformatf("job %0d beta", index));
      end
    end else begin
      check_eq(seen.start_code, entry.read_error ? CodeDescReadError : CodeMalformed, $sformatf(
               "job %0d code at start", index));
      check_eq(seen.start_stop, 0, $sformatf("job %0d stop at start", index));
      // A malformed job still owns its a priori frame; an unread one owns none
      check_eq(seen.job.prior, entry.read_error ? 0 : (entry.desc.flags >> 1) & 1, $sformatf(
               "job %0d prior of a failed descriptor", index));
    end

    total_emitted += seen.emitted;
    total_nodes += seen.nodes;
    total_saturated += seen.saturated;
    total_done++;
    if (code != CodeOk) total_failed++;
    code_seen[code]++;
    if (aborted) aborts_effective++;
  endtask

  // Read and check the records the block has written, then hand the slots back
  task automatic consume(bit advance = 1);
    int unsigned tail;
    read_reg(CplTail, tail);
    while (sw_cpl_head != tail) begin
      check(jobs_checked < observed.size(), "record written for a job that never started");
      if (jobs_checked < observed.size()) check_record(jobs_checked, sw_cpl_head);
      jobs_checked++;
      sw_cpl_head = (sw_cpl_head + 1) % cpl_size;
    end
    if (advance) write_reg(CplHead, sw_cpl_head);
  endtask

  // Wait until every posted job has closed, consuming records on the way
  task automatic run_to_idle(int unsigned limit = Timeout);
    int unsigned status;
    int unsigned waited = 0;
    forever begin
      consume();
      read_reg(Status, status);
      if (status == 0 && jobs_checked == posted.size()) break;
      repeat (20) @(posedge clk);
      waited += 20;
      if (waited > limit) begin
        check(0, $sformatf(
              "jobs did not finish: %0d of %0d checked, STATUS 0x%0h",
              jobs_checked,
              posted.size(),
              status
              ));
        break;
      end
    end
  endtask

  task automatic check_counters();
    expect_reg(JobsDone, total_done, "JOBS_DONE");
    expect_reg(JobsFailed, total_failed, "JOBS_FAILED");
    expect_reg(VectorsOut, 32'(total_emitted), "VECTORS_OUT");
    expect_reg(Nodes, 32'(total_nodes), "NODES");
    expect_reg(Saturated, 32'(total_saturated), "SATURATED");
  endtask

  task automatic start_case(string name);
    case_name = name;
    $display("[%0d] case %s", cycle, name);
    reset_block();
  endtask

  task automatic end_case();
    $display("[%0d] case %s done: %0d passed, %0d failed so far", cycle, case_name, checks_passed,
             checks_failed);
  endtask

  task automatic wait_for(ref logic signal, input int unsigned limit = Timeout);
    int unsigned waited = 0;
    while (signal !== 1'b1 && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    check(waited < limit, "timed out waiting for a signal");
  endtask

  `include "kur_ctrl_tb_cases.svh"

  initial begin
    longint unsigned start_seed = 64'd20240611;
    void'($value$plusargs("seed=%d", start_seed));
    $display("control path bench, seed %0d", start_seed);
    seed(start_seed);
    run_cases();
    $display("cover: records by code %p, aborts taking effect %0d", code_seen, aborts_effective);
    foreach (code_seen[code])
    check(code_seen[code] != 0, $sformatf("no record with code %0d", code));
    $display("%0d passed, %0d failed", checks_passed, checks_failed);
    $finish(0);
  end

endmodule

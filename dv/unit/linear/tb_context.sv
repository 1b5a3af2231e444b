// Context store unit testbench

module tb_context;
  import kur_pkg::*;

  localparam int MaxChannels = 64;
  localparam int TimeoutCycles = 100000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Unit under test
  // ---------------------------------------------------------------------------

  job_t job;
  logic job_start;
  logic job_active;
  logic [VecIdxW-1:0] job_stop;
  logic req_valid;
  logic req_ready;
  dma_rd_req_t req;
  logic beat_valid;
  logic beat_ready;
  dma_rd_beat_t beat;
  logic err_valid;
  err_evt_t err;
  logic gram_rd_valid;
  logic gram_rd_ready;
  h_rd_req_t gram_rd;
  logic gram_data_valid;
  logic [HRowW-1:0] gram_data;
  logic bank_rd_valid;
  logic bank_rd_ready;
  h_rd_req_t bank_rd;
  logic bank_data_valid;
  logic [HRowW-1:0] bank_data;
  logic bank_idle;
  logic start_valid;
  logic start_ready;
  logic [CtxW-1:0] start_ctx;
  logic [ChanIdxW-1:0] start_channel;
  logic [VecIdxW-1:0] start_first;
  logic row_valid;
  ctx_bcast_t row;
  logic done_valid;
  logic done_failed;
  logic bcast_valid;
  ctx_bcast_t bcast;
  ctx_status_t [NumContexts-1:0] status;
  logic admit_valid;
  logic [CtxW-1:0] admit_ctx;
  logic release_valid;
  logic [CtxW-1:0] release_ctx;
  logic idle;

  kur_context u_context (
      .clk_i(clk),
      .rst_ni(rst_n),
      .job_i(job),
      .job_start_i(job_start),
      .job_active_i(job_active),
      .job_stop_i(job_stop),
      .job_fetch_limit_i(job_stop),
      .chan_rd_req_valid_o(req_valid),
      .chan_rd_req_ready_i(req_ready),
      .chan_rd_req_o(req),
      .chan_rd_beat_valid_i(beat_valid),
      .chan_rd_beat_ready_o(beat_ready),
      .chan_rd_beat_i(beat),
      .err_valid_o(err_valid),
      .err_o(err),
      .gram_h_rd_valid_i(gram_rd_valid),
      .gram_h_rd_ready_o(gram_rd_ready),
      .gram_h_rd_i(gram_rd),
      .gram_h_data_valid_o(gram_data_valid),
      .gram_h_data_o(gram_data),
      .bank_h_rd_valid_i(bank_rd_valid),
      .bank_h_rd_ready_o(bank_rd_ready),
      .bank_h_rd_i(bank_rd),
      .bank_h_data_valid_o(bank_data_valid),
      .bank_h_data_o(bank_data),
      .bank_idle_i(bank_idle),
      .chol_start_valid_o(start_valid),
      .chol_start_ready_i(start_ready),
      .chol_start_ctx_o(start_ctx),
      .chol_start_channel_o(start_channel),
      .chol_start_first_o(start_first),
      .chol_row_valid_i(row_valid),
      .chol_row_i(row),
      .chol_done_valid_i(done_valid),
      .chol_done_failed_i(done_failed),
      .bcast_valid_o(bcast_valid),
      .bcast_o(bcast),
      .ctx_status_o(status),
      .admit_valid_i(admit_valid),
      .admit_ctx_i(admit_ctx),
      .release_valid_i(release_valid),
      .release_ctx_i(release_ctx),
      .idle_o(idle)
  );

  // ---------------------------------------------------------------------------
  // Scenario state
  // ---------------------------------------------------------------------------

  int channels;
  int error_channel;
  int pivot_channel;
  int fetched[MaxChannels];
  int started[MaxChannels];
  int admitted[MaxChannels];
  int err_count;
  int mismatches;
  int cycle;

  always_ff @(posedge clk) cycle <= cycle + 1;

  // Row data is a fixed function of channel and row, so every reader can
  // check what it gets
  function automatic logic [HRowW-1:0] row_data(int channel, int row);
    logic [HRowW-1:0] data;
    for (int word = 0; word < HRowW / 32; word++) begin
      data[32*word+:32] = 32'(channel * 7919 + row * 104729 + word * 15485863);
    end
    return data;
  endfunction

  // Memory: one request at a time, beats after a random latency
  task automatic memory();
    forever begin
      int channel;
      int beats;
      req_ready = 1'b0;
      @(negedge clk);
      if (!req_valid) continue;
      repeat ($urandom_range(3)) @(negedge clk);
      req_ready = 1'b1;
      channel   = int'((req.addr - job.chan_base) / job.chan_stride);
      if (req.addr !== job.chan_base + 64'(channel) * 64'(job.chan_stride)) begin
        $error("fetch address %h is not a channel start", req.addr);
        mismatches++;
      end
      beats = int'(req.beats);
      fetched[channel]++;
      @(negedge clk);
      req_ready = 1'b0;
      repeat (5 + $urandom_range(10)) @(negedge clk);
      for (int index = 0; index < beats; index++) begin
        beat_valid = 1'b1;
        beat.data  = row_data(channel, index);
        beat.err   = (channel == error_channel) && (index == 3);
        beat.last  = (index == beats - 1);
        @(negedge clk);
        beat_valid = 1'b0;
        if ($urandom_range(3) == 0) @(negedge clk);
      end
    end
  endtask

  // Factorization stand-in: read every row, check it, then publish or fail
  task automatic factorizer();
    forever begin
      int channel;
      int ctx;
      bit taken;
      start_ready = 1'b1;
      #4;
      taken = start_valid;
      channel = int'(start_channel);
      ctx = int'(start_ctx);
      if (taken && int'(start_first) != channel * int'(job.group)) begin
        $error("channel %0d started at vector %0d", channel, start_first);
        mismatches++;
      end
      @(negedge clk);
      if (!taken) continue;
      start_ready = 1'b0;
      started[channel]++;
      if (ctx != channel % NumContexts) begin
        $error("channel %0d started in context %0d", channel, ctx);
        mismatches++;
      end
      for (int index = 0; index < int'(job.antennas); index++) begin
        gram_rd_valid = 1'b1;
        gram_rd.ctx   = CtxW'(ctx);
        gram_rd.row   = AntennaW'(index);
        forever begin
          bit taken;
          #4;
          taken = gram_rd_ready;
          @(negedge clk);
          if (taken) break;
        end
        gram_rd_valid = 1'b0;
      end
      repeat (20) @(negedge clk);
      if (channel == pivot_channel || channel * int'(job.group) >= int'(job_stop)) begin
        if (channel == pivot_channel && channel * int'(job.group) < int'(job_stop)) begin
          job_stop = VecIdxW'(channel * int'(job.group));
        end
        done_valid  = 1'b1;
        done_failed = 1'b1;
        @(negedge clk);
        done_valid  = 1'b0;
        done_failed = 1'b0;
      end else begin
        for (int level = 0; level < int'(job.layers); level++) begin
          row_valid = 1'b1;
          row = '0;
          row.ctx = CtxW'(ctx);
          row.level = LayerW'(level);
          row.last = (level == int'(job.layers) - 1);
          row.clip_dist = ClipW'($urandom());
          row.prior_w = $urandom();
          row.beta = 16'($urandom());
          @(negedge clk);
        end
        row_valid  = 1'b0;
        done_valid = 1'b1;
        @(negedge clk);
        done_valid = 1'b0;
      end
    end
  endtask

  // Check rows returned to the factorization stand-in
  int gram_expect_channel;
  int gram_row;
  always @(posedge clk) begin
    if (rst_n && start_valid && start_ready) begin
      gram_expect_channel = int'(start_channel);
      gram_row = 0;
    end
    if (rst_n && gram_data_valid) begin
      if (gram_data !== row_data(gram_expect_channel, gram_row)) begin
        $error("channel %0d row %0d read back wrong", gram_expect_channel, gram_row);
        mismatches++;
      end
      gram_row++;
    end
  end

  // Broadcast beats leave one cycle after they arrive, every field unchanged
  ctx_bcast_t row_q;
  int bcast_beats;
  always @(posedge clk) begin
    if (rst_n && bcast_valid) begin
      bcast_beats++;
      if (bcast !== row_q) begin
        $error("broadcast beat of context %0d level %0d differs from the one received", bcast.ctx,
               bcast.level);
        mismatches++;
      end
    end
    if (row_valid) row_q <= row;
  end

  // Bank reader: keeps asking for rows of context 0 to collide with the
  // factorization reads; its data is only counted. Its busy flag is random,
  // and the store must never show idle while the flag is low.
  int bank_reads;
  int references;
  int idle_with_bank_busy;
  always @(posedge clk) begin
    if (rst_n && bank_data_valid) bank_reads++;
    if (rst_n && idle && !bank_idle) idle_with_bank_busy++;
    if (rst_n) references <= references + int'(admit_valid) - int'(release_valid);
  end

  // Admission stand-in: admit vectors in order once published, release later
  task automatic admission();
    for (int vector = 0; vector < int'(job.vectors) && vector < int'(job_stop); vector++) begin
      int channel;
      int ctx;
      channel = vector / int'(job.group);
      ctx = channel % NumContexts;
      while (!(status[ctx].published && int'(status[ctx].channel) == channel)) begin
        if (status[ctx].failed && int'(status[ctx].channel) == channel) return;
        @(negedge clk);
      end
      admit_valid = 1'b1;
      admit_ctx   = CtxW'(ctx);
      admitted[channel]++;
      fork
        automatic int delay = 20 + $urandom_range(40);
        automatic int held = ctx;
        begin
          repeat (delay) @(negedge clk);
          while (release_valid) @(negedge clk);
          release_valid = 1'b1;
          release_ctx   = CtxW'(held);
          @(negedge clk);
          release_valid = 1'b0;
        end
      join_none
      @(negedge clk);
      admit_valid = 1'b0;
      if ($urandom_range(2) == 0) @(negedge clk);
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && err_valid) begin
      if (err.stop < job_stop) job_stop <= err.stop;
      err_count++;
      if (err.code != CodeChanReadError || int'(err.fault) != error_channel ||
          int'(err.stop) != error_channel * int'(job.group)) begin
        $error("error event code %0d stop %0d fault %0d", err.code, err.stop, err.fault);
        mismatches++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------------

  int passed;
  int failed;

  // End a hung run as a failed check
  localparam longint unsigned WatchdogCycles = 1_000_000;
  longint unsigned watchdog_count = 0;

  always @(posedge clk) begin
    watchdog_count <= watchdog_count + 1;
    if (watchdog_count == WatchdogCycles) begin
      failed++;
      $display("FAIL watchdog: still running after %0d cycles", WatchdogCycles);
      $display("%0d passed, %0d failed", passed, failed);
      $fatal(1, "tb_context hung");
    end
  end

  task automatic check(bit ok, string what);
    if (ok) begin
      passed++;
      $display("PASS %s", what);
    end else begin
      failed++;
      $display("FAIL %s", what);
    end
  endtask

  task automatic run(string name, int layers, int antennas, int vectors, int group, int stop,
                     int read_error, int pivot_error);
    int start;
    int expect_channels;
    int stop_at;
    bit ok_fetch;
    job = '0;
    job.dir = DirUplink;
    job.layers = LayerCountW'(layers);
    job.antennas = AntennaCountW'(antennas);
    job.vectors = VecIdxW'(vectors);
    job.group = 16'(group);
    job.chan_base = 64'h0000_0040_0000_1000;
    job.chan_stride = 32'h0000_0400;
    job_stop = VecIdxW'(stop);
    error_channel = read_error;
    pivot_channel = pivot_error;
    channels = (vectors + group - 1) / group;
    for (int channel = 0; channel < MaxChannels; channel++) begin
      fetched[channel]  = 0;
      started[channel]  = 0;
      admitted[channel] = 0;
    end
    err_count = 0;
    mismatches = 0;
    bank_reads = 0;
    references = 0;
    idle_with_bank_busy = 0;
    @(negedge clk);
    job_start = 1'b1;
    @(negedge clk);
    job_start = 1'b0;
    job_active = 1'b1;
    start = cycle;
    fork
      memory();
      factorizer();
      begin
        repeat (10) @(negedge clk);
        admission();
      end
      forever begin
        bank_rd_valid = ($urandom_range(3) == 0);
        bank_rd.ctx   = '0;
        bank_rd.row   = AntennaW'($urandom_range(antennas - 1));
        bank_idle     = !bank_rd_valid && ($urandom_range(3) != 0);
        @(negedge clk);
      end
    join_none

    // Run until idle with every admitted vector released
    repeat (50) @(negedge clk);
    while (!(idle && references == 0 && !admit_valid) && cycle - start < TimeoutCycles) begin
      @(negedge clk);
    end
    repeat (200) @(negedge clk);
    while (!(idle && references == 0) && cycle - start < TimeoutCycles) @(negedge clk);
    disable fork;
    bank_rd_valid = 1'b0;
    bank_idle = 1'b1;
    gram_rd_valid = 1'b0;
    beat_valid = 1'b0;
    job_active = 1'b0;
    repeat (5) @(negedge clk);

    // Expected: every channel below the first stop fetched and started once
    stop_at = stop;
    if (read_error >= 0 && read_error * group < stop_at) stop_at = read_error * group;
    if (pivot_error >= 0 && pivot_error * group < stop_at) stop_at = pivot_error * group;
    expect_channels = 0;
    ok_fetch = 1'b1;
    for (int channel = 0; channel < MaxChannels; channel++) begin
      int first;
      bit ok;
      first = channel * group;
      if (channel >= channels || first >= stop) begin
        // Past the job or its stop from the start: never fetched
        ok = (fetched[channel] == 0 && started[channel] == 0 && admitted[channel] == 0);
      end else if (first < stop_at) begin
        // Before the first failure: fetched, started and admitted in full
        int want_admit;
        want_admit = ((first + group < vectors) ? first + group : vectors) - first;
        if (first + want_admit > stop_at) want_admit = stop_at - first;
        ok = (fetched[channel] == 1 && started[channel] == 1 && admitted[channel] == want_admit);
        expect_channels++;
      end else if (channel == read_error) begin
        ok = (fetched[channel] == 1 && started[channel] == 0 && admitted[channel] == 0);
      end else if (channel == pivot_error) begin
        ok = (fetched[channel] == 1 && started[channel] == 1 && admitted[channel] == 0);
      end else begin
        // Past a failure the store may have fetched ahead, but nothing is admitted
        ok = (fetched[channel] <= 1 && started[channel] <= fetched[channel] &&
              admitted[channel] == 0);
      end
      if (!ok) begin
        $display("  channel %0d: fetched %0d started %0d admitted %0d", channel, fetched[channel],
                 started[channel], admitted[channel]);
        ok_fetch = 1'b0;
      end
    end
    $display(
        "case %s: %0d channels fetched, %0d row mismatches, %0d errors raised, %0d bank reads, %0d cycles",
        name, expect_channels, mismatches, err_count, bank_reads, cycle - start);
    check(ok_fetch, {name, " fetch, start and admission per channel"});
    check(mismatches == 0, {name, " row data, addresses and contexts"});
    check(err_count == ((read_error >= 0 && read_error * group < stop) ? 1 : 0), {
          name, " channel read error raised once"});
    check(idle && references == 0, {name, " idle with no reference left"});
    check(idle_with_bank_busy == 0, {name, " never idle while the bank loader is busy"});
  endtask

  initial begin
    job = '0;
    job_start = 1'b0;
    job_active = 1'b0;
    job_stop = '1;
    req_ready = 1'b0;
    beat_valid = 1'b0;
    beat = '0;
    gram_rd_valid = 1'b0;
    gram_rd = '0;
    bank_rd_valid = 1'b0;
    bank_rd = '0;
    bank_idle = 1'b1;
    start_ready = 1'b0;
    row_valid = 1'b0;
    row = '0;
    done_valid = 1'b0;
    done_failed = 1'b0;
    admit_valid = 1'b0;
    admit_ctx = '0;
    release_valid = 1'b0;
    release_ctx = '0;
    cycle = 0;
    passed = 0;
    failed = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    run("plain", 8, 32, 100, 12, 1 << 23, -1, -1);
    run("short", 4, 9, 7, 3, 1 << 23, -1, -1);
    run("read_error", 8, 16, 60, 6, 1 << 23, 2, -1);
    run("pivot", 2, 32, 50, 5, 1 << 23, -1, 3);
    run("stopped", 8, 32, 90, 10, 37, -1, -1);
    $display("%0d broadcast beats compared", bcast_beats);
    check(bcast_beats != 0, "broadcast beats passed on");
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule

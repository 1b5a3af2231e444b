// Shared part of the linear datapath benches

  // ---------------------------------------------------------------------------
  // Channel data of a case
  // ---------------------------------------------------------------------------

  int layers;
  int antennas;
  int group;
  int channels;
  int beta;
  int exps[MaxChannels];
  int perm[MaxChannels][MaxLayers];
  int mods[MaxChannels][MaxLayers];
  int inv_r[MaxChannels][MaxLayers];
  int r_val[MaxChannels][MaxLayers][MaxLayers][2];
  logic [HRowW-1:0] h_rows[MaxChannels][MaxAntennas];

  function automatic int read_int(int fd);
    int value;
    if ($fscanf(fd, "%d", value) != 1) begin
      $fatal(1, "%s: case file ended early", BenchName);
    end
    return value;
  endfunction

  function automatic real read_real(int fd);
    real value;
    if ($fscanf(fd, "%f", value) != 1) begin
      $fatal(1, "%s: case file ended early", BenchName);
    end
    return value;
  endfunction

  // Read one channel: block exponent, the eight levels of R, then the rows of H
  task automatic read_channel(int fd, int channel);
    exps[channel] = read_int(fd);
    for (int level = 0; level < MaxLayers; level++) begin
      perm[channel][level]  = read_int(fd);
      mods[channel][level]  = read_int(fd);
      inv_r[channel][level] = read_int(fd);
      for (int u = 0; u < MaxLayers; u++) begin
        r_val[channel][level][u][0] = read_int(fd);
        r_val[channel][level][u][1] = read_int(fd);
      end
    end
    for (int antenna = 0; antenna < antennas; antenna++) begin
      for (int layer = 0; layer < MaxLayers; layer++) begin
        h_rows[channel][antenna][ComplexW*layer+:SampleW] = SampleW'(read_int(fd));
        h_rows[channel][antenna][ComplexW*layer+SampleW+:SampleW] = SampleW'(read_int(fd));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // H store model
  // ---------------------------------------------------------------------------

  logic [HRowW-1:0] h_store[NumContexts][MaxAntennas];
  bit random_mode;

  always_ff @(posedge clk) begin
    h_data_valid <= h_rd_valid && h_rd_ready;
    if (h_rd_valid && h_rd_ready) begin
      h_data <= h_store[h_rd.ctx][h_rd.row];
    end else begin
      h_data <= 'x;
    end
    h_rd_ready <= !random_mode || ($urandom_range(99) < 60);
  end

  // ---------------------------------------------------------------------------
  // Publisher and input timing
  // ---------------------------------------------------------------------------

  int published[MaxChannels];
  int cycle = 0;
  int first_in_cycle;
  int last_in_cycle;
  int first_out_cycle;
  int last_out_cycle;
  int vectors_in;

  always_ff @(posedge clk) cycle <= cycle + 1;

  task automatic publish(int channel);
    int ctx;
    ctx = channel % NumContexts;
    for (int antenna = 0; antenna < MaxAntennas; antenna++) begin
      h_store[ctx][antenna] = (antenna < antennas) ? h_rows[channel][antenna] : HRowW'($urandom());
    end
    for (int level = 0; level < layers; level++) begin
      @(negedge clk);
      bcast_valid = 1'b1;
      bcast = '0;
      bcast.ctx = CtxW'(ctx);
      bcast.level = LayerW'(level);
      bcast.last = (level == layers - 1);
      for (int u = 0; u < MaxLayers; u++) begin
        bcast.r[u].re = RW'(r_val[channel][level][u][0]);
        bcast.r[u].im = RW'(r_val[channel][level][u][1]);
      end
      bcast.inv_r = InvRW'(inv_r[channel][level]);
      bcast.layer = LayerW'(perm[channel][level]);
      bcast.mod = mod_e'(mods[channel][level]);
      bcast.block_exp = BlockExpW'(exps[channel]);
      bcast.beta = 16'(beta);
    end
    @(negedge clk);
    bcast_valid = 1'b0;
    published[channel] = cycle;
  endtask

  // Hold the input beat until it is taken, sampling ready just before the
  // edge that takes it
  task automatic wait_taken();
    forever begin
      bit taken;
      #4;
      taken = vec_ready;
      @(negedge clk);
      if (taken) break;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Checks and the run
  // ---------------------------------------------------------------------------

  int passed;
  int failed;

  // End a hung run as a failed check
  localparam longint unsigned WatchdogCycles = 2_000_000;
  longint unsigned watchdog_count = 0;

  always @(posedge clk) begin
    watchdog_count <= watchdog_count + 1;
    if (watchdog_count == WatchdogCycles) begin
      failed++;
      $display("FAIL watchdog: still running after %0d cycles", WatchdogCycles);
      $display("%0d passed, %0d failed", passed, failed);
      $fatal(1, "%s hung", BenchName);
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

  // Cycles per vector between the first and last input beats, and between
  // the first and last output beats
  task automatic check_rate(string name, real rate_limit);
    real in_rate;
    real out_rate;
    in_rate  = real'(last_in_cycle - first_in_cycle + 1) / real'(channels * group);
    out_rate = real'(last_out_cycle - first_out_cycle + 1) / real'(channels * group);
    $display("case %s: %0.3f cycles per vector at the input, %0.3f at the output (limit %0.2f)",
             name, in_rate, out_rate, rate_limit);
    check(in_rate <= rate_limit && out_rate <= rate_limit, {name, " rate"});
  endtask

  // Pulse the job start with the job fields set
  task automatic start_job();
    for (int channel = 0; channel < MaxChannels; channel++) begin
      published[channel] = -1;
    end
    vectors_in = 0;
    @(negedge clk);
    job_start = 1'b1;
    @(negedge clk);
    job_start = 1'b0;
  endtask

  // Reset, then run every case of the list in order
  initial begin
    string dir;
    string name;
    int list;
    if (!$value$plusargs("cases=%s", dir)) begin
      $fatal(1, "%s: +cases=DIR is required", BenchName);
    end
    job = '0;
    job_start = 1'b0;
    bcast_valid = 1'b0;
    bcast = '0;
    vec_valid = 1'b0;
    vec = '0;
    passed = 0;
    failed = 0;
    random_mode = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    list = $fopen({dir, "/", CaseList}, "r");
    if (list == 0) begin
      $fatal(1, "%s: no case list in %s", BenchName, dir);
    end
    while ($fscanf(
        list, "%s", name
    ) == 1) begin
      run_named(dir, name);
    end
    $fclose(list);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

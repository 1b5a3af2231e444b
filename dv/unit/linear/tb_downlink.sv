// Downlink solver and MAC array unit testbench

module tb_downlink;
  import kur_pkg::*;

  localparam string BenchName = "tb_downlink";
  localparam string CaseList = "dl_cases.txt";
  localparam int MaxChannels = 8;
  localparam int MaxVectors = 600;
  localparam int TimeoutCycles = 200000;
  // EVM target, checked without saturated samples from 4,096 LSB rms up
  localparam real EvmLimitDb = -40.0;
  localparam int MinSymbolRms = 4096;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Units under test
  // ---------------------------------------------------------------------------

  job_t job;
  logic job_start;
  logic bcast_valid;
  ctx_bcast_t bcast;
  logic h_rd_valid;
  logic h_rd_ready;
  h_rd_req_t h_rd;
  logic h_data_valid;
  logic [HRowW-1:0] h_data;
  logic vec_valid;
  logic vec_ready;
  vec_beat_t vec;
  logic wvec_valid;
  logic wvec_ready;
  wvec_t wvec;
  logic out_valid;
  logic out_ready;
  out_beat_t out_beat;
  logic release_valid;
  logic [CtxW-1:0] release_ctx;
  logic sat_valid;
  logic [5:0] sat_count;
  logic load_idle;
  logic mac_vec_ready;
  logic bvec_valid;
  bvec_t bvec;
  logic sol_bvec_ready;
  logic zvec_valid;
  zvec_t zvec;

  kur_trisolve u_trisolve (
      .clk_i(clk),
      .rst_ni(rst_n),
      .job_i(job),
      .bcast_valid_i(bcast_valid),
      .bcast_i(bcast),
      .bvec_valid_i(1'b0),
      .bvec_ready_o(sol_bvec_ready),
      .bvec_i('0),
      .zvec_valid_o(zvec_valid),
      .zvec_ready_i(1'b1),
      .zvec_o(zvec),
      .vec_valid_i(vec_valid),
      .vec_ready_o(vec_ready),
      .vec_i(vec),
      .wvec_valid_o(wvec_valid),
      .wvec_ready_i(wvec_ready),
      .wvec_o(wvec)
  );

  kur_mac_array u_mac_array (
      .clk_i(clk),
      .rst_ni(rst_n),
      .job_i(job),
      .job_start_i(job_start),
      .bcast_valid_i(bcast_valid),
      .bcast_i(bcast),
      .h_rd_valid_o(h_rd_valid),
      .h_rd_ready_i(h_rd_ready),
      .h_rd_o(h_rd),
      .h_data_valid_i(h_data_valid),
      .h_data_i(h_data),
      .load_idle_o(load_idle),
      .vec_valid_i(1'b0),
      .vec_ready_o(mac_vec_ready),
      .vec_i('0),
      .bvec_valid_o(bvec_valid),
      .bvec_ready_i(1'b1),
      .bvec_o(bvec),
      .wvec_valid_i(wvec_valid),
      .wvec_ready_o(wvec_ready),
      .wvec_i(wvec),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_o(out_beat),
      .release_valid_o(release_valid),
      .release_ctx_o(release_ctx),
      .sat_valid_o(sat_valid),
      .sat_count_o(sat_count)
  );

  `include "linear_bench.svh"

  // ---------------------------------------------------------------------------
  // Case data
  // ---------------------------------------------------------------------------

  logic [IngressDataW-1:0] s_beats[MaxVectors];
  int x_expect[MaxVectors][MaxAntennas][2];
  int sat_expect[MaxVectors];
  real x_float[MaxVectors][MaxAntennas][2];
  int symbol_rms;

  task automatic load_case(string path);
    int fd;
    int vector;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "%s: cannot open %s", BenchName, path);
    end
    layers = read_int(fd);
    antennas = read_int(fd);
    group = read_int(fd);
    channels = read_int(fd);
    beta = read_int(fd);
    symbol_rms = read_int(fd);
    vector = 0;
    for (int channel = 0; channel < channels; channel++) begin
      read_channel(fd, channel);
      for (int index = 0; index < group; index++) begin
        // Fill lanes at or above N with noise; the solver must ignore them
        for (int word = 0; word < IngressDataW / 32; word++) begin
          s_beats[vector][32*word+:32] = $urandom();
        end
        for (int layer = 0; layer < MaxLayers; layer++) begin
          int re;
          int im;
          re = read_int(fd);
          im = read_int(fd);
          if (layer < layers) begin
            s_beats[vector][ComplexW*layer+:SampleW] = SampleW'(re);
            s_beats[vector][ComplexW*layer+SampleW+:SampleW] = SampleW'(im);
          end
        end
        for (int antenna = 0; antenna < antennas; antenna++) begin
          x_expect[vector][antenna][0] = read_int(fd);
          x_expect[vector][antenna][1] = read_int(fd);
        end
        sat_expect[vector] = read_int(fd);
        for (int antenna = 0; antenna < antennas; antenna++) begin
          x_float[vector][antenna][0] = read_real(fd);
          x_float[vector][antenna][1] = read_real(fd);
        end
        vector++;
      end
    end
    $fclose(fd);
  endtask

  // ---------------------------------------------------------------------------
  // Publisher, driver and checkers
  // ---------------------------------------------------------------------------

  int released[MaxChannels];
  int x_seen;
  int x_errors;
  int beat_errors;
  int sat_errors;
  int release_errors;
  int sat_seen;
  int sat_total;
  int out_beat_index;
  int out_vector;
  real error_power;
  real reference_power;

  // Publish each channel once the channel four before it has been released
  task automatic publisher();
    for (int channel = 0; channel < channels; channel++) begin
      if (channel >= NumContexts) begin
        while (released[channel-NumContexts] < group) @(negedge clk);
      end
      repeat (random_mode ? $urandom_range(20) : 0) @(negedge clk);
      publish(channel);
    end
  endtask

  task automatic driver();
    for (int vector = 0; vector < channels * group; vector++) begin
      int channel;
      channel = vector / group;
      while (published[channel] < 0 || cycle < published[channel] + 4) @(negedge clk);
      if (random_mode) begin
        repeat ($urandom_range(3) == 0 ? $urandom_range(6) : 0) @(negedge clk);
      end
      vec_valid = 1'b1;
      vec.seq   = VecIdxW'(vector);
      vec.ctx   = CtxW'(channel % NumContexts);
      vec.first = 1'b1;
      vec.last  = 1'b1;
      vec.data  = s_beats[vector];
      wait_taken();
      vec_valid = 1'b0;
      if (vector == 0) first_in_cycle = cycle;
      last_in_cycle = cycle;
      vectors_in++;
    end
    vec_valid = 1'b0;
  endtask

  always_ff @(posedge clk) begin
    out_ready <= !random_mode || ($urandom_range(99) < 70);
  end

  // Check every output beat against the exact samples and sum the error
  // against the floating-point precoder
  always @(posedge clk) begin
    if (rst_n && out_valid && out_ready) begin
      int beats;
      beats = (antennas + 7) / 8;
      if ($isunknown(out_beat)) begin
        $error("vector %0d beat %0d has unknown bits", out_vector, out_beat_index);
        beat_errors++;
      end
      for (int lane = 0; lane < 8; lane++) begin
        int antenna;
        bit kept;
        antenna = 8 * out_beat_index + lane;
        kept = (antenna < antennas);
        if (out_beat.keep[4*lane+:4] != {4{kept}}) begin
          beat_errors++;
        end
        if (kept) begin
          int got_re;
          int got_im;
          got_re = int'($signed(out_beat.data[ComplexW*lane+:SampleW]));
          got_im = int'($signed(out_beat.data[ComplexW*lane+SampleW+:SampleW]));
          if (got_re != x_expect[out_vector][antenna][0] ||
              got_im != x_expect[out_vector][antenna][1]) begin
            if (x_errors < 10) begin
              $error("vector %0d antenna %0d: x = (%0d, %0d), expected (%0d, %0d)", out_vector,
                     antenna, got_re, got_im, x_expect[out_vector][antenna][0],
                     x_expect[out_vector][antenna][1]);
            end
            x_errors++;
          end
          error_power += (real'(got_re) - x_float[out_vector][antenna][0]) ** 2 +
              (real'(got_im) - x_float[out_vector][antenna][1]) ** 2;
          reference_power += x_float[out_vector][antenna][0] ** 2 +
              x_float[out_vector][antenna][1] ** 2;
        end
      end
      if (out_beat.last != (out_beat_index == beats - 1)) begin
        beat_errors++;
      end
      if (x_seen == 0 && out_beat_index == 0) first_out_cycle = cycle;
      last_out_cycle = cycle;
      if (out_beat_index == beats - 1) begin
        out_beat_index = 0;
        out_vector++;
        x_seen++;
      end else begin
        out_beat_index++;
      end
    end
  end

  // Check the saturation count and the context release of each vector
  always @(posedge clk) begin
    if (rst_n && sat_valid) begin
      if ($isunknown(sat_count) || int'(sat_count) != sat_expect[sat_seen]) begin
        $error("vector %0d: %0d saturated samples, expected %0d", sat_seen, sat_count,
               sat_expect[sat_seen]);
        sat_errors++;
      end
      sat_total += int'(sat_count);
      sat_seen++;
    end
    if (rst_n && release_valid) begin
      int channel;
      channel = (sat_seen - 1) / group;
      if (!sat_valid || $isunknown(release_ctx) || int'(release_ctx) != channel % NumContexts) begin
        release_errors++;
      end
      released[channel]++;
    end
  end

  // ---------------------------------------------------------------------------
  // Cases
  // ---------------------------------------------------------------------------

  task automatic run_case(string dir, string name, bit random, real rate_limit);
    int  start;
    int  expected_sat;
    bit  check_evm;
    string note;
    real evm_db;
    load_case({dir, "/", name, ".txt"});
    random_mode = random;
    for (int channel = 0; channel < MaxChannels; channel++) begin
      released[channel] = 0;
    end
    x_seen = 0;
    x_errors = 0;
    beat_errors = 0;
    sat_errors = 0;
    release_errors = 0;
    sat_seen = 0;
    sat_total = 0;
    out_beat_index = 0;
    out_vector = 0;
    error_power = 0.0;
    reference_power = 0.0;
    expected_sat = 0;
    for (int vector = 0; vector < channels * group; vector++) begin
      expected_sat += sat_expect[vector];
    end
    job = '0;
    job.dir = DirDownlink;
    job.layers = LayerCountW'(layers);
    job.antennas = AntennaCountW'(antennas);
    job.beta = 16'(beta);
    start_job();
    start = cycle;
    fork
      publisher();
      driver();
    join_none
    while ((x_seen < channels * group || sat_seen < channels * group) &&
           cycle - start < TimeoutCycles) begin
      @(negedge clk);
    end
    disable fork;
    vec_valid   = 1'b0;
    bcast_valid = 1'b0;
    repeat (20) @(negedge clk);
    evm_db = 10.0 * $log10(error_power / reference_power);
    check_evm = expected_sat == 0 && symbol_rms >= MinSymbolRms;
    note = "";
    if (!check_evm) note = " (not checked)";
    $display("case %s: N=%0d A=%0d, %0d vectors in, %0d out, %0d sample and %0d beat mismatches",
             name, layers, antennas, vectors_in, x_seen, x_errors, beat_errors);
    $display("case %s: %0d saturated samples (expected %0d), symbols %0d LSB rms, EVM %0.2f dB%s",
             name, sat_total, expected_sat, symbol_rms, evm_db, note);
    check(x_seen == channels * group && x_errors == 0 && beat_errors == 0, {
          name, " precoder samples"});
    check(sat_seen == channels * group && sat_errors == 0 && sat_total == expected_sat, {
          name, " saturation counts"});
    check(release_errors == 0, {name, " context releases"});
    check(load_idle, {name, " weight loader idle after the last vector"});
    if (check_evm) begin
      check(evm_db <= EvmLimitDb, {name, " EVM against the floating-point precoder"});
    end
    if (rate_limit > 0.0) begin
      check_rate(name, rate_limit);
    end
  endtask

  task automatic run_named(string dir, string name);
    if (name == "dl_rate8") begin
      // Rate run: no input gaps and no backpressure
      run_case(dir, name, 1'b0, 4.4);
    end else begin
      run_case(dir, name, 1'b1, 0.0);
    end
  endtask

endmodule

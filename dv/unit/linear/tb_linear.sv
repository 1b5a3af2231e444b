// MAC array and solver unit testbench

module tb_linear;
  import kur_pkg::*;

  localparam string BenchName = "tb_linear";
  localparam string CaseList = "cases.txt";
  localparam int MaxChannels = 8;
  localparam int MaxVectors = 600;
  localparam int TimeoutCycles = 200000;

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
  logic bvec_valid;
  logic bvec_ready;
  bvec_t bvec;
  logic zvec_valid;
  logic zvec_ready;
  zvec_t zvec;
  logic wvec_ready;
  logic wvec_valid;
  wvec_t wvec;
  logic sol_vec_ready;
  logic dl_out_valid;
  out_beat_t dl_out;
  logic release_valid;
  logic [CtxW-1:0] release_ctx;
  logic sat_valid;
  logic [5:0] sat_count;
  logic load_idle;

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
      .vec_valid_i(vec_valid),
      .vec_ready_o(vec_ready),
      .vec_i(vec),
      .bvec_valid_o(bvec_valid),
      .bvec_ready_i(bvec_ready),
      .bvec_o(bvec),
      .wvec_valid_i(1'b0),
      .wvec_ready_o(wvec_ready),
      .wvec_i('0),
      .out_valid_o(dl_out_valid),
      .out_ready_i(1'b1),
      .out_o(dl_out),
      .release_valid_o(release_valid),
      .release_ctx_o(release_ctx),
      .sat_valid_o(sat_valid),
      .sat_count_o(sat_count)
  );

  kur_trisolve u_trisolve (
      .clk_i(clk),
      .rst_ni(rst_n),
      .job_i(job),
      .bcast_valid_i(bcast_valid),
      .bcast_i(bcast),
      .bvec_valid_i(bvec_valid),
      .bvec_ready_o(bvec_ready),
      .bvec_i(bvec),
      .zvec_valid_o(zvec_valid),
      .zvec_ready_i(zvec_ready),
      .zvec_o(zvec),
      .vec_valid_i(1'b0),
      .vec_ready_o(sol_vec_ready),
      .vec_i('0),
      .wvec_valid_o(wvec_valid),
      .wvec_ready_i(1'b1),
      .wvec_o(wvec)
  );

  `include "linear_bench.svh"

  // ---------------------------------------------------------------------------
  // Case data
  // ---------------------------------------------------------------------------

  logic [IngressDataW-1:0] y_beats[MaxVectors][2];
  int b_expect[MaxVectors][MaxLayers][2];
  int z_expect[MaxVectors][MaxLayers][2];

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
    beta = 0;
    vector = 0;
    for (int channel = 0; channel < channels; channel++) begin
      read_channel(fd, channel);
      for (int index = 0; index < group; index++) begin
        // Fill lanes past A with noise; the array must ignore them
        for (int beat = 0; beat < 2; beat++) begin
          for (int word = 0; word < IngressDataW / 32; word++) begin
            y_beats[vector][beat][32*word+:32] = $urandom();
          end
        end
        for (int antenna = 0; antenna < antennas; antenna++) begin
          y_beats[vector][antenna/16][ComplexW*(antenna%16)+:SampleW] = SampleW'(read_int(fd));
          y_beats[vector][antenna/16][ComplexW*(antenna%16)+SampleW+:SampleW] =
              SampleW'(read_int(fd));
        end
        for (int level = 0; level < MaxLayers; level++) begin
          b_expect[vector][level][0] = read_int(fd);
          b_expect[vector][level][1] = read_int(fd);
        end
        for (int level = 0; level < MaxLayers; level++) begin
          z_expect[vector][level][0] = read_int(fd);
          z_expect[vector][level][1] = read_int(fd);
        end
        vector++;
      end
    end
    $fclose(fd);
  endtask

  // ---------------------------------------------------------------------------
  // Publisher, driver and checkers
  // ---------------------------------------------------------------------------

  int ready_percent;
  int solved_count  [MaxChannels];
  int b_seen;
  int z_seen;
  int b_errors;
  int z_errors;

  // Publish each channel once the channel four before it has left the solver
  task automatic publisher();
    for (int channel = 0; channel < channels; channel++) begin
      if (channel >= NumContexts) begin
        while (solved_count[channel-NumContexts] < group) @(negedge clk);
      end
      repeat (random_mode ? $urandom_range(20) : 0) @(negedge clk);
      publish(channel);
    end
  endtask

  task automatic driver();
    int beats;
    beats = (antennas + 15) / 16;
    for (int vector = 0; vector < channels * group; vector++) begin
      int channel;
      channel = vector / group;
      while (published[channel] < 0 || cycle < published[channel] + 4) @(negedge clk);
      for (int beat = 0; beat < beats; beat++) begin
        if (random_mode) begin
          repeat ($urandom_range(3) == 0 ? $urandom_range(4) : 0) @(negedge clk);
        end
        vec_valid = 1'b1;
        vec.seq   = VecIdxW'(vector);
        vec.ctx   = CtxW'(channel % NumContexts);
        vec.first = (beat == 0);
        vec.last  = (beat == beats - 1);
        vec.data  = y_beats[vector][beat];
        wait_taken();
        vec_valid = 1'b0;
        if (vector == 0 && beat == 0) first_in_cycle = cycle;
        last_in_cycle = cycle;
      end
      vectors_in++;
    end
    vec_valid = 1'b0;
  endtask

  always_ff @(posedge clk) begin
    zvec_ready <= !random_mode || ($urandom_range(99) < ready_percent);
  end

  // Check b on the link between the two units
  always @(posedge clk) begin
    if (rst_n && bvec_valid && bvec_ready) begin
      int vector;
      vector = int'(bvec.seq);
      if ($isunknown(bvec)) begin
        $error("b of vector %0d has unknown bits", b_seen);
        b_errors++;
      end
      if (vector != b_seen) begin
        $error("b out of order: got vector %0d, expected %0d", vector, b_seen);
        b_errors++;
      end
      for (int level = 0; level < MaxLayers; level++) begin
        if (bvec.b[level].re !== BW'(b_expect[vector][level][0]) ||
            bvec.b[level].im !== BW'(b_expect[vector][level][1])) begin
          if (b_errors < 10) begin
            $error("vector %0d level %0d: b = (%0d, %0d), expected (%0d, %0d)", vector, level,
                   $signed(bvec.b[level].re), $signed(bvec.b[level].im),
                   b_expect[vector][level][0], b_expect[vector][level][1]);
          end
          b_errors++;
        end
      end
      b_seen++;
    end
  end

  // Check z at the solver output
  always @(posedge clk) begin
    if (rst_n && zvec_valid && zvec_ready) begin
      int vector;
      vector = int'(zvec.seq);
      if ($isunknown(zvec)) begin
        $error("z of vector %0d has unknown bits", z_seen);
        z_errors++;
      end
      if (vector != z_seen) begin
        $error("z out of order: got vector %0d, expected %0d", vector, z_seen);
        z_errors++;
      end
      if (int'(zvec.ctx) != (vector / group) % NumContexts) begin
        $error("vector %0d: context %0d", vector, zvec.ctx);
        z_errors++;
      end
      for (int level = 0; level < MaxLayers; level++) begin
        if (zvec.z[level].re !== ZW'(z_expect[vector][level][0]) ||
            zvec.z[level].im !== ZW'(z_expect[vector][level][1])) begin
          if (z_errors < 10) begin
            $error("vector %0d level %0d: z = (%0d, %0d), expected (%0d, %0d)", vector, level,
                   $signed(zvec.z[level].re), $signed(zvec.z[level].im),
                   z_expect[vector][level][0], z_expect[vector][level][1]);
          end
          z_errors++;
        end
      end
      if (z_seen == 0) first_out_cycle = cycle;
      last_out_cycle = cycle;
      solved_count[vector/group]++;
      z_seen++;
    end
  end

  // ---------------------------------------------------------------------------
  // Cases
  // ---------------------------------------------------------------------------

  // Array cycles per uplink vector: one beat a cycle up to four layers, then
  // eight layer and antenna-group slots a cycle
  function automatic int vector_cycles(int count, int antenna_count);
    int groups;
    groups = (antenna_count + 7) / 8;
    if (count <= 4) begin
      return (antenna_count + 15) / 16;
    end
    return (count * groups + 7) / 8;
  endfunction

  task automatic run_case(string dir, string name, bit random, bit rate);
    int start;
    load_case({dir, "/", name, ".txt"});
    random_mode   = random;
    ready_percent = 70;
    for (int channel = 0; channel < MaxChannels; channel++) begin
      solved_count[channel] = 0;
    end
    b_seen = 0;
    z_seen = 0;
    b_errors = 0;
    z_errors = 0;
    job = '0;
    job.dir = DirUplink;
    job.layers = LayerCountW'(layers);
    job.antennas = AntennaCountW'(antennas);
    start_job();
    start = cycle;
    fork
      publisher();
      driver();
    join_none
    while (z_seen < channels * group && cycle - start < TimeoutCycles) @(negedge clk);
    disable fork;
    vec_valid   = 1'b0;
    bcast_valid = 1'b0;
    repeat (20) @(negedge clk);
    $display(
        "case %s: N=%0d A=%0d, %0d vectors in, %0d b and %0d z checked, %0d b and %0d z mismatches",
        name, layers, antennas, vectors_in, b_seen, z_seen, b_errors, z_errors);
    check(b_seen == channels * group && b_errors == 0, {name, " matched filter"});
    check(z_seen == channels * group && z_errors == 0, {name, " forward substitution"});
    check(load_idle, {name, " weight loader idle after the last vector"});
    if (rate) begin
      check_rate(name, real'(vector_cycles(layers, antennas)) + 0.01);
    end
  endtask

  task automatic run_named(string dir, string name);
    if (name.substr(0, 3) == "rate") begin
      // Rate runs: no input gaps and no backpressure
      run_case(dir, name, 1'b0, 1'b1);
    end else begin
      run_case(dir, name, 1'b1, 1'b0);
    end
  endtask

endmodule

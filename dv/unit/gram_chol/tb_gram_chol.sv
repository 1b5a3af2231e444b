// Gram and Cholesky unit testbench

module tb_gram_chol;
  import kur_pkg::*;

  localparam int unsigned Layers = MaxLayers;
  localparam longint unsigned TimeoutCycles = 5000;
  localparam real GramTolerance = 5.0e-4;
  localparam real ScaleTolerance = 3.0e-4;
  localparam real Lsb = 1.0 / 65536.0;
  localparam real WeightLsb = 1.0 / real'(1 << WeightF);

  logic clk;
  logic rst_n;
  job_t job;
  logic job_start;
  logic [VecIdxW-1:0] job_stop;
  logic start_valid;
  logic start_ready;
  logic [CtxW-1:0] start_ctx;
  logic [ChanIdxW-1:0] start_channel;
  logic [VecIdxW-1:0] start_first;
  logic h_rd_valid;
  logic h_rd_ready;
  h_rd_req_t h_rd;
  logic h_data_valid;
  logic [HRowW-1:0] h_data;
  logic row_valid;
  ctx_bcast_t row;
  logic done_valid;
  logic done_failed;
  logic err_valid;
  err_evt_t err;

  kur_gram_chol u_dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .job_i(job),
      .job_start_i(job_start),
      .job_stop_i(job_stop),
      .start_valid_i(start_valid),
      .start_ready_o(start_ready),
      .start_ctx_i(start_ctx),
      .start_channel_i(start_channel),
      .start_first_i(start_first),
      .h_rd_valid_o(h_rd_valid),
      .h_rd_ready_i(h_rd_ready),
      .h_rd_o(h_rd),
      .h_data_valid_i(h_data_valid),
      .h_data_i(h_data),
      .row_valid_o(row_valid),
      .row_o(row),
      .done_valid_o(done_valid),
      .done_failed_o(done_failed),
      .err_valid_o(err_valid),
      .err_o(err)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // H store with random latency and backpressure
  // ---------------------------------------------------------------------------

  logic [HRowW-1:0] h_mem[MaxAntennas];
  logic [CtxW-1:0] h_ctx;
  longint unsigned cycle;
  int unsigned fixed_timing;
  int unsigned ready_percent;
  int unsigned bad_ctx;

  typedef struct {
    logic [AntennaW-1:0] row;
    longint unsigned due;
  } pending_t;

  pending_t pending[$];
  longint unsigned last_due;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    h_data_valid <= 1'b0;
    if (rst_n) begin
      if (pending.size() > 0 && pending[0].due <= cycle) begin
        h_data_valid <= 1'b1;
        h_data <= h_mem[pending[0].row];
        void'(pending.pop_front());
      end
      if (h_rd_valid && h_rd_ready) begin
        pending_t entry;
        int unsigned latency;
        latency   = (fixed_timing != 0) ? 2 : 1 + $urandom_range(0, 4);
        entry.row = h_rd.row;
        entry.due = cycle + longint'(latency);
        if (entry.due <= last_due) entry.due = last_due + 1;
        last_due = entry.due;
        pending.push_back(entry);
        if (h_rd.ctx != h_ctx) bad_ctx++;
      end
      h_rd_ready <= (fixed_timing != 0) ? 1'b1 : ($urandom_range(0, 99) < ready_percent);
    end
  end

  // ---------------------------------------------------------------------------
  // Output monitor
  // ---------------------------------------------------------------------------

  ctx_bcast_t beats[$];
  int unsigned done_count;
  int unsigned err_count;
  logic last_failed;
  err_evt_t last_err;
  longint unsigned done_cycle;

  always @(posedge clk) begin
    if (rst_n) begin
      if (row_valid) beats.push_back(row);
      if (done_valid) begin
        done_count++;
        last_failed = done_failed;
        done_cycle  = cycle;
      end
      if (err_valid) begin
        err_count++;
        last_err = err;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Case data
  // ---------------------------------------------------------------------------

  string kind;
  longint field[25];
  int expect_fail;
  int expect_exp;
  int expect_root;
  int expect_perm[Layers];
  real expect_scale;
  real expect_clip;
  real expect_prior_w;
  real expect_weight[Layers];
  real gram_re[Layers][Layers];
  real gram_im[Layers][Layers];

  int model_status;
  longint model_scalar[5];
  longint model_level[Layers][21];

  int unsigned cases_passed;
  int unsigned cases_failed;

  // End a hung run as a failed case
  localparam longint unsigned WatchdogCycles = 2_000_000;
  longint unsigned watchdog_count = 0;

  always @(posedge clk) begin
    watchdog_count <= watchdog_count + 1;
    if (watchdog_count == WatchdogCycles) begin
      cases_failed++;
      $display("FAIL watchdog: still running after %0d cycles", WatchdogCycles);
      $display("%0d passed, %0d failed", cases_passed, cases_failed);
      $fatal(1, "Gram and Cholesky bench hung");
    end
  end

  int unsigned case_errors;
  int unsigned model_errors;
  int unsigned exact_cases;
  int unsigned exact_enable;
  int unsigned exact_mismatch_cases;
  longint unsigned worst_cycles[2];
  real worst_gram_error;

  task automatic fail_check(string what);
    case_errors++;
    $display("  case %0d (%s): %s", field[0], kind, what);
  endtask

  function automatic real power_of_two(int exponent);
    real value;
    value = 1.0;
    for (int step = 0; step < exponent; step++) value = value * 2.0;
    for (int step = 0; step > exponent; step--) value = value / 2.0;
    return value;
  endfunction

  function automatic real fixed(logic signed [RW-1:0] value);
    return real'(value) * Lsb;
  endfunction

  task automatic read_case(int fd, output bit ok);
    int count;
    longint value_re;
    longint value_im;
    ok = 1'b0;
    count = $fscanf(fd, "%s", kind);
    if (count != 1) return;
    for (int index = 0; index < 25; index++) begin
      count = $fscanf(fd, "%d", field[index]);
      if (count != 1) begin
        $display("ERROR: short case header");
        return;
      end
    end
    for (int antenna = 0; antenna < MaxAntennas; antenna++) h_mem[antenna] = '0;
    for (int antenna = 0; antenna < int'(field[4]); antenna++) begin
      for (int layer = 0; layer < Layers; layer++) begin
        count = $fscanf(fd, "%d %d", value_re, value_im);
        h_mem[antenna][32*layer+:16] = 16'(value_re);
        h_mem[antenna][32*layer+16+:16] = 16'(value_im);
      end
    end
    count = $fscanf(fd, "%d %d %d", expect_fail, expect_exp, expect_root);
    for (int layer = 0; layer < Layers; layer++) count = $fscanf(fd, "%d", expect_perm[layer]);
    count = $fscanf(fd, "%f %f %f", expect_scale, expect_clip, expect_prior_w);
    for (int layer = 0; layer < Layers; layer++) count = $fscanf(fd, "%f", expect_weight[layer]);
    for (int m = 0; m < Layers; m++) begin
      for (int n = 0; n < Layers; n++) begin
        count = $fscanf(fd, "%f %f", gram_re[m][n], gram_im[m][n]);
      end
    end
    ok = (count == 2);
    if (!ok) $display("ERROR: short case body");
    count = $fscanf(fd, "%d", model_status);
    if (count != 1) ok = 1'b0;
    if (model_status == 0) begin
      for (int index = 0; index < 5; index++) count = $fscanf(fd, "%d", model_scalar[index]);
      for (int level = 0; level < int'(field[3]); level++) begin
        for (int index = 0; index < 21; index++)
        count = $fscanf(fd, "%d", model_level[level][index]);
      end
      if (count != 1) ok = 1'b0;
    end
  endtask

  // Compare the published beats with the bit-exact model
  task automatic check_exact();
    int layers;
    longint block_exp_value;
    longint scale_exp_value;
    layers = int'(field[3]);
    if (model_status < 0) begin
      fail_check("bit-exact model unavailable");
      return;
    end
    if (model_status == 1) begin
      if (!last_failed || err_count != 1) begin
        model_errors++;
        fail_check("model reports a pivot failure, the unit does not");
      end
      return;
    end
    if (last_failed || beats.size() != layers) begin
      model_errors++;
      fail_check("model publishes, the unit does not");
      return;
    end
    block_exp_value = longint'($signed(beats[0].block_exp));
    scale_exp_value = longint'($signed(beats[0].scale_exp));
    if (block_exp_value != model_scalar[0] || longint'(beats[0].scale_mant) != model_scalar[1]
        || scale_exp_value != model_scalar[2] || longint'(beats[0].clip_dist) != model_scalar[3]
        || longint'(beats[0].prior_w) != model_scalar[4]) begin
      model_errors++;
      fail_check($sformatf(
                 "scalars differ from the model: exp %0d/%0d mant %0d/%0d sexp %0d/%0d clip %0d/%0d prior_w %0d/%0d",
                 $signed(
                     beats[0].block_exp
                 ),
                 model_scalar[0],
                 beats[0].scale_mant,
                 model_scalar[1],
                 $signed(
                     beats[0].scale_exp
                 ),
                 model_scalar[2],
                 beats[0].clip_dist,
                 model_scalar[3],
                 beats[0].prior_w,
                 model_scalar[4]
                 ));
      return;
    end
    for (int level = 0; level < layers; level++) begin
      ctx_bcast_t beat;
      bit same;
      beat = beats[level];
      same = (longint'(beat.layer) == model_level[level][0]) && (longint'(beat.inv_r) == model_level[level][1])
          && (longint'($signed(beat.e)) == model_level[level][2]) &&
          (longint'(beat.w) == model_level[level][3]) &&
          (longint'(beat.mod) == model_level[level][4]);
      for (int col = 0; col < Layers; col++) begin
        same &= (longint'(beat.r[col].re) == model_level[level][5+2*col]);
        same &= (longint'(beat.r[col].im) == model_level[level][6+2*col]);
      end
      if (!same) begin
        model_errors++;
        fail_check($sformatf(
                   "level %0d differs from the model (layer %0d/%0d inv_r %0d/%0d e %0d/%0d)",
                   level,
                   beat.layer,
                   model_level[level][0],
                   beat.inv_r,
                   model_level[level][1],
                   $signed(
                       beat.e
                   ),
                   model_level[level][2]
                   ));
        return;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  task automatic check_published();
    int layers;
    int perm[Layers];
    bit seen[Layers];
    real r_re[Layers][Layers];
    real r_im[Layers][Layers];
    real worst;
    real scale;
    layers = int'(field[3]);

    if (beats.size() != layers) begin
      fail_check($sformatf("%0d beats for %0d layers", beats.size(), layers));
      return;
    end
    foreach (seen[layer]) seen[layer] = 1'b0;
    for (int level = 0; level < layers; level++) begin
      ctx_bcast_t beat;
      beat = beats[level];
      if (int'(beat.level) != level || beat.last != (level == layers - 1) || beat.ctx != start_ctx) begin
        fail_check($sformatf(
                   "beat %0d has level %0d last %0b ctx %0d", level, beat.level, beat.last, beat.ctx
                   ));
      end
      perm[level] = int'(beat.layer);
      if (perm[level] >= layers || seen[perm[level]]) fail_check("permutation is not one");
      else seen[perm[level]] = 1'b1;
      for (int col = 0; col < Layers; col++) begin
        r_re[level][col] = fixed(beat.r[col].re);
        r_im[level][col] = fixed(beat.r[col].im);
      end
    end
    if (case_errors != 0) return;

    if (int'($signed(beats[0].block_exp)) != expect_exp) begin
      fail_check($sformatf(
                 "block exponent %0d, expected %0d", $signed(beats[0].block_exp), expect_exp));
    end
    if (expect_root >= 0 && perm[layers-1] != expect_root) begin
      fail_check($sformatf("root layer %0d, expected %0d", perm[layers-1], expect_root));
    end
    if (expect_perm[0] >= 0) begin
      for (int level = 0; level < layers; level++) begin
        if (perm[level] != expect_perm[level]) begin
          fail_check(
              $sformatf(
              "level %0d holds layer %0d, expected %0d", level, perm[level], expect_perm[level]));
        end
      end
    end

    // Compare R^H R with the permuted normalized Gram matrix
    worst = 0.0;
    for (int m = 0; m < layers; m++) begin
      for (int n = 0; n < layers; n++) begin
        real sum_re;
        real sum_im;
        sum_re = 0.0;
        sum_im = 0.0;
        for (int k = 0; k < layers; k++) begin
          if (k < m && r_re[k][m] == 0.0 && r_im[k][m] == 0.0) continue;
          sum_re += r_re[k][m] * r_re[k][n] + r_im[k][m] * r_im[k][n];
          sum_im += r_re[k][m] * r_im[k][n] - r_im[k][m] * r_re[k][n];
        end
        sum_re -= gram_re[perm[m]][perm[n]];
        sum_im -= gram_im[perm[m]][perm[n]];
        if (sum_re < 0) sum_re = -sum_re;
        if (sum_im < 0) sum_im = -sum_im;
        if (sum_re > worst) worst = sum_re;
        if (sum_im > worst) worst = sum_im;
      end
    end
    if (worst > worst_gram_error) worst_gram_error = worst;
    if (worst > GramTolerance) fail_check($sformatf("R^H R differs from P^T G P by %g", worst));

    // Per-level scalars
    for (int level = 0; level < layers; level++) begin
      ctx_bcast_t beat;
      real diagonal;
      real inverse;
      real weight;
      real corrected;
      beat = beats[level];
      diagonal = fixed(beat.r[level].re);
      inverse = real'(beat.inv_r) * Lsb;
      weight = real'(beat.w) * WeightLsb;
      corrected = fixed(beat.e);
      if (diagonal <= 0.0) begin
        fail_check($sformatf("level %0d diagonal %g is not positive", level, diagonal));
        continue;
      end
      if ((inverse * diagonal - 1.0 > 5.0e-5 + Lsb / diagonal + Lsb / inverse)
          || (1.0 - inverse * diagonal > 5.0e-5 + Lsb / diagonal + Lsb / inverse)) begin
        fail_check($sformatf("level %0d 1/r %g against r %g", level, inverse, diagonal));
      end
      if (weight - expect_weight[perm[level]] > WeightLsb + 1.0e-4 * expect_weight[perm[level]]
          || expect_weight[perm[level]] - weight > WeightLsb + 1.0e-4 * expect_weight[perm[level]]) begin
        fail_check($sformatf(
                   "level %0d w %g, expected %g", level, weight, expect_weight[perm[level]]));
      end
      if (corrected - (diagonal - weight / diagonal) > 3.0 * Lsb + 5.0e-5 * weight * inverse
          || (diagonal - weight / diagonal) - corrected > 3.0 * Lsb + 5.0e-5 * weight * inverse) begin
        fail_check($sformatf(
                   "level %0d e %g, expected %g", level, corrected, diagonal - weight / diagonal));
      end
      if (beat.beta != job.beta) fail_check("beta not passed through");
      if (beat.mod != ((job.dir == DirUplink) ? job.mods[perm[level]] : ModQpsk)) begin
        fail_check("modulation does not follow the layer");
      end
      if (beat.scale_mant != beats[0].scale_mant || beat.clip_dist != beats[0].clip_dist
          || beat.prior_w != beats[0].prior_w)
        fail_check("scalars differ between beats");
    end

    // LLR scale and clip distance
    if (expect_scale == 0.0) begin
      if (beats[0].scale_mant != 0) fail_check("scale should be zero");
    end else begin
      scale = real'(beats[0].scale_mant) * power_of_two(int'($signed(beats[0].scale_exp)) - 15);
      if (scale / expect_scale - 1.0 > ScaleTolerance || 1.0 - scale / expect_scale > ScaleTolerance) begin
        fail_check($sformatf("LLR scale %g, expected %g", scale, expect_scale));
      end
    end
    if (real'(beats[0].clip_dist) - expect_clip > 1.0 + ScaleTolerance * expect_clip
        || expect_clip - real'(beats[0].clip_dist) > 1.0 + ScaleTolerance * expect_clip) begin
      fail_check($sformatf("clip distance %0d, expected %g", beats[0].clip_dist, expect_clip));
    end
    if (real'(beats[0].prior_w) - expect_prior_w > 1.0 + ScaleTolerance * expect_prior_w
        || expect_prior_w - real'(beats[0].prior_w) > 1.0 + ScaleTolerance * expect_prior_w) begin
      fail_check($sformatf("a priori weight %0d, expected %g", beats[0].prior_w, expect_prior_w));
    end
  endtask

  task automatic run_case();
    longint unsigned start_cycle;
    longint unsigned waited;
    int layers;
    layers = int'(field[3]);
    case_errors = 0;
    beats.delete();
    done_count = 0;
    err_count = 0;
    bad_ctx = 0;
    fixed_timing = int'(field[22]);

    // Job fields and the per-job constants
    job.dir = (field[2] != 0) ? DirDownlink : DirUplink;
    job.layers = LayerCountW'(field[3]);
    job.antennas = AntennaCountW'(field[4]);
    for (int layer = 0; layer < Layers; layer++) job.mods[layer] = mod_e'(field[5+layer]);
    job.n0 = 32'(field[13]);
    job.rho = 32'(field[14]);
    job.llr_scale = 16'(field[15]);
    job.llr_clip = 7'(field[16]);
    job.pivot_threshold = 16'(field[17]);
    job.beta = 16'(field[18]);
    job_stop = (field[21] >= 0 || kind == "reset") ? '1 : VecIdxW'(field[20]);
    if (field[1] != 0) begin
      @(negedge clk);
      job_start = 1'b1;
      @(negedge clk);
      job_start = 1'b0;
    end

    // Start the channel
    start_ctx = CtxW'(field[23]);
    h_ctx = start_ctx;
    start_channel = ChanIdxW'(field[24]);
    start_first = VecIdxW'(field[19]);
    @(negedge clk);
    start_valid = 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!start_ready && waited < TimeoutCycles);
    start_cycle = cycle;
    @(negedge clk);
    start_valid = 1'b0;

    // Reset in mid-channel; the next case starts in the first cycle after it
    if (kind == "reset") begin
      repeat (int'(field[21])) @(negedge clk);
      rst_n = 1'b0;
      pending.delete();
      last_due = 0;
      repeat (3) @(negedge clk);
      if (done_count != 0 || err_count != 0 || beats.size() != 0)
        fail_check("output during reset case");
      if (start_ready) fail_check("start ready while in reset");
      rst_n = 1'b1;
      return;
    end

    // Wait for done, lowering the stop position on the way if asked
    waited = 0;
    while (done_count == 0 && waited < TimeoutCycles) begin
      @(negedge clk);
      waited++;
      if (field[21] >= 0 && waited == longint'(field[21])) job_stop = VecIdxW'(field[20]);
    end
    repeat (4) @(negedge clk);

    if (done_count != 1) begin
      fail_check($sformatf("%0d done pulses", done_count));
    end else if (field[20] <= field[19] && field[21] < 0) begin
      if (!last_failed || beats.size() != 0 || err_count != 0)
        fail_check("stopped channel published");
    end else if (kind == "stop") begin
      if (!last_failed || beats.size() != 0 || err_count != 0)
        fail_check("stopped channel published");
    end else if (expect_fail == 1) begin
      if (!last_failed || beats.size() != 0) fail_check("pivot failure not reported as failed");
      if (err_count != 1) fail_check($sformatf("%0d error events", err_count));
      else if (last_err.code != CodePivot || last_err.stop != start_first
               || last_err.fault != VecIdxW'(start_channel))
        fail_check("wrong error event");
    end else if (last_failed) begin
      if (expect_fail == 0) fail_check("unexpected failure");
    end else begin
      if (err_count != 0) fail_check("error event on a published channel");
      if (expect_fail == 0) check_published();
    end
    if (bad_ctx != 0) fail_check("row read from the wrong context");
    if (exact_enable != 0 && kind != "stop" && kind != "reset" && done_count == 1) begin
      int unsigned errors_before;
      errors_before = model_errors;
      exact_cases++;
      check_exact();
      if (model_errors != errors_before) exact_mismatch_cases++;
    end

    // Throughput at 32 antennas
    if (kind == "timing") begin
      longint unsigned cycles;
      longint unsigned limit;
      cycles = done_cycle - start_cycle;
      limit  = (layers == 8) ? 384 : 192;
      $display("  timing: %0d layers, %0d antennas, %0d cycles from start to done (limit %0d)",
               layers, field[4], cycles, limit);
      if (layers == 8 && cycles > worst_cycles[0]) worst_cycles[0] = cycles;
      if (layers == 4 && cycles > worst_cycles[1]) worst_cycles[1] = cycles;
      if (cycles > limit) fail_check($sformatf("%0d cycles exceed %0d", cycles, limit));
    end
    job_stop = '1;
  endtask

  // ---------------------------------------------------------------------------
  // Main sequence
  // ---------------------------------------------------------------------------

  initial begin
    string path;
    int fd;
    bit ok;
    int unsigned seed;
    if (!$value$plusargs("cases=%s", path)) path = "build/gram_chol/cases.txt";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("exact=%d", exact_enable)) exact_enable = 1;
    void'($urandom(seed));
    ready_percent = 70;
    cycle = 0;
    last_due = 0;
    worst_gram_error = 0.0;
    worst_cycles = '{0, 0};
    cases_passed = 0;
    cases_failed = 0;
    model_errors = 0;
    exact_cases = 0;
    exact_mismatch_cases = 0;
    job = '0;
    job_start = 1'b0;
    job_stop = '1;
    start_valid = 1'b0;
    start_ctx = '0;
    start_channel = '0;
    start_first = '0;
    h_rd_ready = 1'b0;
    h_data_valid = 1'b0;
    h_data = '0;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("ERROR: cannot open %s", path);
      $display("0 passed, 1 failed");
      $fatal(1);
    end
    forever begin
      read_case(fd, ok);
      if (!ok) break;
      run_case();
      if (case_errors == 0) cases_passed++;
      else cases_failed++;
      if ((cases_passed + cases_failed) % 25 == 0) begin
        $display("progress: %0d cases, %0d failed", cases_passed + cases_failed, cases_failed);
      end
    end
    $fclose(fd);

    $display("worst |R^H R - P^T G P| = %g (tolerance %g)", worst_gram_error, GramTolerance);
    $display("bit-exact against the model: %0d of %0d cases differ", exact_mismatch_cases,
             exact_cases);
    $display("cycles per channel: %0d at 8 layers, %0d at 4 layers (32 antennas)", worst_cycles[0],
             worst_cycles[1]);
    if (cases_passed + cases_failed == 0) cases_failed = 1;
    $display("%0d passed, %0d failed", cases_passed, cases_failed);
    $finish;
  end

endmodule

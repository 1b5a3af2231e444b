// Tuple-search engine testbench

module tb_kur_tse;
  import kur_pkg::*;

  localparam int unsigned TimeoutCycles = 4000000;
  localparam int unsigned MaxCheckpoints = 256;

  logic clk;
  logic rst_n;
  job_t job;
  logic abort;
  logic bcast_valid;
  ctx_bcast_t bcast;
  logic start_pending;
  logic start_valid;
  logic start_ready;
  tse_start_t start;
  logic res_valid;
  logic res_ready;
  res_beat_t res;
  logic idle;

  kur_tse #(
      .Cfg(DefaultCfg)
  ) dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .job_i(job),
      .abort_i(abort),
      .bcast_valid_i(bcast_valid),
      .bcast_i(bcast),
      .start_valid_i(start_valid),
      .start_ready_o(start_ready),
      .start_i(start),
      .res_valid_o(res_valid),
      .res_ready_i(res_ready),
      .res_o(res),
      .idle_o(idle)
  );

  // The dispatcher grants only an engine whose ready is high
  assign start_valid = start_pending && start_ready;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Drive random values on the start bus outside the grant cycle, so that a
  // start taken in any other cycle shows in the records. The noise comes from
  // its own xorshift generator, because any call of the simulator's random
  // functions would shift the bench's other draws.
  logic start_offered;
  longint unsigned noise_state;
  int unsigned noise_cycles;
  int unsigned noise_waits;

  function automatic logic [31:0] noise_word();
    noise_state ^= noise_state << 13;
    noise_state ^= noise_state >> 7;
    noise_state ^= noise_state << 17;
    return noise_state[63:32];
  endfunction

  function automatic tse_start_t random_start();
    logic [$bits(tse_start_t)+31:0] bits;
    for (int b = 0; b < $bits(tse_start_t); b += 32) bits[b+:32] = noise_word();
    return tse_start_t'(bits[$bits(tse_start_t)-1:0]);
  endfunction

  always @(negedge clk) begin
    if (!start_offered) start = random_start();
  end

  // Count noise cycles, and grants with other values on the bus in the
  // cycles before and after
  tse_start_t start_before;
  tse_start_t granted;
  logic granted_before;
  logic differs_before;
  int unsigned grants;
  int unsigned grants_framed;

  always @(posedge clk) begin
    if (rst_n && !start_valid) noise_cycles <= noise_cycles + 1;
    if (rst_n && start_pending && !start_ready) noise_waits <= noise_waits + 1;
    start_before <= start;
    granted_before <= rst_n && start_valid;
    if (rst_n && start_valid) begin
      granted <= start;
      differs_before <= (start_before !== start);
      grants <= grants + 1;
    end
    if (rst_n && granted_before && differs_before && start !== granted) begin
      grants_framed <= grants_framed + 1;
    end
  end

  // Expected records by slot, with the record after every change for a path that may be aborted
  int unsigned exp_nodes[128];
  int unsigned exp_total[128];
  int unsigned exp_checkpoints[128];
  int unsigned exp_from[128][MaxCheckpoints];
  logic [MaxBits-1:0] exp_hyp[128][MaxCheckpoints];
  logic [MaxBits-1:0] exp_has[128][MaxCheckpoints];
  logic [DiffW-1:0] exp_diff[128][MaxCheckpoints][MaxBits];
  logic exp_empty[128][MaxCheckpoints];
  logic [LlrW-1:0] exp_llr[128][MaxCheckpoints][MaxBits];
  logic [LlrW-1:0] exp_la[128][MaxBits];
  int unsigned exp_mode[128];
  int unsigned exp_clip[128];
  int unsigned exp_mant[128];
  int exp_scale[128];
  logic exp_check_empty[128];
  logic [CtxW-1:0] exp_ctx[128];
  int unsigned exp_cap[128];
  logic exp_open[128];
  logic exp_aborted[128];
  int unsigned exp_skips[128][$];

  int unsigned passed;
  int unsigned failed;
  string mode_names[3] = '{"plain", "extrinsic", "posterior"};

  // End a hung run as a failed check
  localparam longint unsigned WatchdogCycles = 8_000_000;
  longint unsigned watchdog_count = 0;

  always @(posedge clk) begin
    watchdog_count <= watchdog_count + 1;
    if (watchdog_count == WatchdogCycles) begin
      failed++;
      $display("FAIL watchdog: still running after %0d cycles", WatchdogCycles);
      $display("%0d passed, %0d failed", passed, failed);
      $fatal(1, "engine bench hung");
    end
  end

  int unsigned outstanding;
  int unsigned cycle;
  int unsigned backpressure;
  int unsigned bcast_gap;
  int unsigned stall_until;
  int unsigned hold_from;
  int unsigned hold_cycles;
  int unsigned hold_period;
  int unsigned seed;
  int unsigned aborted_records;
  int unsigned aborted_without_leaf;
  int unsigned prior_records;
  int unsigned empty_records;
  int unsigned llr_errors;
  int unsigned skips_seen;
  int unsigned skips_expected;
  int unsigned skip_mismatches;

  // Bench counters are cleared by the stimulus process, so they use plain always
  always @(posedge clk) cycle <= cycle + 1;

  // Count refused records and paths left waiting behind one
  int unsigned refused_cycles;
  int unsigned waiting_ends;

  always @(posedge clk) begin
    if (rst_n && dut.record_valid && !dut.record_ready) refused_cycles <= refused_cycles + 1;
    if (rst_n && dut.u_step.s0_ending && !dut.u_step.s0_end) waiting_ends <= waiting_ends + 1;
  end

  // Count starts whose announced path was not free in their first pending cycle
  logic pending_before;
  int unsigned waiting_starts;

  always @(posedge clk) begin
    pending_before <= dut.u_step.start_pending_q;
    if (rst_n && dut.u_step.start_pending_q && !pending_before && !dut.u_step.s0_free) begin
      waiting_starts <= waiting_starts + 1;
    end
  end

  // Count skipped children by the slot of their path
  int unsigned got_skips[128];

  always @(posedge clk) begin
    if (rst_n && dut.u_step.s0_visit && dut.u_step.s0_skip) begin
      got_skips[dut.u_step.slot_rd[dut.u_step.turn_q]]++;
    end
  end

  // Check step rule 4 on the path state: a skipped child leaves every level
  // of its path but its own as it was. The levels are read in the update
  // unit, since no port shows a level that the step no longer selects.
  int unsigned skip_checks;
  int unsigned skip_faults;

  function automatic logic [1023:0] level_state(int path, int level);
    return {
      dut.u_update.level_valid_q[path][level],
      dut.u_update.next_dist_q[path][level],
      dut.u_update.next_full_q[path][level],
      dut.u_update.next_symbol_q[path][level],
      dut.u_update.next_row_q[path][level],
      dut.u_update.order_q[path][level],
      dut.u_update.parent_q[path][level]
    };
  endfunction

  always @(posedge clk) begin
    if (rst_n && dut.u_update.s5_q.valid && dut.u_update.s5_q.skip) begin
      automatic int path = int'(dut.u_update.s5_q.path);
      automatic int level = int'(dut.u_update.s5_q.level);
      automatic logic [1023:0] earlier[MaxLayers];
      for (int l = 0; l < MaxLayers; l++) earlier[l] = level_state(path, l);
      @(negedge clk);
      skip_checks++;
      for (int l = 0; l < MaxLayers; l++) begin
        if (l != level && level_state(path, l) !== earlier[l]) begin
          skip_faults++;
          if (skip_faults <= 10) begin
            $display("FAIL skip at level %0d of path %0d changed level %0d", level, path, l);
          end
        end
      end
    end
  end

  // Random result backpressure, and whole stalls on request
  logic held;

  assign held = (hold_period != 0) && ((cycle - hold_from) % hold_period < hold_cycles);

  // Draw the random number last, so that a run without held stretches draws as before
  always_ff @(posedge clk) begin
    res_ready <= (cycle >= stall_until) && !held && ($urandom_range(99) >= backpressure);
  end

  // Turn one record bit into its LLR as the soft-output unit does
  function automatic int soft_llr(input logic hyp, input logic has, input logic empty,
                                  input logic [DiffW-1:0] diff, input int prior, input int clip,
                                  input int mant, input int scale, input int mode);
    logic [127:0] product;
    int shift;
    int magnitude;
    int sign;
    int value;
    if (empty) return 0;
    sign = hyp ? -1 : 1;
    if (!has) return sign * clip;
    product = 128'(diff) * 128'(mant);
    shift   = scale - 31;
    if (shift > 64) begin
      product = (product != 0) ? 128'd256 : 128'd0;
    end else if (shift >= 0) begin
      product = product << shift;
    end else if (shift < -100) begin
      product = '0;
    end else begin
      product = (product + (128'd1 << (-shift - 1))) >> (-shift);
    end
    // Hold the magnitude at 255, which changes no LLR
    magnitude = (product > 128'd255) ? 255 : int'(product);
    if (mode == 1) begin
      value = sign * magnitude - ((prior == -128) ? -127 : prior);
      return (value > clip) ? clip : ((value < -clip) ? -clip : value);
    end
    return sign * ((magnitude > clip) ? clip : magnitude);
  endfunction

  // Collect and check result records
  logic [MaxBits-1:0] got_hyp;
  logic [MaxBits-1:0] got_has;
  logic [DiffW-1:0] got_diff[MaxBits];
  int unsigned got_beats;
  int unsigned got_empty_beats;

  task automatic check_record(input int unsigned slot, input int unsigned nodes,
                              input logic [CtxW-1:0] ctx, input int unsigned beats);
    int unsigned errors;
    int unsigned total;
    int unsigned point;
    logic got_empty;
    errors = 0;
    total  = exp_total[slot];
    if (!exp_open[slot]) begin
      $display("[%0d] FAIL record for slot %0d that was not started", cycle, slot);
      failed++;
      return;
    end
    exp_open[slot] = 1'b0;
    outstanding--;
    if (beats != (total + 15) / 16) errors++;
    if (ctx != exp_ctx[slot]) errors++;
    if (nodes > exp_cap[slot]) errors++;

    // Pick the checkpoint in force at the reported node count
    point = exp_checkpoints[slot] - 1;
    if (exp_aborted[slot]) begin
      if (nodes > exp_nodes[slot]) errors++;
      while (point > 0 && exp_from[slot][point] > nodes) point--;
      aborted_records++;
      if (point == 0 && exp_from[slot][0] == 0) aborted_without_leaf++;
    end else if (nodes != exp_nodes[slot]) begin
      errors++;
    end

    // The empty flag stands on every beat of a record without a leaf, and on none otherwise
    if (exp_empty[slot][point]) empty_records++;
    if (exp_check_empty[slot] && got_empty_beats != (exp_empty[slot][point] ? beats : 0)) begin
      errors++;
      $display("[%0d] slot %0d: empty flag on %0d of %0d beats, expected on %0d", cycle, slot,
               got_empty_beats, beats, exp_empty[slot][point] ? beats : 0);
    end
    if (exp_mode[slot] != 0) prior_records++;

    // Compare the skipped children with the model's, up to the reported node count
    begin
      int unsigned want;
      want = 0;
      foreach (exp_skips[slot][k]) begin
        if (exp_skips[slot][k] <= nodes) want++;
      end
      skips_seen += got_skips[slot];
      skips_expected += want;
      if (got_skips[slot] != want) begin
        errors++;
        skip_mismatches++;
        $display("[%0d] slot %0d: %0d skipped children, the model %0d within %0d nodes (%0d)",
                 cycle, slot, got_skips[slot], want, nodes, exp_skips[slot].size());
      end
    end

    for (int j = 0; j < MaxBits; j++) begin
      if (j >= total) begin
        if (got_hyp[j] || got_has[j] || (got_diff[j] != '0)) errors++;
      end else begin
        if (got_hyp[j] != exp_hyp[slot][point][j]) errors++;
        if (got_has[j] != exp_has[slot][point][j]) errors++;
        if (got_diff[j] != exp_diff[slot][point][j]) errors++;
      end
    end

    // Check the LLRs that the record gives in the job's output mode
    got_empty = exp_check_empty[slot] && (got_empty_beats != 0);
    for (int j = 0; j < total; j++) begin
      int llr;
      llr = soft_llr(got_hyp[j], got_has[j], got_empty, got_diff[j],
                     int'($signed(exp_la[slot][j])), exp_clip[slot], exp_mant[slot],
                     exp_scale[slot], exp_mode[slot]);
      if (llr != int'($signed(exp_llr[slot][point][j]))) begin
        errors++;
        llr_errors++;
        $display("    bit %0d: LLR %0d expected %0d (a priori %0d)", j, llr,
                 $signed(exp_llr[slot][point][j]), $signed(exp_la[slot][j]));
      end
    end
    if (errors == 0) begin
      passed++;
    end else begin
      failed++;
      $display("[%0d] FAIL slot %0d: %0d mismatches, nodes %0d expected %0d, aborted %0d, %s",
               cycle, slot, errors, nodes, exp_nodes[slot], exp_aborted[slot],
               mode_names[exp_mode[slot]]);
      for (int j = 0; j < total; j++) begin
        if (got_hyp[j] != exp_hyp[slot][point][j] || got_has[j] != exp_has[slot][point][j]
            || got_diff[j] != exp_diff[slot][point][j]) begin
          $display("    bit %0d: got %0d %0d %h expected %0d %0d %h", j, got_hyp[j], got_has[j],
                   got_diff[j], exp_hyp[slot][point][j], exp_has[slot][point][j],
                   exp_diff[slot][point][j]);
        end
      end
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && res_valid && res_ready) begin
      if (res.first != (got_beats == 0)) begin
        $display("[%0d] FAIL first flag on beat %0d", cycle, got_beats);
        failed++;
      end
      if (res.empty) got_empty_beats++;
      for (int e = 0; e < ResultBitsPerBeat; e++) begin
        got_hyp[got_beats*16+e]  = res.hyp[e];
        got_has[got_beats*16+e]  = res.has_counter[e];
        got_diff[got_beats*16+e] = res.diff[e];
      end
      got_beats++;
      if (res.last) begin
        check_record(res.slot, res.nodes, res.ctx, got_beats);
        got_beats = 0;
        got_empty_beats = 0;
        got_hyp   = '0;
        got_has   = '0;
        foreach (got_diff[j]) got_diff[j] = '0;
      end
    end
  end

  // Read one expected record and its checkpoints
  task automatic read_expect(input int fd, input int unsigned cap, input logic [CtxW-1:0] ctx,
                             input logic aborted, input logic check_empty);
    int unsigned slot;
    int unsigned nodes;
    int unsigned total;
    int unsigned points;
    int unsigned mode;
    int unsigned clip;
    int unsigned mant;
    int scale;
    int unsigned empty;
    int unsigned skips;
    int unsigned skip_node;
    logic [MaxBits-1:0] hyp;
    logic [MaxBits-1:0] has;
    logic [DiffW-1:0] value;
    logic [LlrW-1:0] byte_value;
    void'($fscanf(fd, "%d %d %d %d %d %d %d %d", slot, nodes, total, points, mode, clip, mant,
                  scale));
    if (points == 0 || points > MaxCheckpoints) begin
      $display("[%0d] FAIL slot %0d has %0d checkpoints", cycle, slot, points);
      failed++;
      points = 1;
    end
    exp_nodes[slot] = nodes;
    exp_total[slot] = total;
    exp_checkpoints[slot] = points;
    exp_mode[slot] = mode;
    exp_clip[slot] = clip;
    exp_mant[slot] = mant;
    exp_scale[slot] = scale;
    exp_check_empty[slot] = check_empty;
    for (int j = 0; j < total; j++) begin
      void'($fscanf(fd, "%h", byte_value));
      exp_la[slot][j] = byte_value;
    end
    for (int p = 0; p < points; p++) begin
      void'($fscanf(fd, "%d %d %h %h", exp_from[slot][p], empty, hyp, has));
      exp_empty[slot][p] = empty[0];
      exp_hyp[slot][p] = hyp;
      exp_has[slot][p] = has;
      for (int j = 0; j < MaxBits; j++) exp_diff[slot][p][j] = '0;
      for (int j = 0; j < total; j++) begin
        void'($fscanf(fd, "%h", value));
        exp_diff[slot][p][j] = value;
      end
      for (int j = 0; j < total; j++) begin
        void'($fscanf(fd, "%h", byte_value));
        exp_llr[slot][p][j] = byte_value;
      end
    end
    void'($fscanf(fd, "%d", skips));
    exp_skips[slot].delete();
    for (int k = 0; k < skips; k++) begin
      void'($fscanf(fd, "%d", skip_node));
      exp_skips[slot].push_back(skip_node);
    end
    if (exp_open[slot]) begin
      $display("[%0d] FAIL slot %0d reused while open", cycle, slot);
      failed++;
    end
    exp_open[slot] = 1'b1;
    got_skips[slot] = 0;
    exp_cap[slot] = cap;
    exp_ctx[slot] = ctx;
    exp_aborted[slot] = aborted;
    outstanding++;
  endtask

  task automatic wait_idle();
    int unsigned start_cycle;
    start_cycle = cycle;
    while (!(idle && outstanding == 0)) begin
      @(posedge clk);
      if (cycle - start_cycle > TimeoutCycles) begin
        $display("[%0d] FAIL timeout waiting for idle, %0d records outstanding", cycle,
                 outstanding);
        failed++;
        return;
      end
    end
  endtask

  initial begin
    int fd_stim;
    int fd_exp;
    string path;
    byte command;
    int unsigned vectors;
    int unsigned abort_left;
    int unsigned abort_delay;
    logic abort_armed;
    int unsigned wait_minimum;
    int unsigned wait_from;
    logic check_empty;
    if (!$value$plusargs("cases=%s", path)) path = "build/tse/cases";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("backpressure=%d", backpressure)) backpressure = 30;
    // Cycles between a broadcast's last beat and the next hand-off; below
    // four the engine's hand-off assertion must fire
    if (!$value$plusargs("bcast_gap=%d", bcast_gap)) bcast_gap = 4;
    stall_until = 0;
    hold_from = 0;
    hold_cycles = 0;
    hold_period = 0;
    wait_minimum = 0;
    wait_from = 0;
    waiting_starts = 0;
    refused_cycles = 0;
    waiting_ends = 0;
    aborted_records = 0;
    aborted_without_leaf = 0;
    prior_records = 0;
    empty_records = 0;
    llr_errors = 0;
    skips_seen = 0;
    skips_expected = 0;
    skip_mismatches = 0;
    skip_checks = 0;
    skip_faults = 0;
    check_empty = 1'b0;
    void'($urandom(seed));
    // Seed the noise away from zero, which xorshift never leaves
    noise_state = 64'h9E37_79B9_7F4A_7C15 ^ 64'(seed);
    noise_cycles = 0;
    noise_waits = 0;
    granted_before = 1'b0;
    differs_before = 1'b0;
    grants = 0;
    grants_framed = 0;
    passed = 0;
    failed = 0;
    outstanding = 0;
    cycle = 0;
    vectors = 0;
    abort_left = 0;
    abort_delay = 0;
    abort_armed = 1'b0;
    got_beats = 0;
    got_empty_beats = 0;
    got_hyp = '0;
    got_has = '0;
    foreach (got_diff[j]) got_diff[j] = '0;
    foreach (exp_open[s]) exp_open[s] = 1'b0;
    job = '0;
    abort = 1'b0;
    bcast_valid = 1'b0;
    bcast = '0;
    start_pending = 1'b0;
    start_offered = 1'b0;
    start = random_start();
    rst_n = 1'b0;
    fd_stim = $fopen({path, "/stim.txt"}, "r");
    fd_exp = $fopen({path, "/expect.txt"}, "r");
    if (fd_stim == 0 || fd_exp == 0) begin
      $display("FAIL cannot open the case files in %s", path);
      $display("0 passed, 1 failed");
      $finish;
    end
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    $display("[%0d] running cases from %s, seed %0d, backpressure %0d%%", cycle, path, seed,
             backpressure);

    forever begin
      if ($fscanf(fd_stim, " %c", command) != 1) break;
      case (command)
        "J": begin
          int unsigned layers;
          int unsigned tuple_size;
          int unsigned prior;
          int unsigned posterior;
          int unsigned empty_flag;
          void'($fscanf(fd_stim, "%d %d %d %d %d", layers, tuple_size, prior, posterior,
                        empty_flag));
          job.layers = LayerCountW'(layers);
          job.tuple = TupleCountW'(tuple_size);
          job.prior = prior[0];
          job.posterior = posterior[0];
          check_empty = empty_flag[0];
          @(negedge clk);
        end
        "B": begin
          int unsigned ctx;
          int unsigned level;
          int unsigned last;
          int unsigned mod;
          logic [RW-1:0] e;
          logic [ClipW-1:0] clip;
          int unsigned layer;
          logic [PriorWeightW-1:0] prior_w;
          logic [RW-1:0] re;
          logic [RW-1:0] im;
          ctx_bcast_t beat;
          beat = '0;
          void'($fscanf(fd_stim, "%d %d %d %d %h %h %d %h", ctx, level, last, mod, e, clip, layer,
                        prior_w));
          for (int l = 0; l < MaxLayers; l++) begin
            void'($fscanf(fd_stim, "%h %h", re, im));
            beat.r[l].re = re;
            beat.r[l].im = im;
          end
          beat.ctx = CtxW'(ctx);
          beat.level = LayerW'(level);
          beat.last = last[0];
          beat.mod = mod_e'(mod);
          beat.e = e;
          beat.w = $urandom();
          beat.clip_dist = clip;
          beat.layer = LayerW'(layer);
          beat.prior_w = prior_w;
          bcast = beat;
          bcast_valid = 1'b1;
          @(negedge clk);
          bcast_valid = 1'b0;
          if (last[0]) repeat (bcast_gap) @(negedge clk);
        end
        "A": begin
          void'($fscanf(fd_stim, "%d %d", abort_delay, abort_left));
          abort_armed = 1'b1;
        end
        "S": begin
          int unsigned stall;
          void'($fscanf(fd_stim, "%d", stall));
          stall_until = cycle + stall;
        end
        "P": begin
          int unsigned open;
          void'($fscanf(fd_stim, "%d %d", hold_cycles, open));
          hold_from = cycle;
          hold_period = hold_cycles + open;
        end
        "M": begin
          void'($fscanf(fd_stim, "%d", wait_minimum));
          wait_from = waiting_starts;
        end
        "V": begin
          int unsigned seq;
          int unsigned slot;
          int unsigned ctx;
          int unsigned cap;
          int unsigned a_max;
          logic [MaxBits*LlrW-1:0] la;
          logic [ZW-1:0] re;
          logic [ZW-1:0] im;
          tse_start_t next;
          next = '0;
          void'($fscanf(fd_stim, "%d %d %d %d %d %h", seq, slot, ctx, cap, a_max, la));
          for (int k = 0; k < MaxLayers; k++) begin
            void'($fscanf(fd_stim, "%h %h", re, im));
            next.z[k].re = re;
            next.z[k].im = im;
          end
          next.seq  = VecIdxW'(seq);
          next.slot = SlotW'(slot);
          next.ctx  = CtxW'(ctx);
          next.cap  = BudgetW'(cap);
          next.la = la;
          next.a_max = LlrMagW'(a_max);
          read_expect(fd_exp, cap, CtxW'(ctx), abort_armed, check_empty);
          if (abort_left != 0) abort_left--;
          // Random gap before the hand-off
          repeat ($urandom_range(2)) @(negedge clk);
          start_pending = 1'b1;
          // Drive and sample at the falling edge, away from the engine's clock edge
          while (!start_ready) @(negedge clk);
          start = next;
          start_offered = 1'b1;

          // Put noise back on the bus once the grant has passed
          @(negedge clk);
          start_pending = 1'b0;
          start_offered = 1'b0;
          start = random_start();
          vectors++;
          if (abort_armed && abort_left == 0) begin
            abort_armed = 1'b0;
            repeat (abort_delay) @(negedge clk);
            $display("[%0d] abort", cycle);
            abort = 1'b1;
            repeat (8) @(negedge clk);
            abort = 1'b0;
          end
        end
        "W": begin
          wait_idle();
          hold_period = 0;
          // Check that a case aimed at waiting starts still produces them
          if (wait_minimum != 0) begin
            if (waiting_starts - wait_from >= wait_minimum) begin
              passed++;
              $display("[%0d] %0d starts waited behind a refused record, at least %0d required",
                       cycle, waiting_starts - wait_from, wait_minimum);
            end else begin
              failed++;
              $display("[%0d] FAIL %0d starts waited behind a refused record, at least %0d required",
                       cycle, waiting_starts - wait_from, wait_minimum);
            end
            wait_minimum = 0;
          end
          $display("[%0d] %0d vectors handed off, %0d passed, %0d failed so far", cycle, vectors,
                   passed, failed);
        end
        "L": begin
          string label;
          void'($fgets(label, fd_stim));
          $display("[%0d] case%s", cycle, label.substr(0, label.len() - 2));
        end
        "E": break;
        default: begin
          $display("FAIL unknown command %c", command);
          failed++;
        end
      endcase
    end
    wait_idle();
    if (outstanding != 0) failed += outstanding;
    failed += skip_faults;
    $display("%0d skipped children checked, %0d changed another level", skip_checks, skip_faults);
    $display("%0d skipped children counted, the model %0d up to each node count, %0d differ",
             skips_seen, skips_expected, skip_mismatches);
    $display("%0d aborted records checked, %0d of them before any leaf", aborted_records,
             aborted_without_leaf);
    $display("%0d records with a priori LLRs, %0d empty records, %0d LLR mismatches",
             prior_records, empty_records, llr_errors);
    $display("cover: %0d cycles with a record refused by the full FIFO, %0d ends held back",
             refused_cycles, waiting_ends);
    $display("cover: %0d of %0d starts waited in the hand-off register", waiting_starts, vectors);
    $display("cover: %0d cycles of random start values, %0d of them waiting for ready",
             noise_cycles, noise_waits);
    $display("cover: %0d of %0d grants with other values on the bus in the cycles before and after",
             grants_framed, grants);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule

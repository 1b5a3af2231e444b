// Dispatch and soft-output bench

module kur_dispatch_tb;

  import kur_pkg::*;
  import kur_dispatch_tb_pkg::*;

  localparam cfg_t Cfg = DefaultCfg;
  localparam int unsigned Engines = Cfg.num_engines;
  localparam int unsigned TimeoutCycles = 400000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  always @(posedge clk) cycle++;

  // End a hung run as a failed check
  localparam longint unsigned WatchdogCycles = 1_000_000;

  always @(posedge clk) begin
    if (cycle == WatchdogCycles) begin
      check(1'b0, $sformatf("watchdog: still running after %0d cycles", WatchdogCycles));
      $display("%0d passed, %0d failed", checks_passed, checks_failed);
      $fatal(1, "dispatch bench hung");
    end
  end

  job_t job;
  logic job_start;

  logic zvec_valid;
  logic zvec_ready;
  zvec_t zvec;

  logic [Engines-1:0] start_valid;
  logic [Engines-1:0] start_ready;
  tse_start_t start;
  logic prior_head_valid;
  prior_head_t prior_head;
  logic prior_pop;
  logic prior_wr_valid;
  prior_wr_t prior_wr;
  logic [Engines-1:0] eng_res_valid;
  logic [Engines-1:0] eng_res_ready;
  res_beat_t [Engines-1:0] eng_res;

  logic res_valid;
  logic res_ready;
  res_beat_t res;
  logic rob_wr_valid;
  rob_wr_t rob_wr;

  logic out_valid;
  logic out_ready;
  out_beat_t out_beat;

  logic nodes_valid;
  logic [BudgetW-1:0] nodes_used;
  logic idle;

  logic bcast_valid;
  ctx_bcast_t bcast;
  logic release_valid;
  logic [CtxW-1:0] release_ctx;

  kur_dispatch #(
      .Cfg(Cfg)
  ) u_dispatch (
      .clk_i(clk),
      .rst_ni(rst_n),
      .job_i(job),
      .job_start_i(job_start),
      .zvec_valid_i(zvec_valid),
      .zvec_ready_o(zvec_ready),
      .zvec_i(zvec),
      .start_valid_o(start_valid),
      .start_ready_i(start_ready),
      .start_o(start),
      .prior_head_valid_i(prior_head_valid),
      .prior_head_i(prior_head),
      .prior_pop_o(prior_pop),
      .prior_wr_valid_o(prior_wr_valid),
      .prior_wr_o(prior_wr),
      .eng_res_valid_i(eng_res_valid),
      .eng_res_ready_o(eng_res_ready),
      .eng_res_i(eng_res),
      .res_valid_o(res_valid),
      .res_ready_i(res_ready),
      .res_o(res),
      .rob_wr_valid_i(rob_wr_valid),
      .rob_wr_i(rob_wr),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_o(out_beat),
      .nodes_valid_o(nodes_valid),
      .nodes_used_o(nodes_used),
      .idle_o(idle)
  );

  kur_soft_output #(
      .Cfg(Cfg)
  ) u_soft_output (
      .clk_i(clk),
      .rst_ni(rst_n),
      .job_i(job),
      .bcast_valid_i(bcast_valid),
      .bcast_i(bcast),
      .res_valid_i(res_valid),
      .res_ready_o(res_ready),
      .res_i(res),
      .prior_wr_valid_i(prior_wr_valid),
      .prior_wr_i(prior_wr),
      .rob_wr_valid_o(rob_wr_valid),
      .rob_wr_o(rob_wr),
      .release_valid_o(release_valid),
      .release_ctx_o(release_ctx)
  );

  for (genvar engine = 0; engine < Engines; engine++) begin : gen_engine
    kur_engine_bfm #(
        .Index(engine),
        .Paths(Cfg.num_paths),
        .Seed (7)
    ) u_engine (
        .clk_i(clk),
        .rst_ni(rst_n),
        .start_valid_i(start_valid[engine]),
        .start_ready_o(start_ready[engine]),
        .start_i(start),
        .res_valid_o(eng_res_valid[engine]),
        .res_ready_i(eng_res_ready[engine]),
        .res_o(eng_res[engine])
    );
  end

  // ---------------------------------------------------------------------------
  // Egress sink and reports
  // ---------------------------------------------------------------------------

  longint unsigned sink_state = 99;
  int unsigned ready_percent = 70;
  int unsigned received = 0;
  int unsigned beat_index = 0;
  logic [7:0] got[RowBytes];
  longint unsigned nodes_total = 0;
  int unsigned releases[NumContexts];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_ready <= 1'b0;
      beat_index = 0;
    end else begin
      if (out_valid && out_ready) begin
        automatic int unsigned bytes = bits_per_vector;
        automatic int unsigned beats = (bytes + 31) / 32;
        automatic bit keep_ok = 1'b1;
        for (int lane = 0; lane < 32; lane++) begin
          got[beat_index*32+lane] = out_beat.data[8*lane+:8];
          keep_ok &= (out_beat.keep[lane] == (beat_index * 32 + lane < bytes));
        end
        check(keep_ok && (out_beat.last == (beat_index == beats - 1)), $sformatf(
              "vector %0d beat %0d: keep %h last %0b",
              received,
              beat_index,
              out_beat.keep,
              out_beat.last
              ));
        if (beat_index == beats - 1) begin
          automatic bit same = 1'b1;
          for (int index = 0; index < bytes; index++) begin
            same &= (got[index] == row[received][index]);
          end
          check(received < row.size() && same, $sformatf(
                "vector %0d: LLR bytes differ from the model", received));
          if (!same && checks_failed <= 20) begin
            for (int index = 0; index < bytes; index++) begin
              if (got[index] != row[received][index]) begin
                $display("  byte %0d: got %02h, model %02h", index, got[index],
                         row[received][index]);
              end
            end
          end
          received++;
          beat_index = 0;
        end else begin
          beat_index++;
        end
      end
      out_ready <= chance(sink_state, ready_percent);
    end
  end

  always @(posedge clk) begin
    if (rst_n && nodes_valid) begin
      nodes_total += nodes_used;
    end
    if (rst_n && release_valid) begin
      releases[release_ctx]++;
    end
  end

  // ---------------------------------------------------------------------------
  // A priori FIFO head and slot-store writes
  // ---------------------------------------------------------------------------

  // The head shows the next vector's a priori from well before its hand-off,
  // as admission ensures. In a plain job it shows junk, valid or not, which
  // the dispatcher must neither pass on nor wait for.
  int unsigned pops = 0;
  int unsigned store_writes = 0;
  longint unsigned head_state = 31;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pops = 0;
      store_writes = 0;
      prior_head_valid <= 1'b0;
      prior_head <= '0;
    end else begin
      automatic bit handoff = (start_valid != '0);
      automatic bit write_ok;
      automatic bit show;
      automatic int unsigned shown;

      // Check the pop and the store write against the hand-off
      if (handoff || prior_pop || prior_wr_valid) begin
        check(prior_pop == (prior_job && handoff) && prior_wr_valid == prior_pop, $sformatf(
              "pop %0b and store write %0b at hand-off %b in a job with a priori flag %0b",
              prior_pop,
              prior_wr_valid,
              start_valid,
              prior_job
              ));
      end
      if (prior_wr_valid) begin
        write_ok = prior_job && store_writes < prior.size();
        write_ok = write_ok && int'(prior_wr.slot) == store_writes % 128;
        write_ok = write_ok && prior_wr.la == prior_row(store_writes);
        check(write_ok, $sformatf(
              "store write %0d: slot %0d or its LLRs differ from the model",
              store_writes,
              prior_wr.slot
              ));
        store_writes++;
      end
      if (prior_pop) begin
        pops++;
      end

      // Show the next head
      if (prior_job) begin
        shown = pops;
        show  = (pops < prior.size());
      end else begin
        shown = next_random(head_state) % (prior.size() > 0 ? prior.size() : 1);
        show  = chance(head_state, 50);
      end
      prior_head_valid <= show;
      if (shown < prior.size()) begin
        prior_head.la <= prior_row(shown);
        prior_head.a_max <= LlrMagW'(prior_max[shown]);
      end else begin
        prior_head <= '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Job driver
  // ---------------------------------------------------------------------------

  int fd;
  string word;
  int layers;
  int mods[MaxLayers];
  int base_budget;
  int credit_limit;
  int clip;
  int vectors;
  int bits;
  int reset_at;
  int rate;
  int prior_flag;
  int posterior_flag;
  int empty_flag;
  int ctx_mant[NumContexts];
  int ctx_exp[NumContexts];
  int ctx_layer[NumContexts][MaxLayers];

  task automatic read_job();
    void'($fscanf(fd, " %s", word));
    void'($fscanf(fd, " %d", layers));
    for (int layer = 0; layer < MaxLayers; layer++) void'($fscanf(fd, " %d", mods[layer]));
    void'($fscanf(
        fd,
        " %d %d %d %d %d %d %d %d %d",
        base_budget,
        credit_limit,
        clip,
        vectors,
        bits,
        reset_at,
        rate,
        prior_flag,
        posterior_flag
    ));
    for (int ctx = 0; ctx < NumContexts; ctx++) begin
      void'($fscanf(fd, " %s %d %d", word, ctx_mant[ctx], ctx_exp[ctx]));
      for (int level = 0; level < MaxLayers; level++) begin
        void'($fscanf(fd, " %d", ctx_layer[ctx][level]));
      end
    end
    vec_ctx = new[vectors];
    want = new[vectors];
    cap = new[vectors];
    nodes = new[vectors];
    hyp = new[vectors];
    has_counter = new[vectors];
    diff = new[vectors];
    row = new[vectors];
    empty = new[vectors];
    prior = new[vectors];
    prior_max = new[vectors];
    for (int vector = 0; vector < vectors; vector++) begin
      void'($fscanf(
          fd,
          " %s %d %d %d %d %h %h %d %d",
          word,
          vec_ctx[vector],
          want[vector],
          cap[vector],
          nodes[vector],
          hyp[vector],
          has_counter[vector],
          empty_flag,
          prior_max[vector]
      ));
      empty[vector] = (empty_flag != 0);
      for (int bit_index = 0; bit_index < MaxBits; bit_index++) begin
        void'($fscanf(fd, " %h", diff[vector][bit_index]));
      end
      for (int byte_index = 0; byte_index < RowBytes; byte_index++) begin
        void'($fscanf(fd, " %h", row[vector][byte_index]));
      end
      for (int byte_index = 0; byte_index < RowBytes; byte_index++) begin
        void'($fscanf(fd, " %h", prior[vector][byte_index]));
      end
    end
    bits_per_vector = bits;
  endtask

  task automatic start_job();
    job = '0;
    job.dir = DirUplink;
    job.layers = LayerCountW'(layers);
    for (int layer = 0; layer < MaxLayers; layer++) job.mods[layer] = mod_e'(mods[layer]);
    job.vectors = VecIdxW'(vectors);
    job.llr_clip = 7'(clip);
    job.base_budget = BudgetW'(base_budget);
    job.credit_limit = BudgetW'(credit_limit);
    job.prior = (prior_flag != 0);
    job.posterior = (posterior_flag != 0);
    prior_job = (prior_flag != 0);
    posterior_job = (posterior_flag != 0);
    next_handoff = 0;
    pops = 0;
    store_writes = 0;
    received = 0;
    nodes_total = 0;
    foreach (releases[ctx]) releases[ctx] = 0;
    job_start <= 1'b1;
    @(posedge clk);
    job_start <= 1'b0;

    // Broadcast the four contexts, one beat per level
    for (int ctx = 0; ctx < NumContexts; ctx++) begin
      for (int level = 0; level < layers; level++) begin
        bcast_valid <= 1'b1;
        bcast <= '0;
        bcast.ctx <= CtxW'(ctx);
        bcast.level <= LayerW'(level);
        bcast.last <= (level == layers - 1);
        bcast.layer <= LayerW'(ctx_layer[ctx][level]);
        bcast.mod <= mod_e'(mods[ctx_layer[ctx][level]]);
        bcast.scale_mant <= ScaleMantW'(ctx_mant[ctx]);
        bcast.scale_exp <= ScaleExpW'(ctx_exp[ctx]);
        @(posedge clk);
      end
    end
    bcast_valid <= 1'b0;
  endtask

  // Feed vectors with random gaps; stop early when reset_cycles elapse
  longint unsigned source_state = 5;

  task automatic feed(int unsigned stop_after, output bit stopped);
    longint unsigned started = cycle;
    int unsigned vector = 0;
    stopped = 1'b0;
    while (vector < vectors || received < vectors) begin
      if (stop_after != 0 && cycle - started >= stop_after) begin
        stopped = 1'b1;
        break;
      end
      if (cycle - started > TimeoutCycles) begin
        check(1'b0, $sformatf("timeout with %0d of %0d vectors out", received, vectors));
        break;
      end
      if (zvec_valid && zvec_ready) begin
        vector++;
      end
      if (!zvec_valid || zvec_ready) begin
        if (vector < vectors && (full_rate || chance(source_state, 85))) begin
          zvec_valid <= 1'b1;
          zvec.seq <= VecIdxW'(vector);
          zvec.ctx <= CtxW'(vec_ctx[vector]);
          zvec.z <= vector_z(vector);
        end else begin
          zvec_valid <= 1'b0;
        end
      end
      @(posedge clk);
    end
    zvec_valid <= 1'b0;
  endtask

  task automatic finish_job(int number);
    longint unsigned expected_nodes = 0;
    int unsigned expected_releases[NumContexts];
    bit releases_ok = 1'b1;
    repeat (20) @(posedge clk);
    check(idle, $sformatf("job %0d: dispatcher not idle after its last vector", number));
    check(received == vectors, $sformatf(
          "job %0d: %0d vectors out, %0d expected", number, received, vectors));
    foreach (expected_releases[ctx]) expected_releases[ctx] = 0;
    for (int vector = 0; vector < vectors; vector++) begin
      expected_nodes += nodes[vector];
      expected_releases[vec_ctx[vector]]++;
    end
    check(pops == (prior_job ? vectors : 0) && store_writes == pops, $sformatf(
          "job %0d: %0d pops and %0d store writes for %0d vectors",
          number,
          pops,
          store_writes,
          vectors
          ));
    check(nodes_total == expected_nodes, $sformatf(
          "job %0d: %0d nodes reported, model %0d", number, nodes_total, expected_nodes));
    foreach (releases[ctx]) releases_ok &= (releases[ctx] == expected_releases[ctx]);
    check(releases_ok, $sformatf("job %0d: context releases differ", number));
  endtask

  initial begin
    string path;
    int jobs;
    bit stopped;
    longint unsigned job_cycles;
    string mode;
    job = '0;
    job_start = 1'b0;
    zvec_valid = 1'b0;
    zvec = '0;
    bcast_valid = 1'b0;
    bcast = '0;
    if (!$value$plusargs("stim=%s", path)) path = "stim.txt";
    if ($value$plusargs("seed=%d", traffic_seed)) begin
      sink_state   = sink_state + traffic_seed * 7919;
      source_state = source_state + traffic_seed * 104729;
    end
    head_state = head_state + traffic_seed * 15485863;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("ERROR: cannot open %s", path);
      $display("0 passed, 1 failed");
      $fatal(1, "no stimulus");
    end
    void'($fscanf(fd, " %s %d", word, jobs));

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    for (int number = 0; number < jobs; number++) begin
      read_job();
      full_rate = (rate != 0);
      ready_percent = full_rate ? 100 : (number % 2 == 0) ? 70 : 35;
      mode = (prior_flag == 0) ? "plain" : (posterior_flag != 0) ? "posterior" : "extrinsic";
      $display("[%0d] job %0d: %0d layers, %0d vectors, base %0d, limit %0d, %s", cycle, number,
               layers, vectors, base_budget, credit_limit, mode);
      start_job();
      job_cycles = cycle;
      feed(reset_at, stopped);
      job_cycles = cycle - job_cycles;
      if (stopped) begin
        // Reset in mid-traffic, then run the whole job again from the
        // first cycle after reset
        $display("[%0d] job %0d: reset with %0d vectors out", cycle, number, received);
        rst_n <= 1'b0;
        repeat (3) @(posedge clk);
        rst_n <= 1'b1;
        @(posedge clk);
        check(idle, $sformatf("job %0d: dispatcher not idle after reset", number));
        start_job();
        feed(0, stopped);
      end
      finish_job(number);
      if (full_rate) begin
        // One hand-off and one release a cycle, plus the pipeline fill
        $display("[%0d] job %0d: %0d vectors in %0d cycles", cycle, number, vectors, job_cycles);
        check(
            job_cycles <= vectors + 100, $sformatf(
            "job %0d: %0d cycles for %0d one-beat vectors at full rate", number, job_cycles, vectors
            ));
      end
      $display("[%0d] job %0d: done, %0d passed, %0d failed so far", cycle, number, checks_passed,
               checks_failed);
    end

    $display("%0d passed, %0d failed", checks_passed, checks_failed);
    if (checks_failed != 0) $fatal(1, "dispatch bench failed");
    $finish;
  end

endmodule

// Soft-output unit bench

module kur_soft_output_tb;

  import kur_pkg::*;

  localparam cfg_t Cfg = DefaultCfg;
  localparam int unsigned Lanes = ResultBitsPerBeat;
  localparam int unsigned DrainCycles = 20;
  localparam longint unsigned WatchdogCycles = 2_000_000;

  typedef struct {
    longint unsigned at;
    logic [SlotW-1:0] slot;
    logic [RobDataW-1:0] la;
  } write_event_t;

  typedef struct {
    longint unsigned at;
    res_beat_t beat;
  } beat_event_t;

  typedef struct {
    logic [SlotW-1:0] slot;
    logic [CtxW-1:0] ctx;
    logic [BudgetW-1:0] credit;
    logic [RobDataW-1:0] row;
  } expected_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;

  always #5 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  job_t job;
  logic bcast_valid;
  ctx_bcast_t bcast;
  logic res_valid;
  logic res_ready;
  res_beat_t res;
  logic prior_wr_valid;
  prior_wr_t prior_wr;
  logic rob_wr_valid;
  rob_wr_t rob_wr;
  logic release_valid;
  logic [CtxW-1:0] release_ctx;

  kur_soft_output #(
      .Cfg(Cfg)
  ) u_dut (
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

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  int unsigned checks_passed = 0;
  int unsigned checks_failed = 0;

  function automatic void check(bit condition, string message);
    if (condition) begin
      checks_passed++;
    end else begin
      checks_failed++;
      if (checks_failed <= 20) $display("ERROR: cycle %0d: %s", cycle, message);
    end
  endfunction

  // End a hung run as a failed check
  always @(posedge clk) begin
    if (cycle == WatchdogCycles) begin
      check(1'b0, $sformatf("watchdog: still running after %0d cycles", WatchdogCycles));
      $display("%0d passed, %0d failed", checks_passed, checks_failed);
      $fatal(1, "soft-output bench hung");
    end
  end

  // ---------------------------------------------------------------------------
  // Reorder write monitor
  // ---------------------------------------------------------------------------

  expected_t expected[$];
  string job_name;
  int unsigned records_seen = 0;
  int unsigned stray_writes = 0;
  int unsigned release_mismatches = 0;
  int unsigned stalls = 0;

  task automatic compare_write();
    expected_t want;
    bit same;
    if (expected.size() == 0) begin
      stray_writes++;
      check(1'b0, $sformatf(
            "%s: reorder write to slot %0d with no record left", job_name, rob_wr.slot));
      return;
    end
    want = expected.pop_front();
    same = rob_wr.slot == want.slot && rob_wr.credit == want.credit && rob_wr.llr == want.row
        && release_ctx == want.ctx;
    check(same, $sformatf(
          "%s: record %0d (slot %0d) differs from the model", job_name, records_seen, want.slot));
    if (!same && checks_failed <= 20) begin
      $display("  slot %0d credit %0d ctx %0d, model slot %0d credit %0d ctx %0d", rob_wr.slot,
               rob_wr.credit, release_ctx, want.slot, want.credit, want.ctx);
      for (int index = 0; index < MaxBits; index++) begin
        if (rob_wr.llr[8*index+:8] != want.row[8*index+:8]) begin
          $display("  byte %0d: got %02h, model %02h", index, rob_wr.llr[8*index+:8],
                   want.row[8*index+:8]);
        end
      end
    end
    records_seen++;
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      if (rob_wr_valid != release_valid) release_mismatches++;
      if (res_valid && !res_ready) stalls++;
      if (rob_wr_valid) compare_write();
    end
  end

  // ---------------------------------------------------------------------------
  // Job driver
  // ---------------------------------------------------------------------------

  int fd;
  string word;
  write_event_t writes[$];
  beat_event_t beats[$];
  int layers;
  int mods[MaxLayers];
  int clip;
  int prior;
  int posterior;
  longint unsigned job_cycles;
  int write_count;
  int beat_count;
  int record_count;
  int ctx_mant[NumContexts];
  int ctx_exp[NumContexts];
  int ctx_layer[NumContexts][MaxLayers];

  function automatic bit read_job();
    int fields;
    fields = $fscanf(fd, " %s %s %d", word, job_name, layers);
    if (fields != 3 || word != "job") return 1'b0;
    for (int layer = 0; layer < MaxLayers; layer++) void'($fscanf(fd, " %d", mods[layer]));
    fields = $fscanf(
        fd,
        " %d %d %d %d %d %d %d",
        clip,
        prior,
        posterior,
        job_cycles,
        write_count,
        beat_count,
        record_count
    );
    if (fields != 7) return 1'b0;
    for (int ctx = 0; ctx < NumContexts; ctx++) begin
      void'($fscanf(fd, " %s %d %d", word, ctx_mant[ctx], ctx_exp[ctx]));
      if (word != "ctx") return 1'b0;
      for (int level = 0; level < MaxLayers; level++) begin
        void'($fscanf(fd, " %d", ctx_layer[ctx][level]));
      end
    end
    writes.delete();
    beats.delete();
    for (int index = 0; index < write_count; index++) begin
      write_event_t entry;
      int slot;
      fields = $fscanf(fd, " %s %d %d %h", word, entry.at, slot, entry.la);
      if (fields != 4 || word != "w") return 1'b0;
      entry.slot = SlotW'(slot);
      writes.push_back(entry);
    end
    for (int index = 0; index < beat_count; index++) begin
      beat_event_t entry;
      int slot;
      int ctx;
      int nodes;
      int first;
      int last;
      int empty;
      logic [Lanes-1:0] hyp;
      logic [Lanes-1:0] has_counter;
      fields = $fscanf(
          fd,
          " %s %d %d %d %d %d %d %d %h %h",
          word,
          entry.at,
          slot,
          ctx,
          nodes,
          first,
          last,
          empty,
          hyp,
          has_counter
      );
      if (fields != 10 || word != "b") return 1'b0;
      entry.beat = '0;
      entry.beat.slot = SlotW'(slot);
      entry.beat.ctx = CtxW'(ctx);
      entry.beat.nodes = BudgetW'(nodes);
      entry.beat.first = first[0];
      entry.beat.last = last[0];
      entry.beat.empty = empty[0];
      entry.beat.hyp = hyp;
      entry.beat.has_counter = has_counter;
      for (int lane = 0; lane < Lanes; lane++) begin
        logic [DiffW-1:0] diff;
        void'($fscanf(fd, " %h", diff));
        entry.beat.diff[lane] = diff;
      end
      beats.push_back(entry);
    end
    for (int index = 0; index < record_count; index++) begin
      expected_t entry;
      int slot;
      int ctx;
      int credit;
      fields = $fscanf(fd, " %s %d %d %d %h", word, slot, ctx, credit, entry.row);
      if (fields != 5 || word != "e") return 1'b0;
      entry.slot = SlotW'(slot);
      entry.ctx = CtxW'(ctx);
      entry.credit = BudgetW'(credit);
      expected.push_back(entry);
    end
    return 1'b1;
  endfunction

  // Set the job and broadcast the four contexts, one beat per level
  task automatic start_job();
    job <= '0;
    job.dir <= DirUplink;
    job.layers <= LayerCountW'(layers);
    for (int layer = 0; layer < MaxLayers; layer++) job.mods[layer] <= mod_e'(mods[layer]);
    job.llr_clip <= 7'(clip);
    job.prior <= prior[0];
    job.posterior <= posterior[0];
    @(posedge clk);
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

  // Replay the cycle-stamped store writes and record beats
  task automatic run_job();
    for (longint unsigned step = 0; step < job_cycles; step++) begin
      prior_wr_valid <= 1'b0;
      res_valid <= 1'b0;
      if (writes.size() > 0 && writes[0].at == step) begin
        write_event_t entry = writes.pop_front();
        prior_wr_valid <= 1'b1;
        prior_wr.slot <= entry.slot;
        prior_wr.la <= entry.la;
      end
      if (beats.size() > 0 && beats[0].at == step) begin
        beat_event_t entry = beats.pop_front();
        res_valid <= 1'b1;
        res <= entry.beat;
      end
      @(posedge clk);
    end
    prior_wr_valid <= 1'b0;
    res_valid <= 1'b0;
    repeat (DrainCycles) @(posedge clk);
  endtask

  initial begin
    string path;
    int jobs;
    int number;
    int unsigned seen_before;
    job = '0;
    bcast_valid = 1'b0;
    bcast = '0;
    res_valid = 1'b0;
    res = '0;
    prior_wr_valid = 1'b0;
    prior_wr = '0;
    if (!$value$plusargs("stim=%s", path)) path = "stim.txt";
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("ERROR: cannot open %s", path);
      $display("0 passed, 1 failed");
      $fatal(1, "no stimulus");
    end
    if ($fscanf(fd, " %s %d", word, jobs) != 2 || word != "jobs") begin
      $display("ERROR: %s does not start with a job count", path);
      $display("0 passed, 1 failed");
      $fatal(1, "bad stimulus");
    end

    // Sample ready just after the first edge with reset released
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    #1;
    check(res_ready, "res_ready low after the first clock edge out of reset");

    for (number = 0; number < jobs; number++) begin
      if (!read_job()) begin
        check(1'b0, $sformatf("job %0d: stimulus does not parse", number));
        break;
      end
      $display("[%0d] job %0d (%s): %0d layers, clip %0d, prior %0d, posterior %0d, %0d records",
               cycle, number, job_name, layers, clip, prior, posterior, record_count);
      seen_before = records_seen;
      stray_writes = 0;
      release_mismatches = 0;
      stalls = 0;
      start_job();
      run_job();
      check(
          expected.size() == 0, $sformatf(
          "job %0d: %0d of %0d records gave no reorder write", number, expected.size(), record_count
          ));
      check(records_seen - seen_before == record_count && stray_writes == 0, $sformatf(
            "job %0d: %0d reorder writes for %0d records",
            number,
            records_seen - seen_before,
            record_count
            ));
      check(release_mismatches == 0, $sformatf(
            "job %0d: %0d cycles with the context release apart from the reorder write",
            number,
            release_mismatches
            ));
      check(stalls == 0, $sformatf("job %0d: res_ready low in %0d cycles", number, stalls));
      expected.delete();
      $display("[%0d] job %0d: done, %0d passed, %0d failed so far", cycle, number, checks_passed,
               checks_failed);
    end
    check(number == jobs, $sformatf("%0d of %0d jobs ran", number, jobs));

    $display("%0d passed, %0d failed", checks_passed, checks_failed);
    if (checks_failed != 0) $fatal(1, "soft-output bench failed");
    $finish;
  end

endmodule

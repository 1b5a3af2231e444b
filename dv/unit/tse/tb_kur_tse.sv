// Tuple-search engine testbench

module tb_kur_tse;
  import kur_pkg::*;

  localparam int unsigned MaxRecords = 4096;
  localparam int unsigned TimeoutCycles = 4000000;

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

  // Expected records by slot
  int unsigned exp_nodes[128];
  int unsigned exp_total[128];
  logic [MaxBits-1:0] exp_hyp[128];
  logic [MaxBits-1:0] exp_has[128];
  logic [DiffW-1:0] exp_diff[128][MaxBits];
  logic [CtxW-1:0] exp_ctx[128];
  int unsigned exp_cap[128];
  logic exp_open[128];
  logic exp_aborted[128];

  int unsigned passed;
  int unsigned failed;
  int unsigned outstanding;
  int unsigned cycle;
  int unsigned backpressure;
  int unsigned seed;

  always_ff @(posedge clk) cycle <= cycle + 1;

  // Random result backpressure
  always_ff @(posedge clk) begin
    res_ready <= ($urandom_range(99) >= backpressure);
  end

  // Collect and check result records
  logic [MaxBits-1:0] got_hyp;
  logic [MaxBits-1:0] got_has;
  logic [DiffW-1:0] got_diff[MaxBits];
  int unsigned got_beats;

  task automatic check_record(input int unsigned slot, input int unsigned nodes,
                              input logic [CtxW-1:0] ctx, input int unsigned beats);
    int unsigned errors;
    int unsigned total;
    logic exact;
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
    exact = !exp_aborted[slot] || (nodes == exp_nodes[slot]);
    if (exp_aborted[slot] && nodes > exp_nodes[slot]) errors++;
    if (exact && nodes != exp_nodes[slot]) errors++;
    for (int j = 0; j < MaxBits; j++) begin
      if (j >= total) begin
        if (got_hyp[j] || got_has[j] || (got_diff[j] != '0)) errors++;
      end else if (exact) begin
        if (got_hyp[j] != exp_hyp[slot][j]) errors++;
        if (got_has[j] != exp_has[slot][j]) errors++;
        if (got_diff[j] != exp_diff[slot][j]) errors++;
      end else if (got_has[j] && got_diff[j] > exp_diff[slot][j] && !got_hyp[j] && nodes == 0) begin
        errors++;
      end
    end
    if (errors == 0) begin
      passed++;
    end else begin
      failed++;
      $display("[%0d] FAIL slot %0d: %0d mismatches, nodes %0d expected %0d", cycle, slot, errors,
               nodes, exp_nodes[slot]);
      for (int j = 0; j < total; j++) begin
        if (got_hyp[j] != exp_hyp[slot][j] || got_has[j] != exp_has[slot][j]
            || got_diff[j] != exp_diff[slot][j]) begin
          $display("    bit %0d: got %0d %0d %h expected %0d %0d %h", j, got_hyp[j], got_has[j],
                   got_diff[j], exp_hyp[slot][j], exp_has[slot][j], exp_diff[slot][j]);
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
      for (int e = 0; e < ResultBitsPerBeat; e++) begin
        got_hyp[got_beats*16+e]  = res.hyp[e];
        got_has[got_beats*16+e]  = res.has_counter[e];
        got_diff[got_beats*16+e] = res.diff[e];
      end
      got_beats++;
      if (res.last) begin
        check_record(res.slot, res.nodes, res.ctx, got_beats);
        got_beats = 0;
        got_hyp   = '0;
        got_has   = '0;
        foreach (got_diff[j]) got_diff[j] = '0;
      end
    end
  end

  // Read one expected record
  task automatic read_expect(input int fd, input int unsigned cap, input logic [CtxW-1:0] ctx,
                             input logic aborted);
    int unsigned slot;
    int unsigned nodes;
    int unsigned total;
    logic [MaxBits-1:0] hyp;
    logic [MaxBits-1:0] has;
    logic [DiffW-1:0] value;
    void'($fscanf(fd, "%d %d %d %h %h", slot, nodes, total, hyp, has));
    exp_nodes[slot] = nodes;
    exp_total[slot] = total;
    exp_hyp[slot]   = hyp;
    exp_has[slot]   = has;
    for (int j = 0; j < MaxBits; j++) exp_diff[slot][j] = '0;
    for (int j = 0; j < total; j++) begin
      void'($fscanf(fd, "%h", value));
      exp_diff[slot][j] = value;
    end
    if (exp_open[slot]) begin
      $display("[%0d] FAIL slot %0d reused while open", cycle, slot);
      failed++;
    end
    exp_open[slot] = 1'b1;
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
    if (!$value$plusargs("cases=%s", path)) path = "build/tse/cases";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("backpressure=%d", backpressure)) backpressure = 30;
    void'($urandom(seed));
    passed = 0;
    failed = 0;
    outstanding = 0;
    cycle = 0;
    vectors = 0;
    abort_left = 0;
    abort_delay = 0;
    abort_armed = 1'b0;
    got_beats = 0;
    got_hyp = '0;
    got_has = '0;
    foreach (got_diff[j]) got_diff[j] = '0;
    foreach (exp_open[s]) exp_open[s] = 1'b0;
    job = '0;
    abort = 1'b0;
    bcast_valid = 1'b0;
    bcast = '0;
    start_pending = 1'b0;
    start = '0;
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
          void'($fscanf(fd_stim, "%d %d", layers, tuple_size));
          job.layers = LayerCountW'(layers);
          job.tuple  = TupleCountW'(tuple_size);
          @(negedge clk);
        end
        "B": begin
          int unsigned ctx;
          int unsigned level;
          int unsigned last;
          int unsigned mod;
          logic [RW-1:0] e;
          logic [DiffW-1:0] clip;
          logic [RW-1:0] re;
          logic [RW-1:0] im;
          ctx_bcast_t beat;
          beat = '0;
          void'($fscanf(fd_stim, "%d %d %d %d %h %h", ctx, level, last, mod, e, clip));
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
          bcast = beat;
          bcast_valid = 1'b1;
          @(negedge clk);
          bcast_valid = 1'b0;
          if (last[0]) repeat (4) @(negedge clk);
        end
        "A": begin
          void'($fscanf(fd_stim, "%d %d", abort_delay, abort_left));
          abort_armed = 1'b1;
        end
        "V": begin
          int unsigned seq;
          int unsigned slot;
          int unsigned ctx;
          int unsigned cap;
          logic [ZW-1:0] re;
          logic [ZW-1:0] im;
          tse_start_t next;
          next = '0;
          void'($fscanf(fd_stim, "%d %d %d %d", seq, slot, ctx, cap));
          for (int k = 0; k < MaxLayers; k++) begin
            void'($fscanf(fd_stim, "%h %h", re, im));
            next.z[k].re = re;
            next.z[k].im = im;
          end
          next.seq  = VecIdxW'(seq);
          next.slot = SlotW'(slot);
          next.ctx  = CtxW'(ctx);
          next.cap  = BudgetW'(cap);
          read_expect(fd_exp, cap, CtxW'(ctx), abort_left != 0);
          if (abort_left != 0) abort_left--;
          // Random gap before the hand-off
          repeat ($urandom_range(2)) @(negedge clk);
          start = next;
          start_pending = 1'b1;
          // Drive and sample at the falling edge, away from the engine's clock edge
          while (!start_ready) @(negedge clk);
          @(negedge clk);
          start_pending = 1'b0;
          vectors++;
          if (abort_armed && abort_left == 0) begin
            abort_armed = 1'b0;
            repeat (abort_delay) @(negedge clk);
            abort = 1'b1;
            repeat (8) @(negedge clk);
            abort = 1'b0;
          end
        end
        "W": begin
          wait_idle();
          $display("[%0d] %0d vectors handed off, %0d passed, %0d failed so far", cycle, vectors,
                   passed, failed);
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
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule

// A priori unit bench

module kur_prior_tb;

  import kur_pkg::*;

  localparam cfg_t Cfg = DefaultCfg;
  localparam int unsigned Depth = Cfg.ingress_vectors;
  // Cycles from a whole vector's count to its place at the head of an empty FIFO
  localparam longint unsigned HeadLatency = 2;
  localparam int unsigned QuietCycles = 40;
  localparam longint unsigned JobCycles = 200_000;
  localparam longint unsigned WatchdogCycles = 20_000_000;
  localparam int ErrNone = 0;
  localparam int ErrRequired = 1;

  typedef struct {
    logic [PriorDataW-1:0] data;
    bit last;
    bit start;
    logic [StreamTagW-1:0] tag;
  } beat_t;

  typedef struct {
    logic [LlrMagW-1:0]  a_max;
    logic [RobDataW-1:0] la;
  } vector_t;

  typedef struct {
    string name;
    longint unsigned seq;
    bit prior;
    int code;
    int layers;
    int mods[MaxLayers];
    int vectors;
    int stop;
    int lower_after;
    int lower_to;
    int pop_hold;
    int pop_gap;
    int idle;
    int tail;
    bit expect_full;
    int first_lo;
    int first_hi;
    int marker;
    int per_vector;
    int end_lo;
    int end_hi;
    int err_mode;
    int err_code;
    int err_stop;
    int pops;
    int vector_base;
  } job_case_t;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  longint unsigned cycle = 0;

  always #5 clk = !clk;

  // Assert reset with an edge so every flop starts from it
  initial #1 rst_n = 1'b0;

  always @(posedge clk) cycle++;

  // ---------------------------------------------------------------------------
  // Device
  // ---------------------------------------------------------------------------

  prior_req_t req;
  prior_rsp_t rsp;
  job_t job;
  logic job_start;
  logic job_active;
  code_e job_code;
  logic [VecIdxW-1:0] job_stop;
  logic err_valid;
  err_evt_t err;
  logic [VecIdxW-1:0] count;
  logic head_valid;
  prior_head_t head;
  logic pop;
  logic idle;

  kur_prior #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .prior_req_i(req),
      .prior_rsp_o(rsp),
      .job_i(job),
      .job_start_i(job_start),
      .job_active_i(job_active),
      .job_code_i(job_code),
      .job_stop_i(job_stop),
      .err_valid_o(err_valid),
      .err_o(err),
      .count_o(count),
      .head_valid_o(head_valid),
      .head_o(head),
      .pop_i(pop),
      .idle_o(idle)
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
      if (checks_failed <= 40) $display("ERROR: cycle %0d: %s", cycle, message);
    end
  endfunction

  // End a hung run as a failed check
  always @(posedge clk) begin
    if (cycle == WatchdogCycles) begin
      check(1'b0, $sformatf("watchdog: still running after %0d cycles", WatchdogCycles));
      $display("%0d passed, %0d failed", checks_passed, checks_failed);
      $fatal(1, "a priori bench hung");
    end
  end

  logic [31:0] rng = 32'h1;

  function automatic logic [31:0] random32();
    rng ^= rng << 13;
    rng ^= rng >> 17;
    rng ^= rng << 5;
    return rng;
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  int fd;
  string word;
  string segment_name;
  beat_t beats[$];
  job_case_t jobs[$];
  vector_t vectors[$];
  int gap;
  int reset_job;
  int reset_at;

  function automatic bit read_segment();
    int beat_count;
    int job_count;
    if ($fscanf(
            fd,
            " %s %s %d %d %d %d %d",
            word,
            segment_name,
            beat_count,
            job_count,
            gap,
            reset_job,
            reset_at
        ) != 7 || word != "segment") begin
      return 1'b0;
    end
    beats.delete();
    jobs.delete();
    vectors.delete();
    for (int index = 0; index < beat_count; index++) begin
      beat_t beat;
      int start;
      int tag;
      int last;
      if ($fscanf(
              fd, " %s %d %d %d %h", word, start, tag, last, beat.data
          ) != 5 || word != "b") begin
        return 1'b0;
      end
      beat.start = start[0];
      beat.tag   = StreamTagW'(tag);
      beat.last  = last[0];
      beats.push_back(beat);
    end
    for (int index = 0; index < job_count; index++) begin
      job_case_t entry;
      int prior;
      int full;
      if ($fscanf(
              fd, " %s %s %d %d %d %d", word, entry.name, entry.seq, prior, entry.code, entry.layers
          ) != 6 || word != "job") begin
        return 1'b0;
      end
      for (int layer = 0; layer < MaxLayers; layer++) void'($fscanf(fd, " %d", entry.mods[layer]));
      if ($fscanf(
              fd,
              " %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
              entry.vectors,
              entry.stop,
              entry.lower_after,
              entry.lower_to,
              entry.pop_hold,
              entry.pop_gap,
              entry.idle,
              entry.tail,
              full,
              entry.first_lo,
              entry.first_hi,
              entry.marker,
              entry.per_vector,
              entry.end_lo,
              entry.end_hi,
              entry.err_mode,
              entry.err_code,
              entry.err_stop,
              entry.pops
          ) != 19) begin
        return 1'b0;
      end
      entry.prior = prior[0];
      entry.expect_full = full[0];
      entry.vector_base = vectors.size();
      for (int number = 0; number < entry.pops; number++) begin
        vector_t vector;
        int a_max;
        if ($fscanf(fd, " %s %d %h", word, a_max, vector.la) != 3 || word != "v") return 1'b0;
        vector.a_max = LlrMagW'(a_max);
        vectors.push_back(vector);
      end
      jobs.push_back(entry);
    end
    return 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Sample before each edge and drive after it
  // ---------------------------------------------------------------------------

  job_case_t current;
  bit live;
  bit lowered;
  int cursor;
  int pops;
  int pop_wait;
  longint unsigned pop_from;
  longint unsigned last_accept;
  int errors_seen;
  err_evt_t error_got;
  bit error_new;
  int max_ahead;
  longint unsigned whole_at[$];
  int stalls;
  int ahead_faults;
  int late_faults;
  int ready_idle;
  int ready_reset;
  int head_changes;
  int count_drops;
  int pop_faults;
  bit accepted;
  bit present_next;
  bit held_valid;
  prior_head_t held_head;
  logic [VecIdxW-1:0] last_count;

  function automatic int vector_of(int position);
    return (position - current.marker) / current.per_vector;
  endfunction

  function automatic bit in_frame(int position);
    return live && current.prior && current.marker >= 0 && position >= current.marker;
  endfunction

  task automatic sample ();
    accepted = 1'b0;
    if (!rst_n) begin
      if (rsp.tready) ready_reset++;
      return;
    end

    // Count handshakes and refusals, which before the job's end need a full FIFO
    if (req.tvalid && rsp.tready) begin
      accepted = 1'b1;
      if (in_frame(cursor)) begin
        if (vector_of(cursor) >= pops + int'(Depth)) ahead_faults++;
        if (vector_of(cursor) + 1 - pops > max_ahead) max_ahead = vector_of(cursor) + 1 - pops;
      end
      cursor++;
      last_accept = cycle;
    end else if (req.tvalid && live && !job_start && cursor < current.end_lo) begin
      if (!(in_frame(cursor) && vector_of(cursor) >= pops + int'(Depth))) stalls++;
    end
    if (!job_active && rsp.tready) ready_idle++;

    // Note when each vector becomes whole, and that the count never falls
    if (live && !job_start) begin
      if (count < last_count) count_drops++;
      while (whole_at.size() < int'(count)) whole_at.push_back(cycle);
    end
    last_count = count;

    // The head shows vector v within HeadLatency cycles of v's count, also
    // right after the pop of v - 1
    if (live && !job_start && current.prior && int'(count) > pops && !head_valid &&
        cycle - whole_at[pops] >= HeadLatency) begin
      late_faults++;
    end

    // Dispatcher pops
    if (pop) begin
      if (!head_valid || pops >= current.pops) begin
        pop_faults++;
      end else begin
        vector_t want;
        want = vectors[current.vector_base+pops];
        check(head.la == want.la && head.a_max == want.a_max, $sformatf(
              "%s: vector %0d popped with A_max %0d, model %0d%s",
              current.name,
              pops,
              head.a_max,
              want.a_max,
              (head.la == want.la) ? "" : ", LLRs differ"
              ));
        if (head.la != want.la) begin
          for (int index = 0; index < MaxBits; index++) begin
            if (head.la[index] != want.la[8*index+:8] && checks_failed <= 40) begin
              $display("  byte %0d: got %02h, model %02h", index, head.la[index],
                       want.la[8*index+:8]);
            end
          end
        end
      end
      pops++;
    end

    // Head held until popped
    if (held_valid && !(head_valid && head == held_head)) head_changes++;
    held_valid = head_valid && !pop && !job_start;
    held_head  = head;


    if (err_valid) begin
      errors_seen++;
      error_got = err;
      error_new = 1'b1;
    end
  endtask

  task automatic drive();
    // Kept stop, as the job unit keeps it
    if (error_new) begin
      error_new = 1'b0;
      if (error_got.stop < job_stop) begin
        job_stop = error_got.stop;
        job_code = error_got.code;
      end
    end
    if (live && current.lower_after >= 0 && !lowered && pops == current.lower_after) begin
      lowered = 1'b1;
      last_accept = cycle;
      if (VecIdxW'(current.lower_to) < job_stop) begin
        job_stop = VecIdxW'(current.lower_to);
        job_code = CodeAborted;
      end
    end

    // Pop vector v once it is whole, after the hold and a random gap
    pop = 1'b0;
    if (pop_wait > 0) pop_wait--;
    if (live && current.prior && cycle >= pop_from && pop_wait == 0 && head_valid &&
        int'(count) > pops && pops < current.pops) begin
      pop = 1'b1;
      pop_wait = (current.pop_gap == 0) ? 0 : int'(random32() % (current.pop_gap + 1));
    end

    // Hold a refused beat, otherwise present the next one or a gap with junk
    if (!rst_n || (req.tvalid && !accepted)) return;
    if (cursor < beats.size() && (present_next || int'(random32() % 100) >= gap)) begin
      present_next = 1'b0;
      req.tvalid = 1'b1;
      req.tdata = beats[cursor].data;
      req.tlast = beats[cursor].last;
      req.tuser.start = beats[cursor].start;
      req.tuser.tag = beats[cursor].tag;
    end else begin
      logic [31:0] junk;
      req.tvalid = 1'b0;
      for (int word = 0; word < PriorDataW / 32; word++) req.tdata[32*word+:32] = random32();
      junk = random32();
      req.tlast = junk[9];
      req.tuser = ingress_user_t'(junk[IngressUserW-1:0]);
    end
  endtask

  task automatic tick();
    @(posedge clk);
    sample ();
    #1;
    drive();
  endtask

  // ---------------------------------------------------------------------------
  // Reset and jobs
  // ---------------------------------------------------------------------------

  task automatic enter_reset();
    rst_n = 1'b0;
    live = 1'b0;
    job_start = 1'b0;
    job_active = 1'b0;
    job_stop = '0;
    job_code = CodeOk;
    pop = 1'b0;
    req.tvalid = 1'b0;
  endtask

  // Present the first beat in the first cycle out of reset
  task automatic leave_reset();
    repeat (3 + random32() % 4) tick();
    @(posedge clk);
    #1;
    rst_n = 1'b1;
    cursor = 0;
    present_next = 1'b1;
    accepted = 1'b0;
    held_valid = 1'b0;
    last_count = '0;
    drive();
    check(count == '0 && !head_valid && !err_valid && !rsp.tready && idle, $sformatf(
          "%s: outputs after reset: count %0d, head valid %0d, error %0d, ready %0d, idle %0d",
          segment_name,
          count,
          head_valid,
          err_valid,
          rsp.tready,
          idle
          ));
  endtask

  task automatic start_job(int index);
    current = jobs[index];
    repeat (current.idle) tick();
    job = '0;
    job.seq = SeqW'(current.seq);
    job.dir = DirUplink;
    job.layers = LayerCountW'(current.layers);
    for (int layer = 0; layer < MaxLayers; layer++) job.mods[layer] = mod_e'(current.mods[layer]);
    job.vectors = VecIdxW'(current.vectors);
    job.prior = current.prior;
    job_start = 1'b1;
    job_active = 1'b1;
    job_stop = VecIdxW'(current.stop);
    job_code = code_e'(current.code);
    live = 1'b1;
    lowered = 1'b0;
    pops = 0;
    pop_wait = 0;
    errors_seen = 0;
    error_new = 1'b0;
    max_ahead = 0;
    whole_at.delete();
    stalls = 0;
    ahead_faults = 0;
    late_faults = 0;
    head_changes = 0;
    count_drops = 0;
    pop_faults = 0;
    pop_from = cycle + 1 + current.pop_hold;
    last_accept = cycle;
    check(cursor >= current.first_lo && cursor <= current.first_hi, $sformatf(
          "%s: starts at beat %0d, model %0d to %0d",
          current.name,
          cursor,
          current.first_lo,
          current.first_hi
          ));
    tick();
    job_start  = 1'b0;
    last_count = '0;
    check(count == '0 && !head_valid, $sformatf(
          "%s: FIFO not empty after the job start: count %0d, head valid %0d",
          current.name,
          count,
          head_valid
          ));
  endtask

  function automatic bit job_done();
    if (!current.prior || current.code == int'(CodeMalformed)) return cursor == current.end_lo;
    if (pops != current.pops) return 1'b0;
    if (current.err_mode == ErrRequired && errors_seen == 0) return 1'b0;
    if (current.lower_after >= 0 && current.lower_after <= current.pops && !lowered) return 1'b0;
    if (current.end_lo == current.end_hi) return cursor == current.end_lo;
    return cycle - last_accept >= QuietCycles;
  endfunction

  task automatic finish_job();
    string error_text;
    repeat (current.tail) tick();
    error_text = $sformatf(
        "%0d errors, last code %0d stop %0d fault %0d",
        errors_seen,
        error_got.code,
        error_got.stop,
        error_got.fault
    );
    check(cursor >= current.end_lo && cursor <= current.end_hi, $sformatf(
          "%s: left the stream at beat %0d, model %0d to %0d",
          current.name,
          cursor,
          current.end_lo,
          current.end_hi
          ));
    check(pops == current.pops, $sformatf(
          "%s: %0d vectors popped, model %0d", current.name, pops, current.pops));
    if (current.err_mode == ErrNone) begin
      check(errors_seen == 0, $sformatf("%s: no error expected, %s", current.name, error_text));
    end else begin
      check((current.err_mode == ErrRequired) ? (errors_seen == 1) : (errors_seen <= 1), $sformatf(
            "%s: %s, model code %0d stop %0d%s",
            current.name,
            error_text,
            current.err_code,
            current.err_stop,
            (current.err_mode == ErrRequired) ? "" : " or none"
            ));
      if (errors_seen != 0) begin
        check(
            int'(error_got.code) == current.err_code && int'(error_got.stop) == current.err_stop
              && error_got.fault == error_got.stop,
            $sformatf(
            "%s: %s, model code %0d stop %0d",
            current.name,
            error_text,
            current.err_code,
            current.err_stop
            ));
      end
    end
    check(stalls == 0, $sformatf(
          "%s: beat refused in %0d cycles with room and before the job's end", current.name, stalls
          ));
    check(ahead_faults == 0, $sformatf(
          "%s: %0d beats taken more than %0d vectors ahead of the pops",
          current.name,
          ahead_faults,
          Depth
          ));
    check(!current.expect_full || max_ahead == int'(Depth), $sformatf(
          "%s: the frame ran at most %0d vectors ahead, not %0d", current.name, max_ahead, Depth));
    check(late_faults == 0, $sformatf(
          "%s: head not valid within %0d cycles of a whole vector, %0d times",
          current.name,
          HeadLatency,
          late_faults
          ));
    check(head_changes == 0 && count_drops == 0 && pop_faults == 0, $sformatf(
          "%s: head changed before its pop %0d times, count fell %0d times, %0d bad pops",
          current.name,
          head_changes,
          count_drops,
          pop_faults
          ));
    check(current.prior || count == '0, $sformatf(
          "%s: job without the flag counted %0d vectors", current.name, count));
    check(int'(count) <= current.vectors, $sformatf(
          "%s: count %0d above the job's %0d vectors", current.name, count, current.vectors));

    // Expect no taken beat on its way to the FIFO once the job is over
    check(idle, $sformatf("%s: not idle at the job's end", current.name));
    job_active = 1'b0;
    live = 1'b0;
    tick();
  endtask

  // Run one job, and say whether a reset cut it
  task automatic run_job(int index, output bit cut);
    longint unsigned started;
    cut = 1'b0;
    start_job(index);
    started = cycle;
    while (!job_done()) begin
      if (index == reset_job && cursor >= reset_at) begin
        $display("[%0d] %s: reset at beat %0d with %0d vectors popped", cycle, current.name,
                 cursor, pops);
        #2;
        enter_reset();
        cut = 1'b1;
        return;
      end
      if (cycle - started > JobCycles) begin
        check(1'b0, $sformatf(
              "%s: not done after %0d cycles: beat %0d, %0d pops, %0d errors, count %0d",
              current.name,
              JobCycles,
              cursor,
              pops,
              errors_seen,
              count
              ));
        $display("%0d passed, %0d failed", checks_passed, checks_failed);
        $fatal(1, "a priori bench: job hung");
      end
      tick();
    end
    finish_job();
  endtask

  initial begin
    string path;
    int segments;
    int seed;
    bit cut;
    job = '0;
    job_start = 1'b0;
    job_active = 1'b0;
    job_code = CodeOk;
    job_stop = '0;
    pop = 1'b0;
    req = '0;
    live = 1'b0;
    present_next = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng = 32'(seed) ^ 32'h9e37_79b9;
    if (rng == 0) rng = 1;
    if (!$value$plusargs("stim=%s", path)) path = "stim.txt";
    fd = $fopen(path, "r");
    if (fd == 0 || $fscanf(fd, " %s %d", word, segments) != 2 || word != "segments") begin
      $display("ERROR: cannot read %s", path);
      $display("0 passed, 1 failed");
      $fatal(1, "no stimulus");
    end
    $display("a priori bench, seed %0d, %0d segments", seed, segments);

    enter_reset();
    for (int number = 0; number < segments; number++) begin
      if (!read_segment()) begin
        check(1'b0, $sformatf("segment %0d: stimulus does not parse", number));
        break;
      end
      $display("[%0d] segment %s: %0d beats, %0d jobs, gaps %0d %%", cycle, segment_name,
               beats.size(), jobs.size(), gap);
      ready_reset = 0;
      ready_idle  = 0;
      if (rst_n) enter_reset();
      leave_reset();
      for (int index = 0; index < jobs.size(); index++) begin
        run_job(index, cut);
        $display("[%0d]   %s: beat %0d, %0d pops, %0d errors, %0d passed, %0d failed so far",
                 cycle, current.name, cursor, pops, errors_seen, checks_passed, checks_failed);
        if (cut) break;
      end
      check(ready_reset == 0 && ready_idle == 0, $sformatf(
            "%s: ready in %0d cycles of reset and %0d cycles with no job",
            segment_name,
            ready_reset,
            ready_idle
            ));
    end

    $display("%0d passed, %0d failed", checks_passed, checks_failed);
    if (checks_failed != 0) $fatal(1, "a priori bench failed");
    $finish;
  end

endmodule

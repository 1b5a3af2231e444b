// Stream unit bench

module kur_stream_tb;

  import kur_pkg::*;

  localparam int unsigned BufferBeats = 256;
  localparam int unsigned CodeRankNone = 15;

  typedef enum int {
    FaultNone,
    FaultLostTlast,
    FaultLong,
    FaultEarlyTlast,
    FaultTlastInside,
    FaultMarkerInside,
    FaultWrongTag
  } fault_e;

  typedef struct {
    logic [IngressDataW-1:0] data;
    bit last;
    bit start;
    logic [StreamTagW-1:0] tag;
  } in_beat_t;

  typedef struct {
    int unsigned seq;
    bit downlink;
    int unsigned antennas;
    int unsigned vectors;
    int unsigned group;
    bit malformed;
    int fail_channel;
    int abort_at;
    int unsigned start_delay;
    int unsigned out_beats;
    int unsigned last_bytes;
    // A priori stand-in: whole vectors it reaches, chance of one more a
    // cycle, its error and the cycles from the last vector to the error
    bit prior;
    int unsigned prior_code;
    int unsigned prior_stop;
    int unsigned prior_percent;
    int unsigned prior_delay;
    int unsigned abort_delay;
    int expected_override;
    // Reference outcome of the frame search
    int unsigned frame_first;
    int unsigned stream_code;
    int unsigned stream_stop;
    int unsigned expected_code;
    int unsigned expected_stop;
    // Last ingress beat the check of a kept a priori stop reads
    int check_beat;
  } tb_job_t;

  typedef struct {
    logic [EgressDataW-1:0] data;
    logic [EgressKeepW-1:0] keep;
    bit last;
    bit user;
  } eg_beat_t;

  typedef struct {
    int unsigned vector;
    longint unsigned due;
  } pending_t;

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

  ingress_req_t ingress_req;
  ingress_rsp_t ingress_rsp;
  egress_req_t egress_req;
  egress_rsp_t egress_rsp;
  job_t job;
  logic [VecIdxW-1:0] prior_count;
  logic job_start;
  logic job_active;
  code_e job_code;
  logic [VecIdxW-1:0] job_stop;
  code_e job_code_q;
  logic [VecIdxW-1:0] job_stop_q;
  bit abort_pending;
  logic abort_first;
  logic err_valid;
  err_evt_t err;
  ctx_status_t [NumContexts-1:0] ctx_status;
  logic admit_valid;
  logic [CtxW-1:0] admit_ctx;
  logic vec_valid;
  logic vec_ready;
  vec_beat_t vec;
  logic out_valid;
  logic out_ready;
  out_beat_t out;
  logic egress_commit;
  logic egress_done;
  logic [VecIdxW-1:0] vectors_admitted;
  logic [VecIdxW-1:0] vectors_emitted;

  kur_stream #(
      .Cfg(DefaultCfg)
  ) u_dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .ingress_req_i(ingress_req),
      .ingress_rsp_o(ingress_rsp),
      .egress_req_o(egress_req),
      .egress_rsp_i(egress_rsp),
      .job_i(job),
      .job_start_i(job_start),
      .job_active_i(job_active),
      .job_code_i(job_code),
      .job_stop_i(job_stop),
      .prior_count_i(prior_count),
      .err_valid_o(err_valid),
      .err_o(err),
      .ctx_status_i(ctx_status),
      .admit_valid_o(admit_valid),
      .admit_ctx_o(admit_ctx),
      .vec_valid_o(vec_valid),
      .vec_ready_i(vec_ready),
      .vec_o(vec),
      .out_valid_i(out_valid),
      .out_ready_o(out_ready),
      .out_i(out),
      .egress_commit_o(egress_commit),
      .egress_done_o(egress_done),
      .vectors_admitted_o(vectors_admitted),
      .vectors_emitted_o(vectors_emitted)
  );

  // ---------------------------------------------------------------------------
  // Bench state and knobs
  // ---------------------------------------------------------------------------

  in_beat_t beats[$];
  tb_job_t jobs[$];
  int unsigned source_index;
  int unsigned source_limit = '1;
  int unsigned source_percent = 100;
  int unsigned vec_ready_percent = 100;
  int unsigned out_percent = 100;
  int unsigned egress_ready_percent = 100;
  int unsigned ctx_delay_max = 0;
  int unsigned latency = 8;
  int unsigned errors = 0;
  int unsigned passed = 0;
  int unsigned failed = 0;

  // End a hung run as a failed case
  localparam longint unsigned WatchdogCycles = 2_000_000;

  always @(posedge clk) begin
    if (cycle == WatchdogCycles) begin
      failed++;
      $display("[%0d] FAIL watchdog: still running after %0d cycles", cycle, WatchdogCycles);
      $display("%0d passed, %0d failed", passed, failed);
      $fatal(1, "stream bench hung");
    end
  end

  logic [31:0] rng = 32'h0bad_5eed;
  int unsigned salt = 1;

  function automatic logic [31:0] random32();
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 17);
    rng = rng ^ (rng << 5);
    return rng;
  endfunction

  function automatic bit draw(int unsigned percent);
    return (random32() % 100) < percent;
  endfunction

  function automatic logic [31:0] mix(logic [31:0] a, logic [31:0] b);
    logic [31:0] x;
    x = (a * 32'h9e37_79b1) ^ b;
    x = x ^ (x >> 15);
    x = x * 32'h85eb_ca6b;
    x = x ^ (x >> 13);
    return x;
  endfunction

  function automatic void error(string message);
    $display("[%0d] ERROR %s", cycle, message);
    errors++;
  endfunction

  // ---------------------------------------------------------------------------
  // Frames and the reference frame search
  // ---------------------------------------------------------------------------

  function automatic int unsigned beats_per_vector(tb_job_t job_entry);
    return (!job_entry.downlink && job_entry.antennas > 16) ? 2 : 1;
  endfunction

  function automatic in_beat_t data_beat();
    in_beat_t beat;
    for (int word = 0; word < IngressDataW / 32; word++) begin
      beat.data[32*word+:32] = mix(32'(salt), 32'(word));
    end
    salt++;
    beat.last  = 1'b0;
    beat.start = 1'b0;
    beat.tag   = '0;
    return beat;
  endfunction

  // Append one frame, damaged as asked
  function automatic void add_frame(tb_job_t job_entry, fault_e fault, int unsigned position);
    in_beat_t frame[$];
    int unsigned total = job_entry.vectors * beats_per_vector(job_entry);
    for (int unsigned n = 0; n < total; n++) begin
      frame.push_back(data_beat());
    end
    frame[0].start = 1'b1;
    frame[0].tag   = 8'(job_entry.seq);
    case (fault)
      FaultWrongTag: frame[0].tag = 8'(job_entry.seq + position);
      FaultLong: begin
        for (int unsigned n = 0; n < position; n++) begin
          frame.push_back(data_beat());
        end
      end
      FaultEarlyTlast: begin
        while (frame.size() > position + 1) begin
          void'(frame.pop_back());
        end
      end
      FaultMarkerInside: begin
        frame[position].start = 1'b1;
        frame[position].tag   = 8'(job_entry.seq);
      end
      FaultTlastInside: frame[position].last = 1'b1;
      default: ;
    endcase
    if (fault != FaultLostTlast) begin
      frame[frame.size()-1].last = 1'b1;
    end
    foreach (frame[n]) beats.push_back(frame[n]);
  endfunction

  function automatic void add_tail(int unsigned count);
    for (int unsigned n = 0; n < count; n++) begin
      beats.push_back(data_beat());
    end
    beats[beats.size()-1].last = 1'b1;
  endfunction

  // Frame search from the spec, walked beat by beat from the cursor
  function automatic void reference(inout tb_job_t job_entry, inout int unsigned cursor);
    int unsigned per_vector = beats_per_vector(job_entry);
    int unsigned total = job_entry.vectors * per_vector;
    int unsigned received = 0;
    int unsigned distance;
    int unsigned other_stop;
    int unsigned other_rank;
    job_entry.stream_code = CodeOk;
    job_entry.stream_stop = job_entry.vectors;
    job_entry.frame_first = 0;
    if (!job_entry.malformed) begin
      forever begin
        if (cursor >= beats.size()) begin
          job_entry.stream_code = 99;
          break;
        end
        if (!beats[cursor].start) begin
          cursor++;
          continue;
        end
        distance = (job_entry.seq - beats[cursor].tag) % 256;
        if (distance == 0) begin
          break;
        end
        if (distance >= 128) begin
          job_entry.stream_code = CodeStreamTag;
          job_entry.stream_stop = 0;
          break;
        end
        cursor++;
        while (cursor < beats.size() && !beats[cursor].start) begin
          cursor++;
        end
      end
      if (job_entry.stream_code == CodeOk) begin
        job_entry.frame_first = cursor;
        for (int unsigned index = 0; index < total; index++) begin
          if (cursor >= beats.size()) begin
            job_entry.stream_code = 99;
            break;
          end
          if (index != 0 && beats[cursor].start) begin
            job_entry.stream_code = CodeStreamShort;
            job_entry.stream_stop = index / per_vector;
            break;
          end
          cursor++;
          if ((index + 1) % per_vector == 0) begin
            received++;
          end
          if (beats[cursor-1].last && index != total - 1) begin
            job_entry.stream_code = CodeStreamShort;
            job_entry.stream_stop = received;
            break;
          end
          if (index == total - 1 && !beats[cursor-1].last) begin
            job_entry.stream_code = CodeStreamLong;
          end
        end
      end
    end

    // Combine with the errors raised outside the stream unit: the smallest
    // stop wins, a tie goes to the lower code
    job_entry.expected_code = CodeOk;
    job_entry.expected_stop = job_entry.vectors;
    other_rank = CodeRankNone;
    if (job_entry.malformed) begin
      job_entry.expected_code = CodeMalformed;
      job_entry.expected_stop = 0;
      other_rank = CodeMalformed;
    end else if (job_entry.fail_channel >= 0) begin
      other_stop = job_entry.fail_channel * job_entry.group;
      if (other_stop < job_entry.vectors) begin
        job_entry.expected_code = CodeChanReadError;
        job_entry.expected_stop = other_stop;
        other_rank = CodeChanReadError;
      end
    end
    if (!job_entry.malformed && job_entry.prior && job_entry.prior_code != CodeOk &&
        ({job_entry.prior_stop, job_entry.prior_code} <
         {job_entry.expected_stop, other_rank})) begin
      job_entry.expected_code = job_entry.prior_code;
      job_entry.expected_stop = job_entry.prior_stop;
      other_rank = job_entry.prior_code;
    end
    if (!job_entry.malformed && job_entry.stream_code != CodeOk &&
        ({job_entry.stream_stop, job_entry.stream_code} <
         {job_entry.expected_stop, other_rank})) begin
      job_entry.expected_code = job_entry.stream_code;
      job_entry.expected_stop = job_entry.stream_stop;
    end
    if (job_entry.expected_override >= 0) job_entry.expected_code = job_entry.expected_override;

    // A kept prior tag or short stop is checked on the frame's vector there
    job_entry.check_beat = -1;
    if (job_entry.expected_code inside {CodePriorTag, CodePriorShort}) begin
      job_entry.check_beat = job_entry.frame_first + (job_entry.expected_stop + 1) * per_vector - 1;
    end
  endfunction

  function automatic tb_job_t make_job(int unsigned seq, bit downlink, int unsigned antennas,
                                       int unsigned vectors, int unsigned group);
    tb_job_t made;
    made.seq = seq;
    made.downlink = downlink;
    made.antennas = antennas;
    made.vectors = vectors;
    made.group = group;
    made.malformed = 1'b0;
    made.fail_channel = -1;
    made.abort_at = -1;
    made.start_delay = 0;
    made.out_beats = downlink ? (antennas + 7) / 8 : 1 + (seq % 3);
    made.last_bytes = downlink ? 4 * (antennas - 8 * ((antennas - 1) / 8)) : 1 + (seq * 7) % 32;
    made.prior = 1'b0;
    made.prior_code = CodeOk;
    made.prior_stop = vectors;
    made.prior_percent = 100;
    made.prior_delay = 0;
    made.abort_delay = 0;
    made.expected_override = -1;
    return made;
  endfunction

  // An uplink job with the a priori flag, its a priori frame ending in the
  // given code and stop
  function automatic tb_job_t make_prior_job(int unsigned seq, int unsigned antennas,
                                             int unsigned vectors, int unsigned group,
                                             int unsigned code, int unsigned stop);
    tb_job_t made = make_job(seq, 0, antennas, vectors, group);
    made.prior = 1'b1;
    made.prior_code = code;
    made.prior_stop = (code == CodePriorTag) ? 0 : (code == CodePriorShort) ? stop : vectors;
    return made;
  endfunction

  // Egress beat k of vector v of a job, made by the bench's downstream
  function automatic eg_beat_t out_beat(tb_job_t job_entry, int unsigned vector, int unsigned k);
    eg_beat_t beat;
    for (int word = 0; word < EgressDataW / 32; word++) begin
      beat.data[32*word+:32] = mix(mix(32'(job_entry.seq), 32'(vector)), 32'(k * 8 + word));
    end
    beat.keep = '1;
    if (k + 1 == job_entry.out_beats) begin
      beat.keep = EgressKeepW'((64'd1 << job_entry.last_bytes) - 1);
    end
    beat.last = (k + 1 == job_entry.out_beats);
    beat.user = 1'b0;
    return beat;
  endfunction

  // ---------------------------------------------------------------------------
  // Ingress source
  // ---------------------------------------------------------------------------

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ingress_req <= '0;
    end else begin
      if (ingress_req.tvalid && ingress_rsp.tready) begin
        source_index++;
      end
      if (!(ingress_req.tvalid && !ingress_rsp.tready)) begin
        if (source_index < beats.size() && source_index < source_limit && draw(source_percent)) begin
          ingress_req.tvalid <= 1'b1;
          ingress_req.tdata <= beats[source_index].data;
          ingress_req.tlast <= beats[source_index].last;
          ingress_req.tuser.start <= beats[source_index].start;
          ingress_req.tuser.tag <= beats[source_index].tag;
        end else begin
          ingress_req <= '0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Job unit stand-in: error precedence, abort, freeze at commit
  // ---------------------------------------------------------------------------

  int unsigned job_index;
  int unsigned job_state;
  int unsigned close_wait;
  int unsigned start_wait;
  bit kept;
  bit frozen;
  bit aborted;

  // As the job unit does, merge an abort a cycle after it takes effect, and
  // show it at once from the registered admitted count
  assign abort_first = abort_pending &&
      !(kept && (job_stop_q == vectors_admitted) && (job_code_q <= CodeAborted));
  assign job_stop = abort_pending ? vectors_admitted : job_stop_q;
  assign job_code = abort_first ? CodeAborted : job_code_q;
  int unsigned commits;
  int unsigned frames;
  logic chan_err_valid;
  err_evt_t chan_err;
  logic prior_err_valid;
  err_evt_t prior_err;
  int unsigned abort_wait;
  int unsigned prior_waits;
  bit stream_err_seen;
  err_evt_t stream_err_last;
  int unsigned admitted_at_close;

  // Stream errors reach the stand-in after a few cycles, so the unit never
  // relies on how soon its stop moves
  localparam int unsigned ErrDelay = 4;

  typedef struct packed {
    logic valid;
    err_evt_t event_value;
  } delayed_err_t;

  delayed_err_t [ErrDelay-1:0] err_delayed;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n || job_start) begin
      err_delayed <= '0;
    end else begin
      err_delayed <= err_delayed >> $bits(delayed_err_t);
      err_delayed[ErrDelay-1].valid <= err_valid;
      err_delayed[ErrDelay-1].event_value <= err;
    end
  end

  function automatic logic [VecIdxW+3:0] key(logic [VecIdxW-1:0] stop, int unsigned rank);
    return {stop, 4'(rank)};
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_state <= 0;
      start_wait <= 0;
      job_start <= 1'b0;
      job_active <= 1'b0;
      job <= '0;
      job_code_q <= CodeOk;
      job_stop_q <= '0;
      kept <= 1'b0;
      frozen <= 1'b0;
      aborted <= 1'b0;
      abort_pending <= 1'b0;
    end else begin
      job_start <= 1'b0;
      abort_pending <= 1'b0;
      case (job_state)
        0: begin
          if (job_index < jobs.size() && start_wait < jobs[job_index].start_delay) begin
            start_wait <= start_wait + 1;
          end else if (job_index < jobs.size()) begin
            automatic tb_job_t entry = jobs[job_index];
            start_wait <= 0;
            job <= '0;
            job.seq <= entry.seq;
            job.dir <= entry.downlink ? DirDownlink : DirUplink;
            job.antennas <= AntennaCountW'(entry.antennas);
            job.vectors <= VecIdxW'(entry.vectors);
            job.group <= 16'(entry.group);
            job.prior <= entry.prior;
            job_start <= 1'b1;
            job_active <= 1'b1;
            job_code_q <= entry.malformed ? CodeMalformed : CodeOk;
            job_stop_q <= entry.malformed ? '0 : VecIdxW'(entry.vectors);
            kept <= entry.malformed;
            frozen <= 1'b0;
            aborted <= 1'b0;
            commits <= 0;
            abort_wait <= 0;
            stream_err_seen <= 1'b0;
            job_state <= 1;
          end
        end
        1: begin
          automatic bit open = !frozen && !egress_commit;
          automatic int unsigned admitted_now =
              job_start ? 0 : 32'(vectors_admitted) + 32'(admit_valid);
          automatic logic [VecIdxW+3:0] best = key(job_stop_q, kept ? job_code_q : CodeRankNone);
          automatic bit take = 1'b0;
          automatic err_evt_t winner;
          automatic tb_job_t entry = jobs[job_index];
          if (err_valid) begin
            stream_err_seen <= 1'b1;
            stream_err_last <= err;
          end
          if (open && err_delayed[0].valid && key(
                  err_delayed[0].event_value.stop, err_delayed[0].event_value.code
              ) < best) begin
            best   = key(err_delayed[0].event_value.stop, err_delayed[0].event_value.code);
            winner = err_delayed[0].event_value;
            take   = 1'b1;
          end
          if (open && chan_err_valid && key(chan_err.stop, chan_err.code) < best) begin
            best   = key(chan_err.stop, chan_err.code);
            winner = chan_err;
            take   = 1'b1;
          end
          if (open && prior_err_valid && key(prior_err.stop, prior_err.code) < best) begin
            best   = key(prior_err.stop, prior_err.code);
            winner = prior_err;
            take   = 1'b1;
          end
          // The abort stops behind the vectors admitted up to its own cycle
          if (entry.abort_at >= 0 && !aborted && open && (admitted_now >= entry.abort_at)) begin
            if (abort_wait == entry.abort_delay) begin
              aborted <= 1'b1;
              abort_pending <= 1'b1;
              $display("[%0d] abort job %0d at %0d admitted", cycle, entry.seq, admitted_now);
            end else begin
              abort_wait <= abort_wait + 1;
            end
          end
          // The error beat of a kept prior tag or short comes after the check
          if (egress_commit && !frozen && entry.check_beat >= 0 &&
              source_index <= entry.check_beat) begin
            error($sformatf(
                  "job %0d: last beat presented with %0d ingress beats taken, check needs %0d",
                  entry.seq,
                  source_index,
                  entry.check_beat + 1
                  ));
          end
          if (abort_pending && key(vectors_admitted, CodeAborted) < best) begin
            best   = key(vectors_admitted, CodeAborted);
            winner = '{code: CodeAborted, stop: vectors_admitted, fault: '0};
            take   = 1'b1;
          end
          if (take) begin
            job_code_q <= winner.code;
            job_stop_q <= winner.stop;
            kept <= 1'b1;
          end
          if (egress_commit) begin
            frozen  <= 1'b1;
            commits <= commits + 1;
          end
          if (egress_done) begin
            close_wait <= 4;
            job_state  <= 2;
          end
        end
        default: begin
          if (close_wait == 0) begin
            admitted_at_close = vectors_admitted;
            close_job();
            job_active <= 1'b0;
            job_index  <= job_index + 1;
            job_state  <= 0;
          end else begin
            close_wait <= close_wait - 1;
          end
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Context stand-in: channel c published once channel c-4 has drained
  // ---------------------------------------------------------------------------

  int unsigned next_channel;
  int unsigned publish_wait;
  int unsigned released;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n || job_start) begin
      for (int slot = 0; slot < NumContexts; slot++) begin
        ctx_status[slot] <= '{published: 1'b0, failed: 1'b0, channel: '1};
      end
      next_channel   <= 0;
      publish_wait   <= 0;
      chan_err_valid <= 1'b0;
    end else if (job_index < jobs.size()) begin
      automatic tb_job_t entry = jobs[job_index];
      automatic int unsigned channels = (entry.vectors + entry.group - 1) / entry.group;
      chan_err_valid <= 1'b0;
      if (job_active && job_state == 1 && next_channel < channels &&
          (next_channel < NumContexts || released >= (next_channel - 3) * entry.group) &&
          !(entry.fail_channel >= 0 && next_channel > entry.fail_channel)) begin
        if (publish_wait == 0) begin
          automatic bit fail = (entry.fail_channel == int'(next_channel));
          // A failed channel also shows published, so only the failed flag stops it
          ctx_status[next_channel%NumContexts] <= '{
              published: 1'b1,
              failed: fail,
              channel: ChanIdxW'(next_channel)
          };
          if (fail) begin
            chan_err_valid <= 1'b1;
            chan_err <= '{
                code: CodeChanReadError,
                stop: VecIdxW'(next_channel * entry.group),
                fault: VecIdxW'(next_channel)
            };
          end
          next_channel <= next_channel + 1;
          publish_wait <= (ctx_delay_max == 0) ? 0 : random32() % (ctx_delay_max + 1);
        end else begin
          publish_wait <= publish_wait - 1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // A priori stand-in: whole vectors received, then the frame's error
  // ---------------------------------------------------------------------------

  int unsigned prior_wait;
  bit prior_raised;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n || job_start) begin
      prior_count <= '0;
      prior_wait <= 0;
      prior_raised <= 1'b0;
      prior_err_valid <= 1'b0;
    end else if (job_index < jobs.size()) begin
      automatic tb_job_t entry = jobs[job_index];
      prior_err_valid <= 1'b0;
      if (job_active && job_state == 1 && entry.prior && !entry.malformed) begin
        if (32'(prior_count) < entry.prior_stop) begin
          if (draw(entry.prior_percent)) prior_count <= prior_count + 1'b1;
        end else if (entry.prior_code != CodeOk && !prior_raised) begin
          if (prior_wait == entry.prior_delay) begin
            prior_err_valid <= 1'b1;
            prior_err <= '{
                code: code_e'(entry.prior_code),
                stop: VecIdxW'(entry.prior_stop),
                fault: VecIdxW'(entry.prior_stop)
            };
            prior_raised <= 1'b1;
          end else begin
            prior_wait <= prior_wait + 1;
          end
        end
      end
    end
  end

  // Cycles in which admission waits only for the a priori count
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prior_waits <= 0;
    end else if (job_active && job.prior && vectors_admitted == prior_count &&
                 vectors_admitted < job_stop && u_dut.u_admit.state_q == 2'd2 &&
                 u_dut.u_admit.ctx_ok && u_dut.u_ingress.count_q > 1) begin
      prior_waits <= prior_waits + 1;
    end
  end

  // ---------------------------------------------------------------------------
  // Downstream stand-in: checks vector beats and returns egress beats
  // ---------------------------------------------------------------------------

  int unsigned vec_count;
  int unsigned vec_beat;
  pending_t pending[$];
  eg_beat_t out_queue[$];
  longint unsigned first_vec_cycle;
  longint unsigned last_vec_cycle;
  int unsigned vec_beats_seen;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n || job_start) begin
      vec_ready <= 1'b0;
      out_valid <= 1'b0;
      vec_count <= 0;
      vec_beat  <= 0;
      released  <= 0;
      pending.delete();
      out_queue.delete();
      vec_beats_seen <= 0;
    end else if (job_index < jobs.size()) begin
      automatic tb_job_t entry = jobs[job_index];
      automatic int unsigned per_vector = beats_per_vector(entry);
      if (vec_valid && vec_ready) begin
        automatic int unsigned index = entry.frame_first + vec_count * per_vector + vec_beat;
        if (vec_beats_seen == 0) begin
          first_vec_cycle <= cycle;
        end
        last_vec_cycle <= cycle;
        vec_beats_seen <= vec_beats_seen + 1;
        if (vec_count >= entry.vectors || index >= beats.size()) begin
          error($sformatf("vector beat past the frame (vector %0d)", vec_count));
        end else if (vec.data != beats[index].data) begin
          error($sformatf("vector %0d beat %0d data differs", vec_count, vec_beat));
        end
        if (vec.seq != VecIdxW'(vec_count) ||
            vec.ctx != CtxW'((vec_count / entry.group) % NumContexts) ||
            vec.first != (vec_beat == 0) || vec.last != (vec_beat + 1 == per_vector)) begin
          error($sformatf(
                "vector beat fields seq %0d ctx %0d first %0d last %0d, expected %0d",
                vec.seq,
                vec.ctx,
                vec.first,
                vec.last,
                vec_count
                ));
        end
        if (vec_beat + 1 == per_vector) begin
          pending.push_back('{vector: vec_count, due: cycle + latency + random32() % 8});
          vec_count <= vec_count + 1;
          vec_beat  <= 0;
        end else begin
          vec_beat <= vec_beat + 1;
        end
      end
      vec_ready <= draw(vec_ready_percent);

      // Vectors leave processing in order
      if (pending.size() != 0 && pending[0].due <= cycle) begin
        automatic pending_t done = pending.pop_front();
        for (int unsigned k = 0; k < entry.out_beats; k++) begin
          out_queue.push_back(out_beat(entry, done.vector, k));
        end
        released <= released + 1;
      end

      if (out_valid && out_ready) begin
        void'(out_queue.pop_front());
      end
      if (!(out_valid && !out_ready)) begin
        if (out_queue.size() != 0 && draw(out_percent)) begin
          automatic eg_beat_t next = out_queue[0];
          out_valid <= 1'b1;
          out.data  <= next.data;
          out.keep  <= next.keep;
          out.last  <= next.last;
        end else begin
          out_valid <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Admission monitor
  // ---------------------------------------------------------------------------

  int unsigned admit_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n || job_start) begin
      admit_count <= 0;
    end else if (admit_valid && job_index < jobs.size()) begin
      automatic tb_job_t entry = jobs[job_index];
      automatic int unsigned channel = admit_count / entry.group;
      automatic int unsigned slot = channel % NumContexts;
      if (admit_ctx != CtxW'(slot) || !ctx_status[slot].published || ctx_status[slot].failed ||
          ctx_status[slot].channel != ChanIdxW'(channel)) begin
        error($sformatf(
              "vector %0d admitted with context %0d showing channel %0d (%0d/%0d)",
              admit_count,
              admit_ctx,
              ctx_status[slot].channel,
              ctx_status[slot].published,
              ctx_status[slot].failed
              ));
      end
      if (entry.prior && admit_count >= 32'(prior_count)) begin
        error($sformatf(
              "vector %0d admitted with the a priori of %0d vectors whole", admit_count, prior_count
              ));
      end
      if (vectors_admitted != VecIdxW'(admit_count)) begin
        error($sformatf(
              "admitted count %0d in the cycle of admission %0d", vectors_admitted, admit_count + 1
              ));
      end
      admit_count <= admit_count + 1;
    end
  end

  // ---------------------------------------------------------------------------
  // Egress sink
  // ---------------------------------------------------------------------------

  eg_beat_t frame_beats[$];
  int unsigned emitted_at_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      egress_rsp <= '0;
      frame_beats.delete();
    end else begin
      if (egress_req.tvalid && egress_rsp.tready) begin
        frame_beats.push_back('{data: egress_req.tdata, keep: egress_req.tkeep,
                              last: egress_req.tlast, user: egress_req.tuser});
        if (egress_req.tlast) begin
          emitted_at_done = vectors_emitted;
        end
      end
      egress_rsp.tready <= draw(egress_ready_percent);
    end
  end

  always @(negedge clk) begin
    if (!rst_n && (ingress_rsp.tready || egress_req.tvalid)) begin
      error("stream port ready or valid high in reset");
    end
  end

  // Compare one finished job with the reference
  function automatic void close_job();
    tb_job_t entry = jobs[job_index];
    int unsigned code = job_code;
    int unsigned stop = job_stop;
    int unsigned expected_beats;
    eg_beat_t expected;
    bit frame_ok = 1'b1;
    if (entry.abort_at < 0) begin
      if (code != entry.expected_code || stop != entry.expected_stop) begin
        error($sformatf(
              "job %0d: code %0d stop %0d, expected code %0d stop %0d",
              entry.seq,
              code,
              stop,
              entry.expected_code,
              entry.expected_stop
              ));
      end
    end else if (stop != ((entry.abort_at < entry.expected_stop) ? entry.abort_at :
                          entry.expected_stop)) begin
      error($sformatf(
            "job %0d: aborted at %0d with stop %0d, reference stop %0d",
            entry.seq,
            entry.abort_at,
            stop,
            entry.expected_stop
            ));
    end else if (entry.abort_at == 0 && code != CodeAborted) begin
      error($sformatf("job %0d: aborted in its start cycle with code %0d", entry.seq, code));
    end else if (entry.expected_override >= 0 && code != entry.expected_override) begin
      error($sformatf("job %0d: code %0d, expected %0d", entry.seq, code, entry.expected_override));
    end
    if (entry.check_beat >= 0 && stream_err_seen) begin
      error($sformatf("job %0d: stream error with a priori code %0d kept", entry.seq, code));
    end
    if (stream_err_seen) begin
      if (stream_err_last.code != code_e'(entry.stream_code) ||
          stream_err_last.stop != VecIdxW'(entry.stream_stop) ||
          stream_err_last.fault != VecIdxW'(entry.stream_stop)) begin
        error($sformatf(
              "job %0d: stream error code %0d stop %0d fault %0d, expected %0d stop %0d",
              entry.seq,
              stream_err_last.code,
              stream_err_last.stop,
              stream_err_last.fault,
              entry.stream_code,
              entry.stream_stop
              ));
      end
    end
    if (admitted_at_close != stop) begin
      error($sformatf("job %0d: %0d vectors admitted, stop %0d", entry.seq, admitted_at_close, stop
            ));
    end
    if (emitted_at_done != stop) begin
      error($sformatf("job %0d: %0d vectors emitted, stop %0d", entry.seq, emitted_at_done, stop));
    end
    if (commits != 1) begin
      error($sformatf("job %0d: %0d commits", entry.seq, commits));
    end

    // Egress frame: every emitted vector, then TLAST or the error beat
    expected_beats = stop * entry.out_beats + ((code == CodeOk) ? 0 : 1);
    if (frame_beats.size() != expected_beats) begin
      error($sformatf(
            "job %0d: egress frame of %0d beats, expected %0d",
            entry.seq,
            frame_beats.size(),
            expected_beats
            ));
      frame_ok = 1'b0;
    end
    for (int unsigned n = 0; frame_ok && n < expected_beats; n++) begin
      if (n < stop * entry.out_beats) begin
        expected = out_beat(entry, n / entry.out_beats, n % entry.out_beats);
        expected.last = (code == CodeOk) && (n + 1 == expected_beats);
      end else begin
        expected = '{data: '0, keep: '1, last: 1'b1, user: 1'b1};
      end
      if (frame_beats[n].data != expected.data || frame_beats[n].keep != expected.keep ||
          frame_beats[n].last != expected.last || frame_beats[n].user != expected.user) begin
        error($sformatf(
              "job %0d: egress beat %0d keep %h last %0d user %0d, expected %h %0d %0d",
              entry.seq,
              n,
              frame_beats[n].keep,
              frame_beats[n].last,
              frame_beats[n].user,
              expected.keep,
              expected.last,
              expected.user
              ));
        frame_ok = 1'b0;
      end
    end
    $display("[%0d] job %0d closed: code %0d stop %0d, %0d egress beats", cycle, entry.seq, code,
             stop, frame_beats.size());
    frame_beats.delete();
  endfunction

  // ---------------------------------------------------------------------------
  // Cases
  // ---------------------------------------------------------------------------

  // Start from reset with this case's beats and jobs
  task automatic begin_case(string name);
    $display("[%0d] case: %s", cycle, name);
    #1 rst_n = 1'b0;
    beats.delete();
    jobs.delete();
    source_index = 0;
    source_limit = '1;
    job_index = 0;
    repeat (2) @(posedge clk);
  endtask

  task automatic prepare();
    int unsigned cursor;
    cursor = 0;
    foreach (jobs[n]) begin
      reference(jobs[n], cursor);
    end
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic run_case(string name, int unsigned errors_at_start, int unsigned timeout);
    int unsigned waited;
    waited = 0;
    while (job_index < jobs.size()) begin
      @(posedge clk);
      waited++;
      if (waited == timeout) begin
        error($sformatf("time-out in job %0d of %0d", job_index, jobs.size()));
        break;
      end
    end
    if (errors == errors_at_start) begin
      passed++;
      $display("[%0d] PASS %s", cycle, name);
    end else begin
      failed++;
      $display("[%0d] FAIL %s", cycle, name);
    end
  endtask

  task automatic add_job(tb_job_t job_entry, fault_e fault, int unsigned position);
    jobs.push_back(job_entry);
    add_frame(job_entry, fault, position);
  endtask

  task automatic case_clean();
    int unsigned errors_at_start;
    errors_at_start = errors;
    begin_case("clean frames of every shape, backpressure everywhere");
    source_percent = 70;
    vec_ready_percent = 60;
    out_percent = 70;
    egress_ready_percent = 60;
    ctx_delay_max = 20;
    add_job(make_job(0, 0, 32, 40, 5), FaultNone, 0);
    add_job(make_job(1, 0, 16, 30, 7), FaultNone, 0);
    add_job(make_job(2, 1, 32, 25, 3), FaultNone, 0);
    add_job(make_job(3, 0, 17, 9, 9), FaultNone, 0);
    add_job(make_job(4, 0, 8, 1, 1), FaultNone, 0);
    add_job(make_job(5, 0, 32, 300, 96), FaultNone, 0);
    prepare();
    run_case("clean", errors_at_start, 60000);
  endtask

  task automatic case_framing();
    int unsigned errors_at_start;
    tb_job_t entry;
    errors_at_start = errors;
    begin_case("framing faults");
    source_percent = 90;
    vec_ready_percent = 80;
    out_percent = 90;
    egress_ready_percent = 80;
    ctx_delay_max = 4;

    // Lost TLAST, then the next job seeks its own marker
    add_job(make_job(10, 0, 32, 6, 2), FaultLostTlast, 0);
    add_job(make_job(11, 0, 32, 5, 2), FaultNone, 0);

    // Missing frame: job 12 finds the marker of job 13 and leaves it
    jobs.push_back(make_job(12, 0, 32, 4, 2));
    add_job(make_job(13, 0, 32, 4, 2), FaultNone, 0);

    // Old frame of an earlier job and a stale tail ahead of the frame
    add_frame(make_job(13, 0, 32, 3, 2), FaultNone, 0);
    add_tail(5);
    add_job(make_job(14, 1, 24, 7, 3), FaultNone, 0);

    // Wrong tag of a later job, then that tag's own job takes it
    add_job(make_job(15, 0, 16, 4, 4), FaultWrongTag, 2);
    jobs.push_back(make_job(17, 0, 16, 4, 4));
    add_job(make_job(18, 0, 16, 3, 4), FaultNone, 0);

    // Short: early TLAST at a vector end, TLAST inside a vector, marker inside
    add_job(make_job(19, 0, 32, 8, 3), FaultEarlyTlast, 7);
    add_job(make_job(20, 0, 32, 8, 3), FaultTlastInside, 6);
    add_job(make_job(21, 0, 32, 8, 3), FaultMarkerInside, 9);
    add_job(make_job(22, 0, 16, 8, 3), FaultMarkerInside, 4);
    add_job(make_job(23, 0, 16, 8, 3), FaultEarlyTlast, 0);

    // Long: the job's last beat has no TLAST
    add_job(make_job(24, 0, 32, 5, 5), FaultLong, 3);
    add_job(make_job(25, 1, 8, 5, 5), FaultLong, 1);
    add_job(make_job(26, 0, 32, 2, 5), FaultNone, 0);

    // Tag wrap: sequence 255 then 256
    add_job(make_job(255, 0, 32, 3, 1), FaultNone, 0);
    add_job(make_job(256, 0, 32, 3, 1), FaultNone, 0);
    prepare();
    run_case("framing", errors_at_start, 60000);
  endtask

  task automatic case_errors();
    int unsigned errors_at_start;
    tb_job_t entry;
    errors_at_start = errors;
    begin_case("malformed job, failed channel, abort");
    source_percent = 80;
    vec_ready_percent = 70;
    out_percent = 80;
    egress_ready_percent = 70;
    ctx_delay_max = 10;

    // Malformed: the error beat alone, and its frame dropped by the next job
    entry = make_job(30, 0, 32, 6, 2);
    entry.malformed = 1'b1;
    add_job(entry, FaultNone, 0);
    add_job(make_job(31, 0, 32, 6, 2), FaultNone, 0);

    // Channel 2 fails, so admission stops at vector 2G
    entry = make_job(32, 0, 16, 20, 3);
    entry.fail_channel = 2;
    add_job(entry, FaultNone, 0);

    // Failed channel 0 and a short frame past it
    entry = make_job(33, 0, 32, 10, 4);
    entry.fail_channel = 1;
    add_job(entry, FaultEarlyTlast, 11);
    add_job(make_job(34, 1, 32, 4, 4), FaultNone, 0);

    // Abort in mid-frame, then a clean job
    entry = make_job(35, 0, 32, 60, 8);
    entry.abort_at = 17;
    add_job(entry, FaultNone, 0);
    add_job(make_job(36, 0, 32, 6, 8), FaultNone, 0);

    // Abort once every vector is admitted but before the last one leaves
    entry = make_job(39, 0, 16, 6, 8);
    entry.abort_at = 6;
    add_job(entry, FaultNone, 0);

    // Abort in the start cycle of a job whose frame is missing
    entry = make_job(44, 0, 32, 4, 8);
    entry.abort_at = 0;
    entry.start_delay = 60;
    jobs.push_back(entry);
    add_job(make_job(45, 0, 32, 3, 8), FaultNone, 0);

    // Abort before the frame arrives
    entry = make_job(37, 0, 32, 10, 8);
    entry.abort_at = 0;
    add_job(entry, FaultNone, 0);
    add_job(make_job(38, 0, 16, 6, 8), FaultNone, 0);
    prepare();
    run_case("errors", errors_at_start, 60000);
  endtask

  task automatic case_buffer();
    int unsigned errors_at_start;
    errors_at_start = errors;
    begin_case("buffer full and empty");
    source_percent = 100;
    vec_ready_percent = 0;
    out_percent = 100;
    egress_ready_percent = 100;
    ctx_delay_max = 0;
    add_job(make_job(40, 0, 32, 200, 50), FaultNone, 0);
    add_job(make_job(41, 0, 16, 100, 50), FaultNone, 0);
    prepare();
    repeat (400) @(posedge clk);
    if (u_dut.u_ingress.count_q != BufferBeats || ingress_rsp.tready) begin
      error($sformatf(
            "buffer holds %0d beats with ready %0d while stalled",
            u_dut.u_ingress.count_q,
            ingress_rsp.tready
            ));
    end
    vec_ready_percent = 100;

    // Starve the source so the buffer runs empty in mid-frame
    repeat (20) @(posedge clk);
    source_percent = 3;
    repeat (300) @(posedge clk);
    source_percent = 100;
    run_case("buffer", errors_at_start, 60000);
  endtask

  task automatic case_rate();
    int unsigned errors_at_start;
    longint unsigned span;
    errors_at_start = errors;
    begin_case("one beat a cycle in and out");
    source_percent = 100;
    vec_ready_percent = 100;
    out_percent = 100;
    egress_ready_percent = 100;
    ctx_delay_max = 0;
    add_job(make_job(50, 0, 32, 120, 200), FaultNone, 0);
    prepare();
    run_case("rate", errors_at_start, 20000);
    span = last_vec_cycle - first_vec_cycle + 1;
    $display("[%0d] 240 vector beats in %0d cycles", cycle, span);
    if (vec_beats_seen != 240 || span != 240) begin
      error("vector beats did not flow one a cycle");
      passed--;
      failed++;
    end
  endtask

  task automatic case_reset();
    int unsigned errors_at_start;
    errors_at_start = errors;
    begin_case("reset in traffic, stale tail after it");
    source_percent = 90;
    vec_ready_percent = 80;
    out_percent = 90;
    egress_ready_percent = 80;
    ctx_delay_max = 5;
    add_job(make_job(60, 0, 32, 80, 10), FaultNone, 0);
    prepare();
    repeat (120) @(posedge clk);
    if (job_index != 0 || vec_count == 0) begin
      error("reset case did not reach mid-traffic");
    end

    // Reset the unit and its peers, then start with a frame's tail
    #1 rst_n = 1'b0;
    beats.delete();
    jobs.delete();
    source_index = 0;
    job_index = 0;
    repeat (3) @(posedge clk);
    add_tail(7);
    add_job(make_job(0, 0, 32, 12, 4), FaultNone, 0);
    add_job(make_job(1, 1, 16, 5, 4), FaultNone, 0);
    prepare();
    run_case("reset", errors_at_start, 20000);
  endtask

  // A priori jobs: admission behind the a priori count, codes 9 to 11 and
  // the check of the ingress frame at a kept prior tag or short stop
  task automatic case_prior();
    int unsigned errors_at_start;
    tb_job_t entry;
    errors_at_start = errors;
    begin_case("a priori admission, codes and the check at the kept stop");
    source_percent = 80;
    vec_ready_percent = 80;
    out_percent = 80;
    egress_ready_percent = 80;
    ctx_delay_max = 6;

    // Slow a priori: admission waits on the count, plain jobs never do
    entry = make_prior_job(70, 32, 30, 10, CodeOk, 0);
    entry.prior_percent = 4;
    add_job(entry, FaultNone, 0);
    add_job(make_job(71, 0, 16, 12, 4), FaultNone, 0);

    // Prior long alone and against stream long
    add_job(make_prior_job(72, 32, 6, 3, CodePriorLong, 0), FaultNone, 0);
    add_job(make_prior_job(73, 16, 6, 3, CodePriorLong, 0), FaultLong, 2);

    // Prior tag: the frame is still sought and vector 0 checked; a clean
    // frame is left for the next job to drop
    entry = make_prior_job(74, 32, 8, 4, CodePriorTag, 0);
    entry.prior_delay = 30;
    add_job(entry, FaultNone, 0);
    add_job(make_job(75, 0, 32, 5, 4), FaultNone, 0);

    // Prior tag against a missing frame, TLAST and a marker inside vector 0
    jobs.push_back(make_prior_job(76, 32, 8, 4, CodePriorTag, 0));
    add_job(make_job(77, 0, 32, 4, 4), FaultNone, 0);
    entry = make_prior_job(78, 32, 8, 4, CodePriorTag, 0);
    entry.prior_delay = 10;
    add_job(entry, FaultTlastInside, 0);
    add_job(make_prior_job(79, 32, 8, 4, CodePriorTag, 0), FaultMarkerInside, 1);

    // Prior short at 5 of two-beat vectors: clean, then a marker on the first
    // beat, TLAST on the first beat and a marker on the second of vector 5
    add_job(make_prior_job(80, 32, 12, 4, CodePriorShort, 5), FaultNone, 0);
    add_job(make_prior_job(81, 32, 12, 4, CodePriorShort, 5), FaultMarkerInside, 10);
    entry = make_prior_job(82, 32, 12, 4, CodePriorShort, 5);
    entry.prior_delay = 60;
    add_job(entry, FaultTlastInside, 10);
    add_job(make_prior_job(83, 32, 12, 4, CodePriorShort, 5), FaultMarkerInside, 11);

    // Prior short at 4 of one-beat vectors: a marker on vector 4, TLAST on
    // vector 4 (short at 5, which loses) and TLAST on vector 3 (short at 4)
    add_job(make_prior_job(84, 16, 10, 5, CodePriorShort, 4), FaultMarkerInside, 4);
    add_job(make_prior_job(85, 16, 10, 5, CodePriorShort, 4), FaultEarlyTlast, 4);
    entry = make_prior_job(86, 16, 10, 5, CodePriorShort, 4);
    entry.prior_delay = 80;
    add_job(entry, FaultEarlyTlast, 3);

    // Prior short raised long after admission reached its stop, and a
    // channel failing at the same stop
    entry = make_prior_job(87, 32, 10, 3, CodePriorShort, 6);
    entry.prior_delay = 300;
    add_job(entry, FaultNone, 0);
    entry = make_prior_job(88, 32, 10, 3, CodePriorShort, 6);
    entry.fail_channel = 2;
    add_job(entry, FaultNone, 0);

    // Prior tag and an abort in the start cycle
    entry = make_prior_job(89, 32, 6, 3, CodePriorTag, 0);
    entry.abort_at = 0;
    entry.prior_delay = 20;
    add_job(entry, FaultNone, 0);

    // Downlink and plain uplink after them
    add_job(make_job(90, 1, 24, 7, 3), FaultNone, 0);
    add_job(make_job(91, 0, 32, 9, 3), FaultNone, 0);
    prepare();
    run_case("a priori", errors_at_start, 60000);
    $display("[%0d] %0d cycles in which admission waited for the a priori count", cycle,
             prior_waits);
    if (prior_waits < 100) begin
      error("admission hardly waited for the a priori count");
      passed--;
      failed++;
    end
  endtask

  // The ingress of the vector at a kept prior short stop arrives late, or not
  // before an abort ends the job
  task automatic case_prior_late();
    int unsigned errors_at_start;
    int unsigned hold;
    tb_job_t entry;
    errors_at_start = errors;
    begin_case("a priori short with the ingress of its stop held back");
    source_percent = 100;
    vec_ready_percent = 100;
    out_percent = 100;
    egress_ready_percent = 100;
    ctx_delay_max = 0;

    // The source stops before vector 3 until an abort has ended the job
    entry = make_prior_job(100, 32, 8, 4, CodePriorShort, 3);
    entry.abort_at = 3;
    entry.abort_delay = 150;
    entry.expected_override = CodeAborted;
    hold = beats.size() + 3 * 2;
    add_job(entry, FaultNone, 0);
    add_job(make_job(101, 0, 32, 4, 4), FaultNone, 0);
    prepare();
    source_limit = hold;
    fork
      begin
        wait (job_index == 1);
        source_limit = '1;
      end
    join_none
    run_case("a priori late ingress, abort", errors_at_start, 20000);

    // The source stops before vector 3 for 300 cycles; the error beat waits
    errors_at_start = errors;
    begin_case("a priori short with the ingress of its stop late");
    entry = make_prior_job(102, 32, 8, 4, CodePriorShort, 3);
    hold = beats.size() + 3 * 2;
    add_job(entry, FaultNone, 0);
    add_job(make_job(103, 0, 32, 4, 4), FaultNone, 0);
    prepare();
    source_limit = hold;
    fork
      begin
        wait (vectors_admitted == 3 && job_index == 0);
        repeat (300) @(posedge clk);
        source_limit = '1;
      end
    join_none
    run_case("a priori late ingress", errors_at_start, 20000);
  endtask

  initial begin
    $display("stream bench, seed %h", rng);
    case_clean();
    case_framing();
    case_errors();
    case_buffer();
    case_rate();
    case_reset();
    case_prior();
    case_prior_late();
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule

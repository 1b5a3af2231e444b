// Job sequencing unit

module kur_job
  import kur_pkg::*;
  import kur_ctrl_pkg::*;
#(
    // verilator lint_off UNUSEDPARAM
    // Job control does not depend on the configuration
    parameter cfg_t Cfg = DefaultCfg
    // verilator lint_on UNUSEDPARAM
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // Assertions sample the reset in their disable condition
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Register unit
    input  regs_to_job_t regs_to_job_i,
    output job_to_regs_t job_to_regs_o,

    // Descriptor fetch
    output logic desc_rd_req_valid_o,
    input logic desc_rd_req_ready_i,
    output dma_rd_req_t desc_rd_req_o,
    input logic desc_rd_beat_valid_i,
    output logic desc_rd_beat_ready_o,
    input dma_rd_beat_t desc_rd_beat_i,

    // Completion write
    output logic cpl_wr_req_valid_o,
    input logic cpl_wr_req_ready_i,
    output dma_wr_req_t cpl_wr_req_o,
    input logic cpl_wr_rsp_valid_i,
    input dma_wr_rsp_t cpl_wr_rsp_i,

    // Active job
    output job_t job_o,
    output logic job_start_o,
    output logic job_active_o,
    output logic job_abort_o,
    output code_e job_code_o,
    output logic [VecIdxW-1:0] job_stop_o,
    output logic [VecIdxW-1:0] job_fetch_limit_o,

    // Error reports
    input logic chan_err_valid_i,
    input err_evt_t chan_err_i,
    input logic pivot_err_valid_i,
    input err_evt_t pivot_err_i,
    input logic stream_err_valid_i,
    input err_evt_t stream_err_i,
    input logic prior_err_valid_i,
    input err_evt_t prior_err_i,

    // Progress and close conditions
    input logic egress_commit_i,
    input logic egress_done_i,
    input logic [VecIdxW-1:0] vectors_admitted_i,
    input logic [VecIdxW-1:0] vectors_emitted_i,
    input logic dma_rd_idle_i,
    input logic preproc_idle_i,
    input logic detect_idle_i,

    // Statistics
    input logic nodes_valid_i,
    input logic [BudgetW-1:0] nodes_used_i,
    input logic sat_valid_i,
    input logic [5:0] sat_count_i
);

  localparam int unsigned NumEvents = 5;
  localparam int unsigned TieEvents = 2;
  localparam int unsigned PriorEvent = 3;
  localparam int unsigned AbortEvent = 4;
  localparam logic [3:0] NoErrorRank = 4'hF;
  localparam logic [RingIdxW-1:0] MinRingSize = 2;

  typedef enum logic [2:0] {
    FetchIdle,
    FetchAddress,
    FetchRequest,
    FetchBeats,
    FetchCheck,
    FetchReady
  } fetch_state_e;

  typedef enum logic [2:0] {
    JobIdle,
    JobRun,
    JobRecord,
    JobCplAddress,
    JobCplRequest,
    JobCplResponse
  } job_state_e;

  // Error candidate: the lower {stop, code} wins
  typedef struct packed {
    logic valid;
    logic [VecIdxW-1:0] stop;
    code_e code;
    logic [VecIdxW-1:0] fault;
    logic [VecIdxW-1:0] fetch_limit;
  } candidate_t;

  fetch_state_e fetch_state_q;
  job_state_e job_state_q;

  // ---------------------------------------------------------------------------
  // Descriptor fetch
  // ---------------------------------------------------------------------------

  logic [RingIdxW-1:0] desc_size;
  logic ring_pending;
  logic fetch_go;
  logic beat_taken;
  logic beat_high_q;
  logic beat_err_q;
  logic [DescW-1:0] desc_q;
  logic [SeqW-1:0] fetch_seq_q;
  logic read_err_q;
  logic desc_advance_q;
  logic [AxiAddrW-1:0] desc_addr_q;

  job_t decoded_job;
  logic decoded_malformed;
  job_t fetched_job;
  code_e fetched_code_q;
  logic job_go;

  assign desc_size = regs_to_job_i.desc_size;
  // Fetch only while both rings are usable, so no job can wait on a
  // completion ring that can never take its record
  assign ring_pending = (desc_size >= MinRingSize) &&
                        (regs_to_job_i.cpl_size >= MinRingSize) &&
                        (regs_to_job_i.desc_head != regs_to_job_i.desc_tail);
  assign fetch_go = (fetch_state_q == FetchIdle) && regs_to_job_i.enable && ring_pending;
  assign beat_taken = desc_rd_beat_valid_i && desc_rd_beat_ready_o;
  assign job_go = (fetch_state_q == FetchReady) && (job_state_q == JobIdle);

  // Step the fetch of one descriptor ahead of the active job
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_state_q <= FetchIdle;
      beat_high_q <= 1'b0;
      beat_err_q <= 1'b0;
      read_err_q <= 1'b0;
      desc_advance_q <= 1'b0;
      fetch_seq_q <= '0;
      desc_addr_q <= '0;
    end else begin
      desc_advance_q <= 1'b0;
      unique case (fetch_state_q)
        // Take the slot offset first and add the base in the next cycle, to keep
        // the 64-bit add away from the register unit's outputs
        FetchIdle: begin
          if (fetch_go) begin
            desc_addr_q <= {
              {(AxiAddrW - RingIdxW - DescShift) {1'b0}}, regs_to_job_i.desc_head, {DescShift{1'b0}}
            };
            fetch_state_q <= FetchAddress;
          end
        end
        FetchAddress: begin
          desc_addr_q   <= regs_to_job_i.desc_base + desc_addr_q;
          fetch_state_q <= FetchRequest;
        end
        FetchRequest: begin
          if (desc_rd_req_ready_i) begin
            beat_high_q <= 1'b0;
            beat_err_q <= 1'b0;
            fetch_state_q <= FetchBeats;
          end
        end
        FetchBeats: begin
          if (beat_taken) begin
            beat_high_q <= 1'b1;
            beat_err_q <= beat_err_q || desc_rd_beat_i.err || (beat_high_q && !desc_rd_beat_i.last);
            if (desc_rd_beat_i.last) begin
              // A burst that ends after other than two beats counts as a read error
              read_err_q <= beat_err_q || desc_rd_beat_i.err || !beat_high_q;
              fetch_seq_q <= regs_to_job_i.next_seq;
              desc_advance_q <= 1'b1;
              fetch_state_q <= FetchCheck;
            end
          end
        end
        FetchCheck: begin
          fetch_state_q <= FetchReady;
        end
        FetchReady: begin
          if (job_go) begin
            fetch_state_q <= FetchIdle;
          end
        end
        default: fetch_state_q <= FetchIdle;
      endcase
    end
  end

  // Capture descriptor beats, low half first. The storage needs no reset,
  // because a job takes its constants only after a fetch has filled it.
  always_ff @(posedge clk_i) begin
    if (beat_taken) begin
      if (beat_high_q) begin
        desc_q[AxiDataW+:AxiDataW] <= desc_rd_beat_i.data;
      end else begin
        desc_q[0+:AxiDataW] <= desc_rd_beat_i.data;
      end
    end
  end

  kur_job_desc u_desc (
      .desc_i(desc_q),
      .seq_i(fetch_seq_q),
      .job_o(decoded_job),
      .malformed_o(decoded_malformed)
  );

  // Check the descriptor once; it is held in place until its job starts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetched_code_q <= CodeOk;
    end else if (fetch_state_q == FetchCheck) begin
      if (read_err_q) begin
        fetched_code_q <= CodeDescReadError;
      end else begin
        fetched_code_q <= decoded_malformed ? CodeMalformed : CodeOk;
      end
    end
  end

  // An unreadable descriptor starts a job with only its sequence number
  always_comb begin
    fetched_job = decoded_job;
    if (fetched_code_q == CodeDescReadError) begin
      fetched_job = '0;
      fetched_job.seq = fetch_seq_q;
    end
  end

  assign desc_rd_req_valid_o = (fetch_state_q == FetchRequest);
  assign desc_rd_req_o = '{addr: desc_addr_q, beats: DmaBeatsW'(DescBeats)};
  assign desc_rd_beat_ready_o = (fetch_state_q == FetchBeats);

  // ---------------------------------------------------------------------------
  // Errors and abort
  // ---------------------------------------------------------------------------

  job_t job_q;
  logic start_q;
  logic active_q;
  logic abort_q;
  logic abort_pending_q;
  logic frozen_q;
  logic kept_q;
  code_e code_q;
  logic [VecIdxW-1:0] stop_q;
  logic [VecIdxW-1:0] fault_q;
  logic [VecIdxW-1:0] fetch_limit_q;

  logic running;
  logic accepting;
  logic open;
  logic tie_open;
  logic abort_hit;
  logic abort_first;
  candidate_t [NumEvents-1:0] candidate;
  logic [NumEvents-1:0] live_open;
  logic [NumEvents-1:0] live_shut;
  logic [VecIdxW+3:0] kept_key;
  logic [NumEvents-1:0] below_key;
  logic [NumEvents-1:0][NumEvents-1:0] beaten;
  logic [NumEvents-1:0] wins_open;
  logic [NumEvents-1:0] wins_shut;
  candidate_t winner_open;
  candidate_t winner_shut;
  candidate_t winner;

  // Events count only while the job runs and its code is not frozen
  assign running = (job_state_q == JobRun);
  assign accepting = running && !frozen_q;
  assign open = accepting && !egress_commit_i;
  assign abort_hit = open && regs_to_job_i.abort_valid &&
                     (regs_to_job_i.abort_seq == job_q.seq[AbortSeqW-1:0]);

  // A channel error may still take a tie from a code above 4 after the error
  // beat, because the frame ends the same way for every failing code
  assign tie_open = running && kept_q && (code_q > CodePivot);

  // Fetch one channel past a stop whose code a channel error can still beat
  function automatic logic [VecIdxW-1:0] fetch_limit_of(logic [VecIdxW-1:0] stop, code_e code,
                                                        logic [VecIdxW-1:0] vectors);
    return ((code > CodePivot) && (stop != vectors)) ? stop + 1'b1 : stop;
  endfunction

  // The abort is merged a cycle after it takes effect, from the registered
  // admitted count. Admission is held in that cycle by job_stop_o.
  always_comb begin
    candidate[0] = '{
        valid: chan_err_valid_i,
        stop: chan_err_i.stop,
        code: chan_err_i.code,
        fault: chan_err_i.fault,
        fetch_limit: chan_err_i.stop
    };
    candidate[1] = '{
        valid: pivot_err_valid_i,
        stop: pivot_err_i.stop,
        code: pivot_err_i.code,
        fault: pivot_err_i.fault,
        fetch_limit: pivot_err_i.stop
    };
    candidate[2] = '{
        valid: stream_err_valid_i,
        stop: stream_err_i.stop,
        code: stream_err_i.code,
        fault: stream_err_i.fault,
        fetch_limit: fetch_limit_of(stream_err_i.stop, stream_err_i.code, job_q.vectors)
    };
    candidate[PriorEvent] = '{
        valid: prior_err_valid_i,
        stop: prior_err_i.stop,
        code: prior_err_i.code,
        fault: prior_err_i.fault,
        fetch_limit: fetch_limit_of(prior_err_i.stop, prior_err_i.code, job_q.vectors)
    };
    candidate[AbortEvent] = '{
        valid: abort_pending_q,
        stop: vectors_admitted_i,
        code: CodeAborted,
        fault: '0,
        fetch_limit: fetch_limit_of(vectors_admitted_i, CodeAborted, job_q.vectors)
    };
  end

  // Form the choice for both values of egress_commit_i, which selects only
  // at the end. It arrives late, at the end of a path through the stream unit.
  always_comb begin
    for (int unsigned i = 0; i < NumEvents; i++) begin
      live_open[i] = candidate[i].valid && accepting;
      live_shut[i] = 1'b0;
    end
    // Channel and pivot errors may still tie at the stop after the commit
    for (int unsigned i = 0; i < TieEvents; i++) begin
      live_shut[i] = candidate[i].valid && tie_open && (candidate[i].stop == stop_q);
      live_open[i] = live_open[i] || live_shut[i];
    end
    live_open[AbortEvent] = candidate[AbortEvent].valid;
    live_shut[AbortEvent] = candidate[AbortEvent].valid;
  end

  assign kept_key = {stop_q, kept_q ? code_q : NoErrorRank};

  // Compare every pair at once so the choice is one comparator deep. Of two
  // equal candidates the lower index goes first.
  always_comb begin
    for (int unsigned i = 0; i < NumEvents; i++) begin
      below_key[i] = ({candidate[i].stop, candidate[i].code} < kept_key);
      for (int unsigned j = 0; j < NumEvents; j++) begin
        if (j == i) begin
          beaten[i][j] = 1'b0;
        end else if (j < i) begin
          beaten[i][j] = ({candidate[j].stop, candidate[j].code} <=
                          {candidate[i].stop, candidate[i].code});
        end else begin
          beaten[i][j] = ({candidate[j].stop, candidate[j].code} <
                          {candidate[i].stop, candidate[i].code});
        end
      end
    end
  end

  // Pick the candidate that no other live one goes before
  function automatic logic [NumEvents-1:0] choose(logic [NumEvents-1:0] live_events,
                                                  logic [NumEvents-1:0] below,
                                                  logic [NumEvents-1:0][NumEvents-1:0] order);
    logic [NumEvents-1:0] chosen;
    for (int unsigned i = 0; i < NumEvents; i++) begin
      chosen[i] = live_events[i] && below[i] && ((live_events & order[i]) == '0);
    end
    return chosen;
  endfunction

  // Take the fields of the chosen candidate; valid marks a choice
  function automatic candidate_t take(candidate_t [NumEvents-1:0] events,
                                      logic [NumEvents-1:0] chosen);
    candidate_t taken;
    taken = '0;
    for (int unsigned i = 0; i < NumEvents; i++) begin
      if (chosen[i]) begin
        taken = events[i];
      end
    end
    taken.valid = (chosen != '0);
    return taken;
  endfunction

  assign wins_open = choose(live_open, below_key, beaten);
  assign wins_shut = choose(live_shut, below_key, beaten);
  assign winner_open = take(candidate, wins_open);
  assign winner_shut = take(candidate, wins_shut);

  assign winner = egress_commit_i ? winner_shut : winner_open;

  // The admitted count never exceeds the kept stop, so the abort is first
  // unless a kept error sits exactly at the count with a code up to 8. An a
  // priori code at the count loses the tie to the abort.
  assign abort_first = abort_pending_q &&
      !(kept_q && (stop_q == vectors_admitted_i) && (code_q <= CodeAborted));

  // ---------------------------------------------------------------------------
  // Job sequence
  // ---------------------------------------------------------------------------

  logic done_seen_q;
  logic close_ready;
  logic [CounterW-1:0] nodes_q;
  logic [CounterW-1:0] saturated_q;
  logic [VecIdxW-1:0] emitted_q;
  logic [VecIdxW-1:0] emitted_last_q;
  logic vector_out;
  cpl_record_t record;
  logic [AxiAddrW-1:0] cpl_addr_q;
  logic [RingIdxW-1:0] cpl_next_tail;
  logic cpl_ring_full;
  logic cpl_done;

  assign cpl_done = (job_state_q == JobCplResponse) && cpl_wr_rsp_valid_i;
  assign close_ready = done_seen_q && dma_rd_idle_i && preproc_idle_i && detect_idle_i;

  // A ring of fewer than two entries never has room
  assign cpl_next_tail = (regs_to_job_i.cpl_tail == regs_to_job_i.cpl_size - 1'b1) ?
      '0 : regs_to_job_i.cpl_tail + 1'b1;
  assign cpl_ring_full = (regs_to_job_i.cpl_size < MinRingSize) ||
                         (cpl_next_tail == regs_to_job_i.cpl_head);

  // Start, run, close and write the completion record
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_state_q <= JobIdle;
      job_q <= '0;
      start_q <= 1'b0;
      active_q <= 1'b0;
      abort_q <= 1'b0;
      abort_pending_q <= 1'b0;
      frozen_q <= 1'b0;
      kept_q <= 1'b0;
      code_q <= CodeOk;
      stop_q <= '0;
      fault_q <= '0;
      fetch_limit_q <= '0;
      done_seen_q <= 1'b0;
      emitted_q <= '0;
      cpl_addr_q <= '0;
    end else begin
      start_q <= 1'b0;
      abort_pending_q <= abort_hit;

      unique case (job_state_q)
        JobIdle: begin
          if (job_go) begin
            job_q <= fetched_job;
            start_q <= 1'b1;
            active_q <= 1'b1;
            abort_q <= 1'b0;
            frozen_q <= 1'b0;
            done_seen_q <= 1'b0;
            fault_q <= '0;
            code_q <= fetched_code_q;
            kept_q <= (fetched_code_q != CodeOk);
            stop_q <= (fetched_code_q != CodeOk) ? '0 : fetched_job.vectors;
            fetch_limit_q <= (fetched_code_q != CodeOk) ? '0 : fetched_job.vectors;
            job_state_q <= JobRun;
          end
        end
        JobRun: begin
          if (winner.valid) begin
            kept_q <= 1'b1;
            code_q <= winner.code;
            stop_q <= winner.stop;
            fault_q <= winner.fault;
            fetch_limit_q <= winner.fetch_limit;
          end
          if (abort_hit) begin
            abort_q <= 1'b1;
          end
          if (egress_commit_i) begin
            frozen_q <= 1'b1;
          end
          if (egress_done_i) begin
            done_seen_q <= 1'b1;
          end
          if (close_ready) begin
            emitted_q   <= vectors_emitted_i;
            job_state_q <= JobRecord;
          end
        end
        // Add the ring base a cycle after the slot offset, as for descriptors
        JobRecord: begin
          if (!cpl_ring_full) begin
            cpl_addr_q <= {
              {(AxiAddrW - RingIdxW - CplShift) {1'b0}}, regs_to_job_i.cpl_tail, {CplShift{1'b0}}
            };
            job_state_q <= JobCplAddress;
          end
        end
        JobCplAddress: begin
          cpl_addr_q  <= regs_to_job_i.cpl_base + cpl_addr_q;
          job_state_q <= JobCplRequest;
        end
        JobCplRequest: begin
          if (cpl_wr_req_ready_i) begin
            job_state_q <= JobCplResponse;
          end
        end
        JobCplResponse: begin
          if (cpl_done) begin
            active_q <= 1'b0;
            abort_q <= 1'b0;
            job_state_q <= JobIdle;
          end
        end
        default: job_state_q <= JobIdle;
      endcase
    end
  end

  // The emitted count rises by one in the cycle a vector's last beat is accepted
  assign vector_out = (job_state_q == JobRun) && !start_q && (vectors_emitted_i != emitted_last_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      emitted_last_q <= '0;
    end else begin
      emitted_last_q <= vectors_emitted_i;
    end
  end

  // Per-job statistics
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nodes_q <= '0;
      saturated_q <= '0;
    end else if (job_go) begin
      nodes_q <= '0;
      saturated_q <= '0;
    end else if (job_state_q == JobRun) begin
      if (nodes_valid_i) begin
        nodes_q <= nodes_q + CounterW'(nodes_used_i);
      end
      if (sat_valid_i) begin
        saturated_q <= saturated_q + CounterW'(sat_count_i);
      end
    end
  end

  // Completion record
  always_comb begin
    record = '0;
    record.seq = job_q.seq;
    record.tag = job_q.tag;
    record.code = 8'(code_q);
    record.flags[CplFlagsDirBit] = job_q.dir;
    record.flags[CplFlagsPriorBit] = job_q.prior;
    record.flags[CplFlagsPosteriorBit] = job_q.prior && job_q.posterior;
    record.fault = 32'(fault_q);
    record.emitted = 32'(emitted_q);
    record.nodes = nodes_q;
    record.saturated = saturated_q;
  end

  assign cpl_wr_req_valid_o = (job_state_q == JobCplRequest);
  assign cpl_wr_req_o = '{addr: cpl_addr_q, data: record};

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------

  assign job_o = job_q;
  assign job_start_o = start_q;
  assign job_active_o = active_q;
  assign job_abort_o = abort_q;

  // Show a pending abort at once, so no vector is admitted in its merge cycle
  // and no frame ends with the old code. The admitted count never exceeds the
  // kept stop, so the count is the stop whichever code wins.
  assign job_stop_o = abort_pending_q ? vectors_admitted_i : stop_q;

  // Show a pending abort in the code without its tie against the kept stop,
  // which keeps the count compare off the loop through the stream unit's
  // commit. The two differ only where a kept code of 1 to 8 wins the tie, and
  // every reader tells only OK and codes 9 and 10 from the rest.
  assign job_code_o = abort_pending_q ? CodeAborted : code_q;
  assign job_fetch_limit_o = abort_first ? candidate[AbortEvent].fetch_limit : fetch_limit_q;

  always_comb begin
    job_to_regs_o = '0;
    job_to_regs_o.busy = active_q;
    job_to_regs_o.fetched = (fetch_state_q != FetchIdle);
    job_to_regs_o.cpl_full = (job_state_q == JobRecord) && cpl_ring_full;
    job_to_regs_o.active_seq = job_q.seq;
    job_to_regs_o.desc_advance = desc_advance_q;
    job_to_regs_o.cpl_valid = cpl_done;
    job_to_regs_o.cpl_err = cpl_wr_rsp_i.err;
    job_to_regs_o.cpl_code = code_q;
    job_to_regs_o.vector_out = vector_out;
    job_to_regs_o.nodes_valid = nodes_valid_i;
    job_to_regs_o.nodes_used = nodes_used_i;
    job_to_regs_o.sat_valid = sat_valid_i;
    job_to_regs_o.sat_count = sat_count_i;
  end

`ifndef SYNTHESIS
  logic desc_stall;
  logic cpl_stall;
  logic settled;
  logic stream_code_ok;
  logic prior_code_ok;
  logic [NumEvents-1:0] live;
  logic [NumEvents-1:0] below_kept;

  code_e merged_code;

  assign desc_stall = desc_rd_req_valid_o && !desc_rd_req_ready_i;
  assign cpl_stall = cpl_wr_req_valid_o && !cpl_wr_req_ready_i;
  assign settled = job_active_o && !job_start_o;
  assign stream_code_ok = stream_err_i.code inside {CodeStreamTag, CodeStreamShort, CodeStreamLong};
  assign prior_code_ok = prior_err_i.code inside {CodePriorTag, CodePriorShort, CodePriorLong};
  assign merged_code = abort_first ? CodeAborted : code_q;

  // Live events that go before the kept code, for the abort order check
  assign live = egress_commit_i ? live_shut : live_open;
  assign below_kept = live & below_key;

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // DMA client handshakes
  assert property (desc_stall |=> desc_rd_req_valid_o && $stable(desc_rd_req_o))
  else $error("kur_job: descriptor request changed before it was taken");

  assert property (desc_rd_beat_valid_i |-> fetch_state_q == FetchBeats)
  else $error("kur_job: descriptor beat with no fetch outstanding");

  assert property (beat_taken |-> desc_rd_beat_i.last == beat_high_q)
  else $error("kur_job: descriptor burst is not two beats");

  assert property (cpl_stall |=> cpl_wr_req_valid_o && $stable(cpl_wr_req_o))
  else $error("kur_job: completion request changed before it was taken");

  assert property (cpl_wr_rsp_valid_i |-> job_state_q == JobCplResponse)
  else $error("kur_job: completion response with no write outstanding");

  // One job at a time, constant while it runs
  assert property (job_start_o |-> !$past(job_active_o) && job_active_o)
  else $error("kur_job: job started while another was active");

  assert property (settled |-> $stable(job_o))
  else $error("kur_job: job constants changed during the job");

  // Stop position and fetch limit only fall; once frozen, only a channel
  // error tying at the stop changes the code
  assert property (settled |-> job_stop_o <= $past(job_stop_o))
  else $error("kur_job: stop position increased within a job");

  assert property (settled |-> job_fetch_limit_o <= $past(job_fetch_limit_o))
  else $error("kur_job: fetch limit increased within a job");

  assert property (job_active_o |-> job_stop_o <= job_o.vectors)
  else $error("kur_job: stop position past the vector count");

  assert property (job_active_o |->
                   (job_fetch_limit_o == job_stop_o) ||
                   ((job_fetch_limit_o == job_stop_o + 1'b1) && (job_code_o > CodePivot)))
  else $error("kur_job: fetch limit other than the stop or one past it");

  assert property (job_active_o && frozen_q |=> !job_active_o || $stable(
      job_stop_o
  ) && ($stable(
      job_code_o
  ) || job_code_o inside {CodeChanReadError, CodePivot}))
  else $error("kur_job: code or stop changed after the last beat was presented");

  assert property (job_abort_o |=> job_abort_o || !job_active_o)
  else $error("kur_job: abort dropped before the job closed");

  // Error reports name a code their unit raises
  assert property (chan_err_valid_i |-> chan_err_i.code == CodeChanReadError)
  else $error("kur_job: channel error with another code");

  assert property (pivot_err_valid_i |-> pivot_err_i.code == CodePivot)
  else $error("kur_job: pivot error with another code");

  assert property (stream_err_valid_i |-> stream_code_ok)
  else $error("kur_job: stream error with another code");

  assert property (prior_err_valid_i |-> prior_code_ok)
  else $error("kur_job: a priori error with another code");

  assert property (prior_err_valid_i && job_active_o && !job_start_o |-> job_o.prior)
  else $error("kur_job: a priori error in a job without the a priori flag");

  // The admitted count is registered and clears after the start cycle; the
  // emitted count reads zero in it
  assert property (job_start_o |=> vectors_admitted_i == '0)
  else $error("kur_job: admitted count not cleared at the job start");

  assert property (job_start_o |-> vectors_emitted_i == '0)
  else $error("kur_job: emitted count not cleared at the job start");

  // No vector is admitted while an abort is merged, so the stop taken from
  // the count never falls below the admitted vectors
  assert property (abort_pending_q |-> abort_first == below_kept[AbortEvent])
  else $error("kur_job: abort order differs from the candidate compare");

  // The code shown tells OK and the kept a priori codes as the merged one does
  assert property (((job_code_o == CodeOk) == (merged_code == CodeOk)) &&
                   ((job_code_o inside {CodePriorTag, CodePriorShort}) ==
                    (merged_code inside {CodePriorTag, CodePriorShort})))
  else $error("kur_job: shown code differs in class from the merged code");

  assert property (abort_pending_q |=> $stable(vectors_admitted_i))
  else $error("kur_job: vector admitted while an abort was merged");

  assert property (job_state_q == JobRun && !job_start_o |-> vectors_admitted_i <= job_stop_o)
  else $error("kur_job: a vector at or past the stop position was admitted");

  assert property (egress_done_i && job_state_q == JobRun |-> frozen_q || egress_commit_i)
  else $error("kur_job: egress done before the last beat was presented");

  assert property (vector_out |-> vectors_emitted_i == emitted_last_q + 1'b1)
  else $error("kur_job: emitted count moved by other than one");

  // Nothing of a job runs once its close condition has held
  assert property (job_state_q != JobRun |-> preproc_idle_i && detect_idle_i)
  else $error("kur_job: preprocessing or detection busy after the close");
`endif

endmodule

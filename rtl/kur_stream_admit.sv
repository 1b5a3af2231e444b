// Ingress framing and vector admission

module kur_stream_admit
  import kur_pkg::*;
#(
    parameter cfg_t Cfg = DefaultCfg,
    parameter int unsigned CountW = 9
) (
    input logic clk_i,
    input logic rst_ni,
    input dir_e job_dir_i,
    input logic [AntennaCountW-1:0] job_antennas_i,
    input logic [VecIdxW-1:0] job_vectors_i,
    input logic [15:0] job_group_i,
    input logic [StreamTagW-1:0] job_tag_i,
    input logic job_prior_i,
    input logic job_start_i,
    input logic job_active_i,
    input code_e job_code_i,
    input logic [VecIdxW-1:0] job_stop_i,
    input logic [VecIdxW-1:0] prior_count_i,
    input logic [CountW-1:0] count_i,
    input logic head_last_i,
    input ingress_user_t head_user_i,
    input logic next_last_i,
    input logic next_start_i,
    output logic pop_o,
    output logic read_o,
    input logic [IngressDataW-1:0] read_data_i,
    output logic err_valid_o,
    output err_evt_t err_o,
    output logic err_raised_o,
    output logic stop_check_o,
    input ctx_status_t [NumContexts-1:0] ctx_status_i,
    output logic admit_valid_o,
    output logic [CtxW-1:0] admit_ctx_o,
    output logic vec_valid_o,
    input logic vec_ready_i,
    output vec_beat_t vec_o,
    output logic [VecIdxW-1:0] admitted_o
);

  typedef enum logic [1:0] {
    StateIdle,
    StateSeek,
    StateFrame,
    StateSecond
  } state_e;

  // Metadata of the beat in the output register; its data is the RAM output
  typedef struct packed {
    logic [VecIdxW-1:0] seq;
    logic [CtxW-1:0] ctx;
    logic first;
    logic last;
  } beat_meta_t;

  state_e state_q;
  state_e state_next;
  logic end_after_q;
  logic end_after_next;
  logic two_beats_q;
  logic [StreamTagW-1:0] tag_q;
  logic [VecIdxW-1:0] last_vector_q;
  logic [15:0] group_last_q;
  logic [VecIdxW-1:0] vector_q;
  logic [VecIdxW-1:0] vector_plus_one;
  logic [15:0] group_pos_q;
  logic [ChanIdxW-1:0] channel_q;
  logic [CtxW-1:0] ctx;
  ctx_status_t status;
  logic ctx_ok;
  logic stop_open;
  logic prior_kept;
  logic prior_ready;
  logic has_head;
  logic has_next;
  logic pipe_ready;
  logic [StreamTagW-1:0] distance;
  logic frame_end;
  logic last_vector;
  logic admit;
  logic err_fire;
  err_evt_t err_next;
  logic err_raised_q;
  logic err_valid_q;
  err_evt_t err_q;
  logic vec_valid_q;
  beat_meta_t meta_q;

  assign ctx = channel_q[CtxW-1:0];
  assign status = ctx_status_i[ctx];
  assign ctx_ok = status.published && !status.failed && (status.channel == channel_q);
  assign stop_open = (vector_q < job_stop_i);
  assign prior_ready = !job_prior_i || (vector_q < prior_count_i);
  assign has_head = (count_i != '0);
  assign has_next = (count_i > CountW'(1));
  assign pipe_ready = !vec_valid_q || vec_ready_i;
  assign distance = tag_q - head_user_i.tag;
  assign frame_end = two_beats_q ? next_last_i : head_last_i;
  assign last_vector = (vector_q == last_vector_q);
  assign vector_plus_one = vector_q + 1'b1;

  // While an a priori tag or short error is kept, the vector at the stop is
  // still checked, so that a stream error there can take the tie
  assign prior_kept = (job_code_i == CodePriorTag) || (job_code_i == CodePriorShort);

  // Framing and admission decision for the beat at the head
  always_comb begin
    state_next = state_q;
    end_after_next = end_after_q;
    pop_o = 1'b0;
    read_o = 1'b0;
    admit = 1'b0;
    err_fire = 1'b0;
    err_next = '{code: CodeStreamShort, stop: vector_q, fault: vector_q};

    unique case (job_active_i ? state_q : StateIdle)
      StateSeek: begin
        if (!stop_open && !prior_kept) begin
          state_next = StateIdle;
        end else if (has_head) begin
          if (!head_user_i.start) begin
            pop_o = 1'b1;
          end else if (distance == '0) begin
            state_next = StateFrame;
          end else if (!distance[StreamTagW-1]) begin
            // Marker of an earlier job: drop it with the rest of its frame
            pop_o = 1'b1;
          end else begin
            // Marker of a later job: leave it for that job
            err_fire   = 1'b1;
            err_next   = '{code: CodeStreamTag, stop: '0, fault: '0};
            state_next = StateIdle;
          end
        end
      end

      StateFrame: begin
        if (!stop_open && !prior_kept) begin
          state_next = StateIdle;
        end else if (has_head) begin
          if (head_user_i.start && (vector_q != '0)) begin
            err_fire   = 1'b1;
            state_next = StateIdle;
          end else if (two_beats_q && head_last_i) begin
            err_fire = 1'b1;
            pop_o = 1'b1;
            state_next = StateIdle;
          end else if (!two_beats_q || has_next) begin
            if (two_beats_q && next_start_i) begin
              err_fire = 1'b1;
              pop_o = 1'b1;
              state_next = StateIdle;
            end else if (!stop_open) begin
              // Check passed: leave the vector and the rest of the frame
              state_next = StateIdle;
            end else if (ctx_ok && pipe_ready && prior_ready) begin
              admit  = 1'b1;
              read_o = 1'b1;
              pop_o  = 1'b1;
              if (last_vector && !frame_end) begin
                err_fire = 1'b1;
                err_next = '{code: CodeStreamLong, stop: job_vectors_i, fault: job_vectors_i};
              end else if (!last_vector && frame_end) begin
                err_fire = 1'b1;
                err_next = '{code: CodeStreamShort, stop: vector_plus_one, fault: vector_plus_one};
              end
              if (two_beats_q) begin
                end_after_next = last_vector || frame_end;
                state_next = StateSecond;
              end else if (last_vector || frame_end) begin
                state_next = StateIdle;
              end
            end
          end
        end
      end

      StateSecond: begin
        if (pipe_ready) begin
          read_o = 1'b1;
          pop_o = 1'b1;
          state_next = end_after_q ? StateIdle : StateFrame;
        end
      end

      default: begin
        state_next = StateIdle;
      end
    endcase
  end

  // Job constants, counters and state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StateIdle;
      end_after_q <= 1'b0;
      two_beats_q <= 1'b0;
      tag_q <= '0;
      last_vector_q <= '0;
      group_last_q <= '0;
      vector_q <= '0;
      group_pos_q <= '0;
      channel_q <= '0;
      err_raised_q <= 1'b0;
    end else if (job_start_i) begin
      // A job ended before it started sends only its error beat
      state_q <= ((job_code_i != CodeOk) && (job_stop_i == '0)) ? StateIdle : StateSeek;
      end_after_q <= 1'b0;
      two_beats_q <= (job_dir_i == DirUplink) && (job_antennas_i > AntennaCountW'(AntennasPerBeat));
      tag_q <= job_tag_i;
      last_vector_q <= job_vectors_i - 1'b1;
      group_last_q <= job_group_i - 1'b1;
      vector_q <= '0;
      group_pos_q <= '0;
      channel_q <= '0;
      err_raised_q <= 1'b0;
    end else begin
      state_q <= job_active_i ? state_next : StateIdle;
      end_after_q <= end_after_next;
      if (err_fire) begin
        err_raised_q <= 1'b1;
      end
      if (admit) begin
        vector_q <= vector_plus_one;
        if (group_pos_q == group_last_q) begin
          group_pos_q <= '0;
          channel_q   <= channel_q + 1'b1;
        end else begin
          group_pos_q <= group_pos_q + 1'b1;
        end
      end
    end
  end

  // Error report
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
      err_q <= '0;
    end else begin
      err_valid_q <= err_fire && !job_start_i;
      if (err_fire) begin
        err_q <= err_next;
      end
    end
  end

  // Output register; the RAM holds its read data while the register stalls
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vec_valid_q <= 1'b0;
      meta_q <= '0;
    end else begin
      if (read_o) begin
        vec_valid_q <= 1'b1;
        if (admit) begin
          meta_q <= '{seq: vector_q, ctx: ctx, first: 1'b1, last: !two_beats_q};
        end else begin
          meta_q.first <= 1'b0;
          meta_q.last  <= 1'b1;
        end
      end else if (vec_ready_i) begin
        vec_valid_q <= 1'b0;
      end
    end
  end

  assign vec_valid_o = vec_valid_q;
  assign vec_o = '{
          seq: meta_q.seq,
          ctx: meta_q.ctx,
          first: meta_q.first,
          last: meta_q.last,
          data: read_data_i
      };

  assign admit_valid_o = admit;
  assign admit_ctx_o = ctx;
  assign admitted_o = vector_q;

  assign err_valid_o = err_valid_q;
  assign err_o = err_q;
  assign err_raised_o = err_raised_q;

  // Hold the error beat until the check has ended and a stream error it
  // raised has replaced the kept code
  assign stop_check_o = prior_kept && ((state_q != StateIdle) || err_raised_q);

`ifndef SYNTHESIS
  logic vec_stall;

  assign vec_stall = vec_valid_o && !vec_ready_i;

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  initial
    assert (Cfg.num_contexts == NumContexts)
    else $fatal(1, "kur_stream_admit: context count differs from the package");

  // Admission only of published channels and below the stop
  assert property (admit |-> ctx_ok && (vector_q < job_stop_i) && job_active_i)
  else $error("kur_stream_admit: vector admitted without its context or past the stop");

  assert property (admit && job_prior_i |-> vector_q < prior_count_i)
  else $error("kur_stream_admit: vector admitted before its a priori was whole");

  // Only an a priori job keeps an a priori code
  assert property (job_active_i && !job_start_i && !job_prior_i |-> !prior_kept)
  else $error("kur_stream_admit: a priori code kept in a job without the flag");

  assert property (job_active_i && !job_start_i |-> vector_q <= job_vectors_i)
  else $error("kur_stream_admit: more vectors than the job holds");

  // One stream error per job at most
  assert property (err_fire |-> !err_raised_q)
  else $error("kur_stream_admit: second stream error in one job");

  // Downstream handshake
  assert property (vec_stall |=> $stable({vec_valid_o, vec_o}))
  else $error("kur_stream_admit: vector beat changed before it was accepted");

  assert property (job_start_i |-> !vec_valid_q)
  else $error("kur_stream_admit: job started with a vector beat of the last job");

  assert property (read_o |-> pop_o && has_head && pipe_ready)
  else $error("kur_stream_admit: read without a buffered beat or room");
`endif

endmodule

// Engine model for the dispatch bench

module kur_engine_bfm
  import kur_pkg::*;
  import kur_dispatch_tb_pkg::*;
#(
    parameter int unsigned Index = 0,
    parameter int unsigned Paths = 6,
    parameter longint unsigned Seed = 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic start_valid_i,
    output logic start_ready_o,
    input tse_start_t start_i,
    output logic res_valid_o,
    input logic res_ready_i,
    output res_beat_t res_o
);

  typedef struct {
    int unsigned seq;
    int unsigned slot;
    int unsigned ctx;
    int unsigned cap;
    longint unsigned finish;
  } run_t;

  run_t running[$];
  run_t finished[$];
  run_t current;
  int unsigned beat;
  int unsigned beats;
  bit sending;
  longint unsigned state;

  function automatic res_beat_t make_beat(run_t run, int unsigned index, int unsigned count);
    res_beat_t value;
    value = '0;
    value.slot = SlotW'(run.slot);
    value.ctx = CtxW'(run.ctx);
    value.nodes = BudgetW'(run.cap < want[run.seq] ? run.cap : want[run.seq]);
    value.first = (index == 0);
    value.last = (index == count - 1);
    value.empty = empty[run.seq];
    for (int lane = 0; lane < ResultBitsPerBeat; lane++) begin
      value.hyp[lane] = hyp[run.seq][index*ResultBitsPerBeat+lane];
      value.has_counter[lane] = has_counter[run.seq][index*ResultBitsPerBeat+lane];
      value.diff[lane] = diff[run.seq][index*ResultBitsPerBeat+lane];
    end
    return value;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running.delete();
      finished.delete();
      sending = 1'b0;
      start_ready_o <= 1'b0;
      res_valid_o   <= 1'b0;
      state = (Seed + traffic_seed) * 2654435761 + Index + 1;
    end else begin
      // Take a hand-off
      if (start_valid_i && start_ready_o) begin
        run_t run;
        int unsigned latency;
        run.seq  = int'(start_i.seq);
        run.slot = int'(start_i.slot);
        run.ctx  = int'(start_i.ctx);
        run.cap  = int'(start_i.cap);
        check(run.seq == next_handoff, $sformatf(
              "engine %0d: vector %0d handed off, expected %0d", Index, run.seq, next_handoff));
        next_handoff++;
        check(run.cap == cap[run.seq], $sformatf(
              "vector %0d: cap %0d, model %0d", run.seq, run.cap, cap[run.seq]));
        check(run.slot == run.seq % 128 && run.ctx == vec_ctx[run.seq] && start_i.z == vector_z(
              run.seq), $sformatf("vector %0d: hand-off payload differs", run.seq));
        // A priori fields from the FIFO head, zero in a plain job
        if (prior_job) begin
          check(start_i.la == prior_row(run.seq) && start_i.a_max == LlrMagW'(prior_max[run.seq]),
                $sformatf("vector %0d: a priori LLRs or A_max differ from the FIFO head", run.seq));
        end else begin
          check(start_i.la == '0 && start_i.a_max == '0, $sformatf(
                "vector %0d: plain job handed off a priori LLRs", run.seq));
        end
        // Mostly short runs, with a few long ones that hold their slots
        if (full_rate) begin
          latency = 6 + next_random(state) % 20;
        end else if (chance(state, 3)) begin
          latency = 200 + next_random(state) % 400;
        end else begin
          latency = 6 + next_random(state) % 90;
        end
        run.finish = cycle + latency;
        running.push_back(run);
      end

      // Move finished runs to the result queue
      for (int index = 0; index < running.size(); index++) begin
        if (running[index].finish <= cycle) begin
          finished.push_back(running[index]);
          running.delete(index);
          break;
        end
      end

      // Offer a path when one is free
      start_ready_o <= (running.size() + finished.size() < Paths) && (full_rate || chance(
          state, 60
      ));

      // Send result beats, sometimes with gaps inside a record
      if (res_valid_o && res_ready_i) begin
        beat++;
        if (beat == beats) begin
          sending = 1'b0;
        end
      end
      if (!res_valid_o || res_ready_i) begin
        if (!sending && finished.size() != 0 && (full_rate || chance(state, 70))) begin
          current = finished.pop_front();
          beats = (bits_per_vector + ResultBitsPerBeat - 1) / ResultBitsPerBeat;
          beat = 0;
          sending = 1'b1;
        end
        if (sending && (full_rate || chance(state, 80))) begin
          res_valid_o <= 1'b1;
          res_o <= make_beat(current, beat, beats);
        end else begin
          res_valid_o <= 1'b0;
        end
      end
    end
  end

endmodule

// Gram and Cholesky unit

module kur_gram_chol
  import kur_pkg::*;
  import kur_chol_pkg::*;
#(
    // verilator lint_off UNUSEDPARAM
    // Sizes follow the package maximums, which the configuration does not change
    parameter cfg_t Cfg = DefaultCfg
    // verilator lint_on UNUSEDPARAM
) (
    input  logic                      clk_i,
    // verilator lint_off SYNCASYNCNET
    // The reset also gates the assertions at the end of the module
    input  logic                      rst_ni,
    // verilator lint_on SYNCASYNCNET
    // verilator lint_off UNUSEDSIGNAL
    // Only the sizes, modulations, direction, scales and threshold of the job are used
    input  job_t                      job_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                      job_start_i,
    input  logic       [ VecIdxW-1:0] job_stop_i,
    input  logic                      start_valid_i,
    output logic                      start_ready_o,
    input  logic       [    CtxW-1:0] start_ctx_i,
    input  logic       [ChanIdxW-1:0] start_channel_i,
    input  logic       [ VecIdxW-1:0] start_first_i,
    output logic                      h_rd_valid_o,
    input  logic                      h_rd_ready_i,
    output h_rd_req_t                 h_rd_o,
    input  logic                      h_data_valid_i,
    input  logic       [   HRowW-1:0] h_data_i,
    output logic                      row_valid_o,
    output ctx_bcast_t                row_o,
    output logic                      done_valid_o,
    output logic                      done_failed_o,
    output logic                      err_valid_o,
    output err_evt_t                  err_o
);

  typedef enum logic [3:0] {
    StIdle,
    StGram,
    StGramDrain,
    StDiag,
    StExp,
    StEntries,
    StStep,
    StRoot,
    StPublish,
    StFail,
    StStop
  } state_e;

  localparam int unsigned RowBuffer = 4;
  localparam int unsigned CreditW = $clog2(RowBuffer + 1);
  // The squarers land the diagonal update in cycle 10 of a step, just before
  // the next pivot select reads it, so a step cannot be shorter than 11 cycles
  localparam int unsigned StepCycles = 11;
  localparam int unsigned StepW = $clog2(StepCycles);
  localparam int unsigned DrainCycles = 3;

  typedef logic signed [RW-1:0] r_t;

  state_e state_q;
  logic [CtxW-1:0] ctx_q;
  logic [ChanIdxW-1:0] channel_q;
  logic [VecIdxW-1:0] first_q;
  logic stop;
  logic [LayerCountW-1:0] layers;
  logic [LayerW-1:0] last_layer;
  logic [PhaseW-1:0] gram_last_phase;
  logic const_busy;
  float_t scale_job;
  float_t weight_job;
  float_t clip_job;

  assign layers = job_i.layers;
  assign last_layer = LayerW'(layers - 1'b1);
  assign gram_last_phase = (layers > LayerCountW'(4)) ? PhaseW'(1) : PhaseW'(0);
  // Register the stop decision, taking the new channel's position at its start
  logic stop_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stop_q <= 1'b0;
    end else if (state_q == StIdle) begin
      stop_q <= (start_first_i >= job_stop_i);
    end else begin
      stop_q <= (first_q >= job_stop_i);
    end
  end

  assign stop = stop_q;

  // Job constants
  kur_chol_const u_const (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .start_i(job_start_i),
      .n0_i(job_i.n0),
      .llr_scale_i(job_i.llr_scale),
      .llr_clip_i(job_i.llr_clip),
      .busy_o(const_busy),
      .scale_o(scale_job),
      .weight_o(weight_job),
      .clip_o(clip_job)
  );

  // Accept no channel in reset or in the cycle it ends
  logic active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  logic publish_end_q;

  // Take the next channel only once the previous done is out, because done
  // carries no context and the context store pairs it with the last start
  assign start_ready_o = active_q && (state_q == StIdle) && !const_busy && !job_start_i
                       && !publish_end_q;

  // ---------------------------------------------------------------------------
  // Row reads
  // ---------------------------------------------------------------------------

  logic [AntennaCountW-1:0] read_count_q;
  logic [AntennaCountW-1:0] row_count_q;
  logic [CreditW-1:0] credits_q;
  logic read_fire;
  logic row_valid;
  logic row_pop;
  logic [HRowW-1:0] row_data;
  logic buffer_ready;

  logic read_pending_q;

  // Keep a request up once raised, even when a stop arrives
  assign h_rd_valid_o = read_pending_q
                      || ((state_q == StGram) && !stop && (read_count_q < job_i.antennas)
                          && (credits_q < CreditW'(RowBuffer)));
  assign h_rd_o.ctx = ctx_q;
  assign h_rd_o.row = AntennaW'(read_count_q);
  assign read_fire = h_rd_valid_o && h_rd_ready_i;

  kur_fifo #(
      .type_t(logic [HRowW-1:0]),
      .Depth (RowBuffer)
  ) u_rows (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(1'b0),
      .in_valid_i(h_data_valid_i),
      .in_ready_o(buffer_ready),
      .in_i(h_data_i),
      .out_valid_o(row_valid),
      .out_ready_i(row_pop),
      .out_o(row_data)
  );

  logic [PhaseW-1:0] gram_phase_q;
  logic gram_issue;

  assign gram_issue = (state_q == StGram) && !stop && row_valid;
  assign row_pop = row_valid && ((state_q != StGram) || (gram_issue && gram_phase_q == gram_last_phase));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_pending_q <= 1'b0;
    end else begin
      read_pending_q <= h_rd_valid_o && !h_rd_ready_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_count_q <= '0;
      row_count_q  <= '0;
      credits_q    <= '0;
      gram_phase_q <= '0;
    end else begin
      if (state_q == StIdle) begin
        read_count_q <= '0;
        row_count_q  <= '0;
        gram_phase_q <= '0;
      end else begin
        if (read_fire) read_count_q <= read_count_q + 1'b1;
        if (gram_issue) begin
          gram_phase_q <= (gram_phase_q == gram_last_phase) ? '0 : gram_phase_q + 1'b1;
          if (gram_phase_q == gram_last_phase) row_count_q <= row_count_q + 1'b1;
        end
      end
      if (read_fire && !row_pop) begin
        credits_q <= credits_q + 1'b1;
      end else if (!read_fire && row_pop) begin
        credits_q <= credits_q - 1'b1;
      end
    end
  end

  // Unpack a row into Gram operands
  r_cplx_t [Layers-1:0] row_operands;

  always_comb begin
    for (int unsigned layer = 0; layer < Layers; layer++) begin
      row_operands[layer] = '0;
      if (LayerCountW'(layer) < layers) begin
        row_operands[layer].re = RW'($signed(row_data[32*layer+:16]));
        row_operands[layer].im = RW'($signed(row_data[32*layer+16+:16]));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Update array
  // ---------------------------------------------------------------------------

  logic array_clear;
  logic array_restore;
  logic array_inv_init;
  logic load_valid;
  logic [EntryW-1:0] load_index;
  work_cplx_t load_data;
  logic issue_valid;
  logic [PhaseW-1:0] issue_phase;
  logic issue_gram;
  r_cplx_t [Layers-1:0] issue_vec;
  r_cplx_t [Layers-1:0] step_vec;
  r_cplx_t [Layers-1:0] step_inv_row;
  logic square_valid;
  logic square_inv;
  logic [EntryW-1:0] read_index;
  acc_cplx_t read_entry;
  work_t [Layers-1:0] diag;
  logic [LayerW-1:0] pivot;
  work_cplx_t [Layers-1:0] srow;
  work_cplx_t [Layers-1:0] trow;
  logic [Layers-1:0][InvDiagW-1:0] inv_diag;
  logic step_issue;
  logic [PhaseW-1:0] step_phase;
  logic fact2_q;

  kur_chol_array u_array (
      .clk_i(clk_i),
      .clear_i(array_clear),
      .inv_init_i(array_inv_init),
      .restore_i(array_restore),
      .load_valid_i(load_valid),
      .load_index_i(load_index),
      .load_data_i(load_data),
      .issue_valid_i(issue_valid),
      .issue_phase_i(issue_phase),
      .issue_gram_i(issue_gram),
      .vec_i(issue_vec),
      .inv_i(step_inv_row),
      .square_valid_i(square_valid),
      .square_inv_i(square_inv),
      .read_index_i(read_index),
      .read_o(read_entry),
      .diag_o(diag),
      .row_layer_i(pivot),
      .srow_o(srow),
      .trow_o(trow),
      .inv_diag_o(inv_diag)
  );

  assign issue_valid = gram_issue || step_issue;
  assign issue_phase = gram_issue ? gram_phase_q : step_phase;
  assign issue_gram  = gram_issue;
  assign issue_vec   = gram_issue ? row_operands : step_vec;

  // ---------------------------------------------------------------------------
  // Normalization
  // ---------------------------------------------------------------------------

  logic norm_last;
  logic [3:0] drain_q;
  logic signed [BlockExpW-1:0] block_exp;
  logic [ScaleMantW-1:0] scale_mant;
  logic signed [ScaleExpW-1:0] scale_exp;
  logic [ClipW-1:0] clip_dist;
  logic [PriorWeightW-1:0] prior_w;
  logic [Layers-1:0][WeightW-1:0] weight;

  kur_gram_norm u_norm (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .job_i(job_i),
      .diag_pass_i(state_q == StDiag),
      .entry_pass_i(state_q == StEntries),
      .clear_i(state_q == StGramDrain),
      .exp_first_i((state_q == StExp) && (drain_q == 4'd0)),
      .exp_second_i((state_q == StExp) && (drain_q == 4'd1)),
      .scale_job_i(scale_job),
      .weight_job_i(weight_job),
      .clip_job_i(clip_job),
      .read_index_o(read_index),
      .read_entry_i(read_entry),
      .last_o(norm_last),
      .load_valid_o(load_valid),
      .load_index_o(load_index),
      .load_data_o(load_data),
      .weight_o(weight),
      .block_exp_o(block_exp),
      .scale_mant_o(scale_mant),
      .scale_exp_o(scale_exp),
      .clip_dist_o(clip_dist),
      .prior_w_o(prior_w)
  );

  // ---------------------------------------------------------------------------
  // Factorization steps
  // ---------------------------------------------------------------------------

  logic [StepW-1:0] cycle_q;
  logic [LayerW-1:0] level_q;
  logic [Layers-1:0] remaining_q;
  logic [LayerW-1:0] hold_q;
  logic [Layers-1:0] candidate;
  logic pivot_fail;
  r_t diag_r;
  logic [InvRW-1:0] inv_r;
  logic [WeightW-1:0] pivot_weight;
  r_t corr;
  logic [Layers-1:0] pivot_onehot;

  // Keep the held layer back until the last level
  always_comb begin
    for (int unsigned layer = 0; layer < Layers; layer++) begin
      candidate[layer] = remaining_q[layer]
          && !(fact2_q && LayerW'(layer) == hold_q && level_q != last_layer);
    end
  end

  kur_chol_step #(
      .StepW(StepW)
  ) u_step (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .job_i(job_i),
      .step_i(state_q == StStep),
      .cycle_i(cycle_q),
      .second_i(fact2_q),
      .candidate_i(candidate),
      .remaining_i(remaining_q),
      .diag_i(diag),
      .srow_i(srow),
      .trow_i(trow),
      .weight_i(weight),
      .pivot_fail_o(pivot_fail),
      .pivot_o(pivot),
      .issue_o(step_issue),
      .phase_o(step_phase),
      .vec_o(step_vec),
      .inv_row_o(step_inv_row),
      .square_valid_o(square_valid),
      .square_inv_o(square_inv),
      .diag_r_o(diag_r),
      .inv_r_o(inv_r),
      .weight_o(pivot_weight),
      .corr_o(corr)
  );

  assign pivot_onehot = Layers'(1) << pivot;

  // R store, one row per level with columns by layer
  r_cplx_t [Layers-1:0][Layers-1:0] rrow_q;
  r_t [Layers-1:0] rdiag_q;
  logic [Layers-1:0][InvRW-1:0] rinv_q;
  r_t [Layers-1:0] rcorr_q;
  logic [Layers-1:0][WeightW-1:0] rweight_q;
  logic [Layers-1:0][LayerW-1:0] perm_q;

  // Store the level's row and results once they are rounded
  always_ff @(posedge clk_i) begin
    if (state_q == StStep && cycle_q == StepW'(9)) begin
      for (int unsigned layer = 0; layer < Layers; layer++) begin
        rrow_q[level_q][layer] <= step_vec[layer];
      end
      rdiag_q[level_q] <= diag_r;
      rinv_q[level_q] <= inv_r;
      rweight_q[level_q] <= pivot_weight;
      perm_q[level_q] <= pivot;
    end
  end

  // Store e_ll in the last cycle of the step, after the weight product
  always_ff @(posedge clk_i) begin
    if (state_q == StStep && cycle_q == StepW'(StepCycles - 1)) begin
      rcorr_q[level_q] <= corr;
    end
  end

  // Choose the root from the diagonal of the inverse
  typedef struct packed {
    logic valid;
    logic [InvDiagW-1:0] value;
    logic [LayerW-1:0] layer;
  } root_pick_t;

  function automatic root_pick_t root_min(root_pick_t first, root_pick_t second);
    if (!second.valid) return first;
    if (!first.valid) return second;
    if (second.value < first.value) return second;
    return first;
  endfunction

  root_pick_t [3:0] root_pick_q;
  logic [LayerW-1:0] root_layer_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned pair = 0; pair < 4; pair++) begin
      root_pick_q[pair] <= root_min(
          '{
              valid: LayerCountW'(2 * pair) < layers,
              value: inv_diag[2*pair],
              layer: LayerW'(2 * pair)
          },
          '{
              valid: LayerCountW'(2 * pair + 1) < layers,
              value: inv_diag[2*pair+1],
              layer: LayerW'(2 * pair + 1)
          }
      );
    end
    root_layer_q <= root_min(
        root_min(root_pick_q[0], root_pick_q[1]), root_min(root_pick_q[2], root_pick_q[3])
    ).layer;
  end

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------

  logic [LayerW-1:0] publish_level_q;
  logic [Layers-1:0] all_layers;

  assign all_layers = Layers'((1 << layers) - 1);
  assign array_clear = (state_q == StIdle) && start_valid_i && start_ready_o;
  assign array_inv_init = (state_q == StEntries) && norm_last;
  assign array_restore = (state_q == StRoot) && (cycle_q == StepW'(3)) && !fact2_q
                       && (root_layer_q != perm_q[last_layer]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      ctx_q <= '0;
      channel_q <= '0;
      first_q <= '0;
      cycle_q <= '0;
      level_q <= '0;
      remaining_q <= '0;
      hold_q <= '0;
      fact2_q <= 1'b0;
      drain_q <= '0;
      publish_level_q <= '0;
    end else begin
      unique case (state_q)
        StIdle: begin
          if (start_valid_i && start_ready_o) begin
            state_q <= StGram;
            ctx_q <= start_ctx_i;
            channel_q <= start_channel_i;
            first_q <= start_first_i;
            fact2_q <= 1'b0;
          end
        end
        StGram: begin
          drain_q <= '0;
          if (stop) begin
            state_q <= StStop;
          end else if (row_count_q == job_i.antennas) begin
            state_q <= StGramDrain;
          end
        end
        StGramDrain: begin
          drain_q <= drain_q + 1'b1;
          if (stop) begin
            state_q <= StStop;
          end else if (drain_q == 4'(DrainCycles)) begin
            state_q <= StDiag;
          end
        end
        StDiag: begin
          drain_q <= '0;
          if (stop) begin
            state_q <= StStop;
          end else if (norm_last) begin
            state_q <= StExp;
          end
        end
        StExp: begin
          drain_q <= drain_q + 1'b1;
          if (stop) begin
            state_q <= StStop;
          end else if (drain_q == 4'd2) begin
            state_q <= StEntries;
          end
        end
        StEntries: begin
          if (stop) begin
            state_q <= StStop;
          end else if (norm_last) begin
            state_q <= StStep;
            cycle_q <= '0;
            level_q <= '0;
            remaining_q <= all_layers;
          end
        end
        StStep: begin
          cycle_q <= cycle_q + 1'b1;
          if (stop) begin
            state_q <= StStop;
          end else if (pivot_fail) begin
            state_q <= StFail;
          end else if (cycle_q == StepW'(8)) begin
            remaining_q <= remaining_q & ~pivot_onehot;
          end else if (cycle_q == StepW'(StepCycles - 1)) begin
            cycle_q <= '0;
            if (level_q == last_layer) begin
              state_q <= StRoot;
            end else begin
              level_q <= level_q + 1'b1;
            end
          end
        end
        StRoot: begin
          cycle_q <= cycle_q + 1'b1;
          if (stop) begin
            state_q <= StStop;
          end else if (cycle_q == StepW'(3)) begin
            cycle_q <= '0;
            if (fact2_q || root_layer_q == perm_q[last_layer]) begin
              state_q <= StPublish;
              publish_level_q <= '0;
            end else begin
              state_q <= StStep;
              fact2_q <= 1'b1;
              hold_q <= root_layer_q;
              level_q <= '0;
              remaining_q <= all_layers;
            end
          end
        end
        StPublish: begin
          publish_level_q <= publish_level_q + 1'b1;
          if (publish_level_q == last_layer) begin
            state_q <= StIdle;
          end
        end
        StFail: begin
          state_q <= StIdle;
        end
        StStop: begin
          if (credits_q == '0 && !h_rd_valid_o) begin
            state_q <= StIdle;
          end
        end
        default: state_q <= StIdle;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------

  ctx_bcast_t beat;

  always_comb begin
    beat = '0;
    beat.ctx = ctx_q;
    beat.level = publish_level_q;
    beat.last = (publish_level_q == last_layer);
    for (int unsigned level = 0; level < Layers; level++) begin
      if (LayerW'(level) == publish_level_q) begin
        beat.r[level].re = rdiag_q[level];
      end else if (LayerW'(level) > publish_level_q && LayerCountW'(level) < layers) begin
        beat.r[level] = rrow_q[publish_level_q][perm_q[level]];
      end
    end
    beat.inv_r = rinv_q[publish_level_q];
    beat.e = rcorr_q[publish_level_q];
    beat.w = rweight_q[publish_level_q];
    beat.mod = (job_i.dir == DirUplink) ? job_i.mods[perm_q[publish_level_q]] : ModQpsk;
    beat.layer = perm_q[publish_level_q];
    beat.block_exp = block_exp;
    beat.scale_mant = scale_mant;
    beat.scale_exp = scale_exp;
    beat.clip_dist = clip_dist;
    beat.prior_w = prior_w;
    beat.beta = job_i.beta;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_valid_o   <= 1'b0;
      publish_end_q <= 1'b0;
      done_valid_o  <= 1'b0;
      done_failed_o <= 1'b0;
      err_valid_o   <= 1'b0;
    end else begin
      row_valid_o <= (state_q == StPublish);
      publish_end_q <= (state_q == StPublish) && (publish_level_q == last_layer);
      done_valid_o <= publish_end_q || (state_q == StFail)
                    || ((state_q == StStop) && (credits_q == '0) && !h_rd_valid_o);
      done_failed_o <= !publish_end_q;
      err_valid_o <= (state_q == StFail);
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == StPublish) begin
      row_o <= beat;
    end
    err_o.code  <= CodePivot;
    err_o.stop  <= first_q;
    err_o.fault <= VecIdxW'(channel_q);
  end

`ifndef SYNTHESIS
  // Row data never arrives beyond the buffer's room
  assert property (@(posedge clk_i) disable iff (!rst_ni) h_data_valid_i |-> buffer_ready)
  else $error("kur_gram_chol: row data overflowed the buffer");

  assert property (@(posedge clk_i) disable iff (!rst_ni) credits_q <= CreditW'(RowBuffer))
  else $error("kur_gram_chol: more reads outstanding than the buffer holds");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   h_rd_valid_o && !h_rd_ready_i |=> h_rd_valid_o && $stable(
      h_rd_o
  ))
  else $error("kur_gram_chol: read request dropped or changed while stalled");

  assert property (@(posedge clk_i) disable iff (!rst_ni) job_start_i |-> state_q == StIdle)
  else $error("kur_gram_chol: job start while a channel is in flight");

  assert property (@(posedge clk_i) disable iff (!rst_ni) row_valid_o |-> !done_valid_o)
  else $error("kur_gram_chol: done raised together with a row");

  assert property (@(posedge clk_i) disable iff (!rst_ni) err_valid_o |-> done_valid_o && done_failed_o)
  else $error("kur_gram_chol: error without a failed done");
`endif

endmodule

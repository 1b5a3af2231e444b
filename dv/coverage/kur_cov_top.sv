// Test plan cover points at the top level

module kur_cov_top
  import kur_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic rst_n,
    input job_t job,
    input logic job_start,
    input logic job_active,
    input logic job_abort,
    input code_e job_code,
    input logic [VecIdxW-1:0] job_stop,
    input logic chan_err_valid,
    input err_evt_t chan_err,
    input logic pivot_err_valid,
    input err_evt_t pivot_err,
    input logic stream_err_valid,
    input err_evt_t stream_err,
    input logic cpl_wr_req_valid,
    input logic cpl_wr_req_ready,
    input logic sat_valid,
    input logic [5:0] sat_count,
    input logic start_handoff,
    input logic [BudgetW-1:0] start_cap,
    input logic bcast_valid,
    input ctx_bcast_t bcast,
    input logic [VecIdxW-1:0] vectors_admitted,
    input logic [VecIdxW-1:0] vectors_emitted,
    input apb_req_t apb_req,
    input apb_rsp_t apb_rsp,
    input axi_req_t axi_req,
    input axi_rsp_t axi_rsp,
    input egress_req_t egress_req,
    input egress_rsp_t egress_rsp
);

  // Decode the job at its start
  logic ul_start;
  logic dl_start;
  logic [3:0] mods_used;

  assign ul_start = job_start && (job.dir == DirUplink);
  assign dl_start = job_start && (job.dir == DirDownlink);

  always_comb begin
    mods_used = '0;
    for (int l = 0; l < MaxLayers; l++) begin
      if (l < int'(job.layers)) begin
        mods_used[job.mods[l]] = 1'b1;
      end
    end
  end

  // Uplink job shapes
  ul_qpsk :
  cover property (@(posedge clk_i) ul_start && mods_used[ModQpsk]);
  ul_16qam :
  cover property (@(posedge clk_i) ul_start && mods_used[Mod16Qam]);
  ul_64qam :
  cover property (@(posedge clk_i) ul_start && mods_used[Mod64Qam]);
  ul_256qam :
  cover property (@(posedge clk_i) ul_start && mods_used[Mod256Qam]);
  ul_layers_1 :
  cover property (@(posedge clk_i) ul_start && job.layers == 1);
  ul_layers_2 :
  cover property (@(posedge clk_i) ul_start && job.layers == 2);
  ul_layers_3 :
  cover property (@(posedge clk_i) ul_start && job.layers == 3);
  ul_layers_4 :
  cover property (@(posedge clk_i) ul_start && job.layers == 4);
  ul_layers_5 :
  cover property (@(posedge clk_i) ul_start && job.layers == 5);
  ul_layers_6 :
  cover property (@(posedge clk_i) ul_start && job.layers == 6);
  ul_layers_7 :
  cover property (@(posedge clk_i) ul_start && job.layers == 7);
  ul_layers_8 :
  cover property (@(posedge clk_i) ul_start && job.layers == 8);
  ul_antennas_8 :
  cover property (@(posedge clk_i) ul_start && job.antennas == 8);
  ul_antennas_9_15 :
  cover property (@(posedge clk_i) ul_start && job.antennas inside {[9 : 15]});
  ul_antennas_16 :
  cover property (@(posedge clk_i) ul_start && job.antennas == 16);
  ul_antennas_17_31 :
  cover property (@(posedge clk_i) ul_start && job.antennas inside {[17 : 31]});
  ul_antennas_32 :
  cover property (@(posedge clk_i) ul_start && job.antennas == 32);
  ul_tuple_1 :
  cover property (@(posedge clk_i) ul_start && job.tuple == 1);
  ul_tuple_2_8 :
  cover property (@(posedge clk_i) ul_start && job.tuple inside {[2 : 8]});
  ul_tuple_9_15 :
  cover property (@(posedge clk_i) ul_start && job.tuple inside {[9 : 15]});
  ul_tuple_16 :
  cover property (@(posedge clk_i) ul_start && job.tuple == 16);

  // Credit off, and a hand-off whose cap holds granted credit
  ul_credit_off :
  cover property (@(posedge clk_i) ul_start && job.credit_limit == 0);
  ul_credit_granted :
  cover property (@(posedge clk_i) disable iff (!rst_n)
      start_handoff && start_cap > job.base_budget);

  // Corner cases of the requirements
  corner_qpsk_with_256qam :
  cover property (@(posedge clk_i) ul_start && mods_used[ModQpsk] && mods_used[Mod256Qam]);
  corner_one_layer_tuple_1 :
  cover property (@(posedge clk_i) ul_start && job.layers == 1 && job.tuple == 1);
  corner_publish_egress_stalled :
  cover property (@(posedge clk_i) disable iff (!rst_n)
      job.dir == DirUplink && bcast_valid && bcast.last && egress_req.tvalid && !egress_rsp.tready);
  corner_uplink_pivot :
  cover property (@(posedge clk_i) disable iff (!rst_n) job.dir == DirUplink && pivot_err_valid);

  // Downlink
  dl_layers_8 :
  cover property (@(posedge clk_i) dl_start && job.layers == 8);
  dl_rho_zero :
  cover property (@(posedge clk_i) dl_start && job.rho == 0);
  dl_rho_nonzero :
  cover property (@(posedge clk_i) dl_start && job.rho != 0);
  dl_saturated :
  cover property (@(posedge clk_i) disable iff (!rst_n)
      job.dir == DirDownlink && sat_valid && sat_count != 0);

  // Completion codes
  logic record_out;

  assign record_out = cpl_wr_req_valid && cpl_wr_req_ready;

  code_ok :
  cover property (@(posedge clk_i) disable iff (!rst_n) record_out && job_code == CodeOk);
  code_malformed :
  cover property (@(posedge clk_i) disable iff (!rst_n) record_out && job_code == CodeMalformed);
  code_desc_read_error :
  cover property (@(posedge clk_i) disable iff (!rst_n)
      record_out && job_code == CodeDescReadError);
  code_chan_read_error :
  cover property (@(posedge clk_i) disable iff (!rst_n)
      record_out && job_code == CodeChanReadError);
  code_pivot :
  cover property (@(posedge clk_i) disable iff (!rst_n) record_out && job_code == CodePivot);
  code_stream_tag :
  cover property (@(posedge clk_i) disable iff (!rst_n) record_out && job_code == CodeStreamTag);
  code_stream_short :
  cover property (@(posedge clk_i) disable iff (!rst_n) record_out && job_code == CodeStreamShort);
  code_stream_long :
  cover property (@(posedge clk_i) disable iff (!rst_n) record_out && job_code == CodeStreamLong);
  code_aborted :
  cover property (@(posedge clk_i) disable iff (!rst_n) record_out && job_code == CodeAborted);
  code_prior_tag :
  cover property (@(posedge clk_i) disable iff (!rst_n) record_out && job_code == CodePriorTag);
  code_prior_short :
  cover property (@(posedge clk_i) disable iff (!rst_n) record_out && job_code == CodePriorShort);
  code_prior_long :
  cover property (@(posedge clk_i) disable iff (!rst_n) record_out && job_code == CodePriorLong);

  // A second error of a job whose stop lies below the kept one
  logic kept_event_code;
  logic later_below;

  assign kept_event_code = job_active && (job_code inside {[CodeChanReadError : CodeStreamLong]});
  assign later_below = (chan_err_valid && chan_err.stop < job_stop)
      || (pivot_err_valid && pivot_err.stop < job_stop)
      || (stream_err_valid && stream_err.stop < job_stop);

  error_later_wins :
  cover property (@(posedge clk_i) disable iff (!rst_n) kept_event_code && later_below);

  // Abort taking effect with and without vectors in flight
  logic abort_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      abort_q <= 1'b0;
    end else begin
      abort_q <= job_abort;
    end
  end

  abort_in_flight :
  cover property (@(posedge clk_i) disable iff (!rst_n)
      job_abort && !abort_q && vectors_admitted != vectors_emitted);
  abort_no_vector :
  cover property (@(posedge clk_i) disable iff (!rst_n)
      job_abort && !abort_q && vectors_admitted == 0);

  // Resets in traffic and idle, and an APB access in the first cycle after one.
  // The testbench holds these flags, so they start from known values.
  logic out_of_reset = 1'b0;
  logic active_seen = 1'b0;
  logic rst_ni_q = 1'b0;

  always_ff @(posedge clk_i) begin
    rst_ni_q <= rst_ni;
    if (rst_ni) begin
      out_of_reset <= 1'b1;
      active_seen  <= job_active;
    end
  end

  reset_in_traffic :
  cover property (@(posedge clk_i) !rst_ni && rst_ni_q && active_seen);
  reset_idle :
  cover property (@(posedge clk_i) !rst_ni && rst_ni_q && out_of_reset && !active_seen);
  access_after_reset :
  cover property (@(posedge clk_i) rst_ni && !rst_ni_q && out_of_reset && apb_req.psel);

  // Refused register accesses
  logic apb_done;

  assign apb_done = apb_req.psel && apb_req.penable && apb_rsp.pready;

  apb_read_refused :
  cover property (@(posedge clk_i) disable iff (!rst_n)
      apb_done && !apb_req.pwrite && apb_rsp.pslverr);
  apb_write_refused :
  cover property (@(posedge clk_i) disable iff (!rst_n)
      apb_done && apb_req.pwrite && apb_rsp.pslverr);

  // AXI error responses
  axi_read_error :
  cover property (@(posedge clk_i) disable iff (!rst_n)
      axi_rsp.r_valid && axi_req.r_ready && axi_rsp.r.resp != AxiRespOkay);
  axi_write_error :
  cover property (@(posedge clk_i) disable iff (!rst_n)
      axi_rsp.b_valid && axi_req.b_ready && axi_rsp.b.resp != AxiRespOkay);

endmodule

// Stream unit

module kur_stream
  import kur_pkg::*;
#(
    parameter cfg_t Cfg = DefaultCfg,
    parameter type ingress_req_t = kur_pkg::ingress_req_t,
    parameter type ingress_rsp_t = kur_pkg::ingress_rsp_t,
    parameter type egress_req_t = kur_pkg::egress_req_t,
    parameter type egress_rsp_t = kur_pkg::egress_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,
    input ingress_req_t ingress_req_i,
    output ingress_rsp_t ingress_rsp_o,
    output egress_req_t egress_req_o,
    input egress_rsp_t egress_rsp_i,
    // verilator lint_off UNUSEDSIGNAL
    // Framing reads only the direction, sizes, count, group, sequence and flag
    input job_t job_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic job_start_i,
    input logic job_active_i,
    input code_e job_code_i,
    input logic [VecIdxW-1:0] job_stop_i,
    input logic [VecIdxW-1:0] prior_count_i,
    output logic err_valid_o,
    output err_evt_t err_o,
    input ctx_status_t [NumContexts-1:0] ctx_status_i,
    output logic admit_valid_o,
    output logic [CtxW-1:0] admit_ctx_o,
    output logic vec_valid_o,
    input logic vec_ready_i,
    output vec_beat_t vec_o,
    input logic out_valid_i,
    output logic out_ready_o,
    input out_beat_t out_i,
    output logic egress_commit_o,
    output logic egress_done_o,
    output logic [VecIdxW-1:0] vectors_admitted_o,
    output logic [VecIdxW-1:0] vectors_emitted_o
);

  // An uplink vector of the largest antenna count fills this many beats
  localparam int unsigned MaxVectorBeats = (Cfg.max_antennas + AntennasPerBeat - 1) /
      AntennasPerBeat;
  localparam int unsigned BufferBeats = Cfg.ingress_vectors * MaxVectorBeats;
  localparam int unsigned CountW = $clog2(BufferBeats + 1);

  logic [CountW-1:0] count;
  logic head_last;
  ingress_user_t head_user;
  logic next_last;
  logic next_start;
  logic pop;
  logic read;
  logic [IngressDataW-1:0] read_data;
  logic err_raised;
  logic stop_check;
  logic [VecIdxW-1:0] admitted;

  kur_stream_ingress #(
      .Cfg(Cfg),
      .ingress_req_t(ingress_req_t),
      .ingress_rsp_t(ingress_rsp_t),
      .MaxVectorBeats(MaxVectorBeats)
  ) u_ingress (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .ingress_req_i(ingress_req_i),
      .ingress_rsp_o(ingress_rsp_o),
      .count_o(count),
      .head_last_o(head_last),
      .head_user_o(head_user),
      .next_last_o(next_last),
      .next_start_o(next_start),
      .pop_i(pop),
      .read_i(read),
      .read_data_o(read_data)
  );

  kur_stream_admit #(
      .Cfg(Cfg),
      .CountW(CountW)
  ) u_admit (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .job_dir_i(job_i.dir),
      .job_antennas_i(job_i.antennas),
      .job_vectors_i(job_i.vectors),
      .job_group_i(job_i.group),
      .job_tag_i(job_i.seq[StreamTagW-1:0]),
      .job_prior_i(job_i.prior),
      .job_start_i(job_start_i),
      .job_active_i(job_active_i),
      .job_code_i(job_code_i),
      .job_stop_i(job_stop_i),
      .prior_count_i(prior_count_i),
      .count_i(count),
      .head_last_i(head_last),
      .head_user_i(head_user),
      .next_last_i(next_last),
      .next_start_i(next_start),
      .pop_o(pop),
      .read_o(read),
      .read_data_i(read_data),
      .err_valid_o(err_valid_o),
      .err_o(err_o),
      .err_raised_o(err_raised),
      .stop_check_o(stop_check),
      .ctx_status_i(ctx_status_i),
      .admit_valid_o(admit_valid_o),
      .admit_ctx_o(admit_ctx_o),
      .vec_valid_o(vec_valid_o),
      .vec_ready_i(vec_ready_i),
      .vec_o(vec_o),
      .admitted_o(admitted)
  );

  kur_stream_egress #(
      .egress_req_t(egress_req_t),
      .egress_rsp_t(egress_rsp_t)
  ) u_egress (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .job_vectors_i(job_i.vectors),
      .job_start_i(job_start_i),
      .job_active_i(job_active_i),
      .job_code_i(job_code_i),
      .job_stop_i(job_stop_i),
      .admitted_i(admitted),
      .stream_err_i(err_raised),
      .stop_check_i(stop_check),
      .out_valid_i(out_valid_i),
      .out_ready_o(out_ready_o),
      .out_i(out_i),
      .egress_req_o(egress_req_o),
      .egress_rsp_i(egress_rsp_i),
      .egress_commit_o(egress_commit_o),
      .egress_done_o(egress_done_o),
      .vectors_emitted_o(vectors_emitted_o)
  );

  assign vectors_admitted_o = admitted;

`ifndef SYNTHESIS
  initial
    assert (MaxVectorBeats >= 1 && MaxVectorBeats <= 2)
    else $fatal(1, "kur_stream: framing checks vectors of one or two beats");
`endif

endmodule

// kuressaare-mimo top level

module kur_top
  import kur_pkg::*;
#(
    parameter cfg_t Cfg = DefaultCfg,
    parameter type apb_req_t = kur_pkg::apb_req_t,
    parameter type apb_rsp_t = kur_pkg::apb_rsp_t,
    parameter type axi_req_t = kur_pkg::axi_req_t,
    parameter type axi_rsp_t = kur_pkg::axi_rsp_t,
    parameter type ingress_req_t = kur_pkg::ingress_req_t,
    parameter type ingress_rsp_t = kur_pkg::ingress_rsp_t,
    parameter type prior_req_t = kur_pkg::prior_req_t,
    parameter type prior_rsp_t = kur_pkg::prior_rsp_t,
    parameter type egress_req_t = kur_pkg::egress_req_t,
    parameter type egress_rsp_t = kur_pkg::egress_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,
    input apb_req_t s_apb_req_i,
    output apb_rsp_t s_apb_rsp_o,
    output axi_req_t m_axi_req_o,
    input axi_rsp_t m_axi_rsp_i,
    input ingress_req_t s_axis_req_i,
    output ingress_rsp_t s_axis_rsp_o,
    input prior_req_t s_axis_prior_req_i,
    output prior_rsp_t s_axis_prior_rsp_o,
    output egress_req_t m_axis_req_o,
    input egress_rsp_t m_axis_rsp_i,
    output logic irq_o
);

  // Reset synchronizer
  logic rst_n;

  kur_reset_sync u_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------

  kur_ctrl_pkg::regs_to_job_t regs_to_job;
  kur_ctrl_pkg::job_to_regs_t job_to_regs;

  job_t job;
  logic job_start;
  logic job_active;
  logic job_abort;
  code_e job_code;
  logic [VecIdxW-1:0] job_stop;
  logic [VecIdxW-1:0] job_fetch_limit;

  logic desc_rd_req_valid;
  logic desc_rd_req_ready;
  dma_rd_req_t desc_rd_req;
  logic desc_rd_beat_valid;
  logic desc_rd_beat_ready;
  dma_rd_beat_t desc_rd_beat;

  logic chan_rd_req_valid;
  logic chan_rd_req_ready;
  dma_rd_req_t chan_rd_req;
  logic chan_rd_beat_valid;
  logic chan_rd_beat_ready;
  dma_rd_beat_t chan_rd_beat;

  logic cpl_wr_req_valid;
  logic cpl_wr_req_ready;
  dma_wr_req_t cpl_wr_req;
  logic cpl_wr_rsp_valid;
  dma_wr_rsp_t cpl_wr_rsp;

  logic dma_rd_idle;

  logic chan_err_valid;
  err_evt_t chan_err;
  logic pivot_err_valid;
  err_evt_t pivot_err;
  logic stream_err_valid;
  err_evt_t stream_err;
  logic prior_err_valid;
  err_evt_t prior_err;

  logic egress_commit;
  logic egress_done;
  logic [VecIdxW-1:0] vectors_admitted;
  logic [VecIdxW-1:0] vectors_emitted;
  logic preproc_idle;
  logic detect_idle;
  logic nodes_valid;
  logic [BudgetW-1:0] nodes_used;
  logic sat_valid;
  logic [5:0] sat_count;

  kur_regs #(
      .Cfg(Cfg),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t)
  ) u_regs (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .apb_req_i(s_apb_req_i),
      .apb_rsp_o(s_apb_rsp_o),
      .regs_to_job_o(regs_to_job),
      .job_to_regs_i(job_to_regs),
      .irq_o(irq_o)
  );

  kur_job #(
      .Cfg(Cfg)
  ) u_job (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .regs_to_job_i(regs_to_job),
      .job_to_regs_o(job_to_regs),
      .desc_rd_req_valid_o(desc_rd_req_valid),
      .desc_rd_req_ready_i(desc_rd_req_ready),
      .desc_rd_req_o(desc_rd_req),
      .desc_rd_beat_valid_i(desc_rd_beat_valid),
      .desc_rd_beat_ready_o(desc_rd_beat_ready),
      .desc_rd_beat_i(desc_rd_beat),
      .cpl_wr_req_valid_o(cpl_wr_req_valid),
      .cpl_wr_req_ready_i(cpl_wr_req_ready),
      .cpl_wr_req_o(cpl_wr_req),
      .cpl_wr_rsp_valid_i(cpl_wr_rsp_valid),
      .cpl_wr_rsp_i(cpl_wr_rsp),
      .job_o(job),
      .job_start_o(job_start),
      .job_active_o(job_active),
      .job_abort_o(job_abort),
      .job_code_o(job_code),
      .job_stop_o(job_stop),
      .job_fetch_limit_o(job_fetch_limit),
      .chan_err_valid_i(chan_err_valid),
      .chan_err_i(chan_err),
      .pivot_err_valid_i(pivot_err_valid),
      .pivot_err_i(pivot_err),
      .stream_err_valid_i(stream_err_valid),
      .stream_err_i(stream_err),
      .prior_err_valid_i(prior_err_valid),
      .prior_err_i(prior_err),
      .egress_commit_i(egress_commit),
      .egress_done_i(egress_done),
      .vectors_admitted_i(vectors_admitted),
      .vectors_emitted_i(vectors_emitted),
      .dma_rd_idle_i(dma_rd_idle),
      .preproc_idle_i(preproc_idle),
      .detect_idle_i(detect_idle),
      .nodes_valid_i(nodes_valid),
      .nodes_used_i(nodes_used),
      .sat_valid_i(sat_valid),
      .sat_count_i(sat_count)
  );

  kur_dma #(
      .Cfg(Cfg),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_dma (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .desc_rd_req_valid_i(desc_rd_req_valid),
      .desc_rd_req_ready_o(desc_rd_req_ready),
      .desc_rd_req_i(desc_rd_req),
      .desc_rd_beat_valid_o(desc_rd_beat_valid),
      .desc_rd_beat_ready_i(desc_rd_beat_ready),
      .desc_rd_beat_o(desc_rd_beat),
      .chan_rd_req_valid_i(chan_rd_req_valid),
      .chan_rd_req_ready_o(chan_rd_req_ready),
      .chan_rd_req_i(chan_rd_req),
      .chan_rd_beat_valid_o(chan_rd_beat_valid),
      .chan_rd_beat_ready_i(chan_rd_beat_ready),
      .chan_rd_beat_o(chan_rd_beat),
      .cpl_wr_req_valid_i(cpl_wr_req_valid),
      .cpl_wr_req_ready_o(cpl_wr_req_ready),
      .cpl_wr_req_i(cpl_wr_req),
      .cpl_wr_rsp_valid_o(cpl_wr_rsp_valid),
      .cpl_wr_rsp_o(cpl_wr_rsp),
      .rd_idle_o(dma_rd_idle),
      .axi_req_o(m_axi_req_o),
      .axi_rsp_i(m_axi_rsp_i)
  );

  // ---------------------------------------------------------------------------
  // Streams and admission
  // ---------------------------------------------------------------------------

  ctx_status_t [NumContexts-1:0] ctx_status;
  logic admit_valid;
  logic [CtxW-1:0] admit_ctx;

  logic vec_valid;
  logic vec_ready;
  vec_beat_t vec_beat;

  logic out_valid;
  logic out_ready;
  out_beat_t out_beat;

  logic [VecIdxW-1:0] prior_count;
  logic prior_head_valid;
  prior_head_t prior_head;
  logic prior_pop;
  logic prior_idle;

  kur_stream #(
      .Cfg(Cfg),
      .ingress_req_t(ingress_req_t),
      .ingress_rsp_t(ingress_rsp_t),
      .egress_req_t(egress_req_t),
      .egress_rsp_t(egress_rsp_t)
  ) u_stream (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .ingress_req_i(s_axis_req_i),
      .ingress_rsp_o(s_axis_rsp_o),
      .egress_req_o(m_axis_req_o),
      .egress_rsp_i(m_axis_rsp_i),
      .job_i(job),
      .job_start_i(job_start),
      .job_active_i(job_active),
      .job_code_i(job_code),
      .job_stop_i(job_stop),
      .prior_count_i(prior_count),
      .err_valid_o(stream_err_valid),
      .err_o(stream_err),
      .ctx_status_i(ctx_status),
      .admit_valid_o(admit_valid),
      .admit_ctx_o(admit_ctx),
      .vec_valid_o(vec_valid),
      .vec_ready_i(vec_ready),
      .vec_o(vec_beat),
      .out_valid_i(out_valid),
      .out_ready_o(out_ready),
      .out_i(out_beat),
      .egress_commit_o(egress_commit),
      .egress_done_o(egress_done),
      .vectors_admitted_o(vectors_admitted),
      .vectors_emitted_o(vectors_emitted)
  );

  kur_prior #(
      .Cfg(Cfg),
      .prior_req_t(prior_req_t),
      .prior_rsp_t(prior_rsp_t)
  ) u_prior (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .prior_req_i(s_axis_prior_req_i),
      .prior_rsp_o(s_axis_prior_rsp_o),
      .job_i(job),
      .job_start_i(job_start),
      .job_active_i(job_active),
      .job_code_i(job_code),
      .job_stop_i(job_stop),
      .err_valid_o(prior_err_valid),
      .err_o(prior_err),
      .count_o(prior_count),
      .head_valid_o(prior_head_valid),
      .head_o(prior_head),
      .pop_i(prior_pop),
      .idle_o(prior_idle)
  );

  // ---------------------------------------------------------------------------
  // Channel preprocessing
  // ---------------------------------------------------------------------------

  logic gram_h_rd_valid;
  logic gram_h_rd_ready;
  h_rd_req_t gram_h_rd;
  logic gram_h_data_valid;
  logic [HRowW-1:0] gram_h_data;

  logic bank_h_rd_valid;
  logic bank_h_rd_ready;
  h_rd_req_t bank_h_rd;
  logic bank_h_data_valid;
  logic [HRowW-1:0] bank_h_data;
  logic bank_idle;

  logic chol_start_valid;
  logic chol_start_ready;
  logic [CtxW-1:0] chol_start_ctx;
  logic [ChanIdxW-1:0] chol_start_channel;
  logic [VecIdxW-1:0] chol_start_first;
  logic chol_row_valid;
  ctx_bcast_t chol_row;
  logic chol_done_valid;
  logic chol_done_failed;

  logic bcast_valid;
  ctx_bcast_t bcast;

  logic release_valid;
  logic [CtxW-1:0] release_ctx;
  logic so_release_valid;
  logic [CtxW-1:0] so_release_ctx;
  logic dl_release_valid;
  logic [CtxW-1:0] dl_release_ctx;

  kur_context #(
      .Cfg(Cfg)
  ) u_context (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .job_i(job),
      .job_start_i(job_start),
      .job_active_i(job_active),
      .job_stop_i(job_stop),
      .job_fetch_limit_i(job_fetch_limit),
      .chan_rd_req_valid_o(chan_rd_req_valid),
      .chan_rd_req_ready_i(chan_rd_req_ready),
      .chan_rd_req_o(chan_rd_req),
      .chan_rd_beat_valid_i(chan_rd_beat_valid),
      .chan_rd_beat_ready_o(chan_rd_beat_ready),
      .chan_rd_beat_i(chan_rd_beat),
      .err_valid_o(chan_err_valid),
      .err_o(chan_err),
      .gram_h_rd_valid_i(gram_h_rd_valid),
      .gram_h_rd_ready_o(gram_h_rd_ready),
      .gram_h_rd_i(gram_h_rd),
      .gram_h_data_valid_o(gram_h_data_valid),
      .gram_h_data_o(gram_h_data),
      .bank_h_rd_valid_i(bank_h_rd_valid),
      .bank_h_rd_ready_o(bank_h_rd_ready),
      .bank_h_rd_i(bank_h_rd),
      .bank_h_data_valid_o(bank_h_data_valid),
      .bank_h_data_o(bank_h_data),
      .bank_idle_i(bank_idle),
      .chol_start_valid_o(chol_start_valid),
      .chol_start_ready_i(chol_start_ready),
      .chol_start_ctx_o(chol_start_ctx),
      .chol_start_channel_o(chol_start_channel),
      .chol_start_first_o(chol_start_first),
      .chol_row_valid_i(chol_row_valid),
      .chol_row_i(chol_row),
      .chol_done_valid_i(chol_done_valid),
      .chol_done_failed_i(chol_done_failed),
      .bcast_valid_o(bcast_valid),
      .bcast_o(bcast),
      .ctx_status_o(ctx_status),
      .admit_valid_i(admit_valid),
      .admit_ctx_i(admit_ctx),
      .release_valid_i(release_valid),
      .release_ctx_i(release_ctx),
      .idle_o(preproc_idle)
  );

  kur_gram_chol #(
      .Cfg(Cfg)
  ) u_gram_chol (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .job_i(job),
      .job_start_i(job_start),
      .job_stop_i(job_fetch_limit),
      .start_valid_i(chol_start_valid),
      .start_ready_o(chol_start_ready),
      .start_ctx_i(chol_start_ctx),
      .start_channel_i(chol_start_channel),
      .start_first_i(chol_start_first),
      .h_rd_valid_o(gram_h_rd_valid),
      .h_rd_ready_i(gram_h_rd_ready),
      .h_rd_o(gram_h_rd),
      .h_data_valid_i(gram_h_data_valid),
      .h_data_i(gram_h_data),
      .row_valid_o(chol_row_valid),
      .row_o(chol_row),
      .done_valid_o(chol_done_valid),
      .done_failed_o(chol_done_failed),
      .err_valid_o(pivot_err_valid),
      .err_o(pivot_err)
  );

  // ---------------------------------------------------------------------------
  // Linear datapath
  // ---------------------------------------------------------------------------

  logic bvec_valid;
  logic bvec_ready;
  bvec_t bvec;

  logic zvec_valid;
  logic zvec_ready;
  zvec_t zvec;

  logic wvec_valid;
  logic wvec_ready;
  wvec_t wvec;

  logic mac_vec_valid;
  logic mac_vec_ready;
  logic sol_vec_valid;
  logic sol_vec_ready;

  logic dl_out_valid;
  logic dl_out_ready;
  out_beat_t dl_out;

  logic ul_out_valid;
  logic ul_out_ready;
  out_beat_t ul_out;

  // Route ingress vectors by direction
  assign mac_vec_valid = vec_valid && (job.dir == DirUplink);
  assign sol_vec_valid = vec_valid && (job.dir == DirDownlink);
  assign vec_ready = (job.dir == DirUplink) ? mac_vec_ready : sol_vec_ready;

  kur_mac_array #(
      .Cfg(Cfg)
  ) u_mac_array (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .job_i(job),
      .job_start_i(job_start),
      .bcast_valid_i(bcast_valid),
      .bcast_i(bcast),
      .h_rd_valid_o(bank_h_rd_valid),
      .h_rd_ready_i(bank_h_rd_ready),
      .h_rd_o(bank_h_rd),
      .h_data_valid_i(bank_h_data_valid),
      .h_data_i(bank_h_data),
      .load_idle_o(bank_idle),
      .vec_valid_i(mac_vec_valid),
      .vec_ready_o(mac_vec_ready),
      .vec_i(vec_beat),
      .bvec_valid_o(bvec_valid),
      .bvec_ready_i(bvec_ready),
      .bvec_o(bvec),
      .wvec_valid_i(wvec_valid),
      .wvec_ready_o(wvec_ready),
      .wvec_i(wvec),
      .out_valid_o(dl_out_valid),
      .out_ready_i(dl_out_ready),
      .out_o(dl_out),
      .release_valid_o(dl_release_valid),
      .release_ctx_o(dl_release_ctx),
      .sat_valid_o(sat_valid),
      .sat_count_o(sat_count)
  );

  kur_trisolve #(
      .Cfg(Cfg)
  ) u_trisolve (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .job_i(job),
      .bcast_valid_i(bcast_valid),
      .bcast_i(bcast),
      .bvec_valid_i(bvec_valid),
      .bvec_ready_o(bvec_ready),
      .bvec_i(bvec),
      .zvec_valid_o(zvec_valid),
      .zvec_ready_i(zvec_ready),
      .zvec_o(zvec),
      .vec_valid_i(sol_vec_valid),
      .vec_ready_o(sol_vec_ready),
      .vec_i(vec_beat),
      .wvec_valid_o(wvec_valid),
      .wvec_ready_i(wvec_ready),
      .wvec_o(wvec)
  );

  // ---------------------------------------------------------------------------
  // Detection
  // ---------------------------------------------------------------------------

  logic [Cfg.num_engines-1:0] tse_start_valid;
  logic [Cfg.num_engines-1:0] tse_start_ready;
  tse_start_t tse_start;
  logic [Cfg.num_engines-1:0] tse_res_valid;
  logic [Cfg.num_engines-1:0] tse_res_ready;
  res_beat_t [Cfg.num_engines-1:0] tse_res;
  logic [Cfg.num_engines-1:0] tse_idle;

  logic res_valid;
  logic res_ready;
  res_beat_t res;

  logic rob_wr_valid;
  rob_wr_t rob_wr;

  logic prior_wr_valid;
  prior_wr_t prior_wr;

  logic dispatch_idle;

  kur_dispatch #(
      .Cfg(Cfg)
  ) u_dispatch (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .job_i(job),
      .job_start_i(job_start),
      .zvec_valid_i(zvec_valid),
      .zvec_ready_o(zvec_ready),
      .zvec_i(zvec),
      .start_valid_o(tse_start_valid),
      .start_ready_i(tse_start_ready),
      .start_o(tse_start),
      .prior_head_valid_i(prior_head_valid),
      .prior_head_i(prior_head),
      .prior_pop_o(prior_pop),
      .prior_wr_valid_o(prior_wr_valid),
      .prior_wr_o(prior_wr),
      .eng_res_valid_i(tse_res_valid),
      .eng_res_ready_o(tse_res_ready),
      .eng_res_i(tse_res),
      .res_valid_o(res_valid),
      .res_ready_i(res_ready),
      .res_o(res),
      .rob_wr_valid_i(rob_wr_valid),
      .rob_wr_i(rob_wr),
      .out_valid_o(ul_out_valid),
      .out_ready_i(ul_out_ready),
      .out_o(ul_out),
      .nodes_valid_o(nodes_valid),
      .nodes_used_o(nodes_used),
      .idle_o(dispatch_idle)
  );

  for (genvar engine = 0; engine < Cfg.num_engines; engine++) begin : gen_tse
    kur_tse #(
        .Cfg(Cfg)
    ) u_tse (
        .clk_i(clk_i),
        .rst_ni(rst_n),
        .job_i(job),
        .abort_i(job_abort),
        .bcast_valid_i(bcast_valid),
        .bcast_i(bcast),
        .start_valid_i(tse_start_valid[engine]),
        .start_ready_o(tse_start_ready[engine]),
        .start_i(tse_start),
        .res_valid_o(tse_res_valid[engine]),
        .res_ready_i(tse_res_ready[engine]),
        .res_o(tse_res[engine]),
        .idle_o(tse_idle[engine])
    );
  end

  kur_soft_output #(
      .Cfg(Cfg)
  ) u_soft_output (
      .clk_i(clk_i),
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
      .release_valid_o(so_release_valid),
      .release_ctx_o(so_release_ctx)
  );

  // Close a job only with no a priori beat on its way into the FIFO
  assign detect_idle = dispatch_idle && prior_idle && (&tse_idle);

  // Context references end in soft output (uplink) or egress (downlink)
  assign release_valid = (job.dir == DirUplink) ? so_release_valid : dl_release_valid;
  assign release_ctx = (job.dir == DirUplink) ? so_release_ctx : dl_release_ctx;

  // Egress source by direction
  assign out_valid = (job.dir == DirUplink) ? ul_out_valid : dl_out_valid;
  assign out_beat = (job.dir == DirUplink) ? ul_out : dl_out;
  assign ul_out_ready = out_ready && (job.dir == DirUplink);
  assign dl_out_ready = out_ready && (job.dir == DirDownlink);

endmodule

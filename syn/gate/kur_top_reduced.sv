// Block with fewer engines for gate-level simulation

module kur_top_reduced
  import kur_pkg::*;
#(
    parameter int unsigned Engines = 2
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

  // Default configuration but for the engine count
  localparam cfg_t ReducedCfg = '{
      num_engines: Engines,
      num_paths: DefaultCfg.num_paths,
      max_layers: DefaultCfg.max_layers,
      max_antennas: DefaultCfg.max_antennas,
      max_tuple: DefaultCfg.max_tuple,
      rob_depth: DefaultCfg.rob_depth,
      ingress_vectors: DefaultCfg.ingress_vectors,
      num_contexts: DefaultCfg.num_contexts,
      array_macs: DefaultCfg.array_macs,
      gram_macs: DefaultCfg.gram_macs,
      max_reads: DefaultCfg.max_reads,
      result_fifo_depth: DefaultCfg.result_fifo_depth,
      queue_depth: DefaultCfg.queue_depth
  };

  kur_top #(
      .Cfg(ReducedCfg)
  ) u_top (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .s_apb_req_i(s_apb_req_i),
      .s_apb_rsp_o(s_apb_rsp_o),
      .m_axi_req_o(m_axi_req_o),
      .m_axi_rsp_i(m_axi_rsp_i),
      .s_axis_req_i(s_axis_req_i),
      .s_axis_rsp_o(s_axis_rsp_o),
      .s_axis_prior_req_i(s_axis_prior_req_i),
      .s_axis_prior_rsp_o(s_axis_prior_rsp_o),
      .m_axis_req_o(m_axis_req_o),
      .m_axis_rsp_i(m_axis_rsp_i),
      .irq_o(irq_o)
  );

endmodule

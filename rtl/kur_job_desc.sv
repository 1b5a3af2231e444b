// Descriptor decode and check

module kur_job_desc
  import kur_pkg::*;
  import kur_ctrl_pkg::*;
(
    input logic [DescW-1:0] desc_i,
    input logic [SeqW-1:0] seq_i,
    output job_t job_o,
    output logic malformed_o
);

  // Raw fields
  logic [TagW-1:0] tag;
  logic [7:0] flags;
  logic [7:0] layers;
  logic [7:0] antennas;
  logic [7:0] tuple;
  logic [15:0] mods;
  logic [31:0] vectors;
  logic [15:0] group;
  logic [15:0] reserved_0e;
  logic [63:0] chan_base;
  logic [31:0] chan_stride;
  logic [31:0] n0;
  logic [31:0] rho;
  logic [15:0] llr_scale;
  logic [7:0] llr_clip;
  logic [7:0] reserved_27;
  logic [15:0] base_budget;
  logic [15:0] credit_limit;
  logic [15:0] beta;
  logic [15:0] pivot_threshold;
  logic [DescReserved30W-1:0] reserved_30;

  assign tag = desc_i[DescTagLsb+:TagW];
  assign flags = desc_i[DescFlagsLsb+:8];
  assign layers = desc_i[DescLayersLsb+:8];
  assign antennas = desc_i[DescAntennasLsb+:8];
  assign tuple = desc_i[DescTupleLsb+:8];
  assign mods = desc_i[DescModsLsb+:16];
  assign vectors = desc_i[DescVectorsLsb+:32];
  assign group = desc_i[DescGroupLsb+:16];
  assign reserved_0e = desc_i[DescReserved0ELsb+:16];
  assign chan_base = desc_i[DescChanBaseLsb+:64];
  assign chan_stride = desc_i[DescChanStrideLsb+:32];
  assign n0 = desc_i[DescN0Lsb+:32];
  assign rho = desc_i[DescRhoLsb+:32];
  assign llr_scale = desc_i[DescLlrScaleLsb+:16];
  assign llr_clip = desc_i[DescLlrClipLsb+:8];
  assign reserved_27 = desc_i[DescReserved27Lsb+:8];
  assign base_budget = desc_i[DescBaseBudgetLsb+:16];
  assign credit_limit = desc_i[DescCreditLimitLsb+:16];
  assign beta = desc_i[DescBetaLsb+:16];
  assign pivot_threshold = desc_i[DescPivotLsb+:16];
  assign reserved_30 = desc_i[DescReserved30Lsb+:DescReserved30W];

  // Mask of the mods bits that belong to layers at or above N
  logic [15:0] mods_unused_mask;

  always_comb begin
    mods_unused_mask = '1;
    for (int unsigned layer = 0; layer < MaxLayers; layer++) begin
      if (layer < 32'(layers)) begin
        mods_unused_mask[2*layer+:2] = 2'b00;
      end
    end
  end

  // Rules for both directions
  logic uplink;
  logic prior;
  logic posterior;
  logic flags_bad;
  logic common_bad;
  logic uplink_bad;

  assign uplink = (flags[DescFlagsDirBit] == DirUplink);
  assign prior = flags[DescFlagsPriorBit];
  assign posterior = flags[DescFlagsPosteriorBit];

  // A priori only in uplink, and the output select only beside it
  assign flags_bad = (flags[7:DescFlagsReservedLsb] != '0) ||
                     (prior && !uplink) ||
                     (posterior && !prior);

  assign common_bad = flags_bad ||
                      (layers == '0) || (layers > 8'(MaxLayers)) ||
                      (antennas < 8'(MinAntennas)) || (antennas > 8'(MaxAntennas)) ||
                      (vectors == '0) || (vectors > MaxVectors) ||
                      (group == '0) ||
                      (reserved_0e != '0) ||
                      (chan_base[4:0] != '0) ||
                      (chan_stride[4:0] != '0) ||
                      (reserved_27 != '0) ||
                      (reserved_30 != '0);

  // Rules for uplink jobs only
  assign uplink_bad = (tuple == '0) || (tuple > 8'(MaxTuple)) ||
                      ((mods & mods_unused_mask) != '0) ||
                      (n0 == '0) ||
                      (llr_scale == '0) ||
                      (llr_clip == '0) || (llr_clip > 8'(MaxLlrClip)) ||
                      (base_budget < 16'(layers));

  assign malformed_o = common_bad || (uplink && uplink_bad);

  // Job constants, truncated to their widths
  always_comb begin
    job_o = '0;
    job_o.seq = seq_i;
    job_o.tag = tag;
    job_o.dir = dir_e'(flags[DescFlagsDirBit]);
    job_o.layers = layers[LayerCountW-1:0];
    job_o.antennas = antennas[AntennaCountW-1:0];
    job_o.mods = mods;
    job_o.tuple = tuple[TupleCountW-1:0];
    job_o.vectors = vectors[VecIdxW-1:0];
    job_o.group = group;
    job_o.chan_base = chan_base;
    job_o.chan_stride = chan_stride;
    job_o.n0 = n0;
    job_o.rho = rho;
    job_o.llr_scale = llr_scale;
    job_o.llr_clip = llr_clip[6:0];
    job_o.base_budget = base_budget;
    job_o.credit_limit = credit_limit;
    job_o.beta = beta;
    job_o.pivot_threshold = pivot_threshold;
    job_o.prior = prior;
    job_o.posterior = posterior;
  end

endmodule

// MAC array scaling, rounding and output queues

module kur_mac_output
  import kur_pkg::*;
#(
    parameter cfg_t Cfg = DefaultCfg,
    parameter int unsigned AccW = 44,
    localparam int unsigned Lanes = Cfg.array_macs / MaxLayers
) (
    input  logic                                                   clk_i,
    // verilator lint_off SYNCASYNCNET
    // The reset also gates the assertions at the end of the module
    input  logic                                                   rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                                                   job_start_i,
    input  logic      [LayerCountW-1:0]                            layers_i,
    input  logic      [           15:0]                            beta_i,
    input  logic      [NumContexts-1:0][MaxLayers-1:0][LayerW-1:0] perm_i,
    input  mod_e      [NumContexts-1:0][MaxLayers-1:0]             mod_i,
    input  logic      [NumContexts-1:0][BlockExpW-1:0]             exp_i,
    output logic                                                   en_o,
    input  logic                                                   in_valid_i,
    input  logic                                                   in_downlink_i,
    input  logic                                                   in_first_i,
    input  logic                                                   in_last_i,
    input  logic      [      Lanes-1:0]                            in_keep_i,
    input  logic      [       CtxW-1:0]                            in_ctx_i,
    input  logic      [    VecIdxW-1:0]                            in_seq_i,
    input  logic      [  MaxLayers-1:0][   2*AccW-1:0]             in_acc_i,
    output logic                                                   bvec_valid_o,
    input  logic                                                   bvec_ready_i,
    output bvec_t                                                  bvec_o,
    output logic                                                   out_valid_o,
    input  logic                                                   out_ready_i,
    output out_beat_t                                              out_o,
    output logic                                                   release_valid_o,
    output logic      [       CtxW-1:0]                            release_ctx_o,
    output logic                                                   sat_valid_o,
    output logic      [            5:0]                            sat_count_o
);

  localparam int unsigned DScaleW = 16;
  localparam int unsigned AccLowW = AccW / 2;
  localparam int unsigned PartLowW = AccLowW + DScaleW;
  localparam int unsigned PartHighW = AccW - AccLowW + DScaleW;
  localparam int unsigned ScaledW = AccW + DScaleW;
  localparam int unsigned ShiftPadW = 34;
  localparam int unsigned ShiftW = ScaledW + ShiftPadW;
  localparam int unsigned RoundW = BW + 3;
  localparam int unsigned ShamtW = 7;
  localparam int unsigned SatCountW = 6;

  typedef struct packed {
    logic signed [AccW-1:0] re;
    logic signed [AccW-1:0] im;
  } acc_t;

  typedef struct packed {
    logic [PartLowW-1:0] low_re;
    logic [PartLowW-1:0] low_im;
    logic signed [PartHighW-1:0] high_re;
    logic signed [PartHighW-1:0] high_im;
  } partial_t;

  typedef struct packed {
    logic signed [ScaledW-1:0] re;
    logic signed [ScaledW-1:0] im;
  } scaled_t;

  typedef struct packed {
    logic signed [RoundW-1:0] re;
    logic signed [RoundW-1:0] im;
  } round_t;

  typedef struct packed {
    logic downlink;
    logic first;
    logic last;
    logic [Lanes-1:0] keep;
    logic [CtxW-1:0] ctx;
    logic [VecIdxW-1:0] seq;
  } sideband_t;

  typedef struct packed {
    out_beat_t beat;
    logic [CtxW-1:0] ctx;
    logic [SatCountW-1:0] saturated;
  } dl_entry_t;

  // Constellation scale d, unsigned Q1.16
  function automatic logic [DScaleW-1:0] constellation_scale(mod_e mod);
    unique case (mod)
      ModQpsk:  return 16'd46341;
      Mod16Qam: return 16'd20724;
      Mod64Qam: return 16'd10112;
      default:  return 16'd5026;
    endcase
  endfunction

  localparam logic signed [ShiftW-1:0] HalfMax = ShiftW'(64'sd8589934591);
  localparam logic signed [ShiftW-1:0] HalfMin = -ShiftW'(64'sd8589934592);
  localparam logic signed [RoundW-1:0] BMax = RoundW'(64'sd2147483647);
  localparam logic signed [RoundW-1:0] BMin = -RoundW'(64'sd2147483648);
  localparam logic signed [RoundW-1:0] XMax = RoundW'(64'sd32767);
  localparam logic signed [RoundW-1:0] XMin = -RoundW'(64'sd32768);

  // Clamp the shifted value; anything past this range saturates anyway
  function automatic logic signed [RoundW-1:0] clamp_half(logic signed [ShiftW-1:0] value);
    if (value > HalfMax) begin
      return RoundW'(HalfMax);
    end else if (value < HalfMin) begin
      return RoundW'(HalfMin);
    end
    return RoundW'(value);
  endfunction

  // Drop the last fraction bit with rounding, then saturate to 32 bits
  function automatic logic signed [BW-1:0] round_sat_b(logic signed [RoundW-1:0] value);
    logic signed [RoundW-1:0] rounded;
    rounded = (value + RoundW'(1)) >>> 1;
    if (rounded > BMax) begin
      return BW'(BMax);
    end else if (rounded < BMin) begin
      return BW'(BMin);
    end
    return BW'(rounded);
  endfunction

  // The same rounding, saturated to a 16-bit sample, with a clamp flag
  function automatic logic [SampleW:0] round_sat_x(logic signed [RoundW-1:0] value);
    logic signed [RoundW-1:0] rounded;
    rounded = (value + RoundW'(1)) >>> 1;
    if (rounded > XMax) begin
      return {1'b1, SampleW'(XMax)};
    end else if (rounded < XMin) begin
      return {1'b1, SampleW'(XMin)};
    end
    return {1'b0, SampleW'(rounded)};
  endfunction

  logic en;
  logic bfifo_ready;
  logic dfifo_ready;
  acc_t [MaxLayers-1:0] in_acc;
  sideband_t in_sideband;

  assign in_acc = in_acc_i;
  assign in_sideband = '{
          downlink: in_downlink_i,
          first: in_first_i,
          last: in_last_i,
          keep: in_keep_i,
          ctx: in_ctx_i,
          seq: in_seq_i
      };

  // The array advances only while both output queues have room, so the stall
  // comes from registers
  assign en = bfifo_ready && dfifo_ready;
  assign en_o = en;

  // ---------------------------------------------------------------------------
  // Stage 6: tree order and scales
  // ---------------------------------------------------------------------------

  logic s6_valid;
  sideband_t s6_sideband;
  acc_t [MaxLayers-1:0] s6_acc;
  logic [MaxLayers-1:0][DScaleW-1:0] s6_scale;
  logic [ShamtW-1:0] s6_shamt;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s6_valid <= 1'b0;
    end else if (job_start_i) begin
      s6_valid <= 1'b0;
    end else if (en) begin
      s6_valid <= in_valid_i;
    end
  end

  // Shift by 2 exp - 1 in uplink and 2 exp - 5 in downlink, offset so the
  // amount is never negative
  always_ff @(posedge clk_i) begin
    if (en && in_valid_i) begin
      automatic logic signed [ShamtW:0] amount;
      amount = (ShamtW + 1)'($signed(exp_i[in_ctx_i])) * 2 + (ShamtW + 1)'(ShiftPadW - 1) -
          (in_downlink_i ? (ShamtW + 1)'(4) : '0);
      s6_shamt <= (amount < 0) ? '0 : amount[ShamtW-1:0];
      s6_sideband <= in_sideband;
      for (int level = 0; level < MaxLayers; level++) begin
        if (in_downlink_i) begin
          s6_acc[level]   <= in_acc[level];
          s6_scale[level] <= beta_i;
        end else if (LayerCountW'(level) < layers_i) begin
          s6_acc[level]   <= in_acc[perm_i[in_ctx_i][level]];
          s6_scale[level] <= constellation_scale(mod_i[in_ctx_i][level]);
        end else begin
          s6_acc[level]   <= '0;
          s6_scale[level] <= '0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 7: scale by d or beta, as two partial products
  // ---------------------------------------------------------------------------

  logic s7_valid;
  sideband_t s7_sideband;
  partial_t [MaxLayers-1:0] s7_partial;
  logic [ShamtW-1:0] s7_shamt;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s7_valid <= 1'b0;
    end else if (job_start_i) begin
      s7_valid <= 1'b0;
    end else if (en) begin
      s7_valid <= s6_valid;
    end
  end

  // Multiply the low half unsigned and the high half signed, so each product
  // is about the size of a 16 by 16 multiply
  always_ff @(posedge clk_i) begin
    if (en && s6_valid) begin
      s7_sideband <= s6_sideband;
      s7_shamt <= s6_shamt;
      for (int level = 0; level < MaxLayers; level++) begin
        automatic logic signed [DScaleW:0] scale = {1'b0, s6_scale[level]};
        automatic acc_t acc = s6_acc[level];
        s7_partial[level].low_re  <= acc.re[AccLowW-1:0] * s6_scale[level];
        s7_partial[level].low_im  <= acc.im[AccLowW-1:0] * s6_scale[level];
        s7_partial[level].high_re <= PartHighW'($signed(acc.re[AccW-1:AccLowW]) * scale);
        s7_partial[level].high_im <= PartHighW'($signed(acc.im[AccW-1:AccLowW]) * scale);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 8: sum of the partial products
  // ---------------------------------------------------------------------------

  logic s8_valid;
  sideband_t s8_sideband;
  scaled_t [MaxLayers-1:0] s8_scaled;
  logic [ShamtW-1:0] s8_shamt;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s8_valid <= 1'b0;
    end else if (job_start_i) begin
      s8_valid <= 1'b0;
    end else if (en) begin
      s8_valid <= s7_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (en && s7_valid) begin
      s8_sideband <= s7_sideband;
      s8_shamt <= s7_shamt;
      for (int level = 0; level < MaxLayers; level++) begin
        automatic partial_t partial = s7_partial[level];
        s8_scaled[level].re <= {partial.high_re, AccLowW'(0)} + ScaledW'(partial.low_re);
        s8_scaled[level].im <= {partial.high_im, AccLowW'(0)} + ScaledW'(partial.low_im);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 9: exponent shift
  // ---------------------------------------------------------------------------

  logic s9_valid;
  sideband_t s9_sideband;
  round_t [MaxLayers-1:0] s9_half;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s9_valid <= 1'b0;
    end else if (job_start_i) begin
      s9_valid <= 1'b0;
    end else if (en) begin
      s9_valid <= s8_valid;
    end
  end

  // Keep one fraction bit for the rounding step; clamping here cannot change
  // the saturated result
  always_ff @(posedge clk_i) begin
    if (en && s8_valid) begin
      s9_sideband <= s8_sideband;
      for (int level = 0; level < MaxLayers; level++) begin
        automatic logic signed [ShiftW-1:0] wide_re = {s8_scaled[level].re, ShiftPadW'(0)};
        automatic logic signed [ShiftW-1:0] wide_im = {s8_scaled[level].im, ShiftPadW'(0)};
        s9_half[level].re <= clamp_half(wide_re >>> s8_shamt);
        s9_half[level].im <= clamp_half(wide_im >>> s8_shamt);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 10: round and saturate
  // ---------------------------------------------------------------------------

  logic s10_ul_valid;
  logic s10_dl_valid;
  bvec_t s10_bvec;
  dl_entry_t s10_dl;
  logic [SatCountW-1:0] sat_running_q;
  logic [SatCountW-1:0] beat_saturated;
  logic [SatCountW-1:0] vector_saturated;

  logic [Lanes-1:0][SampleW:0] x_re;
  logic [Lanes-1:0][SampleW:0] x_im;

  // Round the samples and count clamped ones of the kept lanes
  always_comb begin
    beat_saturated = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      x_re[lane] = round_sat_x(s9_half[lane].re);
      x_im[lane] = round_sat_x(s9_half[lane].im);
      if (s9_sideband.keep[lane] && (x_re[lane][SampleW] || x_im[lane][SampleW])) begin
        beat_saturated = beat_saturated + 1'b1;
      end
    end
  end

  assign vector_saturated = (s9_sideband.first ? '0 : sat_running_q) + beat_saturated;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s10_ul_valid  <= 1'b0;
      s10_dl_valid  <= 1'b0;
      sat_running_q <= '0;
    end else if (job_start_i) begin
      s10_ul_valid  <= 1'b0;
      s10_dl_valid  <= 1'b0;
      sat_running_q <= '0;
    end else if (en) begin
      s10_ul_valid <= s9_valid && !s9_sideband.downlink;
      s10_dl_valid <= s9_valid && s9_sideband.downlink;
      if (s9_valid && s9_sideband.downlink) begin
        sat_running_q <= vector_saturated;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (en && s9_valid) begin
      s10_bvec.seq <= s9_sideband.seq;
      s10_bvec.ctx <= s9_sideband.ctx;
      for (int level = 0; level < MaxLayers; level++) begin
        s10_bvec.b[level].re <= round_sat_b(s9_half[level].re);
        s10_bvec.b[level].im <= round_sat_b(s9_half[level].im);
      end
      s10_dl.ctx <= s9_sideband.ctx;
      s10_dl.saturated <= vector_saturated;
      s10_dl.beat.last <= s9_sideband.last;
      for (int lane = 0; lane < Lanes; lane++) begin
        s10_dl.beat.keep[4*lane+:4] <= {4{s9_sideband.keep[lane]}};
        s10_dl.beat.data[ComplexW*lane+:ComplexW] <=
            s9_sideband.keep[lane] ? {x_im[lane][SampleW-1:0], x_re[lane][SampleW-1:0]} : '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output queues
  // ---------------------------------------------------------------------------

  dl_entry_t dfifo_out;

  kur_fifo #(
      .type_t(bvec_t),
      .Depth (2)
  ) u_bvec_fifo (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(job_start_i),
      .in_valid_i(s10_ul_valid),
      .in_ready_o(bfifo_ready),
      .in_i(s10_bvec),
      .out_valid_o(bvec_valid_o),
      .out_ready_i(bvec_ready_i),
      .out_o(bvec_o)
  );

  kur_fifo #(
      .type_t(dl_entry_t),
      .Depth (2)
  ) u_out_fifo (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(job_start_i),
      .in_valid_i(s10_dl_valid),
      .in_ready_o(dfifo_ready),
      .in_i(s10_dl),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_o(dfifo_out)
  );

  assign out_o = dfifo_out.beat;

  // Release the context and report the count once the last beat has left
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_valid_o <= 1'b0;
      release_ctx_o   <= '0;
      sat_valid_o     <= 1'b0;
      sat_count_o     <= '0;
    end else begin
      release_valid_o <= out_valid_o && out_ready_i && dfifo_out.beat.last && !job_start_i;
      sat_valid_o     <= out_valid_o && out_ready_i && dfifo_out.beat.last && !job_start_i;
      if (out_valid_o && out_ready_i && dfifo_out.beat.last) begin
        release_ctx_o <= dfifo_out.ctx;
        sat_count_o   <= dfifo_out.saturated;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  initial begin
    assert (Lanes == MaxLayers && SatCountW >= $clog2(MaxAntennas + 1))
    else $fatal(1, "kur_mac_output: built for eight lanes and 32 antennas");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) s10_ul_valid && en |-> bfifo_ready)
  else $error("kur_mac_output: uplink queue overflow");

  assert property (@(posedge clk_i) disable iff (!rst_ni) s10_dl_valid && en |-> dfifo_ready)
  else $error("kur_mac_output: downlink queue overflow");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   out_valid_o && !out_ready_i && !job_start_i |=> out_valid_o && $stable(
      out_o
  ))
  else $error("kur_mac_output: output beat changed while stalled");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   s9_valid && s9_sideband.downlink && s9_sideband.first |-> s9_sideband.keep[0])
  else $error("kur_mac_output: downlink beat without antennas");
`endif

endmodule

// Triangular solver

module kur_trisolve
  import kur_pkg::*;
#(
    parameter cfg_t Cfg = DefaultCfg
) (
    input  logic       clk_i,
    // verilator lint_off SYNCASYNCNET
    // The reset also gates the assertions at the end of the module
    input  logic       rst_ni,
    // verilator lint_on SYNCASYNCNET
    // verilator lint_off UNUSEDSIGNAL
    // Only the layer count of the job is used
    input  job_t       job_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic       bcast_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    // Only the context, level, R row, 1/r_ll and layer fields are used
    input  ctx_bcast_t bcast_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic       bvec_valid_i,
    output logic       bvec_ready_o,
    input  bvec_t      bvec_i,
    output logic       zvec_valid_o,
    input  logic       zvec_ready_i,
    output zvec_t      zvec_o,
    input  logic       vec_valid_i,
    output logic       vec_ready_o,
    // verilator lint_off UNUSEDSIGNAL
    // Only the sequence number, context and the eight symbol lanes are used
    input  vec_beat_t  vec_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic       wvec_valid_o,
    input  logic       wvec_ready_i,
    output wvec_t      wvec_o
);

  localparam int unsigned SymbolW = SampleW - 2;

  logic en;
  logic zfifo_ready;
  logic wfifo_ready;
  logic [LayerCountW-1:0] layers;

  // Register the layer count, which steers the step muxes of both engines
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      layers <= LayerCountW'(1);
    end else begin
      layers <= job_i.layers;
    end
  end

  // The whole solver advances only while both output queues have room, so
  // the stall comes from registers
  assign en = zfifo_ready && wfifo_ready;

  // ---------------------------------------------------------------------------
  // Layer order of each context
  // ---------------------------------------------------------------------------

  logic [NumContexts-1:0][MaxLayers-1:0][LayerW-1:0] perm_q;

  always_ff @(posedge clk_i) begin
    if (bcast_valid_i) begin
      perm_q[bcast_i.ctx][bcast_i.level] <= bcast_i.layer;
    end
  end

  // Backward coefficients are kept with the steps reversed, so row N-1-t
  // comes from the beat of level t
  logic [LayerW-1:0] bwd_index;
  r_cplx_t [MaxLayers-1:0] bwd_row;

  assign bwd_index = LayerW'(layers - 1'b1 - LayerCountW'(bcast_i.level));

  always_comb begin
    bwd_row = '0;
    for (int col = 0; col < MaxLayers; col++) begin
      for (int count = 1; count <= MaxLayers; count++) begin
        if ((layers == LayerCountW'(count)) && (col < count)) begin
          bwd_row[col] = bcast_i.r[count-1-col];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Downlink input: tree order, scaled down by 8
  // ---------------------------------------------------------------------------

  logic dl_valid_q;
  logic [VecIdxW-1:0] dl_seq_q;
  logic [CtxW-1:0] dl_ctx_q;
  b_cplx_t [MaxLayers-1:0] dl_v_q;
  logic dl_take;
  logic fwd_in_ready;

  assign dl_take = dl_valid_q && fwd_in_ready;
  assign vec_ready_o = !dl_valid_q || dl_take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dl_valid_q <= 1'b0;
    end else if (vec_valid_i && vec_ready_o) begin
      dl_valid_q <= 1'b1;
    end else if (dl_take) begin
      dl_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (vec_valid_i && vec_ready_o) begin
      dl_seq_q <= vec_i.seq;
      dl_ctx_q <= vec_i.ctx;
      for (int level = 0; level < MaxLayers; level++) begin
        automatic logic [LayerW-1:0] layer = perm_q[vec_i.ctx][level];
        automatic
        logic signed [SampleW:0]
        s_re = (SampleW + 1)'($signed(
            vec_i.data[ComplexW*layer+:SampleW]
        ));
        automatic
        logic signed [SampleW:0]
        s_im = (SampleW + 1)'($signed(
            vec_i.data[ComplexW*layer+SampleW+:SampleW]
        ));
        if (LayerCountW'(level) < layers) begin
          dl_v_q[level].re <= BW'($signed(SymbolW'((s_re + 17'sd4) >>> 3)));
          dl_v_q[level].im <= BW'($signed(SymbolW'((s_im + 17'sd4) >>> 3)));
        end else begin
          dl_v_q[level] <= '0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Forward substitution, R^H z = b in uplink and R^H u = v in downlink
  // ---------------------------------------------------------------------------

  logic fwd_in_valid;
  logic [VecIdxW-1:0] fwd_in_seq;
  logic [CtxW-1:0] fwd_in_ctx;
  b_cplx_t [MaxLayers-1:0] fwd_in_x;
  logic fwd_out_valid;
  logic [VecIdxW-1:0] fwd_out_seq;
  logic [CtxW-1:0] fwd_out_ctx;
  logic fwd_out_downlink;
  z_cplx_t [MaxLayers-1:0] fwd_out_y;

  // Downlink vectors go first; a job never mixes the two directions
  assign fwd_in_valid = dl_valid_q || bvec_valid_i;
  assign fwd_in_seq = dl_valid_q ? dl_seq_q : bvec_i.seq;
  assign fwd_in_ctx = dl_valid_q ? dl_ctx_q : bvec_i.ctx;
  assign fwd_in_x = dl_valid_q ? dl_v_q : bvec_i.b;
  assign bvec_ready_o = fwd_in_ready && !dl_valid_q;

  kur_subst #(
      .Cfg(Cfg),
      .Conjugate(1'b1),
      .ByColumn(1'b1)
  ) u_forward (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .en_i(en),
      .layers_i(layers),
      .coef_wr_valid_i(bcast_valid_i),
      .coef_wr_ctx_i(bcast_i.ctx),
      .coef_wr_index_i(bcast_i.level),
      .coef_wr_i(bcast_i.r),
      .inv_wr_i(bcast_i.inv_r),
      .in_valid_i(fwd_in_valid),
      .in_ready_o(fwd_in_ready),
      .in_seq_i(fwd_in_seq),
      .in_ctx_i(fwd_in_ctx),
      .in_downlink_i(dl_valid_q),
      .in_x_i(fwd_in_x),
      .out_valid_o(fwd_out_valid),
      .out_seq_o(fwd_out_seq),
      .out_ctx_o(fwd_out_ctx),
      .out_downlink_o(fwd_out_downlink),
      .out_y_o(fwd_out_y)
  );

  // ---------------------------------------------------------------------------
  // Uplink output queue
  // ---------------------------------------------------------------------------

  zvec_t zvec_out;
  logic  zfifo_push;

  assign zfifo_push   = fwd_out_valid && !fwd_out_downlink;
  assign zvec_out.seq = fwd_out_seq;
  assign zvec_out.ctx = fwd_out_ctx;

  always_comb begin
    for (int level = 0; level < MaxLayers; level++) begin
      zvec_out.z[level] = (LayerCountW'(level) < layers) ? fwd_out_y[level] : '0;
    end
  end

  kur_fifo #(
      .type_t(zvec_t),
      .Depth (2)
  ) u_zvec_fifo (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(1'b0),
      .in_valid_i(zfifo_push),
      .in_ready_o(zfifo_ready),
      .in_i(zvec_out),
      .out_valid_o(zvec_valid_o),
      .out_ready_i(zvec_ready_i),
      .out_o(zvec_o)
  );

  // ---------------------------------------------------------------------------
  // Backward substitution R w = u, steps in reverse level order
  // ---------------------------------------------------------------------------

  logic bwd_in_valid;
  logic bwd_in_ready;
  b_cplx_t [MaxLayers-1:0] bwd_in_x;
  logic bwd_out_valid;
  logic [VecIdxW-1:0] bwd_out_seq;
  logic [CtxW-1:0] bwd_out_ctx;
  logic bwd_out_downlink;
  z_cplx_t [MaxLayers-1:0] bwd_out_y;

  assign bwd_in_valid = fwd_out_valid && fwd_out_downlink;

  // Reverse u into step order
  always_comb begin
    bwd_in_x = '0;
    for (int step = 0; step < MaxLayers; step++) begin
      for (int count = 1; count <= MaxLayers; count++) begin
        if ((layers == LayerCountW'(count)) && (step < count)) begin
          bwd_in_x[step].re = BW'(fwd_out_y[count-1-step].re);
          bwd_in_x[step].im = BW'(fwd_out_y[count-1-step].im);
        end
      end
    end
  end

  kur_subst #(
      .Cfg(Cfg),
      .Conjugate(1'b0),
      .ByColumn(1'b0)
  ) u_backward (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .en_i(en),
      .layers_i(layers),
      .coef_wr_valid_i(bcast_valid_i),
      .coef_wr_ctx_i(bcast_i.ctx),
      .coef_wr_index_i(bwd_index),
      .coef_wr_i(bwd_row),
      .inv_wr_i(bcast_i.inv_r),
      .in_valid_i(bwd_in_valid),
      .in_ready_o(bwd_in_ready),
      .in_seq_i(fwd_out_seq),
      .in_ctx_i(fwd_out_ctx),
      .in_downlink_i(1'b1),
      .in_x_i(bwd_in_x),
      .out_valid_o(bwd_out_valid),
      .out_seq_o(bwd_out_seq),
      .out_ctx_o(bwd_out_ctx),
      .out_downlink_o(bwd_out_downlink),
      .out_y_o(bwd_out_y)
  );

  // ---------------------------------------------------------------------------
  // Downlink output queue
  // ---------------------------------------------------------------------------

  wvec_t wvec_out;

  assign wvec_out.seq = bwd_out_seq;
  assign wvec_out.ctx = bwd_out_ctx;

  // Put w back into level order
  always_comb begin
    wvec_out.w = '0;
    for (int level = 0; level < MaxLayers; level++) begin
      for (int count = 1; count <= MaxLayers; count++) begin
        if ((layers == LayerCountW'(count)) && (level < count)) begin
          wvec_out.w[level].re = bwd_out_y[count-1-level].re;
          wvec_out.w[level].im = bwd_out_y[count-1-level].im;
        end
      end
    end
  end

  // The engines finish up to four vectors on consecutive cycles while the
  // array takes one every four cycles, so the queue holds a whole burst
  kur_fifo #(
      .type_t(wvec_t),
      .Depth (4)
  ) u_wvec_fifo (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(1'b0),
      .in_valid_i(bwd_out_valid),
      .in_ready_o(wfifo_ready),
      .in_i(wvec_out),
      .out_valid_o(wvec_valid_o),
      .out_ready_i(wvec_ready_i),
      .out_o(wvec_o)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  initial begin
    assert (Cfg.max_layers == MaxLayers)
    else $fatal(1, "kur_trisolve: built for the package layer count");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   bvec_valid_i && !bvec_ready_o |=> bvec_valid_i && $stable(
      bvec_i
  ))
  else $error("kur_trisolve: input vector changed while stalled");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   vec_valid_i && !vec_ready_o |=> vec_valid_i && $stable(
      vec_i
  ))
  else $error("kur_trisolve: layer vector changed while stalled");

  assert property (@(posedge clk_i) disable iff (!rst_ni) vec_valid_i |-> vec_i.first && vec_i.last)
  else $error("kur_trisolve: a layer vector is one beat");

  // The backward engine takes every forward result when it arrives
  assert property (@(posedge clk_i) disable iff (!rst_ni) bwd_in_valid && en |-> bwd_in_ready)
  else $error("kur_trisolve: backward substitution refused a vector");

  assert property (@(posedge clk_i) disable iff (!rst_ni) bwd_out_valid |-> bwd_out_downlink)
  else $error("kur_trisolve: uplink vector in the backward substitution");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !(dl_valid_q && bvec_valid_i))
  else $error("kur_trisolve: uplink and downlink vectors at once");
`endif

endmodule

// Channel context store

module kur_context
  import kur_pkg::*;
#(
    parameter cfg_t Cfg = DefaultCfg
) (
    input  logic                           clk_i,
    // verilator lint_off SYNCASYNCNET
    // The reset also gates the assertions at the end of the module
    input  logic                           rst_ni,
    // verilator lint_on SYNCASYNCNET
    // verilator lint_off UNUSEDSIGNAL
    // Only the sizes, count, group and channel address fields of the job are used
    input  job_t                           job_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                           job_start_i,
    input  logic                           job_active_i,
    input  logic         [    VecIdxW-1:0] job_stop_i,
    input  logic         [    VecIdxW-1:0] job_fetch_limit_i,
    output logic                           chan_rd_req_valid_o,
    input  logic                           chan_rd_req_ready_i,
    output dma_rd_req_t                    chan_rd_req_o,
    input  logic                           chan_rd_beat_valid_i,
    output logic                           chan_rd_beat_ready_o,
    input  dma_rd_beat_t                   chan_rd_beat_i,
    output logic                           err_valid_o,
    output err_evt_t                       err_o,
    input  logic                           gram_h_rd_valid_i,
    output logic                           gram_h_rd_ready_o,
    input  h_rd_req_t                      gram_h_rd_i,
    output logic                           gram_h_data_valid_o,
    output logic         [      HRowW-1:0] gram_h_data_o,
    input  logic                           bank_h_rd_valid_i,
    output logic                           bank_h_rd_ready_o,
    input  h_rd_req_t                      bank_h_rd_i,
    output logic                           bank_h_data_valid_o,
    output logic         [      HRowW-1:0] bank_h_data_o,
    input  logic                           bank_idle_i,
    output logic                           chol_start_valid_o,
    input  logic                           chol_start_ready_i,
    output logic         [       CtxW-1:0] chol_start_ctx_o,
    output logic         [   ChanIdxW-1:0] chol_start_channel_o,
    output logic         [    VecIdxW-1:0] chol_start_first_o,
    input  logic                           chol_row_valid_i,
    input  ctx_bcast_t                     chol_row_i,
    input  logic                           chol_done_valid_i,
    input  logic                           chol_done_failed_i,
    output logic                           bcast_valid_o,
    output ctx_bcast_t                     bcast_o,
    output ctx_status_t  [NumContexts-1:0] ctx_status_o,
    input  logic                           admit_valid_i,
    input  logic         [       CtxW-1:0] admit_ctx_i,
    input  logic                           release_valid_i,
    input  logic         [       CtxW-1:0] release_ctx_i,
    output logic                           idle_o
);

  localparam int unsigned RefW = 10;
  localparam int unsigned StoreDepth = NumContexts * MaxAntennas;
  localparam int unsigned StoreAddrW = $clog2(StoreDepth);
  localparam logic [VecIdxW-1:0] NoStop = '1;

  typedef enum logic [2:0] {
    CtxFree,
    CtxFetching,
    CtxFetched,
    CtxFactorizing,
    CtxPublished,
    CtxFailed
  } ctx_state_e;

  ctx_state_e [NumContexts-1:0] state_q;
  logic [NumContexts-1:0][ChanIdxW-1:0] channel_q;
  logic [NumContexts-1:0][VecIdxW-1:0] first_q;
  logic [NumContexts-1:0][VecIdxW-1:0] end_q;
  logic [NumContexts-1:0][VecIdxW-1:0] next_q;
  logic [NumContexts-1:0][RefW-1:0] refs_q;

  // ---------------------------------------------------------------------------
  // Channel allocation and fetch
  // ---------------------------------------------------------------------------

  logic [ChanIdxW-1:0] alloc_channel_q;
  logic [VecIdxW-1:0] alloc_first_q;
  localparam int unsigned AddrHalfW = AxiAddrW / 2;

  logic [AddrHalfW-1:0] offset_lo_q;
  logic [AddrHalfW-1:0] offset_hi_q;
  logic offset_carry_q;
  logic addr_carry_q;
  logic req_hi_q;
  logic [CtxW-1:0] alloc_ctx_q;
  logic [VecIdxW-1:0] local_stop_q;
  logic [VecIdxW:0] alloc_end;
  logic alloc_due;
  logic alloc;

  logic fetch_busy_q;
  logic req_pending_q;
  dma_rd_req_t req_q;
  logic [CtxW-1:0] fetch_ctx_q;
  logic [AntennaW-1:0] fetch_row_q;
  logic fetch_err_q;
  logic beat;
  logic beat_err_first;

  logic [CtxW-1:0] start_ptr_q;
  logic [CtxW-1:0] chol_ctx_q;

  // Channels below the fetch limit are fetched, which includes the channel at
  // the stop while its code can still be beaten by a channel error
  assign alloc_due = job_active_i && (alloc_first_q < job_i.vectors) &&
                     (alloc_first_q < job_fetch_limit_i) && (alloc_first_q < local_stop_q);
  assign alloc = alloc_due && !fetch_busy_q && (state_q[alloc_ctx_q] == CtxFree);
  assign alloc_end = {1'b0, alloc_first_q} + (VecIdxW + 1)'(job_i.group);

  assign beat = chan_rd_beat_valid_i;
  assign beat_err_first = beat && chan_rd_beat_i.err && !fetch_err_q;
  assign chan_rd_beat_ready_o = 1'b1;
  assign chan_rd_req_valid_o = req_pending_q;
  assign chan_rd_req_o = req_q;

  // Count channels and first vectors by accumulation
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_channel_q <= '0;
      alloc_first_q   <= '0;
      alloc_ctx_q     <= '0;
    end else if (job_start_i) begin
      alloc_channel_q <= '0;
      alloc_first_q   <= '0;
      alloc_ctx_q     <= '0;
    end else if (alloc) begin
      alloc_channel_q <= alloc_channel_q + 1'b1;
      alloc_first_q   <= alloc_first_q + VecIdxW'(job_i.group);
      alloc_ctx_q     <= alloc_ctx_q + 1'b1;
    end
  end

  // Accumulate the channel offset in two halves. The upper half takes the
  // carry a cycle later, which is always before the next allocation because
  // an allocation waits for the fetch it starts to end.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offset_lo_q    <= '0;
      offset_hi_q    <= '0;
      offset_carry_q <= 1'b0;
    end else if (job_start_i) begin
      offset_lo_q    <= '0;
      offset_hi_q    <= '0;
      offset_carry_q <= 1'b0;
    end else if (alloc) begin
      {offset_carry_q, offset_lo_q} <= {1'b0, offset_lo_q} + (AddrHalfW + 1)'(job_i.chan_stride);
    end else if (offset_carry_q) begin
      offset_hi_q    <= offset_hi_q + 1'b1;
      offset_carry_q <= 1'b0;
    end
  end

  // Issue one fetch and take its beats
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_busy_q  <= 1'b0;
      req_pending_q <= 1'b0;
      req_hi_q      <= 1'b0;
      addr_carry_q  <= 1'b0;
      req_q         <= '0;
      fetch_ctx_q   <= '0;
      fetch_row_q   <= '0;
      fetch_err_q   <= 1'b0;
    end else if (job_start_i) begin
      fetch_busy_q  <= 1'b0;
      req_pending_q <= 1'b0;
      req_hi_q      <= 1'b0;
      fetch_row_q   <= '0;
      fetch_err_q   <= 1'b0;
    end else if (alloc) begin
      fetch_busy_q <= 1'b1;
      req_hi_q     <= 1'b1;
      {addr_carry_q, req_q.addr[AddrHalfW-1:0]} <=
          {1'b0, job_i.chan_base[AddrHalfW-1:0]} + {1'b0, offset_lo_q};
      req_q.beats  <= DmaBeatsW'(job_i.antennas);
      fetch_ctx_q  <= alloc_ctx_q;
      fetch_row_q  <= '0;
      fetch_err_q  <= 1'b0;
    end else if (req_hi_q) begin
      // Add the upper half a cycle after the lower one, then request
      req_q.addr[AxiAddrW-1:AddrHalfW] <= job_i.chan_base[AxiAddrW-1:AddrHalfW] + offset_hi_q +
                                          AddrHalfW'(addr_carry_q);
      req_hi_q      <= 1'b0;
      req_pending_q <= 1'b1;
    end else begin
      if (req_pending_q && chan_rd_req_ready_i) begin
        req_pending_q <= 1'b0;
      end
      if (beat) begin
        fetch_row_q <= fetch_row_q + 1'b1;
        if (chan_rd_beat_i.err) begin
          fetch_err_q <= 1'b1;
        end
        if (chan_rd_beat_i.last) begin
          fetch_busy_q <= 1'b0;
        end
      end
    end
  end

  // Raise the channel read error once per channel
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_o <= 1'b0;
      err_o <= '0;
    end else begin
      err_valid_o <= beat_err_first && !job_start_i;
      if (beat_err_first) begin
        err_o.code  <= CodeChanReadError;
        err_o.stop  <= first_q[fetch_ctx_q];
        err_o.fault <= VecIdxW'(channel_q[fetch_ctx_q]);
      end
    end
  end

  // Stop allocating past a failed channel
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      local_stop_q <= NoStop;
    end else if (job_start_i) begin
      local_stop_q <= NoStop;
    end else if (beat_err_first && (first_q[fetch_ctx_q] < local_stop_q)) begin
      local_stop_q <= first_q[fetch_ctx_q];
    end else if (chol_done_valid_i && chol_done_failed_i &&
                 (first_q[chol_ctx_q] < local_stop_q)) begin
      local_stop_q <= first_q[chol_ctx_q];
    end
  end

  // ---------------------------------------------------------------------------
  // Factorization start and publication
  // ---------------------------------------------------------------------------

  assign chol_start_valid_o = (state_q[start_ptr_q] == CtxFetched);
  assign chol_start_ctx_o = start_ptr_q;
  assign chol_start_channel_o = channel_q[start_ptr_q];
  assign chol_start_first_o = first_q[start_ptr_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_ptr_q <= '0;
      chol_ctx_q  <= '0;
    end else if (job_start_i) begin
      start_ptr_q <= '0;
    end else if (chol_start_valid_o && chol_start_ready_i) begin
      start_ptr_q <= start_ptr_q + 1'b1;
      chol_ctx_q  <= start_ptr_q;
    end
  end

  // Forward broadcast beats one cycle later. A channel at or past the stop is
  // factorized only for its error, so its rows are dropped.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bcast_valid_o <= 1'b0;
    end else begin
      bcast_valid_o <= chol_row_valid_i && !job_start_i && (first_q[chol_row_i.ctx] < job_stop_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (chol_row_valid_i) begin
      bcast_o <= chol_row_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Context states and reference counts
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= {NumContexts{CtxFree}};
      channel_q <= '0;
      first_q   <= '0;
      end_q     <= '0;
      next_q    <= '0;
      refs_q    <= '0;
    end else if (job_start_i) begin
      state_q <= {NumContexts{CtxFree}};
      next_q  <= '0;
      refs_q  <= '0;
    end else begin
      for (int ctx = 0; ctx < NumContexts; ctx++) begin
        automatic logic admit = admit_valid_i && (admit_ctx_i == CtxW'(ctx));
        automatic logic rel = release_valid_i && (release_ctx_i == CtxW'(ctx));
        automatic logic drained = (next_q[ctx] >= end_q[ctx]) || (next_q[ctx] >= job_stop_i);

        // Allocate the next channel
        if (alloc && (alloc_ctx_q == CtxW'(ctx))) begin
          state_q[ctx] <= CtxFetching;
          channel_q[ctx] <= alloc_channel_q;
          first_q[ctx] <= alloc_first_q;
          end_q[ctx]     <= (alloc_end > {1'b0, job_i.vectors}) ? job_i.vectors :
                                                                  alloc_end[VecIdxW-1:0];
          next_q[ctx] <= alloc_first_q;
          refs_q[ctx] <= '0;
        end

        // Fetch done
        if (beat && chan_rd_beat_i.last && (fetch_ctx_q == CtxW'(ctx))) begin
          state_q[ctx] <= (fetch_err_q || chan_rd_beat_i.err) ? CtxFailed : CtxFetched;
        end

        // Factorization started, published or failed
        if (chol_start_valid_o && chol_start_ready_i && (start_ptr_q == CtxW'(ctx))) begin
          state_q[ctx] <= CtxFactorizing;
        end
        if (chol_row_valid_i && chol_row_i.last && (chol_row_i.ctx == CtxW'(ctx))) begin
          state_q[ctx] <= CtxPublished;
        end
        if (chol_done_valid_i && chol_done_failed_i && (chol_ctx_q == CtxW'(ctx))) begin
          state_q[ctx] <= CtxFailed;
        end

        // Admissions and releases
        if (admit) begin
          next_q[ctx] <= next_q[ctx] + 1'b1;
        end
        if (admit && !rel) begin
          refs_q[ctx] <= refs_q[ctx] + 1'b1;
        end else if (rel && !admit) begin
          refs_q[ctx] <= refs_q[ctx] - 1'b1;
        end

        // Free a context with nothing left to admit and no reference
        if ((state_q[ctx] == CtxPublished) && drained && (refs_q[ctx] == '0) && !admit) begin
          state_q[ctx] <= CtxFree;
        end
      end
    end
  end

  always_comb begin
    for (int ctx = 0; ctx < NumContexts; ctx++) begin
      ctx_status_o[ctx].published = (state_q[ctx] == CtxPublished);
      ctx_status_o[ctx].failed = (state_q[ctx] == CtxFailed);
      ctx_status_o[ctx].channel = channel_q[ctx];
    end
  end

  // ---------------------------------------------------------------------------
  // H store
  // ---------------------------------------------------------------------------

  logic grant_gram;
  logic grant_bank;
  logic bank_first_q;
  logic [StoreAddrW-1:0] rd_addr;
  logic [HRowW-1:0] rd_data;

  // Alternate between the two readers when both ask
  assign grant_gram = gram_h_rd_valid_i && (!bank_h_rd_valid_i || !bank_first_q);
  assign grant_bank = bank_h_rd_valid_i && !grant_gram;
  assign gram_h_rd_ready_o = grant_gram;
  assign bank_h_rd_ready_o = grant_bank;
  assign rd_addr = grant_gram ? {gram_h_rd_i.ctx, gram_h_rd_i.row} :
                                {bank_h_rd_i.ctx, bank_h_rd_i.row};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_first_q <= 1'b0;
      gram_h_data_valid_o <= 1'b0;
      bank_h_data_valid_o <= 1'b0;
    end else begin
      if (gram_h_rd_valid_i && bank_h_rd_valid_i) begin
        bank_first_q <= grant_gram;
      end
      gram_h_data_valid_o <= grant_gram;
      bank_h_data_valid_o <= grant_bank;
    end
  end

  kur_ram_1r1w #(
      .Width(HRowW),
      .Depth(StoreDepth)
  ) u_h_store (
      .clk_i(clk_i),
      .wr_en_i(beat),
      .wr_addr_i({fetch_ctx_q, fetch_row_q}),
      .wr_data_i(chan_rd_beat_i.data),
      .rd_en_i(grant_gram || grant_bank),
      .rd_addr_i(rd_addr),
      .rd_data_o(rd_data)
  );

  assign gram_h_data_o = rd_data;
  assign bank_h_data_o = rd_data;

  // ---------------------------------------------------------------------------
  // Idle
  // ---------------------------------------------------------------------------

  // A channel still due for allocation keeps preprocessing busy, so a job does
  // not close before the channel at its stop has been fetched. The bank loader's
  // work counts as well, because a channel published just before the stop fell
  // is still loaded.
  always_comb begin
    idle_o = !fetch_busy_q && !gram_h_data_valid_o && !bank_h_data_valid_o && bank_idle_i &&
             !err_valid_o && !bcast_valid_o && !(alloc_due && !job_start_i);
    for (int ctx = 0; ctx < NumContexts; ctx++) begin
      if ((state_q[ctx] == CtxFetched) || (state_q[ctx] == CtxFactorizing)) begin
        idle_o = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  initial begin
    assert (Cfg.num_contexts == NumContexts)
    else $fatal(1, "kur_context: built for the package context count");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   chan_rd_req_valid_o && !chan_rd_req_ready_i |=>
                   chan_rd_req_valid_o && $stable(
      chan_rd_req_o
  ))
  else $error("kur_context: fetch request changed while stalled");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   chol_start_valid_o && !chol_start_ready_i && !job_start_i |=>
                   chol_start_valid_o && $stable(
      chol_start_ctx_o
  ))
  else $error("kur_context: factorization start changed while stalled");

  assert property (@(posedge clk_i) disable iff (!rst_ni) chan_rd_beat_valid_i |-> fetch_busy_q)
  else $error("kur_context: channel beat with no fetch outstanding");

  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc |-> !offset_carry_q && !req_hi_q)
  else $error("kur_context: channel offset still settling at an allocation");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   chan_rd_beat_valid_i |->
                   (chan_rd_beat_i.last == (fetch_row_q == AntennaW'(job_i.antennas - 1'b1))))
  else $error("kur_context: fetch beat count differs from A");

  assert property (@(posedge clk_i) disable iff (!rst_ni) job_start_i |-> idle_o || !job_active_i)
  else $error("kur_context: job started with preprocessing busy");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   admit_valid_i |-> state_q[admit_ctx_i] == CtxPublished)
  else $error("kur_context: vector admitted to an unpublished context");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   admit_valid_i |-> next_q[admit_ctx_i] < end_q[admit_ctx_i])
  else $error("kur_context: more vectors admitted than the channel has");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   release_valid_i && !(admit_valid_i && admit_ctx_i == release_ctx_i) |->
                   refs_q[release_ctx_i] != '0)
  else $error("kur_context: release without a reference");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   admit_valid_i |-> refs_q[admit_ctx_i] != '1)
  else $error("kur_context: reference count overflow");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   chol_row_valid_i |-> state_q[chol_row_i.ctx] == CtxFactorizing)
  else $error("kur_context: broadcast for a context not being factorized");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   chol_done_valid_i && !chol_done_failed_i |->
                   state_q[chol_ctx_q] inside {CtxPublished, CtxFree})
  else $error("kur_context: factorization done without publication");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   gram_h_data_valid_o |-> !bank_h_data_valid_o)
  else $error("kur_context: H store returned two rows at once");
`endif

endmodule

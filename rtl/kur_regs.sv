// APB register unit

module kur_regs
  import kur_pkg::*;
  import kur_ctrl_pkg::*;
#(
    // verilator lint_off UNUSEDPARAM
    // The register map does not depend on the configuration
    parameter cfg_t Cfg = DefaultCfg,
    // verilator lint_on UNUSEDPARAM
    parameter type apb_req_t = kur_pkg::apb_req_t,
    parameter type apb_rsp_t = kur_pkg::apb_rsp_t
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // Assertions sample the reset in their disable condition
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    // verilator lint_off UNUSEDSIGNAL
    // pprot has no effect on any access
    input apb_req_t apb_req_i,
    // verilator lint_on UNUSEDSIGNAL
    output apb_rsp_t apb_rsp_o,
    output regs_to_job_t regs_to_job_o,
    input job_to_regs_t job_to_regs_i,
    output logic irq_o
);

  // Software-visible state
  logic enable_q;
  logic [IrqW-1:0] irq_status_q;
  logic [IrqW-1:0] irq_enable_q;
  logic [AxiAddrW-1:DescShift] desc_base_q;
  logic [RingIdxW-1:0] desc_size_q;
  logic [RingIdxW-1:0] desc_head_q;
  logic [RingIdxW-1:0] desc_tail_q;
  logic [SeqW-1:0] next_seq_q;
  logic [AxiAddrW-1:CplShift] cpl_base_q;
  logic [RingIdxW-1:0] cpl_size_q;
  logic [RingIdxW-1:0] cpl_head_q;
  logic [RingIdxW-1:0] cpl_tail_q;
  logic [CounterW-1:0] jobs_done_q;
  logic [CounterW-1:0] jobs_failed_q;
  logic [CounterW-1:0] vectors_out_q;
  logic [CounterW-1:0] nodes_q;
  logic [CounterW-1:0] saturated_q;
  logic ready_q;

  // Access decode
  logic access;
  logic write;
  logic [ApbDataW-1:0] wdata;
  logic full_strobe;
  logic status_idle;
  logic ring_config_open;
  logic mapped;
  logic writable;
  logic write_refused;
  logic write_ok;
  logic [ApbDataW-1:0] rdata;
  logic [ApbDataW-1:0] status_word;

  assign access = apb_req_i.psel && apb_req_i.penable && ready_q;
  assign write = access && apb_req_i.pwrite;
  assign wdata = apb_req_i.pwdata;
  assign full_strobe = (apb_req_i.pstrb == '1);

  always_comb begin
    status_word = '0;
    status_word[StatusBusyBit] = job_to_regs_i.busy;
    status_word[StatusFetchedBit] = job_to_regs_i.fetched;
    status_word[StatusCplFullBit] = job_to_regs_i.cpl_full;
  end

  assign status_idle = !job_to_regs_i.busy && !job_to_regs_i.fetched && !job_to_regs_i.cpl_full;
  assign ring_config_open = !enable_q && status_idle;

  // Decode the address into read data, mapping and write rules
  always_comb begin
    rdata = '0;
    mapped = 1'b1;
    writable = 1'b0;
    write_refused = 1'b0;
    unique case (apb_req_i.paddr)
      RegId: rdata = IdValue;
      RegVersion: rdata = VersionValue;
      RegCtrl: begin
        rdata[CtrlEnableBit] = enable_q;
        writable = 1'b1;
      end
      RegStatus: rdata = status_word;
      RegAbort: writable = 1'b1;
      RegActiveSeq: rdata = job_to_regs_i.active_seq;
      RegIrqStatus: begin
        rdata[IrqW-1:0] = irq_status_q;
        writable = 1'b1;
      end
      RegIrqEnable: begin
        rdata[IrqW-1:0] = irq_enable_q;
        writable = 1'b1;
      end
      RegDescBaseLo: begin
        rdata = {desc_base_q[31:DescShift], DescShift'(0)};
        writable = 1'b1;
        write_refused = !ring_config_open;
      end
      RegDescBaseHi: begin
        rdata = desc_base_q[63:32];
        writable = 1'b1;
        write_refused = !ring_config_open;
      end
      RegDescSize: begin
        rdata[RingIdxW-1:0] = desc_size_q;
        writable = 1'b1;
        write_refused = !ring_config_open;
      end
      RegDescHead: rdata[RingIdxW-1:0] = desc_head_q;
      RegDescTail: begin
        rdata[RingIdxW-1:0] = desc_tail_q;
        writable = 1'b1;
        write_refused = (wdata[RingIdxW-1:0] >= desc_size_q);
      end
      RegCplBaseLo: begin
        rdata = {cpl_base_q[31:CplShift], CplShift'(0)};
        writable = 1'b1;
        write_refused = !ring_config_open;
      end
      RegCplBaseHi: begin
        rdata = cpl_base_q[63:32];
        writable = 1'b1;
        write_refused = !ring_config_open;
      end
      RegCplSize: begin
        rdata[RingIdxW-1:0] = cpl_size_q;
        writable = 1'b1;
        write_refused = !ring_config_open;
      end
      RegCplHead: begin
        rdata[RingIdxW-1:0] = cpl_head_q;
        writable = 1'b1;
        write_refused = (wdata[RingIdxW-1:0] >= cpl_size_q);
      end
      RegCplTail: rdata[RingIdxW-1:0] = cpl_tail_q;
      RegJobsDone: rdata = jobs_done_q;
      RegJobsFailed: rdata = jobs_failed_q;
      RegVectorsOut: rdata = vectors_out_q;
      RegNodes: rdata = nodes_q;
      RegSaturated: rdata = saturated_q;
      default: mapped = 1'b0;
    endcase
  end

  assign write_ok = write && mapped && writable && full_strobe && !write_refused;

  // Answer in the access phase; pready stays low until the first edge after reset
  always_comb begin
    apb_rsp_o = '0;
    apb_rsp_o.pready = ready_q;
    if (access) begin
      apb_rsp_o.prdata  = (apb_req_i.pwrite || !mapped) ? '0 : rdata;
      apb_rsp_o.pslverr = !mapped || (apb_req_i.pwrite && !write_ok);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  // Hardware events from the job unit
  logic cpl_valid;
  logic cpl_failed;
  logic [IrqW-1:0] irq_set;

  assign cpl_valid  = job_to_regs_i.cpl_valid;
  assign cpl_failed = (job_to_regs_i.cpl_code != CodeOk);

  always_comb begin
    irq_set = '0;
    irq_set[IrqDoneBit] = cpl_valid && !job_to_regs_i.cpl_err;
    irq_set[IrqFailedBit] = cpl_valid && cpl_failed;
    irq_set[IrqCplWrErrBit] = cpl_valid && job_to_regs_i.cpl_err;
  end

  // Write a register selected by the address
  function automatic logic sel(input logic [ApbAddrW-1:0] address);
    return write_ok && (apb_req_i.paddr == address);
  endfunction

  // Control and interrupt
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
      irq_status_q <= '0;
      irq_enable_q <= '0;
    end else begin
      if (sel(RegCtrl)) begin
        enable_q <= wdata[CtrlEnableBit];
      end

      // Clear by write of one, but a hardware set in the same cycle wins
      if (sel(RegIrqStatus)) begin
        irq_status_q <= (irq_status_q & ~wdata[IrqW-1:0]) | irq_set;
      end else begin
        irq_status_q <= irq_status_q | irq_set;
      end

      if (sel(RegIrqEnable)) begin
        irq_enable_q <= wdata[IrqW-1:0];
      end

    end
  end

  // Descriptor ring
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_base_q <= '0;
      desc_size_q <= '0;
      desc_head_q <= '0;
      desc_tail_q <= '0;
      next_seq_q  <= '0;
    end else begin
      if (sel(RegDescBaseLo)) begin
        desc_base_q[31:DescShift] <= wdata[31:DescShift];
      end
      if (sel(RegDescBaseHi)) begin
        desc_base_q[63:32] <= wdata;
      end

      // Resize restarts the ring and the sequence numbers
      if (sel(RegDescSize)) begin
        desc_size_q <= wdata[RingIdxW-1:0];
        desc_head_q <= '0;
        desc_tail_q <= '0;
        next_seq_q  <= '0;
      end else begin
        if (sel(RegDescTail)) begin
          desc_tail_q <= wdata[RingIdxW-1:0];
        end
        if (job_to_regs_i.desc_advance) begin
          desc_head_q <= (desc_head_q == desc_size_q - 1'b1) ? '0 : desc_head_q + 1'b1;
          next_seq_q  <= next_seq_q + 1'b1;
        end
      end
    end
  end

  // Completion ring
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_base_q <= '0;
      cpl_size_q <= '0;
      cpl_head_q <= '0;
      cpl_tail_q <= '0;
    end else begin
      if (sel(RegCplBaseLo)) begin
        cpl_base_q[31:CplShift] <= wdata[31:CplShift];
      end
      if (sel(RegCplBaseHi)) begin
        cpl_base_q[63:32] <= wdata;
      end

      if (sel(RegCplSize)) begin
        cpl_size_q <= wdata[RingIdxW-1:0];
        cpl_head_q <= '0;
        cpl_tail_q <= '0;
      end else begin
        if (sel(RegCplHead)) begin
          cpl_head_q <= wdata[RingIdxW-1:0];
        end
        if (cpl_valid) begin
          cpl_tail_q <= (cpl_tail_q == cpl_size_q - 1'b1) ? '0 : cpl_tail_q + 1'b1;
        end
      end
    end
  end

  // Count jobs at completion and vectors, nodes and saturated samples as they happen
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      jobs_done_q <= '0;
      jobs_failed_q <= '0;
      vectors_out_q <= '0;
      nodes_q <= '0;
      saturated_q <= '0;
    end else begin
      if (cpl_valid) begin
        jobs_done_q   <= jobs_done_q + 1'b1;
        jobs_failed_q <= jobs_failed_q + CounterW'(cpl_failed);
      end
      if (job_to_regs_i.vector_out) begin
        vectors_out_q <= vectors_out_q + 1'b1;
      end
      if (job_to_regs_i.nodes_valid) begin
        nodes_q <= nodes_q + CounterW'(job_to_regs_i.nodes_used);
      end
      if (job_to_regs_i.sat_valid) begin
        saturated_q <= saturated_q + CounterW'(job_to_regs_i.sat_count);
      end
    end
  end

  // Pass the abort on in its access cycle, so that an abort written in the cycle
  // the last beat is presented meets the commit there and loses to it. Low bits
  // of the ring bases read as zero.
  always_comb begin
    regs_to_job_o = '0;
    regs_to_job_o.enable = enable_q;
    regs_to_job_o.desc_base = {desc_base_q, DescShift'(0)};
    regs_to_job_o.desc_size = desc_size_q;
    regs_to_job_o.desc_head = desc_head_q;
    regs_to_job_o.desc_tail = desc_tail_q;
    regs_to_job_o.next_seq = next_seq_q;
    regs_to_job_o.cpl_base = {cpl_base_q, CplShift'(0)};
    regs_to_job_o.cpl_size = cpl_size_q;
    regs_to_job_o.cpl_head = cpl_head_q;
    regs_to_job_o.cpl_tail = cpl_tail_q;
    regs_to_job_o.abort_valid = sel(RegAbort) && wdata[AbortRequestBit];
    regs_to_job_o.abort_seq = wdata[AbortSeqW-1:0];
  end

  assign irq_o = |(irq_status_q & irq_enable_q);

`ifndef SYNTHESIS
  logic setup_phase;
  logic desc_resize;
  logic cpl_resize;

  assign setup_phase = apb_req_i.psel && !apb_req_i.penable;
  assign desc_resize = sel(RegDescSize);
  assign cpl_resize  = sel(RegCplSize);

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // APB protocol seen by the slave
  assert property (setup_phase |=> apb_req_i.psel && apb_req_i.penable)
  else $error("kur_regs: setup phase not followed by an access phase");

  assert property (setup_phase |=> $stable({apb_req_i.paddr, apb_req_i.pwrite, apb_req_i.pwdata}))
  else $error("kur_regs: request changed between setup and access");

  assert property (ready_q |=> apb_rsp_o.pready)
  else $error("kur_regs: wait state after reset");

  assert property (apb_rsp_o.pslverr |-> access)
  else $error("kur_regs: pslverr outside an access phase");

  // Ring pointers stay inside their rings
  assert property (desc_size_q != '0 |-> desc_head_q < desc_size_q)
  else $error("kur_regs: DESC_HEAD outside the ring");

  assert property (cpl_size_q != '0 |-> cpl_tail_q < cpl_size_q)
  else $error("kur_regs: CPL_TAIL outside the ring");

  // Ring sizes change only while the job unit is idle
  assert property (desc_resize |-> !job_to_regs_i.desc_advance)
  else $error("kur_regs: descriptor ring resized during a fetch");

  assert property (cpl_resize |-> !cpl_valid)
  else $error("kur_regs: completion ring resized during a completion");

  assert property (irq_o == |(irq_status_q & irq_enable_q))
  else $error("kur_regs: interrupt level does not follow status and enable");

  // Check pready in reset too, so this one overrides the default disable
  logic reset_seen;

  kur_reset_seen u_reset_seen (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .seen_o(reset_seen)
  );

  assert property (disable iff (1'b0) !rst_ni && reset_seen |-> !apb_rsp_o.pready)
  else $error("kur_regs: pready high in reset");
`endif

endmodule

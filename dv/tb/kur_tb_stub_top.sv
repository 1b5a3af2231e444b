// Stand-in block for testing the testbench models

// Testbench helper only. It has the ports of kur_top and a behavior simple
// enough to predict without the reference model: an APB register file, a
// memory-to-memory copy over AXI and a loopback of either input stream.
module kur_tb_stub_top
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

  localparam int unsigned ScratchWords = 16;
  localparam int unsigned BurstBeats = 4;
  localparam int unsigned WordBytes = AxiDataW / 8;
  localparam int unsigned LoopbackDepth = 8;

  localparam logic [ApbAddrW-1:0] StatusAddress = 12'h040;
  localparam logic [ApbAddrW-1:0] ControlAddress = 12'h044;
  localparam logic [ApbAddrW-1:0] SourceLowAddress = 12'h048;
  localparam logic [ApbAddrW-1:0] SourceHighAddress = 12'h04c;
  localparam logic [ApbAddrW-1:0] TargetLowAddress = 12'h050;
  localparam logic [ApbAddrW-1:0] TargetHighAddress = 12'h054;
  localparam logic [ApbAddrW-1:0] CountAddress = 12'h058;
  localparam logic [ApbAddrW-1:0] LoopSelectAddress = 12'h05c;
  localparam logic [ApbAddrW-1:0] ErrorAddress = 12'h800;

  typedef struct {
    logic [AxiAddrW-1:0] address;
    int unsigned first;
    int unsigned beats;
  } burst_t;

  // Planted protocol fault for the testbench's negative tests, 0 for none
  int fault = 0;
  initial void'($value$plusargs("stub_fault=%d", fault));

  // Fault 10 stands for an assertion of the block that stops the run
  int unsigned active_cycles = 0;
  always @(posedge clk_i) begin
    if (rst_ni) active_cycles <= active_cycles + 1;
    if (fault == 10 && active_cycles == 200) $error("planted assertion of the stand-in block");
  end

  // Synchronized reset, released two cycles after rst_ni
  logic [1:0] reset_sync;
  logic active;
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) reset_sync <= '0;
    else reset_sync <= {reset_sync[0], 1'b1};
  end
  assign active = reset_sync[1];

  // Registers
  logic [ApbDataW-1:0] scratch[ScratchWords];
  logic [1:0] status;
  logic [AxiAddrW-1:0] source_address;
  logic [AxiAddrW-1:0] target_address;
  logic [ApbDataW-1:0] count;
  int unsigned wait_count;

  // Copy state
  logic [AxiDataW-1:0] buffer[$];
  burst_t read_bursts[$];
  burst_t write_bursts[$];
  burst_t write_data_bursts[$];
  int unsigned per_id_bursts[(1<<AxiIdW)][$];
  int unsigned per_id_beat[(1<<AxiIdW)];
  int unsigned reads_left;
  int unsigned responses_left;
  int unsigned write_beat;
  int unsigned next_id;
  int unsigned address_delay;
  int unsigned cycle_count;

  // Loopback state: egress beats waiting, and the port looped back (1 for
  // the prior port)
  egress_req_t loopback[$];
  logic loop_prior;
  logic prior_ready_q;

  // Planted faults 11 to 13 raise the prior tready in reset, in the first
  // cycle after it and up to the edge on which the block leaves it
  assign s_axis_prior_rsp_o.tready = prior_ready_q || (fault == 11 && !rst_ni) ||
      (fault == 12 && rst_ni && !reset_sync[0]) || (fault == 13 && reset_sync[0] && !reset_sync[1]);

  assign irq_o = (fault == 9 && !rst_ni) || (active && status[0]);

  function automatic void plan_bursts(logic [AxiAddrW-1:0] base, int unsigned words,
                                      output burst_t bursts[$]);
    int unsigned done = 0;
    int unsigned page_left;
    burst_t burst;
    bursts.delete();
    while (done < words) begin
      burst.address = base + AxiAddrW'(done * WordBytes);
      page_left = (4096 - int'(burst.address[11:0])) / WordBytes;
      burst.first = done;
      burst.beats = words - done;
      if (burst.beats > BurstBeats) burst.beats = BurstBeats;
      if (burst.beats > page_left && fault != 2) burst.beats = page_left;
      bursts.push_back(burst);
      done += burst.beats;
    end
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    apb_rsp_t apb_response;
    axi_req_t axi_request;
    egress_req_t egress_request;
    burst_t burst;
    int unsigned index;
    logic [AxiIdW-1:0] id;

    if (!rst_ni || !active) begin
      s_apb_rsp_o  <= '0;
      m_axi_req_o  <= '0;
      s_axis_rsp_o <= '0;
      prior_ready_q <= 1'b0;
      m_axis_req_o <= '0;
      if (fault == 3 && !rst_ni) s_apb_rsp_o.pready <= 1'b1;
      if (fault == 5 && !rst_ni) m_axis_req_o.tvalid <= 1'b1;
      foreach (scratch[i]) scratch[i] <= '0;
      status <= '0;
      source_address <= '0;
      target_address <= '0;
      count <= '0;
      wait_count = 0;
      buffer.delete();
      read_bursts.delete();
      write_bursts.delete();
      write_data_bursts.delete();
      foreach (per_id_bursts[i]) per_id_bursts[i].delete();
      foreach (per_id_beat[i]) per_id_beat[i] = 0;
      reads_left = 0;
      responses_left = 0;
      write_beat = 0;
      next_id = 0;
      address_delay = 0;
      cycle_count = 0;
      loopback.delete();
      loop_prior <= 1'b0;
    end else begin
      apb_response = '0;
      axi_request = m_axi_req_o;
      egress_request = m_axis_req_o;

      // Register access, with paddr[3:2] wait states
      if (s_apb_req_i.psel && s_apb_req_i.penable && s_apb_rsp_o.pready) begin
        wait_count = 0;
        if (s_apb_req_i.pwrite && s_apb_req_i.paddr < ErrorAddress) begin
          if (s_apb_req_i.paddr < StatusAddress)
            scratch[s_apb_req_i.paddr[5:2]] <= s_apb_req_i.pwdata;
          case (s_apb_req_i.paddr)
            StatusAddress: status <= status & ~s_apb_req_i.pwdata[1:0];
            SourceLowAddress: source_address[31:0] <= s_apb_req_i.pwdata;
            SourceHighAddress: source_address[63:32] <= s_apb_req_i.pwdata;
            TargetLowAddress: target_address[31:0] <= s_apb_req_i.pwdata;
            TargetHighAddress: target_address[63:32] <= s_apb_req_i.pwdata;
            CountAddress: count <= s_apb_req_i.pwdata;
            LoopSelectAddress: loop_prior <= s_apb_req_i.pwdata[0];
            ControlAddress: begin
              if (s_apb_req_i.pwdata[0] && reads_left == 0 && responses_left == 0 && count != 0)
              begin
                plan_bursts(source_address, count, read_bursts);
                plan_bursts(target_address, count, write_bursts);
                write_data_bursts = write_bursts;
                buffer.delete();
                for (int i = 0; i < count; i++) buffer.push_back('0);
                reads_left = count;
                responses_left = write_bursts.size();
                write_beat = 0;
              end
            end
            default: ;
          endcase
        end
      end else if (s_apb_req_i.psel && s_apb_req_i.penable) begin
        if (wait_count == int'(s_apb_req_i.paddr[3:2])) begin
          apb_response.pready  = 1'b1;
          apb_response.pslverr = s_apb_req_i.paddr >= ErrorAddress;
          if (!s_apb_req_i.pwrite && s_apb_req_i.paddr < StatusAddress)
            apb_response.prdata = scratch[s_apb_req_i.paddr[5:2]];
          case (s_apb_req_i.paddr)
            StatusAddress: apb_response.prdata = 32'(status);
            SourceLowAddress: apb_response.prdata = source_address[31:0];
            SourceHighAddress: apb_response.prdata = source_address[63:32];
            TargetLowAddress: apb_response.prdata = target_address[31:0];
            TargetHighAddress: apb_response.prdata = target_address[63:32];
            CountAddress: apb_response.prdata = count;
            LoopSelectAddress: apb_response.prdata = 32'(loop_prior);
            default: ;
          endcase
        end else begin
          wait_count++;
        end
      end
      s_apb_rsp_o <= apb_response;

      // Read address: one burst a cycle, IDs in rotation
      if (m_axi_req_o.ar_valid && m_axi_rsp_i.ar_ready) axi_request.ar_valid = 1'b0;
      if (!axi_request.ar_valid && read_bursts.size() != 0) begin
        burst = read_bursts.pop_front();
        id = AxiIdW'(next_id % 4);
        next_id++;
        per_id_bursts[id].push_back(burst.first);
        axi_request.ar = '0;
        axi_request.ar.id = id;
        axi_request.ar.addr = burst.address;
        axi_request.ar.len = AxiLenW'(burst.beats - 1);
        axi_request.ar.size = 3'($clog2(WordBytes));
        axi_request.ar.burst = AxiBurstIncr;
        axi_request.ar.cache = 4'b0011;
        axi_request.ar_valid = 1'b1;
      end

      // Read data: place each beat by its ID
      // Drop rready every third cycle and bready every other one
      cycle_count++;
      axi_request.r_ready = cycle_count % 3 != 0;
      if (m_axi_rsp_i.r_valid && m_axi_req_o.r_ready) begin
        id = m_axi_rsp_i.r.id;
        index = per_id_bursts[id][0] + per_id_beat[id];
        buffer[index] = m_axi_rsp_i.r.data;
        if (m_axi_rsp_i.r.resp != AxiRespOkay) status[1] <= 1'b1;
        per_id_beat[id]++;
        reads_left--;
        if (m_axi_rsp_i.r.last) begin
          void'(per_id_bursts[id].pop_front());
          per_id_beat[id] = 0;
        end
      end

      // Write address, held back one cycle on every other burst
      if (m_axi_req_o.aw_valid && m_axi_rsp_i.aw_ready) axi_request.aw_valid = 1'b0;
      if (address_delay > 0) address_delay--;
      if (!axi_request.aw_valid && reads_left == 0 && write_bursts.size() != 0 &&
          address_delay == 0) begin
        burst = write_bursts.pop_front();
        axi_request.aw = '0;
        axi_request.aw.addr = burst.address;
        axi_request.aw.len = AxiLenW'(burst.beats - 1);
        axi_request.aw.size = 3'($clog2(WordBytes));
        axi_request.aw.burst = AxiBurstIncr;
        axi_request.aw.cache = 4'b0011;
        axi_request.aw_valid = 1'b1;
        address_delay = write_bursts.size() % 2 + 1;
      end

      // Write data, free to run ahead of its address
      if (m_axi_req_o.w_valid && m_axi_rsp_i.w_ready) begin
        axi_request.w_valid = 1'b0;
        write_beat++;
        if (write_beat == write_data_bursts[0].beats) begin
          void'(write_data_bursts.pop_front());
          write_beat = 0;
        end
      end
      if (!axi_request.w_valid && reads_left == 0 && write_data_bursts.size() != 0) begin
        axi_request.w.data = buffer[write_data_bursts[0].first+write_beat];
        axi_request.w.strb = '1;
        axi_request.w.last = fault == 4 ? write_beat == 0 :
            write_beat + 1 == write_data_bursts[0].beats;
        axi_request.w_valid = 1'b1;
      end

      // Write responses
      axi_request.b_ready = cycle_count % 2 != 0;
      if (m_axi_rsp_i.b_valid && m_axi_req_o.b_ready) begin
        if (m_axi_rsp_i.b.resp != AxiRespOkay) status[1] <= 1'b1;
        responses_left--;
        if (responses_left == 0) status[0] <= 1'b1;
      end
      // Planted changes of a request that its ready holds back
      if (fault == 6 && m_axi_req_o.ar_valid && !m_axi_rsp_i.ar_ready)
        axi_request.ar.id[0] = !axi_request.ar.id[0];
      if (fault == 7 && m_axi_req_o.aw_valid && !m_axi_rsp_i.aw_ready)
        axi_request.aw.id[0] = !axi_request.aw.id[0];
      if (fault == 8 && m_axi_req_o.w_valid && !m_axi_rsp_i.w_ready)
        axi_request.w.data[0] = !axi_request.w.data[0];
      m_axi_req_o <= axi_request;

      // Stream loopback: an ingress beat leaves as two egress beats, a prior
      // beat as one, after a beat with its marker tag if it has a marker
      if (s_axis_req_i.tvalid && s_axis_rsp_o.tready) begin
        egress_request = '0;
        egress_request.tvalid = 1'b1;
        egress_request.tdata = s_axis_req_i.tdata[255:0];
        egress_request.tuser = s_axis_req_i.tuser.start;
        egress_request.tkeep = '1;
        loopback.push_back(egress_request);
        egress_request.tdata = s_axis_req_i.tdata[511:256];
        egress_request.tuser = 1'b0;
        egress_request.tlast = s_axis_req_i.tlast;
        egress_request.tkeep = s_axis_req_i.tlast ? 32'h0000_ffff : '1;
        loopback.push_back(egress_request);
      end
      if (s_axis_prior_req_i.tvalid && s_axis_prior_rsp_o.tready) begin
        egress_request = '0;
        egress_request.tvalid = 1'b1;
        egress_request.tkeep = '1;
        if (s_axis_prior_req_i.tuser.start) begin
          egress_request.tdata = EgressDataW'(s_axis_prior_req_i.tuser.tag);
          egress_request.tuser = 1'b1;
          loopback.push_back(egress_request);
          egress_request.tuser = 1'b0;
        end
        egress_request.tdata = s_axis_prior_req_i.tdata;
        egress_request.tlast = s_axis_prior_req_i.tlast;
        loopback.push_back(egress_request);
      end
      egress_request = m_axis_req_o;
      if (m_axis_req_o.tvalid && m_axis_rsp_i.tready) egress_request.tvalid = 1'b0;
      if (!egress_request.tvalid && loopback.size() != 0) egress_request = loopback.pop_front();
      if (fault == 1 && egress_request.tvalid && !m_axis_rsp_i.tready)
        egress_request.tdata[0] = !egress_request.tdata[0];
      m_axis_req_o <= egress_request;

      // Only the selected port may send, and only with room for its beats
      s_axis_rsp_o.tready <= !loop_prior && loopback.size() + 4 <= LoopbackDepth;
      prior_ready_q <= loop_prior && loopback.size() + 3 <= LoopbackDepth;
    end
  end

endmodule

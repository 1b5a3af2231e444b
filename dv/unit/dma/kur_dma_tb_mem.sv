// AXI4 memory for the DMA bench

module kur_dma_tb_mem
  import kur_pkg::*;
#(
    parameter int unsigned Seed = 1
) (
    input logic clk_i,
    input logic rst_ni,
    input axi_req_t axi_req_i,
    output axi_rsp_t axi_rsp_o,
    input int unsigned ready_percent_i,
    input int unsigned latency_min_i,
    input int unsigned latency_max_i,
    input logic clear_i,
    output int unsigned outstanding_o,
    output int unsigned outstanding_max_o,
    output int unsigned violations_o
);

  localparam int unsigned BeatBytes = AxiDataW / 8;
  localparam int unsigned PageBytes = 4096;

  typedef struct {
    logic [AxiIdW-1:0] id;
    logic [AxiAddrW-1:0] addr;
    int unsigned beats;
    int unsigned sent;
    longint unsigned due;
  } burst_t;

  typedef struct {
    logic [AxiAddrW-1:0] addr;
    logic [1:0] resp;
    longint unsigned due;
  } write_t;

  burst_t bursts[2][$];
  logic [AxiAddrW-1:0] aw_queue[$];
  logic [AxiDataW-1:0] w_queue[$];
  write_t b_queue[$];
  logic [AxiDataW-1:0] written[logic [AxiAddrW-1:0]];

  // Requests seen, for the bench to compare against its own split
  logic [AxiAddrW-1:0] ar_addr_log[2][$];
  int unsigned ar_beats_log[2][$];

  logic [31:0] rng_q;
  int unsigned violations_q = 0;

  assign violations_o = violations_q;
  longint unsigned cycle_q;
  int unsigned r_id_q;

  // Word and response of an address
  function automatic logic [AxiDataW-1:0] word_at(logic [AxiAddrW-1:0] addr);
    logic [31:0] x;
    logic [AxiDataW-1:0] word;
    if (written.exists(addr)) begin
      return written[addr];
    end
    x = addr[36:5] ^ 32'h9e3779b9 ^ {addr[63:37], 5'h15};
    for (int k = 0; k < AxiDataW / 32; k++) begin
      x = x ^ (x << 13);
      x = x ^ (x >> 17);
      x = x ^ (x << 5);
      word[32*k+:32] = x ^ 32'(k);
    end
    return word;
  endfunction

  function automatic logic [1:0] resp_at(logic [AxiAddrW-1:0] addr);
    if (addr >= 64'h7000_0000 && addr < 64'h7000_1000) begin
      return AxiRespSlvErr;
    end
    if (addr >= 64'h7100_0000 && addr < 64'h7100_1000) begin
      return AxiRespDecErr;
    end
    return AxiRespOkay;
  endfunction

  function automatic logic [31:0] next_random(logic [31:0] x);
    x = x ^ (x << 13);
    x = x ^ (x >> 17);
    x = x ^ (x << 5);
    return x;
  endfunction

  function automatic bit draw(int unsigned percent);
    rng_q = next_random(rng_q);
    return (rng_q % 100) < percent;
  endfunction

  function automatic int unsigned latency();
    rng_q = next_random(rng_q);
    if (latency_max_i <= latency_min_i) begin
      return latency_min_i;
    end
    return latency_min_i + (rng_q % (latency_max_i - latency_min_i + 1));
  endfunction

  // Clear the logs between bench cases
  function automatic void clear_logs();
    for (int id = 0; id < 2; id++) begin
      ar_addr_log[id].delete();
      ar_beats_log[id].delete();
    end
  endfunction

  // Cycle model
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int id = 0; id < 2; id++) begin
        bursts[id].delete();
      end
      aw_queue.delete();
      w_queue.delete();
      b_queue.delete();
      axi_rsp_o <= '0;
      rng_q <= 32'(Seed) ^ 32'h2545f491;
      cycle_q <= 0;
      r_id_q <= 0;
      outstanding_o <= 0;
      outstanding_max_o <= 0;
    end else begin
      automatic int unsigned ready_ids[$];
      automatic burst_t head;
      cycle_q <= cycle_q + 1;

      // Address read
      if (axi_req_i.ar_valid && axi_rsp_o.ar_ready) begin
        automatic burst_t burst;
        automatic longint unsigned end_byte;
        burst.id = axi_req_i.ar.id;
        burst.addr = axi_req_i.ar.addr;
        burst.beats = int'(axi_req_i.ar.len) + 1;
        burst.sent = 0;
        burst.due = cycle_q + latency();
        end_byte = longint'(axi_req_i.ar.addr % PageBytes) + burst.beats * BeatBytes;
        if (axi_req_i.ar.id > 1 || burst.beats > 32 || end_byte > PageBytes ||
            axi_req_i.ar.size != 3'd5 || axi_req_i.ar.burst != AxiBurstIncr ||
            axi_req_i.ar.cache != 4'b0011 || axi_req_i.ar.prot != 3'b000 ||
            axi_req_i.ar.addr[4:0] != '0) begin
          $display("mem: illegal AR id %0d addr %h len %0d", axi_req_i.ar.id, axi_req_i.ar.addr,
                   axi_req_i.ar.len);
          violations_q <= violations_q + 1;
        end else begin
          bursts[burst.id].push_back(burst);
          ar_addr_log[burst.id].push_back(burst.addr);
          ar_beats_log[burst.id].push_back(burst.beats);
        end
      end
      axi_rsp_o.ar_ready <= draw(ready_percent_i);

      // Read data; the beat on the bus stays until it is taken
      if (axi_rsp_o.r_valid && axi_req_i.r_ready) begin
        bursts[r_id_q][0].sent++;
        if (bursts[r_id_q][0].sent == bursts[r_id_q][0].beats) begin
          void'(bursts[r_id_q].pop_front());
        end
        axi_rsp_o.r_valid <= 1'b0;
      end
      if (!axi_rsp_o.r_valid || axi_req_i.r_ready) begin
        for (int id = 0; id < 2; id++) begin
          if (bursts[id].size() != 0 && bursts[id][0].due <= cycle_q) begin
            ready_ids.push_back(id);
          end
        end
        if (ready_ids.size() != 0 && draw(ready_percent_i)) begin
          rng_q = next_random(rng_q);
          r_id_q <= ready_ids[rng_q%ready_ids.size()];
          head = bursts[ready_ids[rng_q%ready_ids.size()]][0];
          axi_rsp_o.r_valid <= 1'b1;
          axi_rsp_o.r.id <= head.id;
          axi_rsp_o.r.data <= word_at(head.addr + 64'(head.sent * BeatBytes));
          axi_rsp_o.r.resp <= resp_at(head.addr + 64'(head.sent * BeatBytes));
          axi_rsp_o.r.last <= (head.sent + 1 == head.beats);
        end
      end

      // Outstanding bursts, from acceptance to the last beat taken
      begin
        automatic int unsigned count = 0;
        for (int id = 0; id < 2; id++) begin
          count += bursts[id].size();
        end
        outstanding_o <= count;
        if (clear_i) begin
          outstanding_max_o <= 0;
        end else if (count > outstanding_max_o) begin
          outstanding_max_o <= count;
        end
      end

      // Writes
      if (axi_req_i.aw_valid && axi_rsp_o.aw_ready) begin
        if (axi_req_i.aw.id != 4'd2 || axi_req_i.aw.len != 0 || axi_req_i.aw.size != 3'd5 ||
            axi_req_i.aw.burst != AxiBurstIncr || axi_req_i.aw.addr[4:0] != '0) begin
          $display("mem: illegal AW id %0d addr %h", axi_req_i.aw.id, axi_req_i.aw.addr);
          violations_q <= violations_q + 1;
        end
        aw_queue.push_back(axi_req_i.aw.addr);
      end
      if (axi_req_i.w_valid && axi_rsp_o.w_ready) begin
        if (!axi_req_i.w.last || axi_req_i.w.strb != '1) begin
          $display("mem: illegal W beat");
          violations_q <= violations_q + 1;
        end
        w_queue.push_back(axi_req_i.w.data);
      end
      axi_rsp_o.aw_ready <= draw(ready_percent_i);
      axi_rsp_o.w_ready  <= draw(ready_percent_i);
      if (aw_queue.size() != 0 && w_queue.size() != 0) begin
        automatic write_t write;
        write.addr = aw_queue.pop_front();
        write.resp = resp_at(write.addr);
        write.due  = cycle_q + latency();
        if (write.resp == AxiRespOkay) begin
          written[write.addr] = w_queue.pop_front();
        end else begin
          void'(w_queue.pop_front());
        end
        b_queue.push_back(write);
      end
      if (axi_rsp_o.b_valid && axi_req_i.b_ready) begin
        axi_rsp_o.b_valid <= 1'b0;
      end
      if ((!axi_rsp_o.b_valid || axi_req_i.b_ready) && b_queue.size() != 0 &&
          b_queue[0].due <= cycle_q) begin
        automatic write_t write = b_queue.pop_front();
        axi_rsp_o.b_valid <= 1'b1;
        axi_rsp_o.b.id <= 4'd2;
        axi_rsp_o.b.resp <= write.resp;
      end
    end
  end


endmodule

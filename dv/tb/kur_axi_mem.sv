// AXI4 slave memory model

module kur_axi_mem
  import kur_pkg::*;
  import kur_tb_pkg::*;
#(
    parameter type axi_req_t = kur_pkg::axi_req_t,
    parameter type axi_rsp_t = kur_pkg::axi_rsp_t,
    parameter int unsigned MaxReads = 16,
    parameter int unsigned MaxWrites = 16,
    parameter int unsigned MaxWriteBeats = 64,
    parameter int unsigned MaxBurstBeats = 32
) (
    input logic clk_i,
    input logic rst_ni,
    input axi_req_t axi_req_i,
    output axi_rsp_t axi_rsp_o
);

  localparam int unsigned WordBytes = AxiDataW / 8;
  localparam int unsigned WordShift = $clog2(WordBytes);
  localparam int unsigned PageBytes = 4096;

  typedef logic [AxiDataW-1:0] word_t;
  typedef logic [AxiAddrW-1:0] address_t;

  typedef struct {
    logic [AxiIdW-1:0] id;
    address_t address;
    int unsigned beats;
    int unsigned sent;
    longint unsigned due;
    logic [1:0] resp;
  } read_burst_t;

  typedef struct {
    logic [AxiIdW-1:0] id;
    address_t address;
    int unsigned beats;
    int unsigned written;
    logic [1:0] resp;
  } write_burst_t;

  typedef struct {
    logic [AxiIdW-1:0] id;
    logic [1:0] resp;
    longint unsigned due;
  } write_response_t;

  typedef struct {
    bit write;
    address_t low;
    address_t high;
    logic [1:0] resp;
  } error_range_t;

  // Storage and settings
  word_t memory[longint unsigned];
  error_range_t error_ranges[$];
  int unsigned read_latency_min = 1;
  int unsigned read_latency_max = 1;
  int unsigned write_latency_min = 1;
  int unsigned write_latency_max = 1;
  int unsigned ready_stall_percent = 0;
  longint unsigned random_state = 1;
  longint unsigned now = 0;

  // Transactions in flight
  read_burst_t reads[$];
  int current_read = -1;
  write_burst_t write_bursts[$];
  axi_w_t write_beats[$];
  write_response_t write_responses[$];

  // Cover tallies
  int unsigned read_bursts = 0;
  int unsigned write_bursts_done = 0;
  int unsigned read_errors = 0;
  int unsigned write_errors = 0;
  int unsigned reads_full = 0;
  int unsigned reads_reordered = 0;
  int unsigned read_stalls = 0;
  int unsigned write_response_stalls = 0;
  int unsigned write_before_address = 0;
  int unsigned resets_in_traffic = 0;
  int unsigned peak_reads = 0;
  int unsigned address_stalls = 0;

  // -------------------------------------------------------------------------
  // Backdoor
  // -------------------------------------------------------------------------

  function automatic void configure(longint unsigned seed, int unsigned read_min,
                                    int unsigned read_max, int unsigned write_min,
                                    int unsigned write_max);
    random_state = seed_state(seed, 1);
    read_latency_min = read_min < 1 ? 1 : read_min;
    read_latency_max = read_max < read_latency_min ? read_latency_min : read_max;
    write_latency_min = write_min < 1 ? 1 : write_min;
    write_latency_max = write_max < write_latency_min ? write_latency_min : write_max;
  endfunction

  function automatic word_t peek(address_t address);
    longint unsigned index = longint'(address >> WordShift);
    if (memory.exists(index)) return memory[index];
    return '0;
  endfunction

  function automatic void poke(address_t address, word_t data);
    memory[longint'(address>>WordShift)] = data;
  endfunction

  // Load memory.txt; a missing file leaves the memory empty
  function automatic int load_memory(string path);
    string lines[$];
    bit found;
    address_t address;
    word_t data;
    read_lines(path, lines, found);
    if (!found) return -1;
    foreach (lines[i]) begin
      if (word_count(
              lines[i]
          ) != 2 || word_length(
              lines[i], 0
          ) != 16 || word_length(
              lines[i], 1
          ) != 64 || !is_hex_word(
              lines[i], 0
          ) || !is_hex_word(
              lines[i], 1
          ) || $sscanf(
              lines[i], "%h %h", address, data
          ) != 2)
        check_failed("memory", $sformatf("%s: cannot parse '%s'", path, lines[i]));
      if (address[WordShift-1:0] != 0)
        check_failed("memory", $sformatf("%s: address %h is not word aligned", path, address));
      poke(address, data);
    end
    return lines.size();
  endfunction

  // Load axi_errors.txt; a missing file means no injected errors
  function automatic int load_errors(string path);
    string lines[$];
    bit found;
    string kind;
    error_range_t range;
    read_lines(path, lines, found);
    if (!found) return -1;
    foreach (lines[i]) begin
      if (word_count(
              lines[i]
          ) != 4 || $sscanf(
              lines[i], "%s %h %h %h", kind, range.low, range.high, range.resp
          ) != 4 || !(kind == "R" || kind == "W") || !(
              range.resp == AxiRespSlvErr || range.resp == AxiRespDecErr) || range.high < range.low)
        check_failed("memory", $sformatf("%s: cannot parse '%s'", path, lines[i]));
      range.write = kind == "W";
      error_ranges.push_back(range);
    end
    return lines.size();
  endfunction

  // Compare expect_memory.txt with the memory now; every line is one check
  function automatic int check_memory(string path);
    string lines[$];
    bit found;
    address_t address;
    word_t expected;
    word_t mask;
    word_t seen;
    read_lines(path, lines, found);
    if (!found) check_failed("memory", $sformatf("%s is missing", path));
    foreach (lines[i]) begin
      if (word_count(
              lines[i]
          ) != 3 || word_length(
              lines[i], 0
          ) != 16 || word_length(
              lines[i], 1
          ) != 64 || word_length(
              lines[i], 2
          ) != 64 || $sscanf(
              lines[i], "%h %h %h", address, expected, mask
          ) != 3)
        check_failed("memory", $sformatf("%s: cannot parse '%s'", path, lines[i]));
      seen = peek(address);
      if ((seen & mask) !== expected)
        check_failed("memory", $sformatf(
                     "word %h: expected %h under mask %h, seen %h", address, expected, mask, seen));
      check_passed();
    end
    return lines.size();
  endfunction

  function automatic void set_ready_stalls(int unsigned percent);
    ready_stall_percent = percent > 100 ? 100 : percent;
  endfunction

  // Random low cycles of arready, awready and wready
  function automatic bit ready_stall();
    if (ready_stall_percent == 0) return 0;
    return chance(random_state, ready_stall_percent);
  endfunction

  // Response code of a burst over the injected error ranges
  function automatic logic [1:0] burst_response(bit write, address_t address, int unsigned beats);
    address_t last = address + address_t'(beats * WordBytes) - 1;
    foreach (error_ranges[i]) begin
      if (error_ranges[i].write == write && address <= error_ranges[i].high &&
          last >= error_ranges[i].low)
        return error_ranges[i].resp;
    end
    return AxiRespOkay;
  endfunction

  // Oldest due burst of its own ID, chosen at random among the IDs
  function automatic int pick_read();
    int candidates[$];
    bit [(1<<AxiIdW)-1:0] id_seen = '0;
    foreach (reads[i]) begin
      if (!id_seen[reads[i].id]) begin
        id_seen[reads[i].id] = 1'b1;
        if (reads[i].due <= now) candidates.push_back(i);
      end
    end
    if (candidates.size() == 0) return -1;
    return candidates[next_random(random_state)%candidates.size()];
  endfunction

  // -------------------------------------------------------------------------
  // Bus side
  // -------------------------------------------------------------------------

  always @(posedge clk_i or negedge rst_ni) begin
    axi_rsp_t response;
    read_burst_t read_burst;
    write_burst_t write_burst;
    axi_w_t beat;
    word_t merged;
    longint unsigned index;

    if (!rst_ni) begin
      // Drop every transaction in flight, keep the contents
      if (reads.size() != 0 || write_bursts.size() != 0 || write_beats.size() != 0 ||
          write_responses.size() != 0)
        resets_in_traffic++;
      reads.delete();
      write_bursts.delete();
      write_beats.delete();
      write_responses.delete();
      current_read = -1;
      axi_rsp_o <= '0;
    end else begin
      now++;
      response = axi_rsp_o;

      // Finish read beats
      if (axi_rsp_o.r_valid && axi_req_i.r_ready) begin
        reads[current_read].sent++;
        if (reads[current_read].sent == reads[current_read].beats) begin
          reads.delete(current_read);
          current_read = -1;
          read_bursts++;
        end
      end else if (axi_rsp_o.r_valid) begin
        read_stalls++;
      end

      if (axi_req_i.ar_valid && !axi_rsp_o.ar_ready) address_stalls++;
      if (axi_req_i.aw_valid && !axi_rsp_o.aw_ready) address_stalls++;

      // Accept a read address
      if (axi_rsp_o.ar_ready && axi_req_i.ar_valid) begin
        read_burst.id = axi_req_i.ar.id;
        read_burst.address = axi_req_i.ar.addr;
        read_burst.beats = int'(axi_req_i.ar.len) + 1;
        read_burst.sent = 0;
        read_burst.due = now +
            longint'(random_range(random_state, read_latency_min, read_latency_max));
        read_burst.resp = burst_response(0, read_burst.address, read_burst.beats);
        reads.push_back(read_burst);
        if (reads.size() > peak_reads) peak_reads = reads.size();
        if (reads.size() == MaxReads) reads_full++;
      end

      // Start the next read burst
      if (current_read < 0) begin
        current_read = pick_read();
        if (current_read > 0) reads_reordered++;
        if (current_read >= 0 && reads[current_read].resp != AxiRespOkay) read_errors++;
      end

      // Drive the read data channel
      response.r = '0;
      response.r_valid = 1'b0;
      if (current_read >= 0) begin
        read_burst = reads[current_read];
        response.r_valid = 1'b1;
        response.r.id = read_burst.id;
        response.r.data = burst_data(read_burst);
        response.r.resp = read_burst.resp;
        response.r.last = read_burst.sent + 1 == read_burst.beats;
      end
      response.ar_ready = reads.size() < MaxReads && !ready_stall();

      // Accept a write address and write data
      if (axi_rsp_o.aw_ready && axi_req_i.aw_valid) begin
        write_burst.id = axi_req_i.aw.id;
        write_burst.address = axi_req_i.aw.addr;
        write_burst.beats = int'(axi_req_i.aw.len) + 1;
        write_burst.written = 0;
        write_burst.resp = burst_response(1, write_burst.address, write_burst.beats);
        write_bursts.push_back(write_burst);
      end
      if (axi_rsp_o.w_ready && axi_req_i.w_valid) begin
        if (write_bursts.size() == 0) write_before_address++;
        write_beats.push_back(axi_req_i.w);
      end

      // Apply write beats in address order
      while (write_beats.size() != 0 && write_bursts.size() != 0) begin
        beat = write_beats.pop_front();
        write_burst = write_bursts[0];
        if (beat.last !== (write_burst.written + 1 == write_burst.beats))
          check_failed("memory", $sformatf(
                       "wlast is %b on beat %0d of a %0d-beat burst at %h",
                       beat.last,
                       write_burst.written,
                       write_burst.beats,
                       write_burst.address
                       ));
        if (write_burst.resp == AxiRespOkay) begin
          index  = longint'(write_burst.address >> WordShift) + longint'(write_burst.written);
          merged = memory.exists(index) ? memory[index] : '0;
          for (int b = 0; b < WordBytes; b++) begin
            if (beat.strb[b]) merged[b*8+:8] = beat.data[b*8+:8];
          end
          memory[index] = merged;
        end
        write_bursts[0].written++;
        if (write_bursts[0].written == write_burst.beats) begin
          write_responses.push_back(
              '{id: write_burst.id, resp: write_burst.resp,
              due: now + longint'(random_range(random_state, write_latency_min, write_latency_max))
              });
          if (write_burst.resp != AxiRespOkay) write_errors++;
          void'(write_bursts.pop_front());
          write_bursts_done++;
        end
      end
      response.aw_ready = write_bursts.size() < MaxWrites && !ready_stall();
      response.w_ready  = write_beats.size() < MaxWriteBeats && !ready_stall();

      // Return write responses in order
      if (axi_rsp_o.b_valid && axi_req_i.b_ready) void'(write_responses.pop_front());
      else if (axi_rsp_o.b_valid) write_response_stalls++;
      response.b = '0;
      response.b_valid = 1'b0;
      if (write_responses.size() != 0 && write_responses[0].due <= now) begin
        response.b_valid = 1'b1;
        response.b.id = write_responses[0].id;
        response.b.resp = write_responses[0].resp;
      end

      axi_rsp_o <= response;
    end
  end

  function automatic word_t burst_data(read_burst_t burst);
    return peek(burst.address + address_t'(burst.sent * WordBytes));
  endfunction

  // -------------------------------------------------------------------------
  // Protocol assertions on the master
  // -------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Keep every valid and ready low while the block is in reset
  always @(posedge clk_i) begin
    if (!rst_ni && reset_checks_armed &&
        {axi_req_i.ar_valid, axi_req_i.aw_valid, axi_req_i.w_valid, axi_req_i.r_ready,
         axi_req_i.b_ready} !== '0)
      check_failed("memory", "an AXI valid or ready is not low while rst_ni is low");
  end

  function automatic bit burst_legal(axi_ax_t request);
    return request.burst == AxiBurstIncr && request.size == 3'(WordShift) &&
        request.cache == 4'b0011 && request.prot == 3'b000 && int'(request.len) < MaxBurstBeats &&
        request.addr[WordShift-1:0] == 0 &&
        (int'(request.addr[11:0]) + (int'(request.len) + 1) * WordBytes) <= PageBytes;
  endfunction

  ControlKnown :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {
        axi_req_i.ar_valid,
        axi_req_i.aw_valid,
        axi_req_i.w_valid,
        axi_req_i.r_ready,
        axi_req_i.b_ready
      }
  ))
  else check_failed("memory", "AXI valid or ready unknown");

  ReadAddressStable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_req_i.ar_valid && !axi_rsp_o.ar_ready |=> axi_req_i.ar_valid &&
      $stable(
      axi_req_i.ar
  ))
  else check_failed("memory", "AR dropped or changed before arready");

  WriteAddressStable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_req_i.aw_valid && !axi_rsp_o.aw_ready |=> axi_req_i.aw_valid &&
      $stable(
      axi_req_i.aw
  ))
  else check_failed("memory", "AW dropped or changed before awready");

  WriteDataStable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_req_i.w_valid && !axi_rsp_o.w_ready |=> axi_req_i.w_valid && $stable(
      axi_req_i.w
  ))
  else check_failed("memory", "W dropped or changed before wready");

  ReadBurstLegal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_req_i.ar_valid |-> !$isunknown(
      axi_req_i.ar
  ) && burst_legal(
      axi_req_i.ar
  ))
  else
    check_failed("memory", $sformatf(
                 "illegal read burst addr %h len %0d size %0d burst %0d cache %b prot %b",
                 axi_req_i.ar.addr,
                 axi_req_i.ar.len,
                 axi_req_i.ar.size,
                 axi_req_i.ar.burst,
                 axi_req_i.ar.cache,
                 axi_req_i.ar.prot
                 ));

  WriteBurstLegal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_req_i.aw_valid |-> !$isunknown(
      axi_req_i.aw
  ) && burst_legal(
      axi_req_i.aw
  ))
  else
    check_failed("memory", $sformatf(
                 "illegal write burst addr %h len %0d size %0d burst %0d cache %b prot %b",
                 axi_req_i.aw.addr,
                 axi_req_i.aw.len,
                 axi_req_i.aw.size,
                 axi_req_i.aw.burst,
                 axi_req_i.aw.cache,
                 axi_req_i.aw.prot
                 ));

  WriteDataKnown :
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_req_i.w_valid |-> !$isunknown(
      {axi_req_i.w.strb, axi_req_i.w.last}
  ))
  else check_failed("memory", "wstrb or wlast unknown");

  ReadsFull :
  cover property (@(posedge clk_i) disable iff (!rst_ni) axi_req_i.ar_valid && !axi_rsp_o.ar_ready);

  ReadErrorBeat :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      axi_rsp_o.r_valid && axi_req_i.r_ready && axi_rsp_o.r.resp != AxiRespOkay);

  WriteErrorResponse :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      axi_rsp_o.b_valid && axi_req_i.b_ready && axi_rsp_o.b.resp != AxiRespOkay);
`endif

endmodule

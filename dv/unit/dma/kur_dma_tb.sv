// DMA master bench

module kur_dma_tb;

  import kur_pkg::*;

  localparam int unsigned BeatBytes = AxiDataW / 8;
  localparam int unsigned PageBytes = 4096;
  localparam int unsigned MaxBurstBeats = 32;
  localparam int unsigned MaxReads = DefaultCfg.max_reads;

  typedef struct {
    logic [AxiAddrW-1:0] addr;
    int unsigned beats;
  } request_t;

  typedef struct {
    logic [AxiDataW-1:0] data;
    bit err;
    bit last;
  } beat_t;

  typedef struct {
    logic [AxiAddrW-1:0] addr;
    logic [AxiDataW-1:0] data;
  } write_t;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  longint unsigned cycle = 0;

  always #5 clk = !clk;

  // Assert reset with an edge so every flop starts from it
  initial #1 rst_n = 1'b0;

  always @(posedge clk) cycle++;

  // ---------------------------------------------------------------------------
  // Device and memory
  // ---------------------------------------------------------------------------

  logic desc_req_valid;
  logic desc_req_ready;
  dma_rd_req_t desc_req;
  logic desc_beat_valid;
  logic desc_beat_ready;
  dma_rd_beat_t desc_beat;
  logic chan_req_valid;
  logic chan_req_ready;
  dma_rd_req_t chan_req;
  logic chan_beat_valid;
  logic chan_beat_ready;
  dma_rd_beat_t chan_beat;
  logic cpl_req_valid;
  logic cpl_req_ready;
  dma_wr_req_t cpl_req;
  logic cpl_rsp_valid;
  dma_wr_rsp_t cpl_rsp;
  logic rd_idle;
  axi_req_t axi_req;
  axi_rsp_t axi_rsp;

  int unsigned mem_ready_percent = 100;
  int unsigned latency_min = 1;
  int unsigned latency_max = 4;
  int unsigned sink_ready_percent = 100;
  int unsigned source_percent = 100;
  logic clear_stats = 1'b0;
  int unsigned outstanding;
  int unsigned outstanding_max;
  int unsigned violations;

  kur_dma #(
      .Cfg(DefaultCfg)
  ) u_dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .desc_rd_req_valid_i(desc_req_valid),
      .desc_rd_req_ready_o(desc_req_ready),
      .desc_rd_req_i(desc_req),
      .desc_rd_beat_valid_o(desc_beat_valid),
      .desc_rd_beat_ready_i(desc_beat_ready),
      .desc_rd_beat_o(desc_beat),
      .chan_rd_req_valid_i(chan_req_valid),
      .chan_rd_req_ready_o(chan_req_ready),
      .chan_rd_req_i(chan_req),
      .chan_rd_beat_valid_o(chan_beat_valid),
      .chan_rd_beat_ready_i(chan_beat_ready),
      .chan_rd_beat_o(chan_beat),
      .cpl_wr_req_valid_i(cpl_req_valid),
      .cpl_wr_req_ready_o(cpl_req_ready),
      .cpl_wr_req_i(cpl_req),
      .cpl_wr_rsp_valid_o(cpl_rsp_valid),
      .cpl_wr_rsp_o(cpl_rsp),
      .rd_idle_o(rd_idle),
      .axi_req_o(axi_req),
      .axi_rsp_i(axi_rsp)
  );

  kur_dma_tb_mem #(
      .Seed(7)
  ) u_mem (
      .clk_i(clk),
      .rst_ni(rst_n),
      .axi_req_i(axi_req),
      .axi_rsp_o(axi_rsp),
      .ready_percent_i(mem_ready_percent),
      .latency_min_i(latency_min),
      .latency_max_i(latency_max),
      .clear_i(clear_stats),
      .outstanding_o(outstanding),
      .outstanding_max_o(outstanding_max),
      .violations_o(violations)
  );

  // ---------------------------------------------------------------------------
  // Stimulus and scoreboard
  // ---------------------------------------------------------------------------

  request_t desc_todo[$];
  request_t chan_todo[$];
  write_t cpl_todo[$];
  beat_t desc_expect[$];
  beat_t chan_expect[$];
  bit cpl_expect[$];
  write_t cpl_written[$];
  logic [AxiAddrW-1:0] split_addr[2][$];
  int unsigned split_beats[2][$];
  int unsigned errors = 0;
  int unsigned passed = 0;
  int unsigned failed = 0;

  // End a hung run as a failed case
  localparam longint unsigned WatchdogCycles = 1_000_000;

  always @(posedge clk) begin
    if (cycle == WatchdogCycles) begin
      failed++;
      $display("[%0d] FAIL watchdog: still running after %0d cycles", cycle, WatchdogCycles);
      $display("%0d passed, %0d failed", passed, failed);
      $fatal(1, "DMA bench hung");
    end
  end

  logic [31:0] rng = 32'h1234_5678;

  function automatic logic [31:0] random32();
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 17);
    rng = rng ^ (rng << 5);
    return rng;
  endfunction

  function automatic bit draw(int unsigned percent);
    return (random32() % 100) < percent;
  endfunction

  // Expected bursts of a request, walked one beat at a time
  function automatic void expect_split(int id, request_t request);
    logic [AxiAddrW-1:0] start = request.addr;
    int unsigned count = 0;
    logic [AxiAddrW-1:0] addr;
    for (int unsigned beat = 0; beat < request.beats; beat++) begin
      addr = request.addr + 64'(beat * BeatBytes);
      if (count == 0) begin
        start = addr;
      end
      count++;
      if (count == MaxBurstBeats || ((addr + BeatBytes) % PageBytes) == 0 ||
          beat + 1 == request.beats) begin
        split_addr[id].push_back(start);
        split_beats[id].push_back(count);
        count = 0;
      end
    end
  endfunction

  function automatic void expect_beats(int id, request_t request);
    beat_t expected;
    logic [AxiAddrW-1:0] addr;
    for (int unsigned beat = 0; beat < request.beats; beat++) begin
      addr = request.addr + 64'(beat * BeatBytes);
      expected.data = u_mem.word_at(addr);
      expected.err = (u_mem.resp_at(addr) != AxiRespOkay);
      expected.last = (beat + 1 == request.beats);
      if (id == 0) begin
        desc_expect.push_back(expected);
      end else begin
        chan_expect.push_back(expected);
      end
    end
  endfunction

  function automatic void error(string message);
    $display("[%0d] ERROR %s", cycle, message);
    errors++;
  endfunction

  // Request sources: valid is held until ready once raised
  bit last_grant_desc;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_req_valid  <= 1'b0;
      chan_req_valid  <= 1'b0;
      cpl_req_valid   <= 1'b0;
      last_grant_desc <= 1'b0;
    end else begin
      // A client waiting behind the other's last grant wins the next one
      if (desc_req_valid && desc_req_ready) begin
        if (chan_req_valid && last_grant_desc) begin
          error("channel requests passed over twice in a row");
        end
        last_grant_desc <= 1'b1;
      end
      if (chan_req_valid && chan_req_ready) begin
        if (desc_req_valid && !last_grant_desc) begin
          error("descriptor requests passed over twice in a row");
        end
        last_grant_desc <= 1'b0;
      end
      if (desc_req_valid && desc_req_ready) begin
        expect_split(0, desc_todo[0]);
        expect_beats(0, desc_todo[0]);
        void'(desc_todo.pop_front());
      end
      if (!(desc_req_valid && !desc_req_ready)) begin
        if (desc_todo.size() != 0 && draw(source_percent)) begin
          desc_req_valid <= 1'b1;
          desc_req.addr  <= desc_todo[0].addr;
          desc_req.beats <= DmaBeatsW'(desc_todo[0].beats);
        end else begin
          desc_req_valid <= 1'b0;
        end
      end
      if (chan_req_valid && chan_req_ready) begin
        expect_split(1, chan_todo[0]);
        expect_beats(1, chan_todo[0]);
        void'(chan_todo.pop_front());
      end
      if (!(chan_req_valid && !chan_req_ready)) begin
        if (chan_todo.size() != 0 && draw(source_percent)) begin
          chan_req_valid <= 1'b1;
          chan_req.addr  <= chan_todo[0].addr;
          chan_req.beats <= DmaBeatsW'(chan_todo[0].beats);
        end else begin
          chan_req_valid <= 1'b0;
        end
      end
      if (cpl_req_valid && cpl_req_ready) begin
        cpl_expect.push_back(u_mem.resp_at(cpl_todo[0].addr) != AxiRespOkay);
        if (u_mem.resp_at(cpl_todo[0].addr) == AxiRespOkay) begin
          cpl_written.push_back(cpl_todo[0]);
        end
        void'(cpl_todo.pop_front());
      end
      if (!(cpl_req_valid && !cpl_req_ready)) begin
        if (cpl_todo.size() != 0 && draw(source_percent)) begin
          cpl_req_valid <= 1'b1;
          cpl_req.addr  <= cpl_todo[0].addr;
          cpl_req.data  <= cpl_todo[0].data;
        end else begin
          cpl_req_valid <= 1'b0;
        end
      end
    end
  end

  // Beat sinks and response checks
  longint unsigned chan_first_cycle;
  longint unsigned chan_last_cycle;
  int unsigned chan_beats_seen = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_beat_ready <= 1'b0;
      chan_beat_ready <= 1'b0;
    end else begin
      if (desc_beat_valid && desc_beat_ready) begin
        if (desc_expect.size() == 0) begin
          error("descriptor beat with none expected");
        end else begin
          automatic beat_t expected = desc_expect.pop_front();
          if (desc_beat.data != expected.data || desc_beat.err != expected.err ||
              desc_beat.last != expected.last) begin
            error($sformatf(
                  "descriptor beat err %0d last %0d, expected err %0d last %0d%s",
                  desc_beat.err,
                  desc_beat.last,
                  expected.err,
                  expected.last,
                  (desc_beat.data != expected.data) ? ", data differs" : ""
                  ));
          end
        end
      end
      if (chan_beat_valid && chan_beat_ready) begin
        if (chan_beats_seen == 0) begin
          chan_first_cycle <= cycle;
        end
        chan_last_cycle <= cycle;
        chan_beats_seen <= chan_beats_seen + 1;
        if (chan_expect.size() == 0) begin
          error("channel beat with none expected");
        end else begin
          automatic beat_t expected = chan_expect.pop_front();
          if (chan_beat.data != expected.data || chan_beat.err != expected.err ||
              chan_beat.last != expected.last) begin
            error($sformatf(
                  "channel beat err %0d last %0d, expected err %0d last %0d%s",
                  chan_beat.err,
                  chan_beat.last,
                  expected.err,
                  expected.last,
                  (chan_beat.data != expected.data) ? ", data differs" : ""
                  ));
          end
        end
      end
      if (cpl_rsp_valid) begin
        if (cpl_expect.size() == 0) begin
          error("write response with none expected");
        end else if (cpl_rsp.err != cpl_expect.pop_front()) begin
          error($sformatf("write response err %0d", cpl_rsp.err));
        end
      end
      desc_beat_ready <= draw(sink_ready_percent);
      chan_beat_ready <= draw(sink_ready_percent);
    end
  end

  // Idle only when nothing is owed to a client
  always @(negedge clk) begin
    if (rst_n && rd_idle && (desc_expect.size() != 0 || chan_expect.size() != 0)) begin
      error("read side idle while beats are still owed");
    end
    if (!rst_n && (axi_req.ar_valid || axi_req.aw_valid || axi_req.w_valid ||
                   axi_req.r_ready || axi_req.b_ready)) begin
      error("AXI valid or ready high in reset");
    end
  end

  // ---------------------------------------------------------------------------
  // Cases
  // ---------------------------------------------------------------------------

  task automatic wait_done(int unsigned timeout);
    int unsigned waited;
    waited = 0;
    while (desc_todo.size() != 0 || chan_todo.size() != 0 || cpl_todo.size() != 0 ||
           desc_expect.size() != 0 || chan_expect.size() != 0 || cpl_expect.size() != 0 ||
           !rd_idle || desc_req_valid || chan_req_valid || cpl_req_valid) begin
      @(posedge clk);
      waited++;
      if (waited == timeout) begin
        error($sformatf(
              "time-out: %0d/%0d requests and %0d/%0d beats left",
              desc_todo.size(),
              chan_todo.size(),
              desc_expect.size(),
              chan_expect.size()
              ));
        return;
      end
    end
    repeat (4) @(posedge clk);
  endtask

  // Compare the bursts the memory saw with the bench's own split
  task automatic check_split();
    for (int id = 0; id < 2; id++) begin
      if (u_mem.ar_addr_log[id].size() != split_addr[id].size()) begin
        error($sformatf(
              "ID %0d: %0d bursts, expected %0d",
              id,
              u_mem.ar_addr_log[id].size(),
              split_addr[id].size()
              ));
      end else begin
        for (int n = 0; n < split_addr[id].size(); n++) begin
          if (u_mem.ar_addr_log[id][n] != split_addr[id][n] ||
              u_mem.ar_beats_log[id][n] != split_beats[id][n]) begin
            error($sformatf(
                  "ID %0d burst %0d: %h x%0d, expected %h x%0d",
                  id,
                  n,
                  u_mem.ar_addr_log[id][n],
                  u_mem.ar_beats_log[id][n],
                  split_addr[id][n],
                  split_beats[id][n]
                  ));
          end
        end
      end
      split_addr[id].delete();
      split_beats[id].delete();
    end
    u_mem.clear_logs();
  endtask

  task automatic check_written();
    while (cpl_written.size() != 0) begin
      write_t write;
      write = cpl_written.pop_front();
      if (u_mem.word_at(write.addr) != write.data) begin
        error($sformatf("completion at %h not written", write.addr));
      end
    end
  endtask

  task automatic finish_case(string name, int unsigned errors_before);
    if (violations != 0) begin
      error($sformatf("%0d protocol violations seen by the memory", violations));
    end
    if (errors == errors_before) begin
      passed++;
      $display("[%0d] PASS %s", cycle, name);
    end else begin
      failed++;
      $display("[%0d] FAIL %s", cycle, name);
    end
  endtask

  function automatic request_t make_request(logic [AxiAddrW-1:0] addr, int unsigned beats);
    request_t made;
    made.addr  = addr;
    made.beats = beats;
    return made;
  endfunction

  task automatic case_split();
    int unsigned errors_at_start;
    logic [AxiAddrW-1:0] addr;
    errors_at_start = errors;
    $display("[%0d] case: burst split at 4 KB and 32 beats", cycle);
    chan_todo.push_back(make_request(64'h1000_0fe0, 63));
    chan_todo.push_back(make_request(64'h1000_1f00, 40));
    chan_todo.push_back(make_request(64'h2000_0000 + PageBytes - 5 * BeatBytes, 5));
    chan_todo.push_back(make_request(64'h2000_2000, 32));
    chan_todo.push_back(make_request(64'h2000_3000, 33));
    chan_todo.push_back(make_request(64'hffff_fff0_0000_0fc0, 4));
    desc_todo.push_back(make_request(64'h3000_0fe0, 2));
    for (int n = 0; n < 40; n++) begin
      addr = {32'h0000_0004, 20'(random32()), 12'h000};
      addr = addr + 64'(PageBytes - BeatBytes * (1 + random32() % 64));
      chan_todo.push_back(make_request(addr, 1 + random32() % 63));
    end
    wait_done(20000);
    check_split();
    finish_case("split", errors_at_start);
  endtask

  task automatic case_outstanding();
    int unsigned errors_at_start;
    errors_at_start = errors;
    $display("[%0d] case: 16 reads outstanding", cycle);
    latency_min = 300;
    latency_max = 400;
    clear_stats = 1'b1;
    @(posedge clk);
    clear_stats = 1'b0;
    for (int n = 0; n < 24; n++) begin
      chan_todo.push_back(make_request(64'h0005_0000 + 64'(n * 1024), 32));
      desc_todo.push_back(make_request(64'h0006_0000 + 64'(n * 64), 2));
    end
    wait_done(20000);
    if (outstanding_max != MaxReads) begin
      error($sformatf("at most %0d bursts outstanding, expected %0d", outstanding_max, MaxReads));
    end
    $display("[%0d] most bursts outstanding: %0d", cycle, outstanding_max);
    check_split();
    latency_min = 1;
    latency_max = 4;
    finish_case("outstanding", errors_at_start);
  endtask

  task automatic case_errors();
    int unsigned errors_at_start;
    write_t write;
    errors_at_start = errors;
    $display("[%0d] case: error responses", cycle);
    chan_todo.push_back(make_request(64'h7000_0fc0, 8));
    chan_todo.push_back(make_request(64'h7100_0000, 3));
    chan_todo.push_back(make_request(64'h6fff_ffe0, 2));
    desc_todo.push_back(make_request(64'h7000_0040, 2));
    desc_todo.push_back(make_request(64'h7100_0ff0 - 16, 2));
    write.addr = 64'h7000_0100;
    write.data = {8{32'hdead_beef}};
    cpl_todo.push_back(write);
    write.addr = 64'h0008_0020;
    write.data = {8{32'h0bad_f00d}};
    cpl_todo.push_back(write);
    write.addr = 64'h7100_0020;
    cpl_todo.push_back(write);
    wait_done(5000);
    check_split();
    check_written();
    finish_case("errors", errors_at_start);
  endtask

  task automatic case_mixed();
    int unsigned errors_at_start;
    write_t write;
    logic [AxiAddrW-1:0] addr;
    errors_at_start = errors;
    $display("[%0d] case: mixed clients under backpressure", cycle);
    mem_ready_percent = 60;
    sink_ready_percent = 50;
    source_percent = 40;
    latency_min = 0;
    latency_max = 30;
    for (int n = 0; n < 150; n++) begin
      addr = {44'(random32() % 4096), 20'(random32()) & 20'hfffe0};
      case (random32() % 3)
        0: desc_todo.push_back(make_request(addr & ~64'h3f, 2));
        1: chan_todo.push_back(make_request(addr, 1 + random32() % 63));
        default: begin
          write.addr = {32'h0009_0000, 32'(n * BeatBytes)};
          write.data = {
            random32(),
            random32(),
            random32(),
            random32(),
            random32(),
            random32(),
            random32(),
            random32()
          };
          cpl_todo.push_back(write);
        end
      endcase
    end
    wait_done(40000);
    check_split();
    check_written();
    mem_ready_percent = 100;
    sink_ready_percent = 100;
    source_percent = 100;
    latency_min = 1;
    latency_max = 4;
    finish_case("mixed", errors_at_start);
  endtask

  task automatic case_reset();
    int unsigned errors_at_start;
    errors_at_start = errors;
    $display("[%0d] case: reset in traffic, then a request in the first cycle", cycle);
    latency_min = 20;
    latency_max = 60;
    for (int n = 0; n < 12; n++) begin
      chan_todo.push_back(make_request(64'h000a_0000 + 64'(n * 2048), 40));
      desc_todo.push_back(make_request(64'h000b_0000 + 64'(n * 64), 2));
    end
    repeat (150) @(posedge clk);
    if (rd_idle) begin
      error("read side idle in mid-traffic");
    end
    #1 rst_n = 1'b0;
    desc_todo.delete();
    chan_todo.delete();
    cpl_todo.delete();
    desc_expect.delete();
    chan_expect.delete();
    cpl_expect.delete();
    for (int id = 0; id < 2; id++) begin
      split_addr[id].delete();
      split_beats[id].delete();
    end
    u_mem.clear_logs();
    repeat (3) @(posedge clk);
    latency_min = 1;
    latency_max = 4;

    // The source raises valid in the first cycle after release
    desc_todo.push_back(make_request(64'h000c_0fe0, 2));
    chan_todo.push_back(make_request(64'h000c_1fc0, 5));
    @(negedge clk);
    rst_n = 1'b1;
    wait_done(2000);
    check_split();
    finish_case("reset", errors_at_start);
  endtask

  task automatic case_rate();
    int unsigned errors_at_start;
    errors_at_start = errors;
    $display("[%0d] case: one read beat a cycle across bursts", cycle);
    latency_min = 3;
    latency_max = 3;
    chan_beats_seen = 0;
    chan_todo.push_back(make_request(64'h000d_0000, 63));
    wait_done(2000);
    $display("[%0d] 63 beats in %0d cycles", cycle, chan_last_cycle - chan_first_cycle + 1);
    if (chan_beats_seen != 63 || chan_last_cycle - chan_first_cycle + 1 != 63) begin
      error("channel beats did not return one a cycle");
    end
    check_split();
    latency_min = 1;
    latency_max = 4;
    finish_case("rate", errors_at_start);
  endtask

  initial begin
    $display("DMA bench, seed %h", rng);
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    repeat (2) @(posedge clk);
    case_split();
    case_rate();
    case_outstanding();
    case_errors();
    case_mixed();
    case_reset();
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule

// Control path test cases

// Register reset values and an access in the first cycle after reset
task automatic case_reset_values();
  int unsigned data;
  bit error;
  start_case("reset values");
  expect_reg(Id, 32'h4B55_524D, "ID");
  expect_reg(Version, 32'h0001_0001, "VERSION");
  expect_reg(Ctrl, 0, "CTRL");
  expect_reg(Status, 0, "STATUS");
  expect_reg(Abort, 0, "ABORT read");
  expect_reg(ActiveSeq, 0, "ACTIVE_SEQ");
  expect_reg(IrqStatus, 0, "IRQ_STATUS");
  expect_reg(IrqEnable, 0, "IRQ_ENABLE");
  expect_reg(DescBaseLo, 0, "DESC_BASE_LO");
  expect_reg(DescBaseHi, 0, "DESC_BASE_HI");
  expect_reg(DescSize, 0, "DESC_SIZE");
  expect_reg(DescHead, 0, "DESC_HEAD");
  expect_reg(DescTail, 0, "DESC_TAIL");
  expect_reg(CplBaseLo, 0, "CPL_BASE_LO");
  expect_reg(CplBaseHi, 0, "CPL_BASE_HI");
  expect_reg(CplSize, 0, "CPL_SIZE");
  expect_reg(CplHead, 0, "CPL_HEAD");
  expect_reg(CplTail, 0, "CPL_TAIL");
  expect_reg(JobsDone, 0, "JOBS_DONE");
  expect_reg(JobsFailed, 0, "JOBS_FAILED");
  expect_reg(VectorsOut, 0, "VECTORS_OUT");
  expect_reg(Nodes, 0, "NODES");
  expect_reg(Saturated, 0, "SATURATED");
  check(irq == 1'b0, "irq_o high after reset");

  // Set a register, then reset and start an access in the first cycle after
  write_reg(IrqEnable, 7);
  @(posedge clk);
  rst_pin_n <= 1'b0;
  repeat (3) @(posedge clk);
  rst_pin_n <= 1'b1;
  allow_wait_states = 1;
  wait_states = 0;
  apb_access(0, IrqEnable, 0, 4'h0, data, error);
  check(wait_states != 0, "access in the first cycle after reset was not held");
  check(!error, "access in the first cycle after reset answered pslverr");
  check_eq(data, 0, "IRQ_ENABLE after reset");
  allow_wait_states = 0;

  // A write in the first cycle after reset takes effect
  @(posedge clk);
  rst_pin_n <= 1'b0;
  repeat (3) @(posedge clk);
  rst_pin_n <= 1'b1;
  allow_wait_states = 1;
  apb_access(1, IrqEnable, 5, 4'hF, data, error);
  check(!error, "write in the first cycle after reset answered pslverr");
  allow_wait_states = 0;
  expect_reg(IrqEnable, 5, "IRQ_ENABLE written in the first cycle after reset");
  end_case();
endtask

// Access rules: unmapped, read-only, strobes, fields and ring configuration
task automatic case_access_rules();
  int unsigned data;
  bit error;
  int unsigned read_only[$] = '{
      Id,
      Version,
      Status,
      ActiveSeq,
      DescHead,
      CplTail,
      JobsDone,
      JobsFailed,
      VectorsOut,
      Nodes,
      Saturated
  };
  int unsigned unmapped[$] = '{'h018, 'h028, 'h054, 'h074, 'h094, 'h0FC, 'h800, 'hFFC, 'h002};
  int unsigned ring_config[$] = '{DescBaseLo, DescBaseHi, DescSize, CplBaseLo, CplBaseHi, CplSize};
  start_case("access rules");

  foreach (unmapped[i]) begin
    apb_access(0, unmapped[i], 0, 4'h0, data, error);
    check(error && data == 0, $sformatf(
          "read of unmapped 0x%03h: pslverr %0d data 0x%0h", unmapped[i], error, data));
    write_reg(unmapped[i], 32'hFFFF_FFFF, 1);
  end

  foreach (read_only[i]) begin
    write_reg(read_only[i], 32'h0000_0001, 1);
  end
  expect_reg(Id, 32'h4B55_524D, "ID after write");
  expect_reg(Status, 0, "STATUS after write");
  expect_reg(DescHead, 0, "DESC_HEAD after write");
  expect_reg(JobsDone, 0, "JOBS_DONE after write");

  // Partial strobes are refused
  for (int strobe = 0; strobe < 15; strobe++) begin
    apb_access(1, IrqEnable, 32'hFFFF_FFFF, 4'(strobe), data, error);
    check(error, $sformatf("write with pstrb %b accepted", 4'(strobe)));
  end
  expect_reg(IrqEnable, 0, "IRQ_ENABLE after partial writes");

  // Write-only ABORT and unlisted fields
  write_reg(Abort, 32'h0000_1234);
  expect_reg(Abort, 0, "ABORT read");
  write_reg(Ctrl, 32'hFFFF_FFFE);
  expect_reg(Ctrl, 0, "CTRL unlisted bits");
  write_reg(IrqEnable, 32'hFFFF_FFFF);
  expect_reg(IrqEnable, 7, "IRQ_ENABLE fields");
  write_reg(IrqEnable, 0);
  write_reg(IrqStatus, 32'hFFFF_FFFF);
  expect_reg(IrqStatus, 0, "IRQ_STATUS after clearing nothing");
  write_reg(DescBaseLo, 32'hFFFF_FFFF);
  expect_reg(DescBaseLo, 32'hFFFF_FFC0, "DESC_BASE_LO low bits");
  write_reg(DescBaseHi, 32'hFFFF_FFFF);
  expect_reg(DescBaseHi, 32'hFFFF_FFFF, "DESC_BASE_HI");
  write_reg(CplBaseLo, 32'hFFFF_FFFF);
  expect_reg(CplBaseLo, 32'hFFFF_FFE0, "CPL_BASE_LO low bits");
  write_reg(CplBaseHi, 32'h1234_5678);
  expect_reg(CplBaseHi, 32'h1234_5678, "CPL_BASE_HI");
  write_reg(DescSize, 32'hFFFF_0004);
  expect_reg(DescSize, 4, "DESC_SIZE field");
  write_reg(CplSize, 32'h0001_0003);
  expect_reg(CplSize, 3, "CPL_SIZE field");

  // Index range checks
  write_reg(DescTail, 4, 1);
  write_reg(DescTail, 32'hFFFF, 1);
  expect_reg(DescTail, 0, "DESC_TAIL after refused writes");
  write_reg(DescTail, 3);
  expect_reg(DescTail, 3, "DESC_TAIL");
  write_reg(DescTail, 32'h0001_0002);
  expect_reg(DescTail, 2, "DESC_TAIL upper bits ignored");
  write_reg(CplHead, 3, 1);
  write_reg(CplHead, 2);
  expect_reg(CplHead, 2, "CPL_HEAD");

  // A size write restarts the ring
  write_reg(DescSize, 6);
  expect_reg(DescTail, 0, "DESC_TAIL after DESC_SIZE write");
  expect_reg(DescHead, 0, "DESC_HEAD after DESC_SIZE write");
  write_reg(CplSize, 5);
  expect_reg(CplHead, 0, "CPL_HEAD after CPL_SIZE write");
  expect_reg(CplTail, 0, "CPL_TAIL after CPL_SIZE write");
  write_reg(DescSize, 0);
  write_reg(DescTail, 0, 1);
  write_reg(CplSize, 1);
  write_reg(CplHead, 0);
  write_reg(CplHead, 1, 1);

  // Ring configuration is closed while ENABLE is set
  write_reg(Ctrl, 1);
  foreach (ring_config[i]) begin
    write_reg(ring_config[i], 32'h0000_0040, 1);
  end
  expect_reg(DescBaseLo, 32'hFFFF_FFC0, "DESC_BASE_LO kept while enabled");
  expect_reg(CplSize, 1, "CPL_SIZE kept while enabled");
  write_reg(Ctrl, 0);
  foreach (ring_config[i]) begin
    write_reg(ring_config[i], 32'h0000_0040);
  end
  expect_reg(DescBaseLo, 32'h0000_0040, "DESC_BASE_LO after enable cleared");
  expect_reg(CplSize, 32'h0000_0040, "CPL_SIZE after enable cleared");
  check(irq == 1'b0, "irq_o raised by register accesses");
  end_case();
endtask

// Uplink and downlink jobs, counters, status and the interrupt
task automatic case_basic_jobs();
  desc_t desc;
  plan_t slow;
  int unsigned status;
  int unsigned data;
  start_case("basic jobs");
  setup_rings(8, 8, IrqDone);
  desc = default_desc(16'hA001);
  post(desc);
  desc = default_desc(16'hA002);
  desc.flags = 1;
  desc.vectors = 30;
  post(desc);
  slow = default_plan();
  slow.admit_percent = 5;
  plans.push_back(default_plan());
  plans.push_back(slow);
  doorbell();

  // Ring configuration stays closed while a job runs with ENABLE clear
  wait_for(job_active);
  write_reg(Ctrl, 0);
  read_reg(Status, status);
  check(status[0] == 1'b1, "STATUS.BUSY clear while a job runs");
  write_reg(DescSize, 4, 1);
  write_reg(CplBaseLo, 0, 1);
  run_to_idle();
  expect_reg(DescSize, 8, "DESC_SIZE after refused write");
  expect_reg(DescHead, 2, "DESC_HEAD");
  expect_reg(CplTail, 2, "CPL_TAIL");
  expect_reg(ActiveSeq, 1, "ACTIVE_SEQ of the last job");
  check_counters();
  expect_reg(IrqStatus, IrqDone, "IRQ_STATUS after two jobs");
  check(irq == 1'b1, "irq_o low with DONE enabled");
  write_reg(IrqStatus, IrqDone);
  expect_reg(IrqStatus, 0, "IRQ_STATUS after W1C");
  @(posedge clk);
  check(irq == 1'b0, "irq_o high after W1C");

  // Re-enable and run a third job; the fetch restarts at the current head
  write_reg(Ctrl, 1);
  desc = default_desc(16'hA003);
  post(desc);
  doorbell();
  run_to_idle();
  expect_reg(ActiveSeq, 2, "ACTIVE_SEQ of the third job");
  check_counters();
  read_reg(IrqStatus, data);
  check_eq(data, IrqDone, "IRQ_STATUS after the third job");
  end_case();
endtask

// Progress counters move while a job runs
task automatic case_live_counters();
  plan_t slow;
  desc_t desc;
  bit progress_seen = 0;
  start_case("live counters");
  setup_rings(8, 8);
  slow = default_plan();
  slow.admit_percent = 10;
  slow.emit_percent = 30;
  plans.push_back(slow);
  desc = default_desc(16'hA100);
  desc.flags = 1;
  desc.vectors = 40;
  post(desc);
  doorbell();
  wait_for(job_active);
  repeat (2) @(posedge clk);
  while (stub_state == StubRun) begin
    longint unsigned low[3];
    longint unsigned high[3];
    int unsigned value[3];
    low = '{emitted_q, stub_nodes, stub_saturated};
    read_reg(VectorsOut, value[0]);
    read_reg(Nodes, value[1]);
    read_reg(Saturated, value[2]);
    high = '{emitted_q, stub_nodes, stub_saturated};
    foreach (value[k]) begin
      check(value[k] >= low[k] && value[k] <= high[k], $sformatf(
            "counter %0d reads %0d while the job has %0d to %0d", k, value[k], low[k], high[k]));
    end
    if (value[0] != 0 && value[0] < desc.vectors) progress_seen = 1;
    repeat (random_range(5, 30)) @(posedge clk);
  end
  check(progress_seen, "VECTORS_OUT did not move while the job ran");
  run_to_idle();
  check_counters();
  end_case();
endtask

// Free descriptor slots as software sees them
task automatic free_slots(output int unsigned free);
  int unsigned head;
  read_reg(DescHead, head);
  free = desc_size - 1 - ((sw_desc_tail + desc_size - head) % desc_size);
endtask

// Post jobs through small rings so both wrap several times
task automatic case_ring_wrap();
  int unsigned free;
  int unsigned total = 14;
  int unsigned sent = 0;
  start_case("ring wrap and doorbell");
  setup_rings(3, 3);
  while (sent < total) begin
    free_slots(free);
    if (free != 0) begin
      int unsigned batch = random_range(1, free);
      for (int unsigned b = 0; b < batch && sent < total; b++) begin
        desc_t desc = default_desc(16'hB000 + sent);
        desc.flags   = random_range(0, 1);
        desc.vectors = random_range(1, 20);
        post(desc);
        sent++;
      end
      doorbell();
    end
    consume();
    repeat (random_range(5, 60)) @(posedge clk);
  end
  run_to_idle();
  expect_reg(DescHead, total % 3, "DESC_HEAD after wrapping");
  expect_reg(CplTail, total % 3, "CPL_TAIL after wrapping");
  check_counters();

  // A new descriptor ring size restarts the ring and the sequence numbers
  write_reg(Ctrl, 0);
  write_reg(DescSize, 5);
  desc_size = 5;
  sw_desc_tail = 0;
  next_seq = 0;
  write_reg(Ctrl, 1);
  post(default_desc(16'hB100));
  post(default_desc(16'hB101));
  doorbell();
  run_to_idle();
  expect_reg(ActiveSeq, 1, "ACTIVE_SEQ after the ring restart");
  check_counters();
  end_case();
endtask

// A full completion ring holds the job and the next start
task automatic case_cpl_full();
  int unsigned status;
  int unsigned started;
  start_case("full completion ring");
  setup_rings(8, 2);
  for (int unsigned j = 0; j < 3; j++) begin
    desc_t desc = default_desc(16'hC000 + j);
    desc.vectors = 4;
    post(desc);
  end
  doorbell();

  // One record fits, so the second job waits with CPL_FULL
  status = 0;
  for (int unsigned poll = 0; poll < 200 && status != 5; poll++) begin
    read_reg(Status, status);
    status &= 5;
  end
  check_eq(status, 5, "STATUS.BUSY and CPL_FULL with the ring full");
  started = jobs_started;
  repeat (200) @(posedge clk);
  check_eq(jobs_started, started, "jobs started while the ring was full");
  check_eq(u_dma.write_log.size(), 1, "records written into a full ring");
  expect_reg(CplTail, 1, "CPL_TAIL with the ring full");
  read_reg(Status, status);
  check(status[2] == 1'b1, "STATUS.CPL_FULL cleared without room");
  run_to_idle();
  check_counters();

  // Nothing is fetched while the completion ring has fewer than two entries
  reset_block();
  setup_rings(8, 1);
  post(default_desc(16'hC100));
  doorbell();
  repeat (300) @(posedge clk);
  read_reg(Status, status);
  check_eq(status, 0, "STATUS with a one-entry completion ring");
  expect_reg(DescHead, 0, "DESC_HEAD with a one-entry completion ring");
  check_eq(jobs_started, 0, "jobs started with a one-entry completion ring");
  check_eq(u_dma.write_log.size(), 0, "records written into a one-entry ring");
  end_case();
endtask

// Interrupt enables, W1C and the completion write error
task automatic case_interrupt();
  desc_t desc;
  int unsigned data;
  start_case("interrupt");
  setup_rings(8, 8, 0);
  post(default_desc(16'hD000));
  doorbell();
  run_to_idle();
  expect_reg(IrqStatus, IrqDone, "IRQ_STATUS with interrupts disabled");
  check(irq == 1'b0, "irq_o high with every enable clear");
  write_reg(IrqEnable, IrqFailed | IrqCplWrErr);
  @(posedge clk);
  check(irq == 1'b0, "irq_o follows a disabled bit");
  write_reg(IrqEnable, IrqDone);
  @(posedge clk);
  check(irq == 1'b1, "irq_o low with DONE set and enabled");
  write_reg(IrqStatus, IrqFailed);
  @(posedge clk);
  check(irq == 1'b1, "W1C of another bit cleared DONE");
  write_reg(IrqStatus, IrqDone);
  @(posedge clk);
  check(irq == 1'b0, "irq_o high after W1C");

  // A failed job sets DONE and FAILED
  desc = default_desc(16'hD001);
  desc.layers = 0;
  post(desc);
  doorbell();
  run_to_idle();
  expect_reg(IrqStatus, IrqDone | IrqFailed, "IRQ_STATUS after a failed job");
  write_reg(IrqEnable, IrqFailed);
  write_reg(IrqStatus, IrqDone);
  @(posedge clk);
  check(irq == 1'b1, "irq_o low with FAILED set and enabled");
  write_reg(IrqStatus, IrqFailed);
  @(posedge clk);
  check(irq == 1'b0, "irq_o high after clearing FAILED");

  // A completion write error sets CPL_WR_ERR instead of DONE and the next job runs
  write_reg(IrqEnable, IrqCplWrErr);
  u_dma.write_error[(CplRingBase+32*2)>>5] = 1;
  post(default_desc(16'hD002));
  doorbell();
  wait_for(irq);
  expect_reg(IrqStatus, IrqCplWrErr, "IRQ_STATUS after a completion write error");
  expect_reg(CplTail, 3, "CPL_TAIL after a completion write error");
  check_eq(unpack_record(u_dma.peek(CplRingBase + 32 * 2)).seq, 0,
           "record memory written despite the error");
  // Account the job without reading its lost record
  total_done++;
  total_emitted += observed[2].emitted;
  total_nodes += observed[2].nodes;
  jobs_checked++;
  sw_cpl_head = 3;
  write_reg(CplHead, 3);
  write_reg(IrqStatus, IrqCplWrErr);
  post(default_desc(16'hD003));
  doorbell();
  run_to_idle();
  read_reg(IrqStatus, data);
  check_eq(data, IrqDone, "IRQ_STATUS after the job following the write error");
  check_counters();
  end_case();
endtask

// Every malformed rule, the rules of the other direction, and legal limits
task automatic case_malformed();
  desc_t cases[$];
  desc_t desc;
  bit expect_bad[$];
  start_case("malformed descriptors");
  setup_rings(8, 8);

  // Each entry breaks one rule
  desc = default_desc(1);
  desc.flags = 8;
  cases.push_back(desc);
  expect_bad.push_back(1);
  desc = default_desc(2);
  desc.flags = 8'h81;
  cases.push_back(desc);
  expect_bad.push_back(1);
  desc = default_desc(28);
  desc.flags = 4;
  cases.push_back(desc);
  expect_bad.push_back(1);
  desc = default_desc(29);
  desc.flags = 8'h16;
  cases.push_back(desc);
  expect_bad.push_back(1);
  desc = default_desc(30);
  desc.flags = 7;
  cases.push_back(desc);
  expect_bad.push_back(1);
  desc = default_desc(31);
  desc.flags = 5;
  cases.push_back(desc);
  expect_bad.push_back(1);
  desc = default_desc(3);
  desc.layers = 0;
  cases.push_back(desc);
  expect_bad.push_back(1);
  desc = default_desc(4);
  desc.layers = 9;
  cases.push_back(desc);
  expect_bad.push_back(1);
  desc = default_desc(5);
  desc.antennas = 7;
  cases.push_back(desc);
  expect_bad.push_back(1);
  desc = default_desc(6);
  desc.antennas = 33;
  cases.push_back(desc);
  expect_bad.push_back(1);
  desc = default_desc(7);
  desc.vectors = 0;
  cases.push_back(desc);
  expect_bad.push_back(1);
  desc = default_desc(8);
  desc.vectors = 32'h0100_0000;
  cases.push_back(desc);
  expect_bad.push_back(1);
  desc = default_desc(9);
  desc.vectors = 32'hFFFF_FFFF;
  cases.push_back(desc);
  expect_bad.push_back(1);
  desc = default_desc(10);
  desc.group = 0;
  cases.push_back(desc);
  expect_bad.push_back(1);
  desc = default_desc(11);
  desc.reserved_0e = 16'h8000;
  cases.push_back(desc);
  expect_bad.push_back(1);
  desc = default_desc(12);
  desc.chan_base += 16;
  cases.push_back(desc);
  expect_bad.push_back(1);
  desc = default_desc(13);
  desc.chan_base += 1;
  cases.push_back(desc);
  expect_bad.push_back(1);
  desc = default_desc(14);
  desc.chan_stride += 8;
  cases.push_back(desc);
  expect_bad.push_back(1);
  desc = default_desc(15);
  desc.reserved_27 = 1;
  cases.push_back(desc);
  expect_bad.push_back(1);
  desc = default_desc(16);
  desc.reserved_30[0] = 1;
  cases.push_back(desc);
  expect_bad.push_back(1);
  desc = default_desc(17);
  desc.reserved_30[127] = 1;
  cases.push_back(desc);
  expect_bad.push_back(1);
  desc = default_desc(18);
  desc.tuple = 0;
  cases.push_back(desc);
  expect_bad.push_back(1);
  desc = default_desc(19);
  desc.tuple = 17;
  cases.push_back(desc);
  expect_bad.push_back(1);
  desc = default_desc(20);
  desc.mods = 16'h01AA;
  cases.push_back(desc);
  expect_bad.push_back(1);
  desc = default_desc(21);
  desc.layers = 1;
  desc.mods = 16'h8003;
  desc.base_budget = 1;
  cases.push_back(desc);
  expect_bad.push_back(1);
  desc = default_desc(22);
  desc.n0 = 0;
  cases.push_back(desc);
  expect_bad.push_back(1);
  desc = default_desc(23);
  desc.llr_scale = 0;
  cases.push_back(desc);
  expect_bad.push_back(1);
  desc = default_desc(24);
  desc.llr_clip = 0;
  cases.push_back(desc);
  expect_bad.push_back(1);
  desc = default_desc(25);
  desc.llr_clip = 128;
  cases.push_back(desc);
  expect_bad.push_back(1);
  desc = default_desc(26);
  desc.base_budget = 3;
  cases.push_back(desc);
  expect_bad.push_back(1);
  desc = default_desc(27);
  desc.layers = 8;
  desc.mods = 16'hFFFF;
  desc.base_budget = 7;
  cases.push_back(desc);
  expect_bad.push_back(1);

  // Uplink rules do not apply to downlink jobs
  desc = default_desc(40);
  desc.flags = 1;
  desc.tuple = 0;
  desc.mods = 16'hFFFF;
  desc.n0 = 0;
  desc.llr_scale = 0;
  desc.llr_clip = 0;
  desc.base_budget = 0;
  cases.push_back(desc);
  expect_bad.push_back(0);
  desc = default_desc(41);
  desc.flags = 1;
  desc.tuple = 200;
  desc.llr_clip = 255;
  cases.push_back(desc);
  expect_bad.push_back(0);
  desc = default_desc(42);
  desc.flags = 3;
  cases.push_back(desc);
  expect_bad.push_back(1);
  desc = default_desc(43);
  desc.flags = 1;
  desc.antennas = 40;
  cases.push_back(desc);
  expect_bad.push_back(1);

  // A priori and posterior uplink jobs
  desc = default_desc(44);
  desc.flags = 2;
  cases.push_back(desc);
  expect_bad.push_back(0);
  desc = default_desc(45);
  desc.flags = 6;
  cases.push_back(desc);
  expect_bad.push_back(0);
  desc = default_desc(46);
  desc.flags = 6;
  desc.llr_scale = 0;
  cases.push_back(desc);
  expect_bad.push_back(1);

  // Legal limits
  desc = default_desc(50);
  desc.layers = 1;
  desc.mods = 3;
  desc.base_budget = 1;
  desc.tuple = 1;
  desc.llr_clip = 1;
  desc.antennas = 8;
  cases.push_back(desc);
  expect_bad.push_back(0);
  desc = default_desc(51);
  desc.layers = 8;
  desc.mods = 16'hFFFF;
  desc.base_budget = 8;
  desc.tuple = 16;
  desc.llr_clip = 127;
  desc.antennas = 32;
  cases.push_back(desc);
  expect_bad.push_back(0);
  desc = default_desc(52);
  desc.group = 16'hFFFF;
  desc.chan_stride = 0;
  desc.vectors = 1;
  desc.chan_base = 64'hFFFF_FFFF_FFFF_FFE0;
  desc.rho = 32'hFFFF_FFFF;
  desc.n0 = 1;
  desc.llr_scale = 1;
  desc.credit_limit = 0;
  cases.push_back(desc);
  expect_bad.push_back(0);

  foreach (cases[i]) begin
    check(malformed(cases[i]) == expect_bad[i], $sformatf(
          "testbench rule table disagrees on case %0d", cases[i].tag));
    post(cases[i]);
    if (posted.size() % 6 == 0 || i == cases.size() - 1) begin
      doorbell();
      run_to_idle();
    end
  end

  // The largest vector count is legal; a short frame ends the job early
  desc = default_desc(60);
  desc.vectors = 24'hFF_FFFF;
  begin
    plan_t short_plan = default_plan();
    add_event(short_plan, SourceStream, CodeStreamShort, 3, 3, 0, 1);
    plans.push_back(short_plan);
  end
  post(desc);
  doorbell();
  run_to_idle();
  check_counters();
  end_case();
endtask

// Every flags byte and a few broken descriptors beside them, with the code
// and record flags of the job model
task automatic case_flag_table();
  string path;
  int fd;
  logic [511:0] image;
  int code;
  int flags;
  int unsigned entries = 0;
  start_case("flag table from the model");
  setup_rings(16, 16);
  if (!$value$plusargs("flags=%s", path)) path = "build/unit/ctrl/flag_cases.txt";
  fd = $fopen(path, "r");
  check(fd != 0, $sformatf("cannot open the flag table %s", path));
  if (fd == 0) begin
    end_case();
    return;
  end
  while ($fscanf(
      fd, "%h %d %d", image, code, flags
  ) == 3) begin
    desc_t desc = unpack_desc(image);
    check(pack_desc(desc) == image, $sformatf("flag table entry %0d does not repack", entries));
    check(malformed(desc) == (code == CodeMalformed), $sformatf(
          "testbench rule table disagrees with the model on flags 0x%02h (tag 0x%04h)",
          desc.flags,
          desc.tag
          ));
    check_eq(record_flags(desc, 0), flags, $sformatf(
             "testbench record flags of descriptor flags 0x%02h", desc.flags));
    post(desc, 0, 0, code, flags);
    entries++;
    if (entries % 12 == 0) begin
      doorbell();
      run_to_idle();
    end
  end
  $fclose(fd);
  doorbell();
  run_to_idle();
  check(entries >= 256, $sformatf("flag table holds %0d descriptors", entries));
  check_counters();
  end_case();
endtask

// Unreadable descriptors
task automatic case_desc_read_error();
  desc_t desc;
  start_case("descriptor read error");
  setup_rings(8, 8);
  post(default_desc(16'hE000), 1, 0);
  post(default_desc(16'hE001), 1, 1);
  desc = default_desc(16'hE002);
  desc.layers = 0;
  post(desc, 1, 1);
  post(default_desc(16'hE003));
  doorbell();
  run_to_idle();
  check_counters();
  end_case();
endtask

// Error keeping: smallest stop, ties to the lower code, frozen at the last beat
task automatic case_error_keeping();
  plan_t value;
  start_case("error keeping");
  setup_rings(32, 32);

  value = default_plan();
  add_event(value, SourceChan, CodeChanReadError, 16, 2, 0, 2);
  add_event(value, SourceStream, CodeStreamShort, 9, 9, 0, 4);
  plans.push_back(value);

  value = default_plan();
  add_event(value, SourceStream, CodeStreamShort, 8, 8, 0, 1);
  add_event(value, SourceChan, CodeChanReadError, 8, 1, 0, 3);
  plans.push_back(value);

  value = default_plan();
  add_event(value, SourcePivot, CodePivot, 8, 1, 0, 2);
  add_event(value, SourceChan, CodeChanReadError, 8, 1, 0, 2);
  plans.push_back(value);

  value = default_plan();
  add_event(value, SourceChan, CodeChanReadError, 16, 2, 0, 3);
  add_event(value, SourcePivot, CodePivot, 8, 1, 0, 3);
  add_event(value, SourceStream, CodeStreamShort, 12, 12, 0, 3);
  plans.push_back(value);

  value = default_plan();
  add_event(value, SourceStream, CodeStreamLong, 20, 20, 0, 3);
  plans.push_back(value);

  value = default_plan();
  add_event(value, SourceChan, CodeChanReadError, 8, 1, 1, 0);
  plans.push_back(value);

  value = default_plan();
  add_event(value, SourcePivot, CodePivot, 8, 1, 1, 1);
  add_event(value, SourceStream, CodeStreamShort, 4, 4, 1, 2);
  plans.push_back(value);

  value = default_plan();
  add_event(value, SourceChan, CodeChanReadError, 8, 1, 0, 1);
  add_event(value, SourcePivot, CodePivot, 16, 2, 0, 3);
  add_event(value, SourceStream, CodeStreamLong, 20, 20, 0, 5);
  plans.push_back(value);

  value = default_plan();
  value.admit_percent = 0;
  add_event(value, SourcePivot, CodePivot, 0, 0, 0, 0);
  plans.push_back(value);

  value = default_plan();
  value.admit_percent = 0;
  add_event(value, SourceStream, CodeStreamTag, 0, 0, 0, 0);
  add_event(value, SourceChan, CodeChanReadError, 0, 0, 0, 2);
  plans.push_back(value);

  value = default_plan();
  value.admit_percent = 0;
  add_event(value, SourceStream, CodeStreamTag, 0, 0, 0, 0);
  add_event(value, SourcePivot, CodePivot, 8, 1, 0, 1);
  plans.push_back(value);

  value = default_plan();
  add_event(value, SourceStream, CodeStreamShort, 20, 20, 0, 2);
  add_event(value, SourceStream, CodeStreamLong, 20, 20, 0, 4);
  plans.push_back(value);

  // A channel error at the stop of a stream error replaces its code after the
  // error beat; one at another stop, or against a channel code, does not
  value = default_plan();
  add_event(value, SourceStream, CodeStreamShort, 8, 8, 0, 1);
  add_event(value, SourceChan, CodeChanReadError, 8, 1, 1, 1);
  plans.push_back(value);

  value = default_plan();
  value.admit_percent = 0;
  add_event(value, SourceStream, CodeStreamTag, 0, 0, 0, 0);
  add_event(value, SourcePivot, CodePivot, 0, 0, 1, 0);
  plans.push_back(value);

  value = default_plan();
  add_event(value, SourceStream, CodeStreamShort, 8, 8, 0, 1);
  add_event(value, SourcePivot, CodePivot, 16, 2, 1, 1);
  plans.push_back(value);

  value = default_plan();
  add_event(value, SourceChan, CodeChanReadError, 8, 1, 0, 1);
  add_event(value, SourcePivot, CodePivot, 8, 1, 1, 1);
  plans.push_back(value);

  for (int unsigned j = 0; j < plans.size(); j++) begin
    desc_t desc = default_desc(16'hF000 + j);
    desc.vectors = 20;
    desc.flags   = j % 2;
    post(desc);
  end
  doorbell();
  run_to_idle();
  check_counters();
  end_case();
endtask

// Codes 9 to 11 of the a priori unit and their ties with every other code
task automatic case_prior_errors();
  plan_t value;
  plan_t plan_list[$];
  desc_t desc;
  int unsigned first;
  start_case("a priori errors and ties");
  setup_rings(32, 32);

  // Each code alone
  value = default_plan();
  value.admit_percent = 0;
  add_event(value, SourcePrior, CodePriorTag, 0, 0, 0, 0);
  plan_list.push_back(value);

  value = default_plan();
  add_event(value, SourcePrior, CodePriorShort, 9, 9, 0, 2);
  plan_list.push_back(value);

  value = default_plan();
  add_event(value, SourcePrior, CodePriorLong, 20, 20, 0, 3);
  plan_list.push_back(value);

  // Prior tag against channel 0, a missing or short frame, either order
  value = default_plan();
  value.admit_percent = 0;
  add_event(value, SourcePrior, CodePriorTag, 0, 0, 0, 0);
  add_event(value, SourceChan, CodeChanReadError, 0, 0, 0, 3);
  plan_list.push_back(value);

  value = default_plan();
  value.admit_percent = 0;
  add_event(value, SourcePivot, CodePivot, 0, 0, 0, 0);
  add_event(value, SourcePrior, CodePriorTag, 0, 0, 0, 2);
  plan_list.push_back(value);

  value = default_plan();
  value.admit_percent = 0;
  add_event(value, SourcePrior, CodePriorTag, 0, 0, 0, 0);
  add_event(value, SourceStream, CodeStreamTag, 0, 0, 0, 4);
  plan_list.push_back(value);

  value = default_plan();
  value.admit_percent = 0;
  add_event(value, SourceStream, CodeStreamTag, 0, 0, 0, 0);
  add_event(value, SourcePrior, CodePriorTag, 0, 0, 0, 0);
  plan_list.push_back(value);

  value = default_plan();
  value.admit_percent = 0;
  add_event(value, SourcePrior, CodePriorTag, 0, 0, 0, 0);
  add_event(value, SourceStream, CodeStreamShort, 0, 0, 0, 5);
  plan_list.push_back(value);

  // Prior short at k against a channel at c*G = k, a stream short or tag at k
  value = default_plan();
  add_event(value, SourcePrior, CodePriorShort, 8, 8, 0, 1);
  add_event(value, SourceChan, CodeChanReadError, 8, 1, 0, 4);
  plan_list.push_back(value);

  value = default_plan();
  add_event(value, SourcePivot, CodePivot, 16, 2, 0, 1);
  add_event(value, SourcePrior, CodePriorShort, 16, 16, 0, 1);
  plan_list.push_back(value);

  value = default_plan();
  add_event(value, SourcePrior, CodePriorShort, 8, 8, 0, 1);
  add_event(value, SourceStream, CodeStreamShort, 8, 8, 0, 3);
  plan_list.push_back(value);

  value = default_plan();
  add_event(value, SourceStream, CodeStreamShort, 8, 8, 0, 1);
  add_event(value, SourcePrior, CodePriorShort, 8, 8, 0, 3);
  plan_list.push_back(value);

  value = default_plan();
  value.admit_percent = 0;
  add_event(value, SourcePrior, CodePriorShort, 0, 0, 0, 0);
  add_event(value, SourceStream, CodeStreamTag, 0, 0, 0, 2);
  plan_list.push_back(value);

  value = default_plan();
  value.admit_percent = 0;
  add_event(value, SourcePrior, CodePriorShort, 0, 0, 0, 1);
  add_event(value, SourcePivot, CodePivot, 0, 0, 0, 1);
  plan_list.push_back(value);

  // Prior long against stream long, either order
  value = default_plan();
  add_event(value, SourcePrior, CodePriorLong, 20, 20, 0, 1);
  add_event(value, SourceStream, CodeStreamLong, 20, 20, 0, 3);
  plan_list.push_back(value);

  value = default_plan();
  add_event(value, SourceStream, CodeStreamLong, 20, 20, 0, 1);
  add_event(value, SourcePrior, CodePriorLong, 20, 20, 0, 1);
  plan_list.push_back(value);

  // The smaller stop wins whichever code it carries
  value = default_plan();
  add_event(value, SourcePrior, CodePriorShort, 12, 12, 0, 1);
  add_event(value, SourceStream, CodeStreamShort, 5, 5, 0, 3);
  plan_list.push_back(value);

  value = default_plan();
  add_event(value, SourceStream, CodeStreamShort, 12, 12, 0, 1);
  add_event(value, SourcePrior, CodePriorShort, 5, 5, 0, 3);
  plan_list.push_back(value);

  value = default_plan();
  add_event(value, SourcePrior, CodePriorLong, 20, 20, 0, 1);
  add_event(value, SourceChan, CodeChanReadError, 16, 2, 0, 2);
  plan_list.push_back(value);

  value = default_plan();
  add_event(value, SourcePrior, CodePriorShort, 4, 4, 0, 1);
  add_event(value, SourceChan, CodeChanReadError, 8, 1, 0, 2);
  plan_list.push_back(value);

  // After the last beat a channel error at the stop still replaces a prior
  // code; a prior error, or a channel error at another stop, does not
  value = default_plan();
  add_event(value, SourcePrior, CodePriorShort, 8, 8, 0, 1);
  add_event(value, SourceChan, CodeChanReadError, 8, 1, 1, 1);
  plan_list.push_back(value);

  value = default_plan();
  value.admit_percent = 0;
  add_event(value, SourcePrior, CodePriorTag, 0, 0, 0, 0);
  add_event(value, SourcePivot, CodePivot, 0, 0, 1, 0);
  plan_list.push_back(value);

  value = default_plan();
  add_event(value, SourcePrior, CodePriorShort, 8, 8, 0, 1);
  add_event(value, SourcePivot, CodePivot, 16, 2, 1, 1);
  plan_list.push_back(value);

  value = default_plan();
  add_event(value, SourceStream, CodeStreamShort, 8, 8, 0, 1);
  add_event(value, SourcePrior, CodePriorShort, 4, 4, 1, 0);
  plan_list.push_back(value);

  value = default_plan();
  add_event(value, SourcePrior, CodePriorLong, 20, 20, 1, 1);
  plan_list.push_back(value);

  foreach (plan_list[j]) begin
    desc = default_desc(16'h6000 + j);
    desc.vectors = 20;
    desc.flags = (j % 2 == 0) ? 2 : 6;
    plans.push_back(plan_list[j]);
    post(desc);
  end
  doorbell();
  run_to_idle();

  // Aborts that tie with a kept prior code: before vector 0 with prior tag,
  // at k admitted with prior short at k, after the last vector with prior long
  for (int unsigned kind = 0; kind < 3; kind++) begin
    int unsigned at = (kind == 0) ? 0 : (kind == 1) ? 8 : 20;
    value = default_plan();
    value.min_cycles = 400;
    if (kind == 0) value.admit_percent = 0;
    add_event(value, SourcePrior,
              (kind == 0) ? CodePriorTag : (kind == 1) ? CodePriorShort : CodePriorLong, at, at, 0,
              1);
    plans.push_back(value);
    first = posted.size();
    desc = default_desc(16'h6100 + kind);
    desc.vectors = 20;
    desc.flags = 2;
    post(desc);
    doorbell();
    wait_for(job_active);
    while (!(admitted_q == at && job_stop == kur_pkg::VecIdxW'(at) && stub_state == StubRun))
    @(posedge clk);
    repeat (5) @(posedge clk);
    write_reg(Abort, 32'h8000_0000 | posted[first].seq);
    run_to_idle();
    check_eq(unpack_record(u_dma.peek(CplRingBase + 32 * (first % 32))).code, CodeAborted,
             $sformatf("abort at %0d against a priori code %0d", at, 9 + kind));
  end
  check_counters();
  end_case();
endtask

// Abort matching, ignoring and the race with the last beat
task automatic case_abort();
  plan_t value;
  desc_t desc;
  int unsigned code;
  start_case("abort");
  setup_rings(16, 16);

  // An abort with no active job has no effect
  write_reg(Abort, 32'h8000_0000);

  // Abort the active job by its sequence number
  value = default_plan();
  value.admit_percent = 10;
  plans.push_back(value);
  desc = default_desc(16'h1100);
  desc.vectors = 200;
  post(desc);
  doorbell();
  wait_for(job_active);
  repeat (40) @(posedge clk);
  write_reg(Abort, 32'h8000_0000);
  run_to_idle();
  check_eq(unpack_record(u_dma.peek(CplRingBase)).code, CodeAborted, "abort of job 0");

  // Aborts naming another job, or without REQUEST, have no effect
  plans.push_back(value);
  plans.push_back(default_plan());
  desc = default_desc(16'h1101);
  desc.vectors = 40;
  post(desc);
  desc = default_desc(16'h1102);
  post(desc);
  doorbell();
  wait_for(job_active);
  repeat (20) @(posedge clk);
  write_reg(Abort, 32'h8000_0002);
  write_reg(Abort, 32'h8000_0000);
  write_reg(Abort, 32'h0000_0001);
  write_reg(Abort, 32'h8001_0002);
  run_to_idle();
  check_eq(unpack_record(u_dma.peek(CplRingBase + 32)).code, CodeOk, "job 1 after foreign aborts");
  check_eq(unpack_record(u_dma.peek(CplRingBase + 64)).code, CodeOk,
           "job 2 aborted while only fetched");

  // An error with a smaller stop keeps its code, but the abort still takes effect
  value = default_plan();
  value.admit_percent = 0;
  add_event(value, SourcePivot, CodePivot, 0, 0, 0, 0);
  value.min_cycles = 60;
  plans.push_back(value);
  desc = default_desc(16'h1103);
  post(desc);
  doorbell();
  wait_for(job_active);
  repeat (10) @(posedge clk);
  write_reg(Abort, 32'h8000_0003);
  run_to_idle();
  check_eq(unpack_record(u_dma.peek(CplRingBase + 96)).code, CodePivot,
           "abort after a stop-0 error");

  // A channel error at the stop of an abort replaces its code
  value = default_plan();
  value.admit_percent = 0;
  add_event(value, SourceChan, CodeChanReadError, 0, 0, 0, 30);
  value.min_cycles = 60;
  plans.push_back(value);
  desc = default_desc(16'h1104);
  post(desc);
  doorbell();
  wait_for(job_active);
  repeat (10) @(posedge clk);
  write_reg(Abort, 32'h8000_0004);
  run_to_idle();
  check_eq(unpack_record(u_dma.peek(CplRingBase + 128)).code, CodeChanReadError,
           "channel error at the stop of an abort");

  // Sweep the abort across the cycle in which the last beat is presented
  for (int offset = -3; offset <= 2; offset++) begin
    longint unsigned target;
    int unsigned index = posted.size();
    value = default_plan();
    value.hold_commit = 1;
    commit_target = 0;
    plans.push_back(value);
    desc = default_desc(16'h1200 + 16'(index));
    desc.vectors = 4;
    post(desc);
    doorbell();
    while (stub_state != StubDrain) @(posedge clk);
    target = cycle + 8;
    commit_target = target;
    write_at(longint'(target) + offset, Abort, 32'h8000_0000 | index);
    run_to_idle();
    code = unpack_record(u_dma.peek(CplRingBase + 32 * (index % 16))).code;
    check_eq(code, (offset < 0) ? CodeAborted : CodeOk, $sformatf(
             "abort %0d cycles from the last beat", offset));
  end

  // Sweep the abort across the start of the job it names
  aborts_at_start = 0;
  for (int offset = 1; offset <= 7; offset++) begin
    longint unsigned release_at;
    int unsigned index = posted.size();
    u_dma.hold_response = 1;
    value = default_plan();
    plans.push_back(value);
    plans.push_back(value);
    post(default_desc(16'h1300 + 16'(index)));
    post(default_desc(16'h1301 + 16'(index)));
    doorbell();
    while (u_dma.write_due.size() == 0) @(posedge clk);
    // Leave time for the next descriptor to be fetched and checked
    release_at = cycle + 40;
    fork
      begin
        while (cycle < release_at) @(posedge clk);
        u_dma.release_response <= 1;
        @(posedge clk);
        u_dma.release_response <= 0;
        u_dma.hold_response = 0;
      end
      write_at(longint'(release_at) + offset, Abort, 32'h8000_0000 | (index + 1));
    join
    run_to_idle();
  end
  check(aborts_at_start != 0, $sformatf("%0d aborts met the job start", aborts_at_start));
  check_counters();
  end_case();
endtask

// Events that meet in one cycle
task automatic case_one_cycle();
  int unsigned data;
  int unsigned same_cycle_hits = 0;
  start_case("events in one cycle");
  setup_rings(16, 16, IrqDone);

  // W1C of DONE against its hardware set
  for (int offset = -2; offset <= 5; offset++) begin
    longint unsigned release_at;
    longint unsigned access;
    int unsigned rises;
    write_reg(IrqStatus, 7);
    u_dma.hold_response = 1;
    post(default_desc(16'h2000 + 16'(posted.size())));
    doorbell();
    while (u_dma.write_due.size() == 0) @(posedge clk);
    rises = irq_rises;
    release_at = cycle + 4;
    access = longint'(release_at) + offset;
    fork
      begin
        while (cycle < release_at) @(posedge clk);
        u_dma.release_response <= 1;
        @(posedge clk);
        u_dma.release_response <= 0;
      end
      write_at(access, IrqStatus, IrqDone);
    join
    repeat (10) @(posedge clk);
    check_eq(irq_rises, rises + 1, $sformatf("interrupt rises with W1C at offset %0d", offset));
    read_reg(IrqStatus, data);
    check_eq(data & IrqDone, (access < irq_rise_cycle) ? IrqDone : 0, $sformatf(
             "DONE with W1C at offset %0d", offset));
    if (access + 1 == irq_rise_cycle) same_cycle_hits++;
    u_dma.hold_response = 0;
    run_to_idle();
  end
  check(same_cycle_hits == 1, $sformatf("W1C met the hardware set in %0d runs", same_cycle_hits));

  // DESC_TAIL written around the fetch decision that follows a job start
  for (int offset = -2; offset <= 6; offset++) begin
    longint unsigned release_at;
    int unsigned first = posted.size();
    int unsigned fetched_before = u_dma.fetch_log.size();
    u_dma.hold_response = 1;
    post(default_desc(16'h2100 + 16'(first)));
    post(default_desc(16'h2101 + 16'(first)));
    doorbell();
    post(default_desc(16'h2102 + 16'(first)));
    while (u_dma.write_due.size() == 0) @(posedge clk);
    release_at = cycle + 4;
    fork
      begin
        while (cycle < release_at) @(posedge clk);
        u_dma.release_response <= 1;
        @(posedge clk);
        u_dma.release_response <= 0;
        u_dma.hold_response = 0;
      end
      write_at(longint'(release_at) + offset, DescTail, sw_desc_tail);
    join
    run_to_idle();
    check_eq(u_dma.fetch_log.size() - fetched_before, 3, $sformatf(
             "fetches with DESC_TAIL at offset %0d", offset));
    for (int unsigned k = 0; k < 3 && fetched_before + k < u_dma.fetch_log.size(); k++) begin
      check_eq(u_dma.fetch_log[fetched_before+k], DescRingBase + 64 * ((first + k) % 16), $sformatf(
               "fetch address %0d with DESC_TAIL at offset %0d", k, offset));
    end
  end

  // CTRL.ENABLE cleared around the fetch decision
  for (int offset = -2; offset <= 6; offset++) begin
    longint unsigned release_at;
    longint unsigned access;
    int unsigned first = posted.size();
    int unsigned fetched_before = u_dma.fetch_log.size();
    int unsigned head_before;
    int unsigned head_after;
    int unsigned late_fetches = 0;
    u_dma.hold_response = 1;
    for (int unsigned k = 0; k < 4; k++) post(default_desc(16'h2200 + 16'(first + k)));
    doorbell();
    while (u_dma.write_due.size() == 0) @(posedge clk);
    release_at = cycle + 4;
    access = longint'(release_at) + offset;
    fork
      begin
        while (cycle < release_at) @(posedge clk);
        u_dma.release_response <= 1;
        @(posedge clk);
        u_dma.release_response <= 0;
        u_dma.hold_response = 0;
      end
      write_at(access, Ctrl, 0);
    join
    repeat (150) @(posedge clk);
    foreach (u_dma.fetch_cycle_log[k]) begin
      if (k >= fetched_before && u_dma.fetch_cycle_log[k] > access) late_fetches++;
    end
    check(late_fetches <= 1, $sformatf(
          "%0d fetches after ENABLE cleared at offset %0d", late_fetches, offset));
    read_reg(DescHead, head_before);
    repeat (150) @(posedge clk);
    read_reg(DescHead, head_after);
    check_eq(head_after, head_before, $sformatf(
             "DESC_HEAD moved with ENABLE clear, offset %0d", offset));
    write_reg(Ctrl, 1);
    run_to_idle();
    check_eq(u_dma.fetch_log.size() - fetched_before, 4, $sformatf(
             "fetches around ENABLE at offset %0d", offset));
  end

  // CPL_HEAD written while a job waits for room
  write_reg(Ctrl, 0);
  run_to_idle();
  write_reg(CplSize, 2);
  cpl_size = 2;
  sw_cpl_head = 0;
  write_reg(Ctrl, 1);
  for (int unsigned step = 0; step < 4; step++) begin
    int unsigned status = 0;
    longint unsigned access;
    int unsigned writes;
    post(default_desc(16'h2300 + 16'(step)));
    post(default_desc(16'h2380 + 16'(step)));
    doorbell();
    while (status != 5) begin
      read_reg(Status, status);
      status &= 5;
    end
    writes = u_dma.write_log.size();
    repeat (step) @(posedge clk);
    consume(0);
    access = cycle + 2;
    write_at(access, CplHead, sw_cpl_head);
    run_to_idle();
    check_eq(u_dma.write_log.size(), writes + 1, "records after CPL_HEAD write");
    check(u_dma.write_cycle_log[writes] > access, $sformatf(
          "record written in cycle %0d, CPL_HEAD written in %0d",
          u_dma.write_cycle_log[writes],
          access
          ));
  end
  check_counters();
  end_case();
endtask

// Reset in the middle of a job, then a clean job
task automatic case_reset_in_traffic();
  plan_t value;
  desc_t desc;
  start_case("reset in traffic");
  setup_rings(8, 8, 7);
  value = default_plan();
  value.admit_percent = 5;
  plans.push_back(value);
  desc = default_desc(16'h3000);
  desc.vectors = 100;
  post(desc);
  post(default_desc(16'h3001));
  doorbell();
  wait_for(job_active);
  repeat (37) @(posedge clk);
  reset_block();
  expect_reg(Status, 0, "STATUS after reset in traffic");
  expect_reg(DescHead, 0, "DESC_HEAD after reset in traffic");
  expect_reg(ActiveSeq, 0, "ACTIVE_SEQ after reset in traffic");
  expect_reg(DescSize, 0, "DESC_SIZE after reset in traffic");
  check(job_active == 1'b0 && irq == 1'b0, "job or interrupt survived the reset");
  setup_rings(8, 8, 7);
  post(default_desc(16'h3002));
  post(default_desc(16'h3003));
  doorbell();
  run_to_idle();
  check_counters();
  end_case();
endtask

// Random jobs, errors and aborts
task automatic case_random();
  int unsigned total = 60;
  int unsigned sent = 0;
  int unsigned free;
  longint unsigned start;
  start_case("random");
  start = cycle;
  setup_rings(5, 4);
  u_dma.stall_percent = 30;
  u_dma.latency_max   = 30;
  while (sent < total || jobs_checked < posted.size()) begin
    if (cycle > start + 200000) begin
      check(0, $sformatf(
            "random jobs stalled: %0d posted, %0d started, %0d checked",
            posted.size(),
            jobs_started,
            jobs_checked
            ));
      break;
    end
    free_slots(free);
    if (free != 0 && sent < total) begin
      desc_t desc = default_desc(16'h4000 + sent);
      plan_t value = default_plan();
      bit read_error = chance(5);
      desc.flags = random_range(0, 1);
      if (desc.flags == 0 && chance(30)) desc.flags = chance(50) ? 2 : 6;
      desc.vectors = random_range(1, 40);
      desc.group   = random_range(1, 12);
      if (chance(12)) desc.layers = 9;
      value.admit_percent = random_range(10, 90);
      value.emit_percent = random_range(20, 90);
      value.commit_delay = random_range(0, 6);
      value.done_delay = random_range(0, 6);
      value.idle_hold = random_range(0, 8);
      if (chance(50)) begin
        int unsigned at = random_range(0, 6);
        int unsigned channel = (at + 2 + desc.group - 1) / desc.group;
        if (channel * desc.group < desc.vectors)
          add_event(value, chance(50) ? SourceChan : SourcePivot, chance(50
                    ) ? CodeChanReadError : CodePivot, channel * desc.group, channel, 0, at);
      end
      if (value.num_events != 0) begin
        // Keep the source and code of each event consistent
        if (value.events[0].source == SourceChan) value.events[0].code = CodeChanReadError;
        else value.events[0].code = CodePivot;
      end
      if (chance(40)) begin
        int unsigned at = random_range(0, 6);
        int unsigned stop = random_range(at + 2, desc.vectors + at + 2);
        if (stop >= desc.vectors)
          add_event(value, SourceStream, CodeStreamLong, desc.vectors, desc.vectors, 0, at);
        else add_event(value, SourceStream, CodeStreamShort, stop, stop, 0, at);
      end
      if (chance(10)) add_event(value, SourceStream, CodeStreamShort, 0, 0, 1, random_range(0, 2));
      if ((desc.flags & FlagPrior) != 0 && !read_error && chance(50)) begin
        int unsigned at = random_range(0, 6);
        int unsigned stop = random_range(at + 2, desc.vectors + at + 2);
        if (chance(20)) begin
          // A missing a priori frame leaves every vector waiting
          value.admit_percent = 0;
          add_event(value, SourcePrior, CodePriorTag, 0, 0, 0, at);
        end else if (stop >= desc.vectors) begin
          add_event(value, SourcePrior, CodePriorLong, desc.vectors, desc.vectors, 0, at);
        end else begin
          add_event(value, SourcePrior, CodePriorShort, stop, stop, 0, at);
        end
      end
      plans.push_back(value);
      post(desc, read_error, random_range(0, 1));
      sent++;
      if (chance(60)) doorbell();
    end else begin
      doorbell();
    end
    if (chance(15) && observed.size() != 0) begin
      int unsigned target = posted[observed.size()-1].seq;
      if (chance(30)) target += random_range(1, 3);
      write_reg(Abort, 32'h8000_0000 | (target & 16'hFFFF));
    end
    consume();
    repeat (random_range(1, 40)) @(posedge clk);
  end
  run_to_idle();
  check_counters();
  end_case();
endtask

task automatic run_cases();
  case_reset_values();
  case_access_rules();
  case_basic_jobs();
  case_live_counters();
  case_ring_wrap();
  case_cpl_full();
  case_interrupt();
  case_malformed();
  case_flag_table();
  case_desc_read_error();
  case_error_keeping();
  case_prior_errors();
  case_abort();
  case_one_cycle();
  case_reset_in_traffic();
  case_random();
endtask

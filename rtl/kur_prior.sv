// A priori stream unit

module kur_prior
  import kur_pkg::*;
#(
    parameter cfg_t Cfg = DefaultCfg,
    parameter type prior_req_t = kur_pkg::prior_req_t,
    parameter type prior_rsp_t = kur_pkg::prior_rsp_t,
    parameter type head_t = kur_pkg::prior_head_t
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // The reset also disables the assertions, which Verilator counts as a synchronous use
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input prior_req_t prior_req_i,
    output prior_rsp_t prior_rsp_o,
    // verilator lint_off UNUSEDSIGNAL
    // Framing reads only the flag, sequence, sizes and count
    input job_t job_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic job_start_i,
    input logic job_active_i,
    input code_e job_code_i,
    input logic [VecIdxW-1:0] job_stop_i,
    output logic err_valid_o,
    output err_evt_t err_o,
    output logic [VecIdxW-1:0] count_o,
    output logic head_valid_o,
    output head_t head_o,
    input logic pop_i,
    output logic idle_o
);

  // Hold as many vectors as the ingress buffer
  localparam int unsigned Depth = Cfg.ingress_vectors;
  localparam int unsigned AddrW = $clog2(Depth);
  localparam int unsigned FillW = $clog2(Depth + 1);
  localparam logic [AddrW-1:0] LastAddr = AddrW'(Depth - 1);
  localparam logic [FillW-1:0] FullFill = FillW'(Depth);
  localparam int unsigned BeatBytes = PriorDataW / LlrW;
  localparam int unsigned VectorBytes = MaxBits;
  localparam int unsigned VectorBytesW = $clog2(VectorBytes + 1);
  localparam int unsigned GroupBytes = 8;
  localparam int unsigned Groups = BeatBytes / GroupBytes;

  typedef enum logic [1:0] {
    StateIdle,
    StateSeek,
    StateFrame
  } state_e;

  typedef logic [LlrMagW-1:0] magnitude_t;

  // ---------------------------------------------------------------------------
  // Job constants
  // ---------------------------------------------------------------------------

  logic prior_q;
  logic [StreamTagW-1:0] tag_q;
  logic two_beats_q;
  logic [VectorBytes-1:0] keep_q;
  logic [VectorBytesW-1:0] vector_bytes;

  // Bytes per vector of the job's layers
  always_comb begin
    vector_bytes = '0;
    for (int layer = 0; layer < MaxLayers; layer++) begin
      if (LayerCountW'(layer) < job_i.layers) begin
        vector_bytes = vector_bytes + VectorBytesW'(bits_per_symbol(job_i.mods[layer]));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prior_q <= 1'b0;
      tag_q <= '0;
      two_beats_q <= 1'b0;
      keep_q <= '0;
    end else if (job_start_i) begin
      prior_q <= job_i.prior;
      tag_q <= job_i.seq[StreamTagW-1:0];
      two_beats_q <= vector_bytes > VectorBytesW'(BeatBytes);
      for (int index = 0; index < VectorBytes; index++) begin
        keep_q[index] <= VectorBytesW'(index) < vector_bytes;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Framing at the port
  // ---------------------------------------------------------------------------

  state_e state_q;
  state_e state_next;
  logic second_q;
  logic [VecIdxW-1:0] taken_q;
  logic [VecIdxW-1:0] taken_plus_one;
  logic [VecIdxW-1:0] penultimate_q;
  logic last_vector_q;
  logic vector_done;
  logic [FillW-1:0] reserved_q;
  logic [FillW-1:0] reserved_up;
  logic [FillW-1:0] reserved_down;
  logic [StreamTagW-1:0] distance;
  logic later;
  logic marker;
  logic stop_open;
  logic full;
  logic leave;
  logic ready;
  logic accept;
  logic frame_beat;
  logic vector_end;
  logic job_last;
  logic err_fire;
  err_evt_t err_next;
  logic err_raised_q;

  assign distance = tag_q - prior_req_i.tuser.tag;
  assign later = distance[StreamTagW-1];
  assign marker = prior_req_i.tvalid && prior_req_i.tuser.start;
  assign stop_open = !prior_q || (taken_q < job_stop_i);
  assign full = (reserved_q == FullFill);
  assign vector_end = !two_beats_q || second_q;
  assign job_last = vector_end && last_vector_q;
  assign taken_plus_one = taken_q + 1'b1;

  // A marker that this job leaves in place is refused in the cycle it shows,
  // so the ready depends on the beat's start bit and tag
  assign leave = marker && ((state_q == StateFrame) || ((state_q == StateSeek) && later));
  assign ready = job_active_i && stop_open &&
                 ((state_q == StateSeek) || ((state_q == StateFrame) && !full));
  assign accept = prior_req_i.tvalid && ready && !leave;
  assign frame_beat = accept && prior_q &&
                      ((state_q == StateFrame) || (prior_req_i.tuser.start && (distance == '0)));
  assign prior_rsp_o.tready = ready && !leave;
  assign vector_done = frame_beat && vector_end;

  // Seek, take or stop
  always_comb begin
    state_next = state_q;
    err_fire   = 1'b0;
    err_next   = '{code: CodePriorShort, stop: taken_q, fault: taken_q};

    unique case (state_q)
      StateSeek: begin
        if (!stop_open) begin
          state_next = StateIdle;
        end else if (marker && later) begin
          // A later job's marker means that a flagged job's frame is missing
          state_next = StateIdle;
          if (prior_q) begin
            err_fire = 1'b1;
            err_next = '{code: CodePriorTag, stop: '0, fault: '0};
          end
        end else if (frame_beat) begin
          state_next = StateFrame;
        end
      end

      StateFrame: begin
        if (!stop_open) begin
          state_next = StateIdle;
        end else if (marker) begin
          err_fire   = 1'b1;
          state_next = StateIdle;
        end
      end

      default: begin
        state_next = StateIdle;
      end
    endcase

    // Check the frame's end on every beat taken, the marker beat included
    if (frame_beat) begin
      if (prior_req_i.tlast && !job_last) begin
        err_fire = 1'b1;
        err_next.stop = taken_q + VecIdxW'(vector_end);
        err_next.fault = err_next.stop;
        state_next = StateIdle;
      end else if (job_last) begin
        state_next = StateIdle;
        if (!prior_req_i.tlast) begin
          err_fire = 1'b1;
          err_next = '{code: CodePriorLong, stop: job_i.vectors, fault: job_i.vectors};
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StateIdle;
      second_q <= 1'b0;
      taken_q <= '0;
      penultimate_q <= '0;
      last_vector_q <= 1'b0;
      err_raised_q <= 1'b0;
    end else if (job_start_i) begin
      // A job ended before it started takes nothing from the port
      state_q <= ((job_code_i != CodeOk) && (job_stop_i == '0)) ? StateIdle : StateSeek;
      second_q <= 1'b0;
      taken_q <= '0;
      penultimate_q <= job_i.vectors - VecIdxW'(2);
      last_vector_q <= (job_i.vectors == VecIdxW'(1));
      err_raised_q <= 1'b0;
    end else begin
      state_q <= job_active_i ? state_next : StateIdle;
      if (frame_beat) begin
        second_q <= two_beats_q && !second_q;
      end
      // Compare with the job's count ahead of the beat, so the beat only selects
      if (vector_done) begin
        taken_q <= taken_plus_one;
        last_vector_q <= (taken_q == penultimate_q);
      end
      if (err_fire) begin
        err_raised_q <= 1'b1;
      end
    end
  end

  // Vectors taken and not yet popped, the one being taken excluded
  assign reserved_up   = reserved_q + 1'b1;
  assign reserved_down = reserved_q - 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q <= '0;
    end else if (job_start_i) begin
      reserved_q <= '0;
    end else if (vector_done && !pop_i) begin
      reserved_q <= reserved_up;
    end else if (pop_i && !vector_done) begin
      reserved_q <= reserved_down;
    end
  end

  // Error report
  logic err_valid_q;
  err_evt_t err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
      err_q <= '0;
    end else begin
      err_valid_q <= err_fire && !job_start_i;
      if (err_fire) begin
        err_q <= err_next;
      end
    end
  end

  assign err_valid_o = err_valid_q;
  assign err_o = err_q;

  // ---------------------------------------------------------------------------
  // Beat register, byte mask and partial maxima
  // ---------------------------------------------------------------------------

  logic beat_valid_q;
  logic beat_first_q;
  logic beat_end_q;
  logic [PriorDataW-1:0] beat_data_q;
  logic [BeatBytes-1:0] beat_keep;
  logic [BeatBytes-1:0][LlrW-1:0] masked;
  magnitude_t [Groups-1:0] group_max;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
      beat_first_q <= 1'b0;
      beat_end_q   <= 1'b0;
    end else begin
      beat_valid_q <= frame_beat && !job_start_i;
      if (frame_beat) begin
        beat_first_q <= !second_q;
        beat_end_q   <= vector_end;
      end
    end
  end

  // Capture every presented beat, so that the wide enable waits for no
  // framing decision. The data is used only in the cycle after a frame beat.
  always_ff @(posedge clk_i) begin
    if (prior_req_i.tvalid) begin
      beat_data_q <= prior_req_i.tdata;
    end
  end

  // |L_A| with -128 read as -127
  function automatic magnitude_t magnitude_of(logic [LlrW-1:0] value);
    magnitude_t result;
    if (!value[LlrW-1]) begin
      result = value[LlrMagW-1:0];
    end else if (value[LlrMagW-1:0] == '0) begin
      result = '1;
    end else begin
      result = ~value[LlrMagW-1:0] + 1'b1;
    end
    return result;
  endfunction

  function automatic magnitude_t larger_of(magnitude_t first, magnitude_t second);
    return (second > first) ? second : first;
  endfunction

  // Largest of a group, as a tree of comparisons
  function automatic magnitude_t largest_of(magnitude_t [GroupBytes-1:0] values);
    magnitude_t [GroupBytes-1:0] level;
    level = values;
    for (int width = GroupBytes / 2; width >= 1; width = width / 2) begin
      for (int index = 0; index < width; index++) begin
        level[index] = larger_of(level[2*index], level[2*index+1]);
      end
    end
    return level[0];
  endfunction

  // Zero the bytes at or above B
  assign beat_keep = beat_first_q ? keep_q[BeatBytes-1:0] : keep_q[VectorBytes-1:BeatBytes];

  always_comb begin
    for (int index = 0; index < BeatBytes; index++) begin
      masked[index] = beat_keep[index] ? beat_data_q[LlrW*index+:LlrW] : '0;
    end
    for (int group = 0; group < Groups; group++) begin
      magnitude_t [GroupBytes-1:0] values;
      for (int index = 0; index < GroupBytes; index++) begin
        values[index] = magnitude_of(masked[GroupBytes*group+index]);
      end
      group_max[group] = largest_of(values);
    end
  end

  // ---------------------------------------------------------------------------
  // Vector assembly and FIFO write
  // ---------------------------------------------------------------------------

  logic row_valid_q;
  logic row_first_q;
  logic row_end_q;
  logic [VectorBytes-1:0][LlrW-1:0] row_q;
  magnitude_t [Groups-1:0] group_max_q;
  magnitude_t held_max_q;
  magnitude_t beat_max;
  magnitude_t vector_max;
  logic commit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_valid_q <= 1'b0;
      row_first_q <= 1'b0;
      row_end_q   <= 1'b0;
    end else begin
      row_valid_q <= beat_valid_q && !job_start_i;
      if (beat_valid_q) begin
        row_first_q <= beat_first_q;
        row_end_q   <= beat_end_q;
      end
    end
  end

  // A first beat clears the upper half, which a one-beat vector never writes
  always_ff @(posedge clk_i) begin
    if (beat_valid_q) begin
      if (beat_first_q) begin
        row_q[BeatBytes-1:0] <= masked;
        row_q[VectorBytes-1:BeatBytes] <= '0;
      end else begin
        row_q[VectorBytes-1:BeatBytes] <= masked;
      end
      group_max_q <= group_max;
    end
    if (row_valid_q && !row_end_q) begin
      held_max_q <= beat_max;
    end
  end

  // Largest of the four groups, then of the vector's two beats
  assign beat_max = larger_of(
      larger_of(group_max_q[0], group_max_q[1]), larger_of(group_max_q[2], group_max_q[3])
  );
  assign vector_max = row_first_q ? beat_max : larger_of(beat_max, held_max_q);

  assign commit = row_valid_q && row_end_q && !job_start_i;

  logic [AddrW-1:0] wr_addr_q;
  logic [AddrW-1:0] rd_addr_q;
  logic [FillW-1:0] unread_q;
  logic [VecIdxW-1:0] count_q;
  magnitude_t a_max_q[Depth];
  logic read;
  logic read_valid_q;
  magnitude_t read_max_q;
  logic [RobDataW-1:0] read_row;
  logic head_load;
  logic head_valid_q;
  head_t head_q;

  // The show-ahead head takes the RAM's read register whenever it is empty or
  // popped, and a new read refills that register in the same cycle
  assign head_load = read_valid_q && (!head_valid_q || pop_i);
  assign read = (unread_q != '0) && (!read_valid_q || head_load) && !job_start_i;

  // Pointers and counts, emptied at the start of every job
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_addr_q <= '0;
      rd_addr_q <= '0;
      unread_q <= '0;
      count_q <= '0;
      read_valid_q <= 1'b0;
      head_valid_q <= 1'b0;
    end else if (job_start_i) begin
      wr_addr_q <= '0;
      rd_addr_q <= '0;
      unread_q <= '0;
      count_q <= '0;
      read_valid_q <= 1'b0;
      head_valid_q <= 1'b0;
    end else begin
      if (commit) begin
        wr_addr_q <= (wr_addr_q == LastAddr) ? '0 : wr_addr_q + 1'b1;
        count_q   <= count_q + 1'b1;
      end
      if (read) begin
        rd_addr_q <= (rd_addr_q == LastAddr) ? '0 : rd_addr_q + 1'b1;
      end
      if (commit && !read) begin
        unread_q <= unread_q + 1'b1;
      end else if (read && !commit) begin
        unread_q <= unread_q - 1'b1;
      end
      if (read) begin
        read_valid_q <= 1'b1;
      end else if (head_load) begin
        read_valid_q <= 1'b0;
      end
      if (head_load) begin
        head_valid_q <= 1'b1;
      end else if (pop_i) begin
        head_valid_q <= 1'b0;
      end
    end
  end

  // Keep A_max beside the RAM rows, read only after its write
  always_ff @(posedge clk_i) begin
    if (commit) begin
      a_max_q[wr_addr_q] <= vector_max;
    end
    if (read) begin
      read_max_q <= a_max_q[rd_addr_q];
    end
  end

  kur_ram_1r1w #(
      .Width(RobDataW),
      .Depth(Depth)
  ) u_ram (
      .clk_i(clk_i),
      .wr_en_i(commit),
      .wr_addr_i(wr_addr_q),
      .wr_data_i(row_q),
      .rd_en_i(read),
      .rd_addr_i(rd_addr_q),
      .rd_data_o(read_row)
  );

  // Head data needs no reset: it is used only with its valid
  always_ff @(posedge clk_i) begin
    if (head_load) begin
      head_q.la <= read_row;
      head_q.a_max <= read_max_q;
    end
  end

  assign count_o = count_q;
  assign head_valid_o = head_valid_q;
  assign head_o = head_q;
  assign idle_o = !beat_valid_q && !row_valid_q;

`ifndef SYNTHESIS
  logic port_stall;

  assign port_stall = prior_req_i.tvalid && !prior_rsp_o.tready;

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  initial
    assert (RobDataW == 2 * PriorDataW && GroupBytes * Groups == BeatBytes && Groups == 4)
    else $fatal(1, "kur_prior: a vector must be two port beats of whole byte groups");

  initial
    assert (Depth >= 2)
    else $fatal(1, "kur_prior: FIFO too small");

  // The port's peer holds a refused beat
  assume property (port_stall |=> prior_req_i.tvalid && $stable(
      {prior_req_i.tdata, prior_req_i.tlast, prior_req_i.tuser}
  ))
  else $error("kur_prior: TVALID or payload changed before TREADY");

  assert property (!job_active_i |-> !prior_rsp_o.tready)
  else $error("kur_prior: ready with no active job");

  assert property (pop_i |-> head_valid_o && !job_start_i)
  else $error("kur_prior: pop of an empty FIFO");

  assert property (reserved_q <= FullFill && unread_q <= reserved_q)
  else $error("kur_prior: FIFO occupancy out of range");

  assert property (frame_beat |-> !full)
  else $error("kur_prior: beat taken into a full FIFO");

  assert property (head_valid_o && !pop_i && !job_start_i |=> head_valid_o && $stable(head_o))
  else $error("kur_prior: FIFO head changed before it was popped");

  assert property (job_start_i |=> count_o == '0 && !head_valid_o)
  else $error("kur_prior: FIFO not emptied at the job start");

  assert property (!job_start_i |=> count_o >= $past(count_o))
  else $error("kur_prior: whole vector count went down within a job");

  assert property (count_o <= taken_q && (job_start_i || !prior_q || taken_q <= job_i.vectors))
  else $error("kur_prior: more vectors than taken or than the job holds");

  assert property (state_q == StateFrame |-> last_vector_q == (taken_q == job_i.vectors - 1'b1))
  else $error("kur_prior: last vector flag out of step with the count");

  // One a priori error per job at most
  assert property (err_fire |-> !err_raised_q)
  else $error("kur_prior: second a priori error in one job");

  assert property (err_valid_o |-> err_o.code inside {CodePriorTag, CodePriorShort, CodePriorLong})
  else $error("kur_prior: error with a code of another unit");

  // Shadow FIFO: vector index and contents of every entry, each entry marked
  // unread from its write to its read
  logic [Depth-1:0] entry_unread_q;
  logic [VecIdxW-1:0] entry_vector_q[Depth];
  logic [RobDataW-1:0] entry_row_q[Depth];
  magnitude_t entry_max_q[Depth];
  logic [VecIdxW-1:0] reads_q;
  logic [VecIdxW-1:0] pops_q;
  logic [VecIdxW-1:0] read_vector_q;
  logic [RobDataW-1:0] read_expected_row_q;
  magnitude_t read_expected_max_q;
  logic [VecIdxW-1:0] head_vector_q;
  logic [RobDataW-1:0] head_expected_row_q;
  magnitude_t head_expected_max_q;
  logic [1:0] read_entries;
  logic [FillW-1:0] held_entries;
  logic [VectorBytesW-1:0] job_bytes;
  logic [VectorBytes-1:0][LlrW-1:0] head_bytes;
  logic [VectorBytes-1:0] head_outside;
  magnitude_t head_largest;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_unread_q <= '0;
      reads_q <= '0;
      pops_q <= '0;
    end else if (job_start_i) begin
      entry_unread_q <= '0;
      reads_q <= '0;
      pops_q <= '0;
    end else begin
      if (read) begin
        entry_unread_q[rd_addr_q] <= 1'b0;
        reads_q <= reads_q + 1'b1;
      end
      if (commit) begin
        entry_unread_q[wr_addr_q] <= 1'b1;
      end
      if (pop_i) begin
        pops_q <= pops_q + 1'b1;
      end
    end
  end

  // Tag each entry with the whole vector count at its write
  always_ff @(posedge clk_i) begin
    if (commit) begin
      entry_vector_q[wr_addr_q] <= count_q;
      entry_row_q[wr_addr_q] <= row_q;
      entry_max_q[wr_addr_q] <= vector_max;
    end
    if (read) begin
      read_vector_q <= entry_vector_q[rd_addr_q];
      read_expected_row_q <= entry_row_q[rd_addr_q];
      read_expected_max_q <= entry_max_q[rd_addr_q];
    end
    if (head_load) begin
      head_vector_q <= read_vector_q;
      head_expected_row_q <= read_expected_row_q;
      head_expected_max_q <= read_expected_max_q;
    end
  end

  assign read_entries = 2'(read_valid_q) + 2'(head_valid_q);
  assign held_entries = unread_q + FillW'(read_entries);

  // Bytes of the job's vectors and the largest magnitude of the head, from
  // the job and the head alone
  always_comb begin
    job_bytes = '0;
    for (int layer = 0; layer < MaxLayers; layer++) begin
      if (LayerCountW'(layer) < job_i.layers) begin
        job_bytes = job_bytes + VectorBytesW'(bits_per_symbol(job_i.mods[layer]));
      end
    end
    head_bytes   = head_o.la;
    head_largest = '0;
    for (int index = 0; index < VectorBytes; index++) begin
      head_outside[index] = (VectorBytesW'(index) >= job_bytes) && (head_bytes[index] != '0);
      if (magnitude_of(head_bytes[index]) > head_largest) begin
        head_largest = magnitude_of(head_bytes[index]);
      end
    end
  end

  assert property (commit |-> !entry_unread_q[wr_addr_q])
  else $error("kur_prior: FIFO entry %0d written before its vector was read", wr_addr_q);

  assert property (read |-> entry_unread_q[rd_addr_q])
  else
    $error("kur_prior: FIFO entry %0d read with no vector written since its last read", rd_addr_q);

  assert property (!job_start_i |-> 32'(wr_addr_q) == 32'(count_q) % Depth
                                    && 32'(rd_addr_q) == 32'(reads_q) % Depth)
  else $error("kur_prior: FIFO pointers differ from the vectors written and read");

  assert property ($countones(entry_unread_q) == 32'(unread_q))
  else $error("kur_prior: unread count differs from the entries written and not read");

  assert property (!job_start_i |-> count_q - pops_q == VecIdxW'(held_entries))
  else $error("kur_prior: vector lost or duplicated between the FIFO write and the pop");

  assert property (!job_start_i |-> reads_q - pops_q == VecIdxW'(read_entries))
  else $error("kur_prior: vector lost or duplicated between the RAM read and the pop");

  assert property (pop_i |-> head_vector_q == pops_q)
  else
    $error("kur_prior: head of vector %0d popped as vector %0d of the job", head_vector_q, pops_q);

  assert property (head_valid_o && !job_start_i |-> head_o.la == head_expected_row_q
                                                    && head_o.a_max == head_expected_max_q)
  else $error("kur_prior: FIFO head of vector %0d differs from the vector written", head_vector_q);

  assert property (head_valid_o && !job_start_i |-> head_outside == '0)
  else $error("kur_prior: head of vector %0d has bytes past the job's vector", head_vector_q);

  assert property (head_valid_o && !job_start_i |-> head_o.a_max == head_largest)
  else $error("kur_prior: head A_max %0d, its bytes give %0d", head_o.a_max, head_largest);

  // Head interface as the dispatcher's formal harness assumes it. The head
  // may still be the last job's in the cycle of the job start, which the
  // dispatcher ignores, so that cycle is left out.
  assert property (head_valid_o && !job_start_i |-> pops_q < count_q)
  else $error("kur_prior: head shown after %0d pops with %0d whole vectors", pops_q, count_q);

  assert property (head_valid_o && !job_start_i |-> head_vector_q == pops_q)
  else $error("kur_prior: head of vector %0d shown after %0d pops", head_vector_q, pops_q);

  assert property (!job_start_i |=> 32'(count_o) <= 32'($past(count_o)) + 1)
  else $error("kur_prior: whole vector count rose by more than one in a cycle");

  assert property (!job_start_i && !$past(job_start_i) && !$past(job_start_i, 2)
                   && pops_q < $past(count_q, 2) |-> head_valid_o)
  else $error("kur_prior: vector %0d whole for two cycles and not at the head", pops_q);
`endif

endmodule

// Engine record packing and result FIFO

module kur_tse_record
  import kur_pkg::*;
  import kur_tse_pkg::*;
#(
    parameter kur_pkg::cfg_t Cfg = kur_pkg::DefaultCfg,
    parameter type res_t = kur_pkg::res_beat_t
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // The reset also disables the assertions, which Verilator counts as a synchronous use
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic [LayerCountW-1:0] layers_i,
    input mod_e [NumContexts-1:0][MaxLayers-1:0] mods_i,

    // Record of the ending path, from its path state
    input logic record_valid_i,
    output logic record_ready_o,
    input logic [SlotW-1:0] slot_i,
    input logic [CtxW-1:0] ctx_i,
    input logic [BudgetW-1:0] nodes_i,
    input logic hyp_valid_i,
    input bits_t hyp_i,
    input bits_t has_i,
    input diffs_t diff_i,

    output logic res_valid_o,
    input  logic res_ready_i,
    output res_t res_o,

    output logic idle_o
);

  logic fifo_in_valid;
  logic fifo_in_ready;
  record_t fifo_in;
  logic fifo_out_valid;
  logic fifo_out_ready;
  record_t fifo_out;
  logic [BeatCountW-1:0] beat_q;
  logic out_valid_q;
  res_t out_q;
  logic skid_valid_q;
  res_t skid_q;

  assign record_ready_o = fifo_in_ready;

  // Copy the ending path's record, which is kept in record order
  always_comb begin
    logic [BitW:0] total;
    total = vector_bits(mods_i[ctx_i], layers_i);
    fifo_in = '0;
    fifo_in.head.slot = slot_i;
    fifo_in.head.ctx = ctx_i;
    fifo_in.head.nodes = nodes_i;
    fifo_in.head.empty = !hyp_valid_i;
    for (int j = 0; j < MaxBits; j++) begin
      if (j < int'(total)) begin
        if (hyp_valid_i) begin
          fifo_in.head.hyp[j] = hyp_i[j/8][j%8];
          fifo_in.head.has_counter[j] = has_i[j/8][j%8];
          fifo_in.diff[j/32][j%32] = has_i[j/8][j%8] ? diff_i[j/8][j%8] : '0;
        end else begin
          fifo_in.head.has_counter[j] = 1'b1;
        end
      end
    end
    fifo_in.head.beats = BeatCountW'((32'(total) + 15) >> 4);
  end

  // Three FIFOs in lockstep keep every storage array under 4,096 bits
  logic [1:0] half_in_ready;
  logic [1:0] half_out_valid;

  kur_fifo #(
      .type_t(record_head_t),
      .Depth (Cfg.result_fifo_depth)
  ) u_fifo_head (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(1'b0),
      .in_valid_i(fifo_in_valid),
      .in_ready_o(fifo_in_ready),
      .in_i(fifo_in.head),
      .out_valid_o(fifo_out_valid),
      .out_ready_i(fifo_out_ready),
      .out_o(fifo_out.head)
  );

  for (genvar h = 0; h < 2; h++) begin : gen_fifo_diff
    kur_fifo #(
        .type_t(record_half_t),
        .Depth (Cfg.result_fifo_depth)
    ) u_fifo_diff (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .flush_i(1'b0),
        .in_valid_i(fifo_in_valid),
        .in_ready_o(half_in_ready[h]),
        .in_i(fifo_in.diff[h]),
        .out_valid_o(half_out_valid[h]),
        .out_ready_i(fifo_out_ready),
        .out_o(fifo_out.diff[h])
    );
  end

  // Beat of the FIFO head
  res_t head_beat;

  always_comb begin
    head_beat = '0;
    head_beat.slot = fifo_out.head.slot;
    head_beat.ctx = fifo_out.head.ctx;
    head_beat.nodes = fifo_out.head.nodes;
    head_beat.empty = fifo_out.head.empty;
    head_beat.first = (beat_q == '0);
    head_beat.last = (beat_q == fifo_out.head.beats - 1'b1);
    for (int e = 0; e < ResultBitsPerBeat; e++) begin
      head_beat.hyp[e] = fifo_out.head.hyp[{beat_q[1:0], 4'(e)}];
      head_beat.has_counter[e] = fifo_out.head.has_counter[{beat_q[1:0], 4'(e)}];
      head_beat.diff[e] = fifo_out.diff[beat_q[1]][{beat_q[0], 4'(e)}];
    end
  end

  // First beat of the record being written
  res_t write_beat;

  always_comb begin
    write_beat = '0;
    write_beat.slot = fifo_in.head.slot;
    write_beat.ctx = fifo_in.head.ctx;
    write_beat.nodes = fifo_in.head.nodes;
    write_beat.empty = fifo_in.head.empty;
    write_beat.first = 1'b1;
    write_beat.last = (fifo_in.head.beats == BeatCountW'(1));
    for (int e = 0; e < ResultBitsPerBeat; e++) begin
      write_beat.hyp[e] = fifo_in.head.hyp[e];
      write_beat.has_counter[e] = fifo_in.head.has_counter[e];
      write_beat.diff[e] = fifo_in.diff[0][e];
    end
  end

  // Next beat for the output stage. A record written into an empty FIFO
  // sends its first beat in the same cycle, so that it reaches the port as
  // early as a combinational read would. Its later beats follow from the
  // FIFO, and a record of one beat does not enter it.
  logic beat_valid;
  logic beat_take;
  logic write_through;
  res_t beat;

  assign beat_valid = fifo_out_valid || record_valid_i;
  assign beat = fifo_out_valid ? head_beat : write_beat;
  assign beat_take = beat_valid && !skid_valid_q;
  assign write_through = beat_take && !fifo_out_valid;

  assign fifo_in_valid = record_valid_i && !(write_through && write_beat.last);
  assign fifo_out_ready = beat_take && head_beat.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
    end else if (beat_take) begin
      beat_q <= beat.last ? '0 : beat_q + 1'b1;
    end
  end

  // Output stage and skid register. The ready goes only into their enables,
  // and the FIFO sees the registered skid state in its place.
  logic out_load;

  assign out_load = !out_valid_q || res_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
    end else begin
      if (out_load) begin
        out_valid_q <= skid_valid_q || beat_take;
      end
      skid_valid_q <= out_valid_q && !res_ready_i && (skid_valid_q || beat_take);
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_load && (skid_valid_q || beat_take)) begin
      out_q <= skid_valid_q ? skid_q : beat;
    end
    if (beat_take && out_valid_q) begin
      skid_q <= beat;
    end
  end

  assign res_valid_o = out_valid_q;
  assign res_o = out_q;

  assign idle_o = !fifo_out_valid && !out_valid_q && !skid_valid_q;

`ifndef SYNTHESIS
  // Result beats held while stalled
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   res_valid_o && !res_ready_i |=> res_valid_o && $stable(
      res_o
  ))
  else $error("kur_tse: result beat changed while stalled");

  // A refused record stays offered, unchanged, until the FIFO takes it
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   record_valid_i && !record_ready_o |=> record_valid_i && $stable(
      fifo_in
  ))
  else $error("kur_tse: result record withdrawn before the FIFO took it");

  // A record without a leaf carries no hypothesis, a counter on every bit and
  // no difference
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   res_valid_o && res_o.empty |->
                   (res_o.hyp == '0) && (res_o.diff == '0) && res_o.has_counter[0])
  else $error("kur_tse: empty record carries a hypothesis");

  // The three result FIFOs move together
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (half_in_ready == {2{fifo_in_ready}}) && (half_out_valid == {2{fifo_out_valid}}))
  else $error("kur_tse: result FIFOs out of step");

  // A beat in the skid register stays there, unchanged, while the port stalls
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   skid_valid_q && !res_ready_i |=> skid_valid_q && $stable(
      skid_q
  ))
  else $error("kur_tse: skid beat changed while stalled");

  // The skid register fills only behind a stalled output beat
  assert property (@(posedge clk_i) disable iff (!rst_ni) skid_valid_q |-> out_valid_q && $past(
      out_valid_q && !res_ready_i
  ))
  else $error("kur_tse: skid register holds a beat without a stalled output");

  // Count the beats held in the output stage
  logic [1:0] stage_beats_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_beats_q <= '0;
    end else begin
      stage_beats_q <= stage_beats_q + 2'(beat_take) - 2'(res_valid_o && res_ready_i);
    end
  end

  // Beats in equal beats out, and the stage never holds more than two
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (stage_beats_q == 2'(out_valid_q) + 2'(skid_valid_q)) && (stage_beats_q != 2'd3))
  else
    $error(
        "kur_tse: output stage holds %0d beats, flags show %0d",
        stage_beats_q,
        2'(out_valid_q) + 2'(skid_valid_q)
    );

  // Every record taken leaves by its last beat. Those not yet gone wait in
  // the FIFO or as a last beat in the output stage.
  localparam int unsigned HeldW = 8;

  logic [HeldW-1:0] records_held_q;
  logic [HeldW-1:0] records_seen;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      records_held_q <= '0;
    end else begin
      records_held_q <= records_held_q + HeldW'(record_valid_i && record_ready_o)
          - HeldW'(res_valid_o && res_ready_i && res_o.last);
    end
  end

  assign records_seen = HeldW'(u_fifo_head.count_q) + HeldW'(out_valid_q && out_q.last)
      + HeldW'(skid_valid_q && skid_q.last);

  assert property (@(posedge clk_i) disable iff (!rst_ni) records_held_q == records_seen)
  else $error("kur_tse: %0d records taken and not sent, %0d held", records_held_q, records_seen);

  // Records leave whole and in order: a first beat follows every last beat
  logic port_first_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_first_q <= 1'b1;
    end else if (res_valid_o && res_ready_i) begin
      port_first_q <= res_o.last;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   res_valid_o |-> (res_o.first == port_first_q))
  else $error("kur_tse: result beat out of its record");
`endif

endmodule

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

  assign fifo_in_valid  = record_valid_i;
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

  always_comb begin
    res_o = '0;
    res_o.slot = fifo_out.head.slot;
    res_o.ctx = fifo_out.head.ctx;
    res_o.nodes = fifo_out.head.nodes;
    res_o.empty = fifo_out.head.empty;
    res_o.first = (beat_q == '0);
    res_o.last = (beat_q == fifo_out.head.beats - 1'b1);
    for (int e = 0; e < ResultBitsPerBeat; e++) begin
      res_o.hyp[e] = fifo_out.head.hyp[{beat_q[1:0], 4'(e)}];
      res_o.has_counter[e] = fifo_out.head.has_counter[{beat_q[1:0], 4'(e)}];
      res_o.diff[e] = fifo_out.diff[beat_q[1]][{beat_q[0], 4'(e)}];
    end
  end

  assign res_valid_o = fifo_out_valid;
  assign fifo_out_ready = res_ready_i && res_o.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
    end else if (res_valid_o && res_ready_i) begin
      beat_q <= res_o.last ? '0 : beat_q + 1'b1;
    end
  end

  assign idle_o = !fifo_out_valid;

`ifndef SYNTHESIS
  // Result beats held while stalled
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   res_valid_o && !res_ready_i |=> res_valid_o && $stable(
      res_o
  ))
  else $error("kur_tse: result beat changed while stalled");

  // A refused record stays offered, unchanged, until the FIFO takes it
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   fifo_in_valid && !fifo_in_ready |=> fifo_in_valid && $stable(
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
`endif

endmodule

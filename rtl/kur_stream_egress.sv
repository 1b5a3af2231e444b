// Egress framing

module kur_stream_egress
  import kur_pkg::*;
#(
    parameter type egress_req_t = kur_pkg::egress_req_t,
    parameter type egress_rsp_t = kur_pkg::egress_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [VecIdxW-1:0] job_vectors_i,
    input logic job_start_i,
    input logic job_active_i,
    input code_e job_code_i,
    input logic [VecIdxW-1:0] job_stop_i,
    input logic [VecIdxW-1:0] admitted_i,
    input logic stream_err_i,
    input logic stop_check_i,
    input logic out_valid_i,
    output logic out_ready_o,
    input out_beat_t out_i,
    output egress_req_t egress_req_o,
    input egress_rsp_t egress_rsp_i,
    output logic egress_commit_o,
    output logic egress_done_o,
    output logic [VecIdxW-1:0] vectors_emitted_o
);

  localparam int unsigned FifoDepth = 2;

  typedef struct packed {
    logic [EgressDataW-1:0] data;
    logic [EgressKeepW-1:0] keep;
    logic vector_last;
    logic candidate;
    logic error;
  } egress_beat_t;

  logic open_q;
  logic error_queued_q;
  logic shown_q;
  logic [VecIdxW-1:0] taken_q;
  logic [VecIdxW-1:0] last_vector_q;
  logic [VecIdxW-1:0] emitted_q;
  logic [VecIdxW-1:0] emitted_plus_one_q;
  logic code_ok;
  logic drained;
  logic push_data;
  logic push_error;
  logic fifo_in_valid;
  logic fifo_in_ready;
  egress_beat_t fifo_in;
  logic fifo_out_valid;
  logic fifo_out_ready;
  egress_beat_t head;
  logic head_last;
  logic accept;

  // A job that is not OK, or whose frame failed here, gets the error beat
  assign code_ok = (job_code_i == CodeOk) && !stream_err_i;
  assign drained = (taken_q == admitted_i) && (admitted_i == job_stop_i);

  assign out_ready_o = open_q && job_active_i && !error_queued_q && fifo_in_ready;
  assign push_data = out_valid_i && out_ready_o;
  assign push_error = open_q && job_active_i && !error_queued_q && !shown_q && !code_ok &&
      drained && !stop_check_i && fifo_in_ready && !push_data;

  // Beats into the output FIFO
  always_comb begin
    fifo_in_valid = push_data || push_error;
    if (push_error) begin
      fifo_in = '{data: '0, keep: '1, vector_last: 1'b0, candidate: 1'b0, error: 1'b1};
    end else begin
      fifo_in = '{
          data: out_i.data,
          keep: out_i.keep,
          vector_last: out_i.last,
          candidate: out_i.last && (taken_q == last_vector_q),
          error: 1'b0
      };
    end
  end

  kur_fifo #(
      .type_t(egress_beat_t),
      .Depth (FifoDepth)
  ) u_fifo (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(1'b0),
      .in_valid_i(fifo_in_valid),
      .in_ready_o(fifo_in_ready),
      .in_i(fifo_in),
      .out_valid_o(fifo_out_valid),
      .out_ready_i(fifo_out_ready),
      .out_o(head)
  );

  // TLAST of the last vector follows the code while the beat is presented;
  // the job freezes its code in the cycle this beat is first presented
  assign head_last = head.error || (head.candidate && code_ok);

  assign egress_req_o.tvalid = fifo_out_valid;
  assign egress_req_o.tdata = head.data;
  assign egress_req_o.tkeep = head.keep;
  assign egress_req_o.tlast = head_last;
  assign egress_req_o.tuser = head.error;
  assign fifo_out_ready = egress_rsp_i.tready;
  assign accept = fifo_out_valid && egress_rsp_i.tready;

  assign egress_commit_o = fifo_out_valid && head_last && !shown_q;
  assign egress_done_o = accept && head_last;

  // Frame state of the running job
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
      error_queued_q <= 1'b0;
      shown_q <= 1'b0;
      taken_q <= '0;
      last_vector_q <= '0;
      emitted_q <= '0;
      emitted_plus_one_q <= VecIdxW'(1);
    end else if (job_start_i) begin
      open_q <= 1'b1;
      error_queued_q <= 1'b0;
      shown_q <= 1'b0;
      taken_q <= '0;
      last_vector_q <= job_vectors_i - 1'b1;
      emitted_q <= '0;
      emitted_plus_one_q <= VecIdxW'(1);
    end else begin
      if (egress_done_o) begin
        open_q <= 1'b0;
      end
      if (push_error) begin
        error_queued_q <= 1'b1;
      end
      if (egress_commit_o) begin
        shown_q <= 1'b1;
      end
      if (push_data && out_i.last) begin
        taken_q <= taken_q + 1'b1;
      end
      if (accept && head.vector_last) begin
        emitted_q <= emitted_plus_one_q;
        emitted_plus_one_q <= emitted_plus_one_q + 1'b1;
      end
    end
  end

  // The count includes a vector whose last beat leaves in this cycle. The
  // next count is kept in its own register, so the output is one mux behind
  // TREADY.
  always_comb begin
    if (job_start_i) begin
      vectors_emitted_o = '0;
    end else if (accept && head.vector_last) begin
      vectors_emitted_o = emitted_plus_one_q;
    end else begin
      vectors_emitted_o = emitted_q;
    end
  end

`ifndef SYNTHESIS
  logic started_q;
  logic [1:0] frames_q;
  logic egress_stall;
  logic out_stall;

  assign egress_stall = egress_req_o.tvalid && !egress_rsp_i.tready;
  assign out_stall = out_valid_i && !out_ready_o && open_q && !error_queued_q;

  // Frames ended since the last job start
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
      frames_q  <= '0;
    end else if (job_start_i) begin
      started_q <= 1'b1;
      frames_q  <= '0;
    end else if (egress_done_o && (frames_q != 2'd3)) begin
      frames_q <= frames_q + 1'b1;
    end
  end

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Exactly one egress frame per job
  assert property (egress_done_o |-> frames_q == '0)
  else $error("kur_stream_egress: second egress frame in one job");

  assert property (job_start_i && started_q |-> frames_q == 2'd1)
  else $error("kur_stream_egress: job started before the last frame ended");

  assert property (job_start_i |-> !fifo_out_valid)
  else $error("kur_stream_egress: beats of the last job left at job start");

  // Egress AXI-Stream rules
  assert property (egress_stall |=> $stable(egress_req_o))
  else $error("kur_stream_egress: TVALID or payload changed before TREADY");

  assert property (egress_req_o.tvalid && egress_req_o.tuser |-> egress_req_o.tlast &&
                   (egress_req_o.tdata == '0) && (&egress_req_o.tkeep))
  else $error("kur_stream_egress: malformed error beat");

  // Source handshake
  assert property (out_stall |=> $stable({out_valid_i, out_i}))
  else $error("kur_stream_egress: vector beat changed before it was accepted");

  assert property (push_data |-> taken_q < admitted_i)
  else $error("kur_stream_egress: beat of a vector that was never admitted");

  assert property (emitted_plus_one_q == emitted_q + 1'b1)
  else $error("kur_stream_egress: next emitted count out of step");
`endif

endmodule

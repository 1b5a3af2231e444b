// Ingress beat buffer

module kur_stream_ingress
  import kur_pkg::*;
#(
    parameter cfg_t Cfg = DefaultCfg,
    parameter type ingress_req_t = kur_pkg::ingress_req_t,
    parameter type ingress_rsp_t = kur_pkg::ingress_rsp_t,
    parameter int unsigned MaxVectorBeats = 2,
    localparam int unsigned Depth = Cfg.ingress_vectors * MaxVectorBeats,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input ingress_req_t ingress_req_i,
    output ingress_rsp_t ingress_rsp_o,
    output logic [CountW-1:0] count_o,
    output logic head_last_o,
    output ingress_user_t head_user_o,
    output logic next_last_o,
    output logic next_start_o,
    input logic pop_i,
    input logic read_i,
    output logic [IngressDataW-1:0] read_data_o
);

  localparam int unsigned AddrW = $clog2(Depth);
  localparam logic [AddrW-1:0] LastAddr = AddrW'(Depth - 1);
  localparam logic [CountW-1:0] FullCount = CountW'(Depth);

  // Side fields of one beat, kept in flops beside the RAM row
  typedef struct packed {
    logic last;
    ingress_user_t user;
  } side_t;

  logic [AddrW-1:0] wr_addr_q;
  logic [AddrW-1:0] rd_addr_q;
  logic [AddrW-1:0] rd_addr_next;
  logic [Depth-1:0] head_select_q;
  logic [CountW-1:0] count_q;
  logic [CountW-1:0] count_next;
  logic ready_q;
  logic push;
  side_t side_q[Depth];
  side_t head_side;
  side_t next_side;

  assign push = ingress_req_i.tvalid && ready_q;
  assign ingress_rsp_o.tready = ready_q;

  // Pointers and occupancy
  always_comb begin
    count_next = count_q;
    if (push && !pop_i) begin
      count_next = count_q + 1'b1;
    end else if (pop_i && !push) begin
      count_next = count_q - 1'b1;
    end
  end

  assign rd_addr_next = (rd_addr_q == LastAddr) ? '0 : rd_addr_q + 1'b1;

  // Ready is a flop, so it stays low through reset and the cycle after
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_addr_q <= '0;
      rd_addr_q <= '0;
      count_q   <= '0;
      ready_q   <= 1'b0;
    end else begin
      if (push) begin
        wr_addr_q <= (wr_addr_q == LastAddr) ? '0 : wr_addr_q + 1'b1;
      end
      if (pop_i) begin
        rd_addr_q <= rd_addr_next;
      end
      count_q <= count_next;
      ready_q <= (count_next != FullCount);
    end
  end

  // Keep the read position one-hot as well, so the head and next side fields
  // are AND-OR selected and the admission decision is not held up by a wide
  // address decode
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_select_q <= Depth'(1);
    end else if (pop_i) begin
      head_select_q <= {head_select_q[Depth-2:0], head_select_q[Depth-1]};
    end
  end

  // Side fields need no reset: a beat is looked at only while it is buffered
  always_ff @(posedge clk_i) begin
    if (push) begin
      side_q[wr_addr_q] <= '{last: ingress_req_i.tlast, user: ingress_req_i.tuser};
    end
  end

  always_comb begin
    head_side = '0;
    next_side = '0;
    for (int entry = 0; entry < Depth; entry++) begin
      if (head_select_q[entry]) begin
        head_side = head_side | side_q[entry];
        next_side = next_side | side_q[(entry+1)%Depth];
      end
    end
  end

  assign head_last_o = head_side.last;
  assign head_user_o = head_side.user;
  assign next_last_o = next_side.last;
  assign next_start_o = next_side.user.start;
  assign count_o = count_q;

  kur_ram_1r1w #(
      .Width(IngressDataW),
      .Depth(Depth)
  ) u_ram (
      .clk_i(clk_i),
      .wr_en_i(push),
      .wr_addr_i(wr_addr_q),
      .wr_data_i(ingress_req_i.tdata),
      .rd_en_i(read_i),
      .rd_addr_i(rd_addr_q),
      .rd_data_o(read_data_o)
  );

`ifndef SYNTHESIS
  logic ingress_stall;

  assign ingress_stall = ingress_req_i.tvalid && !ready_q;

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  initial
    assert (Depth >= 2)
    else $fatal(1, "kur_stream_ingress: buffer too small");

  // Occupancy stays within the buffer
  assert property (count_q <= FullCount)
  else $error("kur_stream_ingress: occupancy above depth");

  assert property ($onehot(head_select_q) && head_select_q[rd_addr_q])
  else $error("kur_stream_ingress: one-hot read position out of step");

  assert property (pop_i |-> count_q != '0)
  else $error("kur_stream_ingress: pop from an empty buffer");

  assert property (read_i |-> count_q != '0)
  else $error("kur_stream_ingress: read of an empty buffer");

  assert property ((count_q == FullCount) |-> !ready_q)
  else $error("kur_stream_ingress: ready while full");

  // Ingress AXI-Stream rules
  assert property (ingress_stall |=> $stable(ingress_req_i))
  else $error("kur_stream_ingress: TVALID or payload changed before TREADY");
`endif

endmodule

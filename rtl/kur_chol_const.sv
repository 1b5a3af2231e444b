// Job constants for preprocessing

module kur_chol_const
  import kur_chol_pkg::*;
(
    input  logic          clk_i,
    input  logic          rst_ni,
    input  logic          start_i,
    input  logic   [31:0] n0_i,
    input  logic   [15:0] llr_scale_i,
    input  logic   [ 6:0] llr_clip_i,
    output logic          busy_o,
    output float_t        scale_o,
    output float_t        weight_o,
    output float_t        clip_o
);

  typedef enum logic [1:0] {
    KindRaw,
    KindMul,
    KindRsqrt
  } kind_e;

  typedef struct packed {
    kind_e kind;
    logic [2:0] left;
    logic [2:0] right;
    logic [2:0] dest;
  } micro_op_t;

  localparam int unsigned NumOps = 10;
  localparam int unsigned OpW = $clog2(NumOps + 1);
  localparam int unsigned OpCycles = 8;
  localparam int unsigned CycleW = $clog2(OpCycles);
  localparam int unsigned NumRegs = 8;
  localparam logic [2:0] RegNoise = 3'd0;
  localparam logic [2:0] RegScale = 3'd1;
  localparam logic [2:0] RegClip = 3'd2;
  localparam logic [2:0] RegTemp = 3'd3;
  localparam logic [2:0] RegLlrScale = 3'd4;
  localparam logic [2:0] RegClipDist = 3'd5;
  localparam logic [2:0] RegWeight = 3'd6;

  // Program: scale = 1/N0 * llr_scale, weight = N0 / llr_scale, clip = weight * llr_clip
  function automatic micro_op_t program_op(logic [OpW-1:0] index);
    unique case (index)
      OpW'(0): return '{kind: KindRaw, left: 3'd0, right: 3'd0, dest: RegNoise};
      OpW'(1): return '{kind: KindRaw, left: 3'd1, right: 3'd0, dest: RegScale};
      OpW'(2): return '{kind: KindRaw, left: 3'd2, right: 3'd0, dest: RegClip};
      OpW'(3): return '{kind: KindRsqrt, left: RegNoise, right: 3'd0, dest: RegTemp};
      OpW'(4): return '{kind: KindMul, left: RegTemp, right: RegTemp, dest: RegTemp};
      OpW'(5): return '{kind: KindMul, left: RegTemp, right: RegScale, dest: RegLlrScale};
      OpW'(6): return '{kind: KindRsqrt, left: RegScale, right: 3'd0, dest: RegTemp};
      OpW'(7): return '{kind: KindMul, left: RegTemp, right: RegTemp, dest: RegTemp};
      OpW'(8): return '{kind: KindMul, left: RegNoise, right: RegTemp, dest: RegWeight};
      default: return '{kind: KindMul, left: RegWeight, right: RegClip, dest: RegClipDist};
    endcase
  endfunction

  logic                     running_q;
  logic        [   OpW-1:0] op_q;
  logic        [CycleW-1:0] cycle_q;
  float_t                   regs_q      [NumRegs];
  micro_op_t                op;
  float_t                   left_q;
  float_t                   right_q;
  logic        [      31:0] product_q;
  logic        [      21:0] mant_q;
  logic signed [  ExpW-1:0] root_exp_q;
  logic        [      20:0] root;
  logic        [      31:0] value_q;
  logic signed [  ExpW-1:0] frac_q;
  logic                     zero_q;
  float_t                   result;
  logic                     inputs_zero;

  assign op = program_op(op_q);
  assign inputs_zero = (n0_i == '0) || (llr_scale_i == '0);

  // Sequence the program, one operation every eight cycles. A job start
  // restarts it, because a job that ends early (malformed, read error) can
  // close before its constants are done and they are no longer needed.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
      op_q      <= '0;
      cycle_q   <= '0;
    end else if (start_i) begin
      running_q <= 1'b1;
      op_q      <= '0;
      cycle_q   <= '0;
    end else if (running_q) begin
      cycle_q <= cycle_q + 1'b1;
      if (cycle_q == CycleW'(OpCycles - 1)) begin
        if (op_q == OpW'(NumOps - 1)) begin
          running_q <= 1'b0;
        end
        op_q <= op_q + 1'b1;
      end
    end
  end

  assign busy_o = running_q;

  // Fetch operands
  always_ff @(posedge clk_i) begin
    if (cycle_q == '0) begin
      left_q  <= regs_q[op.left];
      right_q <= regs_q[op.right];
    end
  end

  // Multiply mantissas and prepare the square root mantissa
  always_ff @(posedge clk_i) begin
    product_q  <= 32'(left_q.mant) * 32'(right_q.mant);
    root_exp_q <= left_q.exp >>> 1;
    if (left_q.exp[0]) begin
      mant_q <= 22'(left_q.mant) << 6;
    end else begin
      mant_q <= 22'(left_q.mant) << 5;
    end
  end

  kur_rsqrt u_rsqrt (
      .clk_i(clk_i),
      .mant_i(mant_q),
      .result_o(root)
  );

  // Choose the value to normalize
  always_ff @(posedge clk_i) begin
    unique case (op.kind)
      KindRaw: begin
        frac_q <= (op.left == 3'd2) ? '0 : ExpW'(signed'(8));
        zero_q <= 1'b0;
        unique case (op.left)
          3'd0: value_q <= n0_i;
          3'd1: value_q <= 32'(llr_scale_i);
          default: value_q <= 32'(llr_clip_i);
        endcase
      end
      KindMul: begin
        value_q <= product_q;
        frac_q  <= ExpW'(signed'(30)) - left_q.exp - right_q.exp;
        zero_q  <= (left_q.mant == '0) || (right_q.mant == '0);
      end
      default: begin
        value_q <= 32'(root);
        frac_q  <= ExpW'(signed'(20)) + root_exp_q;
        zero_q  <= 1'b0;
      end
    endcase
  end

  kur_float_norm u_norm (
      .clk_i(clk_i),
      .value_i(value_q),
      .frac_i(frac_q),
      .zero_i(zero_q),
      .result_o(result)
  );

  // Write the result in the last cycle of the operation
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned index = 0; index < NumRegs; index++) begin
        regs_q[index] <= '0;
      end
    end else if (running_q && cycle_q == CycleW'(OpCycles - 1)) begin
      regs_q[op.dest] <= result;
    end
  end

  assign scale_o  = inputs_zero ? '0 : regs_q[RegLlrScale];
  assign weight_o = inputs_zero ? '0 : regs_q[RegWeight];
  assign clip_o   = inputs_zero ? '0 : regs_q[RegClipDist];

endmodule

// Gram and Cholesky shared definitions

package kur_chol_pkg;

  import kur_pkg::*;

  localparam int unsigned Layers = MaxLayers;
  localparam int unsigned Entries = Layers * (Layers + 1) / 2;
  localparam int unsigned EntryW = $clog2(Entries);
  localparam int unsigned Slots = 16;
  localparam int unsigned Phases = 6;
  localparam int unsigned PhaseW = 3;
  localparam int unsigned PhaseSlots = 1 << PhaseW;
  localparam int unsigned GramPhases = 2;

  // Widths of the working registers
  localparam int unsigned AccW = 40;
  localparam int unsigned WorkW = 24;
  localparam int unsigned InvTrackW = 32;
  localparam int unsigned InvDiagW = 32;
  localparam int unsigned ProdW = 2 * RW;
  localparam int unsigned SumW = ProdW + 1;
  localparam int unsigned UpdateShift = 12;
  localparam int unsigned DiagShift = 8;

  typedef logic signed [WorkW-1:0] work_t;
  typedef logic signed [InvTrackW-1:0] track_t;
  typedef logic signed [AccW-1:0] acc_t;

  typedef struct packed {
    logic signed [WorkW-1:0] re;
    logic signed [WorkW-1:0] im;
  } work_cplx_t;

  typedef struct packed {
    logic signed [AccW-1:0] re;
    logic signed [AccW-1:0] im;
  } acc_cplx_t;

  // Small floating-point values of the job constants: mant * 2^(exp - 15)
  localparam int unsigned ExpW = 10;

  typedef struct packed {
    logic [15:0] mant;
    logic signed [ExpW-1:0] exp;
  } float_t;

  // Constellation scale d, unsigned Q1.16, and pair constant dd = rnd(d_l * d_m, 8),
  // unsigned Q1.24
  localparam int unsigned ScaleW = 17;
  localparam int unsigned PairW = 25;

  function automatic logic [ScaleW-1:0] scale_const(mod_e mod);
    unique case (mod)
      ModQpsk:  return 17'd46341;
      Mod16Qam: return 17'd20724;
      Mod64Qam: return 17'd10112;
      default:  return 17'd5026;
    endcase
  endfunction

  function automatic logic [PairW-1:0] pair_const(mod_e first, mod_e second);
    logic [33:0] product;
    product = 34'(scale_const(first)) * 34'(scale_const(second));
    return PairW'((product + 34'd128) >> 8);
  endfunction

  typedef enum logic [1:0] {
    OpNone,
    OpCplx,
    OpDiag2,
    OpInv
  } op_kind_e;

  typedef struct packed {
    op_kind_e kind;
    logic [LayerW-1:0] a;
    logic [LayerW-1:0] b;
  } slot_op_t;

  // Upper-triangle entry of layers m <= n, column-major
  function automatic int unsigned entry_index(int unsigned m, int unsigned n);
    return n * (n + 1) / 2 + m;
  endfunction

  function automatic int unsigned entry_row(int unsigned index);
    int unsigned n = 0;
    while ((n + 1) * (n + 2) / 2 <= index) n++;
    return index - n * (n + 1) / 2;
  endfunction

  function automatic int unsigned entry_col(int unsigned index);
    int unsigned n = 0;
    while ((n + 1) * (n + 2) / 2 <= index) n++;
    return n;
  endfunction

  // Off-diagonal pair k in the Gram schedule: layers 0 to 3 first, then by column
  function automatic slot_op_t off_pair(int unsigned k);
    slot_op_t op;
    int unsigned count = 0;
    op = '{kind: OpCplx, a: '0, b: '0};
    for (int unsigned n = 1; n < Layers; n++) begin
      for (int unsigned m = 0; m < n; m++) begin
        if (count == k) begin
          op.a = LayerW'(m);
          op.b = LayerW'(n);
        end
        count++;
      end
    end
    return op;
  endfunction

  // Operation of one multiplier slot in one phase
  function automatic slot_op_t slot_op(int unsigned phase, int unsigned slot);
    slot_op_t op;
    op = '{kind: OpNone, a: '0, b: '0};
    if (phase == 0 && slot < 6) begin
      op = off_pair(slot);
    end else if (phase == 0 && slot < 8) begin
      op = '{kind: OpDiag2, a: LayerW'(2 * (slot - 6)), b: LayerW'(2 * (slot - 6) + 1)};
    end else if (phase == 0) begin
      op = off_pair(slot - 2);
    end else if (phase == 1 && slot < 14) begin
      op = off_pair(slot + 14);
    end else if (phase == 1) begin
      op = '{kind: OpDiag2, a: LayerW'(4 + 2 * (slot - 14)), b: LayerW'(5 + 2 * (slot - 14))};
    end else if (phase < Phases) begin
      op = '{kind: OpInv, a: LayerW'(2 * (phase - 2) + slot / 8), b: LayerW'(slot % 8)};
    end
    return op;
  endfunction

  // Phase and slot that update an upper-triangle entry; half selects the
  // second diagonal of a packed slot
  function automatic int unsigned entry_phase(int unsigned m, int unsigned n);
    for (int unsigned phase = 0; phase < GramPhases; phase++) begin
      for (int unsigned slot = 0; slot < Slots; slot++) begin
        slot_op_t op = slot_op(phase, slot);
        if (m == n && op.kind == OpDiag2 && (op.a == LayerW'(m) || op.b == LayerW'(m)))
          return phase;
        if (m != n && op.kind == OpCplx && op.a == LayerW'(m) && op.b == LayerW'(n)) return phase;
      end
    end
    return 0;
  endfunction

  function automatic int unsigned entry_slot(int unsigned m, int unsigned n);
    for (int unsigned phase = 0; phase < GramPhases; phase++) begin
      for (int unsigned slot = 0; slot < Slots; slot++) begin
        slot_op_t op = slot_op(phase, slot);
        if (m == n && op.kind == OpDiag2 && (op.a == LayerW'(m) || op.b == LayerW'(m))) return slot;
        if (m != n && op.kind == OpCplx && op.a == LayerW'(m) && op.b == LayerW'(n)) return slot;
      end
    end
    return 0;
  endfunction

  function automatic bit entry_half(int unsigned m);
    return m % 2 == 1;
  endfunction

  localparam acc_t WorkMax = acc_t'((64'sd1 <<< (WorkW - 1)) - 1);

  // Saturate a working value symmetrically, so that negation stays in range
  function automatic work_t sat_work(acc_t value);
    if (value > WorkMax) return work_t'(WorkMax);
    if (value < -WorkMax) return work_t'(-WorkMax);
    return work_t'(value);
  endfunction

endpackage

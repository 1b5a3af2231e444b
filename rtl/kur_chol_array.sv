// Gram and Cholesky update array

module kur_chol_array
  import kur_pkg::*;
  import kur_chol_pkg::*;
(
    input  logic                                  clk_i,
    input  logic                                  clear_i,
    input  logic                                  inv_init_i,
    input  logic                                  restore_i,
    input  logic                                  load_valid_i,
    input  logic       [EntryW-1:0]               load_index_i,
    input  work_cplx_t                            load_data_i,
    input  logic                                  issue_valid_i,
    input  logic       [PhaseW-1:0]               issue_phase_i,
    input  logic                                  issue_gram_i,
    input  r_cplx_t    [Layers-1:0]               vec_i,
    input  r_cplx_t    [Layers-1:0]               inv_i,
    input  logic                                  square_valid_i,
    input  logic                                  square_inv_i,
    input  logic       [EntryW-1:0]               read_index_i,
    output acc_cplx_t                             read_o,
    output work_t      [Layers-1:0]               diag_o,
    input  logic       [LayerW-1:0]               row_layer_i,
    output work_cplx_t [Layers-1:0]               srow_o,
    output work_cplx_t [Layers-1:0]               trow_o,
    output logic       [Layers-1:0][InvDiagW-1:0] inv_diag_o
);

  typedef logic signed [ProdW-1:0] prod_t;
  typedef logic signed [RW-1:0] operand_t;
  typedef logic signed [SumW-1:0] sum_t;

  acc_cplx_t  [Entries-1:0]                    work_q;
  work_cplx_t [Entries-1:0]                    gram_q;
  track_t     [ Layers-1:0][  Layers-1:0][1:0] track_q;
  logic       [ Layers-1:0][InvDiagW-1:0]      inv_diag_q;

  prod_t      [  Slots-1:0][         3:0]      prod_q;
  op_kind_e   [  Slots-1:0]                    prod_kind_q;
  logic                                        prod_valid_q;
  logic       [ PhaseW-1:0]                    prod_phase_q;
  logic                                        prod_gram_q;

  sum_t       [  Slots-1:0][         1:0]      sum_q;
  logic                                        sum_valid_q;
  logic       [ PhaseW-1:0]                    sum_phase_q;
  logic                                        sum_gram_q;

  logic       [ Layers-1:0][    SumW-1:0]      square_q;
  logic                                        square_valid_q;
  logic                                        square_inv_q;
  logic       [ Layers-1:0][    SumW-1:0]      diag_update;

  // Multiply the operands of each slot for the issued phase
  for (genvar slot = 0; slot < Slots; slot++) begin : gen_slot
    operand_t [3:0] left[PhaseSlots];
    operand_t [3:0] right[PhaseSlots];
    op_kind_e [PhaseSlots-1:0] kind;

    for (genvar phase = 0; phase < PhaseSlots; phase++) begin : gen_phase
      localparam slot_op_t Op = slot_op(phase, slot);
      r_cplx_t first;
      r_cplx_t second;

      assign first = vec_i[Op.a];
      assign second = (Op.kind == OpInv) ? inv_i[Op.b] : vec_i[Op.b];
      assign kind[phase] = Op.kind;

      always_comb begin
        left[phase]  = '0;
        right[phase] = '0;
        unique case (Op.kind)
          OpCplx, OpInv: begin
            left[phase]  = {first.re, first.im, first.re, first.im};
            right[phase] = {second.re, second.im, second.im, second.re};
          end
          OpDiag2: begin
            left[phase]  = {first.re, first.im, second.re, second.im};
            right[phase] = {first.re, first.im, second.re, second.im};
          end
          default: ;
        endcase
      end
    end

    always_ff @(posedge clk_i) begin
      for (int unsigned term = 0; term < 4; term++) begin
        prod_q[slot][3-term] <= ProdW'(left[issue_phase_i][term]) * ProdW'(right[issue_phase_i][term]);
      end
      prod_kind_q[slot] <= issue_valid_i ? kind[issue_phase_i] : OpNone;
    end

    // Combine the four products
    always_ff @(posedge clk_i) begin
      sum_q[slot][0] <= SumW'(prod_q[slot][0]) + SumW'(prod_q[slot][1]);
      if (prod_kind_q[slot] == OpDiag2) begin
        sum_q[slot][1] <= SumW'(prod_q[slot][2]) + SumW'(prod_q[slot][3]);
      end else begin
        sum_q[slot][1] <= SumW'(prod_q[slot][2]) - SumW'(prod_q[slot][3]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    prod_valid_q <= issue_valid_i;
    prod_phase_q <= issue_phase_i;
    prod_gram_q  <= issue_gram_i;
    sum_valid_q  <= prod_valid_q;
    sum_phase_q  <= prod_phase_q;
    sum_gram_q   <= prod_gram_q;
  end

  function automatic logic signed [AccW-1:0] rounded_update(sum_t value);
    sum_t shifted;
    shifted = (value + SumW'(1 << (UpdateShift - 1))) >>> UpdateShift;
    return AccW'(shifted);
  endfunction

  // Accumulate into the upper-triangle entries
  for (genvar index = 0; index < Entries; index++) begin : gen_entry
    localparam int unsigned Row = entry_row(index);
    localparam int unsigned Col = entry_col(index);
    localparam int unsigned Phase = entry_phase(Row, Col);
    localparam int unsigned Slot = entry_slot(Row, Col);
    localparam bit Diagonal = (Row == Col);
    localparam bit Half = entry_half(Row);

    sum_t update_re;
    sum_t update_im;

    if (Diagonal) begin : gen_diag
      assign update_re = Half ? sum_q[Slot][1] : sum_q[Slot][0];
      assign update_im = '0;
    end else begin : gen_off
      assign update_re = sum_q[Slot][0];
      assign update_im = sum_q[Slot][1];
    end

    always_ff @(posedge clk_i) begin
      if (clear_i) begin
        work_q[index] <= '0;
      end else if (restore_i) begin
        work_q[index].re <= AccW'(gram_q[index].re);
        work_q[index].im <= AccW'(gram_q[index].im);
      end else if (load_valid_i && load_index_i == EntryW'(index)) begin
        work_q[index].re <= AccW'(load_data_i.re);
        work_q[index].im <= AccW'(load_data_i.im);
      end else if (Diagonal && square_valid_q && !square_inv_q) begin
        work_q[index].re <= work_q[index].re - AccW'(diag_update[Row]);
      end else if (sum_valid_q && sum_phase_q == PhaseW'(Phase) && (sum_gram_q || !Diagonal)) begin
        if (sum_gram_q) begin
          work_q[index].re <= work_q[index].re + AccW'(update_re);
          work_q[index].im <= work_q[index].im + AccW'(update_im);
        end else begin
          work_q[index].re <= work_q[index].re - rounded_update(update_re);
          work_q[index].im <= work_q[index].im - rounded_update(update_im);
        end
      end
    end

    // Keep the normalized Gram matrix for a second factorization
    always_ff @(posedge clk_i) begin
      if (load_valid_i && load_index_i == EntryW'(index)) begin
        gram_q[index] <= load_data_i;
      end
    end
  end

  // Track the inverse factor, one row pair per phase
  for (genvar row = 0; row < Layers; row++) begin : gen_track_row
    localparam int unsigned Phase = 2 + row / 2;
    for (genvar col = 0; col < Layers; col++) begin : gen_track_col
      localparam int unsigned Slot = (row % 2) * 8 + col;
      always_ff @(posedge clk_i) begin
        if (inv_init_i) begin
          track_q[row][col][1] <= (row == col) ? InvTrackW'(1 << RF) : '0;
          track_q[row][col][0] <= '0;
        end else if (sum_valid_q && !sum_gram_q && sum_phase_q == PhaseW'(Phase)) begin
          track_q[row][col][1] <= track_q[row][col][1] - InvTrackW'(rounded_update(sum_q[Slot][0]));
          track_q[row][col][0] <= track_q[row][col][0] - InvTrackW'(rounded_update(sum_q[Slot][1]));
        end
      end
    end
  end

  // Square the row for the Cholesky diagonals, or the inverse row for the
  // diagonal of the inverse

  always_ff @(posedge clk_i) begin
    square_valid_q <= square_valid_i;
    square_inv_q   <= square_inv_i;
    for (int unsigned layer = 0; layer < Layers; layer++) begin
      if (square_inv_i) begin
        square_q[layer] <= SumW'(ProdW'(inv_i[layer].re) * ProdW'(inv_i[layer].re))
                         + SumW'(ProdW'(inv_i[layer].im) * ProdW'(inv_i[layer].im));
      end else begin
        square_q[layer] <= SumW'(ProdW'(vec_i[layer].re) * ProdW'(vec_i[layer].re))
                         + SumW'(ProdW'(vec_i[layer].im) * ProdW'(vec_i[layer].im));
      end
    end
  end

  always_comb begin
    for (int unsigned layer = 0; layer < Layers; layer++) begin
      diag_update[layer] = (square_q[layer] + SumW'(1 << (UpdateShift - 1))) >> UpdateShift;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned layer = 0; layer < Layers; layer++) begin
      if (inv_init_i) begin
        inv_diag_q[layer] <= '0;
      end else if (square_valid_q && square_inv_q) begin
        inv_diag_q[layer] <= inv_diag_q[layer]
                           + InvDiagW'((square_q[layer] + SumW'(1 << (DiagShift - 1))) >> DiagShift);
      end
    end
  end

  assign inv_diag_o = inv_diag_q;

  // Read ports
  assign read_o = (read_index_i < EntryW'(Entries)) ? work_q[read_index_i] : '0;

  for (genvar layer = 0; layer < Layers; layer++) begin : gen_read
    localparam int unsigned DiagIndex = entry_index(layer, layer);
    assign diag_o[layer] = sat_work(work_q[DiagIndex].re);

    work_cplx_t [Layers-1:0] srow_option;
    work_cplx_t [Layers-1:0] trow_option;

    // Row entry of this layer for every possible pivot
    for (genvar pivot = 0; pivot < Layers; pivot++) begin : gen_pivot
      if (layer < pivot) begin : gen_lower
        assign srow_option[pivot].re = sat_work(work_q[entry_index(layer, pivot)].re);
        assign srow_option[pivot].im = -sat_work(work_q[entry_index(layer, pivot)].im);
      end else if (layer > pivot) begin : gen_upper
        assign srow_option[pivot].re = sat_work(work_q[entry_index(pivot, layer)].re);
        assign srow_option[pivot].im = sat_work(work_q[entry_index(pivot, layer)].im);
      end else begin : gen_diag
        assign srow_option[pivot].re = sat_work(work_q[entry_index(pivot, pivot)].re);
        assign srow_option[pivot].im = '0;
      end
      assign trow_option[pivot].re = sat_work(AccW'(track_q[pivot][layer][1]));
      assign trow_option[pivot].im = sat_work(AccW'(track_q[pivot][layer][0]));
    end

    assign srow_o[layer] = srow_option[row_layer_i];
    assign trow_o[layer] = trow_option[row_layer_i];
  end

endmodule

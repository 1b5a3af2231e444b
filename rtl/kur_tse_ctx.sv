// Engine copy of the channel contexts

module kur_tse_ctx
  import kur_pkg::*;
  import kur_tse_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [LayerCountW-1:0] layers_i,

    input logic       bcast_valid_i,
    input ctx_bcast_t bcast_i,

    // Row of R right of the diagonal, one cycle after its address
    input logic row_valid_i,
    input logic [CtxW-1:0] row_ctx_i,
    input logic [LayerW-1:0] row_level_i,
    output r_cplx_t [MaxLayers-1:0] row_o,

    // Level constants of the sibling and the lower level, one cycle after
    // their addresses
    input logic [CtxW-1:0] sib_ctx_i,
    input logic [LayerW-1:0] sib_level_i,
    output level_const_t sib_o,
    input logic [CtxW-1:0] low_ctx_i,
    input logic [LayerW-1:0] low_level_i,
    output level_const_t low_o,

    // Per-context scalars, and the first a priori byte pair of every level
    output logic [NumContexts-1:0][DiffW-1:0] clip_o,
    output logic [NumContexts-1:0][PriorWeightW-1:0] prior_w_o,
    output mod_e [NumContexts-1:0][MaxLayers-1:0] mods_o,
    output llr_pair_t [NumContexts-1:0][MaxLayers-1:0] llr_pairs_o
);

  localparam int unsigned Contexts = NumContexts;
  localparam int unsigned RowW = $bits(r_cplx_t) * MaxLayers;
  localparam int unsigned RowAddrW = CtxW + LayerW;

  // Stage one: capture the beat and form the products
  logic beat_valid_q;
  // verilator lint_off UNUSEDSIGNAL
  // The inverse diagonal, w, scales and beta of a beat are for other units
  ctx_bcast_t beat_q;
  // verilator lint_on UNUSEDSIGNAL
  logic signed [RW-1:0] slice_clamped;
  logic [QuadW-1:0] quad;
  logic [QuadW-1:0] reg_weight;

  // Stage two: scale the weight by xmax^2 and write
  logic write_valid_q;
  logic [CtxW-1:0] write_ctx_q;
  logic [LayerW-1:0] write_level_q;
  r_cplx_t [MaxLayers-1:0] write_row_q;
  mod_e write_mod_q;
  logic signed [RW-1:0] write_diag_q;
  logic signed [RW-1:0] write_slice_q;
  logic [QuadW-1:0] write_quad_q;
  logic [QuadW-1:0] write_weight_q;
  logic [DiffW-1:0] write_clip_q;
  logic [PriorWeightW-1:0] write_prior_w_q;
  logic [LayerW-1:0] write_layer_q;
  logic [OffsetW-1:0] offset;

  // Storage: rows of R in a RAM, level constants in flops per context slot
  level_const_t [Contexts-1:0][MaxLayers-1:0] consts;
  logic [Contexts-1:0][DiffW-1:0] clips;
  logic [Contexts-1:0][PriorWeightW-1:0] prior_ws;
  logic [Contexts-1:0][MaxLayers-1:0][LayerW-1:0] layers;
  llr_pair_t [Contexts-1:0][MaxLayers-1:0] llr_pairs_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q  <= 1'b0;
      write_valid_q <= 1'b0;
    end else begin
      beat_valid_q  <= bcast_valid_i;
      write_valid_q <= beat_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (bcast_valid_i) begin
      beat_q <= bcast_i;
    end
  end

  // Clamp the slicing scale to [0, r_ll]
  always_comb begin
    logic signed [RW-1:0] diag;
    logic signed [RW-1:0] raw;
    diag = beat_q.r[beat_q.level].re;
    raw  = signed'(beat_q.e);
    if (raw < 0) begin
      slice_clamped = '0;
    end else if (raw > diag) begin
      slice_clamped = diag;
    end else begin
      slice_clamped = raw;
    end
    quad = QuadW'(unsigned'(diag)) * QuadW'(unsigned'(slice_clamped));
    reg_weight = QuadW'(unsigned'(diag)) * QuadW'(unsigned'(diag - slice_clamped));
  end

  always_ff @(posedge clk_i) begin
    if (beat_valid_q) begin
      write_ctx_q <= beat_q.ctx;
      write_level_q <= beat_q.level;
      write_row_q <= beat_q.r;
      write_clip_q <= DiffW'(beat_q.clip_dist);
      write_prior_w_q <= beat_q.prior_w;
      write_layer_q <= beat_q.layer;
      write_mod_q <= beat_q.mod;
      write_diag_q <= beat_q.r[beat_q.level].re;
      write_slice_q <= slice_clamped;
      write_quad_q <= quad;
      write_weight_q <= reg_weight;
    end
  end

  // Multiply the weight by xmax^2 of the level's PAM
  always_comb begin
    unique case (write_mod_q)
      ModQpsk:  offset = OffsetW'(write_weight_q);
      Mod16Qam: offset = OffsetW'(write_weight_q) * OffsetW'(9);
      Mod64Qam: offset = OffsetW'(write_weight_q) * OffsetW'(49);
      default:  offset = OffsetW'(write_weight_q) * OffsetW'(225);
    endcase
  end

  kur_ram_1r1w #(
      .Width(RowW),
      .Depth(Contexts * MaxLayers)
  ) u_rows (
      .clk_i(clk_i),
      .wr_en_i(write_valid_q),
      .wr_addr_i({write_ctx_q, write_level_q}),
      .wr_data_i(write_row_q),
      .rd_en_i(row_valid_i),
      .rd_addr_i(RowAddrW'({row_ctx_i, row_level_i})),
      .rd_data_o(row_o)
  );

  // Context slots need no reset: a path reads a slot only after its broadcast
  for (genvar c = 0; c < Contexts; c++) begin : gen_slot
    level_const_t consts_q[MaxLayers];
    logic [LayerW-1:0] layer_q[MaxLayers];
    logic [DiffW-1:0] clip_q;
    logic [PriorWeightW-1:0] prior_w_q;

    always_ff @(posedge clk_i) begin
      if (write_valid_q && (write_ctx_q == CtxW'(c))) begin
        consts_q[write_level_q] <= '{
            mod: write_mod_q,
            diag: write_diag_q,
            slice: write_slice_q,
            quad: write_quad_q,
            offset: offset
        };
        layer_q[write_level_q] <= write_layer_q;
        clip_q <= write_clip_q;
        prior_w_q <= write_prior_w_q;
      end
    end

    for (genvar l = 0; l < MaxLayers; l++) begin : gen_level
      assign consts[c][l] = consts_q[l];
      assign mods_o[c][l] = consts_q[l].mod;
      assign layers[c][l] = layer_q[l];
    end
    assign clips[c] = clip_q;
    assign prior_ws[c] = prior_w_q;
  end

  // Find where each level's bits start in the a priori LLRs, which come in
  // original layer order: after the bits of every level of a lower layer.
  // Like the bit count of a vector, this follows the job's layer count and
  // settles a cycle after the slot's last write, ahead of the first hand-off.
  always_ff @(posedge clk_i) begin
    for (int c = 0; c < Contexts; c++) begin
      for (int l = 0; l < MaxLayers; l++) begin
        llr_pair_t pairs;
        pairs = '0;
        for (int m = 0; m < MaxLayers; m++) begin
          if ((m < int'(layers_i)) && (layers[c][m] < layers[c][l])) begin
            pairs = pairs + LlrPairW'(pam_bits(consts[c][m].mod));
          end
        end
        llr_pairs_q[c][l] <= pairs;
      end
    end
  end

  // Read ports
  always_ff @(posedge clk_i) begin
    sib_o <= consts[sib_ctx_i][sib_level_i];
    low_o <= consts[low_ctx_i][low_level_i];
  end

  assign clip_o = clips;
  assign prior_w_o = prior_ws;
  assign llr_pairs_o = llr_pairs_q;

endmodule

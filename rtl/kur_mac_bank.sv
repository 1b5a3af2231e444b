// MAC array weight banks and loader

module kur_mac_bank
  import kur_pkg::*;
#(
    parameter cfg_t Cfg = DefaultCfg,
    localparam int unsigned Cols = Cfg.array_macs / MaxLayers,
    localparam int unsigned Phases = MaxAntennas / Cols,
    localparam int unsigned PhaseW = $clog2(Phases)
) (
    input  logic                                                    clk_i,
    // verilator lint_off SYNCASYNCNET
    // The reset also gates the assertions at the end of the module
    input  logic                                                    rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                                                    job_start_i,
    input  logic      [AntennaCountW-1:0]                           antennas_i,
    input  logic      [    MaxLayers-1:0][Phases-1:0][  PhaseW-1:0] map_group_i,
    input  logic      [    MaxLayers-1:0][Phases-1:0][  LayerW-1:0] map_layer_i,
    input  logic      [    MaxLayers-1:0][Phases-1:0]               map_live_i,
    input  logic                                                    publish_i,
    input  logic      [         CtxW-1:0]                           publish_ctx_i,
    output logic                                                    load_idle_o,
    output logic                                                    h_rd_valid_o,
    input  logic                                                    h_rd_ready_i,
    output h_rd_req_t                                               h_rd_o,
    input  logic                                                    h_data_valid_i,
    input  logic      [        HRowW-1:0]                           h_data_i,
    input  logic      [         CtxW-1:0]                           lookup_ctx_i,
    output logic                                                    lookup_hit_o,
    output logic                                                    lookup_bank_o,
    input  logic                                                    issue_i,
    input  logic                                                    issue_bank_i,
    input  logic                                                    read_valid_i,
    input  logic                                                    read_bank_i,
    input  logic      [       PhaseW-1:0]                           read_phase_i,
    output logic      [    MaxLayers-1:0][  Cols-1:0][ComplexW-1:0] weight_o
);

  localparam int unsigned Rows = MaxLayers;
  localparam int unsigned Banks = 2;

  // ---------------------------------------------------------------------------
  // Publications not yet loaded
  // ---------------------------------------------------------------------------

  logic [NumContexts-1:0] published_q;
  logic [NumContexts-1:0] load_take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      published_q <= '0;
    end else if (job_start_i) begin
      published_q <= '0;
    end else begin
      for (int ctx = 0; ctx < NumContexts; ctx++) begin
        if (publish_i && (publish_ctx_i == CtxW'(ctx))) begin
          published_q[ctx] <= 1'b1;
        end else if (load_take[ctx]) begin
          published_q[ctx] <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Loader
  // ---------------------------------------------------------------------------

  logic [Rows-1:0][Cols-1:0][Phases-1:0][ComplexW-1:0] weight_q[Banks];
  logic [Banks-1:0] bank_valid_q;
  logic [Banks-1:0][CtxW-1:0] bank_ctx_q;
  logic [Banks-1:0] bank_retire;

  logic load_busy_q;
  logic load_bank_q;
  logic [CtxW-1:0] load_ctx_q;
  logic [CtxW-1:0] next_ctx_q;
  logic [AntennaCountW-1:0] req_row_q;
  logic [AntennaCountW-1:0] rsp_row_q;
  logic load_start;
  logic load_free_bank;
  logic load_fill;
  logic load_write;
  logic load_done;
  logic [HRowW-1:0] load_row;

  // Every load writes all antenna positions, with zeros at or past A, so no
  // weight that the array reads is left from power-up
  assign load_free_bank = bank_valid_q[0] ? 1'b1 : 1'b0;
  assign load_start = !load_busy_q && published_q[next_ctx_q] && !(&bank_valid_q);
  assign load_fill = (rsp_row_q >= antennas_i);
  assign load_write = load_busy_q && (load_fill || h_data_valid_i);
  assign load_done = load_write && (rsp_row_q == AntennaCountW'(MaxAntennas - 1));
  assign load_row = load_fill ? '0 : h_data_i;

  always_comb begin
    load_take = '0;
    load_take[next_ctx_q] = load_start;
  end

  // Report busy while a publication can start its load, so that a job does not
  // close with a load to come. A publication that waits for a full bank is left
  // to the next job start, because only an issue frees a bank.
  assign load_idle_o  = !load_busy_q && !load_start;

  assign h_rd_valid_o = load_busy_q && (req_row_q < antennas_i);
  assign h_rd_o.ctx   = load_ctx_q;
  assign h_rd_o.row   = req_row_q[AntennaW-1:0];

  // Sequence the row reads of one load
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_busy_q <= 1'b0;
      load_bank_q <= 1'b0;
      load_ctx_q  <= '0;
      next_ctx_q  <= '0;
      req_row_q   <= '0;
      rsp_row_q   <= '0;
    end else if (job_start_i) begin
      load_busy_q <= 1'b0;
      next_ctx_q  <= '0;
      req_row_q   <= '0;
      rsp_row_q   <= '0;
    end else begin
      if (load_start) begin
        load_busy_q <= 1'b1;
        load_bank_q <= load_free_bank;
        load_ctx_q  <= next_ctx_q;
        next_ctx_q  <= next_ctx_q + 1'b1;
        req_row_q   <= '0;
        rsp_row_q   <= '0;
      end else begin
        if (h_rd_valid_o && h_rd_ready_i) begin
          req_row_q <= req_row_q + 1'b1;
        end
        if (load_write) begin
          rsp_row_q <= rsp_row_q + 1'b1;
        end
        if (load_done) begin
          load_busy_q <= 1'b0;
        end
      end
    end
  end

  // Bank state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_valid_q <= '0;
      bank_ctx_q   <= '0;
    end else if (job_start_i) begin
      bank_valid_q <= '0;
    end else begin
      for (int bank = 0; bank < Banks; bank++) begin
        if (load_done && (load_bank_q == 1'(bank))) begin
          bank_valid_q[bank] <= 1'b1;
          bank_ctx_q[bank]   <= load_ctx_q;
        end else if (bank_retire[bank]) begin
          bank_valid_q[bank] <= 1'b0;
        end
      end
    end
  end

  // Write one antenna into the slots that take its group, each with the
  // entry of the slot's layer, or zero for a layer at or past N; the row
  // holds eight 32-bit entries, I in the lower half
  for (genvar bank = 0; bank < Banks; bank++) begin : gen_bank
    always_ff @(posedge clk_i) begin
      if (load_write && (load_bank_q == 1'(bank))) begin
        for (int row = 0; row < Rows; row++) begin
          for (int phase = 0; phase < Phases; phase++) begin
            for (int col = 0; col < Cols; col++) begin
              if (rsp_row_q[AntennaW-1:0] == {map_group_i[row][phase], 3'(col)}) begin
                weight_q[bank][row][col][phase] <= map_live_i[row][phase] ?
                    load_row[ComplexW*map_layer_i[row][phase]+:ComplexW] : '0;
              end
            end
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Lookup, read and retirement
  // ---------------------------------------------------------------------------

  logic last_bank_q;
  logic last_bank_valid_q;
  logic [Banks-1:0] retire_pending_q;

  assign lookup_hit_o = (bank_valid_q[0] && (bank_ctx_q[0] == lookup_ctx_i)) ||
                        (bank_valid_q[1] && (bank_ctx_q[1] == lookup_ctx_i));
  assign lookup_bank_o = !(bank_valid_q[0] && (bank_ctx_q[0] == lookup_ctx_i));

  always_comb begin
    for (int row = 0; row < Rows; row++) begin
      for (int col = 0; col < Cols; col++) begin
        weight_o[row][col] = weight_q[read_bank_i][row][col][read_phase_i];
      end
    end
  end

  // Retire a bank once the array has moved on to the other one and no
  // operand read of it is left
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_bank_q <= 1'b0;
      last_bank_valid_q <= 1'b0;
      retire_pending_q <= '0;
    end else if (job_start_i) begin
      last_bank_valid_q <= 1'b0;
      retire_pending_q  <= '0;
    end else begin
      if (issue_i) begin
        last_bank_q <= issue_bank_i;
        last_bank_valid_q <= 1'b1;
      end
      for (int bank = 0; bank < Banks; bank++) begin
        if (issue_i && last_bank_valid_q && (last_bank_q == 1'(bank)) && (issue_bank_i != 1'(bank)))
        begin
          retire_pending_q[bank] <= 1'b1;
        end else if (bank_retire[bank]) begin
          retire_pending_q[bank] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int bank = 0; bank < Banks; bank++) begin
      bank_retire[bank] = retire_pending_q[bank] && !(read_valid_i && (read_bank_i == 1'(bank)));
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   load_start |-> !bank_valid_q[load_free_bank])
  else $error("kur_mac_bank: bank loaded while in use");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   h_data_valid_i |-> load_busy_q || job_start_i)
  else $error("kur_mac_bank: H row returned with no load running");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   h_data_valid_i && load_busy_q |-> !load_fill)
  else $error("kur_mac_bank: H row returned after the zero fill began");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   bank_valid_q[0] && bank_valid_q[1] |-> bank_ctx_q[0] != bank_ctx_q[1])
  else $error("kur_mac_bank: one context in both banks");

  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_i |-> bank_valid_q[issue_bank_i])
  else $error("kur_mac_bank: issue from a bank that is not loaded");
`endif

endmodule

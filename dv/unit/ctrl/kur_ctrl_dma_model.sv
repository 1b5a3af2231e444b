// DMA client model for the control path testbench

module kur_ctrl_dma_model
  import kur_pkg::*;
  import kur_ctrl_tb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic desc_rd_req_valid_i,
    output logic desc_rd_req_ready_o,
    input dma_rd_req_t desc_rd_req_i,
    output logic desc_rd_beat_valid_o,
    input logic desc_rd_beat_ready_i,
    output dma_rd_beat_t desc_rd_beat_o,

    input logic cpl_wr_req_valid_i,
    output logic cpl_wr_req_ready_o,
    input dma_wr_req_t cpl_wr_req_i,
    output logic cpl_wr_rsp_valid_o,
    output dma_wr_rsp_t cpl_wr_rsp_o,

    output logic rd_idle_o
);

  // Memory of 32-byte beats, keyed by address / 32
  logic [255:0] memory[longint unsigned];
  bit read_error[longint unsigned];
  bit write_error[longint unsigned];

  // Settings changed by the tests
  int unsigned stall_percent = 20;
  int unsigned latency_min = 2;
  int unsigned latency_max = 12;
  bit hold_response = 0;
  bit release_response = 0;

  // Logs
  longint unsigned fetch_log[$];
  longint unsigned fetch_cycle_log[$];
  longint unsigned write_log[$];
  longint unsigned write_cycle_log[$];
  longint unsigned response_cycle = 0;

  typedef struct {
    longint unsigned addr;
    int unsigned beats;
    longint unsigned due;
  } read_t;

  read_t reads[$];
  int unsigned beat_index;
  longint unsigned write_due[$];
  bit write_err_pending[$];

  function automatic void clear();
    memory.delete();
    read_error.delete();
    write_error.delete();
    fetch_log.delete();
    fetch_cycle_log.delete();
    write_log.delete();
    write_cycle_log.delete();
  endfunction

  function automatic logic [255:0] peek(longint unsigned addr);
    if (memory.exists(addr >> 5)) return memory[addr>>5];
    return '0;
  endfunction

  function automatic void poke(longint unsigned addr, logic [255:0] data);
    memory[addr>>5] = data;
  endfunction

  // Descriptor reads: random ready, latency and gaps between beats
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_rd_req_ready_o <= 1'b0;
      desc_rd_beat_valid_o <= 1'b0;
      desc_rd_beat_o <= '0;
      reads.delete();
      beat_index = 0;
      rd_idle_o <= 1'b1;
    end else begin
      if (desc_rd_req_valid_i && desc_rd_req_ready_o) begin
        reads.push_back('{addr: desc_rd_req_i.addr, beats: desc_rd_req_i.beats,
                        due: cycle + random_range(latency_min, latency_max)});
        fetch_log.push_back(desc_rd_req_i.addr);
        fetch_cycle_log.push_back(cycle);
      end
      desc_rd_req_ready_o <= !chance(stall_percent);

      if (desc_rd_beat_valid_o && desc_rd_beat_ready_i) begin
        desc_rd_beat_valid_o <= 1'b0;
        beat_index++;
        if (beat_index == reads[0].beats) begin
          void'(reads.pop_front());
          beat_index = 0;
        end
      end

      if ((!desc_rd_beat_valid_o || desc_rd_beat_ready_i) && reads.size() != 0 &&
          cycle >= reads[0].due && !chance(
              stall_percent
          )) begin
        longint unsigned addr;
        addr = reads[0].addr + 32 * beat_index;
        desc_rd_beat_valid_o <= 1'b1;
        desc_rd_beat_o.data  <= peek(addr);
        desc_rd_beat_o.err   <= read_error.exists(addr >> 5);
        desc_rd_beat_o.last  <= (beat_index == reads[0].beats - 1);
      end
      rd_idle_o <= (reads.size() == 0);
    end
  end

  // Completion writes: store the beat, answer after a latency or when released
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_wr_req_ready_o <= 1'b0;
      cpl_wr_rsp_valid_o <= 1'b0;
      cpl_wr_rsp_o <= '0;
      write_due.delete();
      write_err_pending.delete();
    end else begin
      cpl_wr_rsp_valid_o <= 1'b0;
      if (cpl_wr_req_valid_i && cpl_wr_req_ready_o) begin
        bit err;
        err = write_error.exists(cpl_wr_req_i.addr >> 5);
        if (!err) poke(cpl_wr_req_i.addr, cpl_wr_req_i.data);
        write_log.push_back(cpl_wr_req_i.addr);
        write_cycle_log.push_back(cycle);
        write_due.push_back(cycle + random_range(latency_min, latency_max));
        write_err_pending.push_back(err);
      end
      cpl_wr_req_ready_o <= !chance(stall_percent);

      if (write_due.size() != 0 && (hold_response ? release_response : cycle >= write_due[0])) begin
        cpl_wr_rsp_valid_o <= 1'b1;
        cpl_wr_rsp_o.err <= write_err_pending[0];
        response_cycle <= cycle + 1;
        void'(write_due.pop_front());
        void'(write_err_pending.pop_front());
      end
    end
  end

endmodule

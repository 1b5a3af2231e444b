// Dispatch bench shared state

package kur_dispatch_tb_pkg;

  import kur_pkg::*;

  localparam int unsigned RowBytes = MaxBits;

  // Expected values of the current job, from the model
  int unsigned vec_ctx[];
  int unsigned want[];
  int unsigned cap[];
  int unsigned nodes[];
  logic [MaxBits-1:0] hyp[];
  logic [MaxBits-1:0] has_counter[];
  logic [DiffW-1:0] diff[][MaxBits];
  logic [7:0] row[][RowBytes];
  bit empty[];
  logic [7:0] prior[][RowBytes];
  int unsigned prior_max[];

  // A priori mode of the current job
  bit prior_job = 1'b0;
  bit posterior_job = 1'b0;

  int unsigned bits_per_vector = 0;
  int unsigned next_handoff = 0;
  bit full_rate = 1'b0;
  longint unsigned traffic_seed = 1;

  int unsigned checks_passed = 0;
  int unsigned checks_failed = 0;
  longint unsigned cycle = 0;

  function automatic void check(bit condition, string message);
    if (condition) begin
      checks_passed++;
    end else begin
      checks_failed++;
      if (checks_failed <= 20) begin
        $display("ERROR: cycle %0d: %s", cycle, message);
      end
    end
  endfunction

  // Seeded xorshift so that a seed gives the same traffic in every simulator
  function automatic int unsigned next_random(inout longint unsigned state);
    state = state ^ (state << 13);
    state = state ^ (state >> 7);
    state = state ^ (state << 17);
    return state[31:0];
  endfunction

  function automatic bit chance(inout longint unsigned state, input int unsigned percent);
    return (next_random(state) % 100) < percent;
  endfunction

  // Solved vector contents, a function of the index only
  function automatic z_cplx_t [MaxLayers-1:0] vector_z(int unsigned seq);
    z_cplx_t [MaxLayers-1:0] z;
    for (int layer = 0; layer < MaxLayers; layer++) begin
      z[layer].re = ZW'(seq * 7919 + layer * 104729);
      z[layer].im = ZW'(seq * 15485863 + layer);
    end
    return z;
  endfunction

  // Hand-off fields that the FIFO head gives a vector
  function automatic logic [MaxBits-1:0][LlrW-1:0] prior_row(int unsigned seq);
    logic [MaxBits-1:0][LlrW-1:0] la;
    for (int index = 0; index < RowBytes; index++) la[index] = prior[seq][index];
    return la;
  endfunction

endpackage

// APB4 master model

module kur_apb_master
  import kur_pkg::*;
  import kur_tb_pkg::*;
#(
    parameter type apb_req_t = kur_pkg::apb_req_t,
    parameter type apb_rsp_t = kur_pkg::apb_rsp_t,
    // Cycles after the release of rst_ni from which no wait state is allowed,
    // zero to allow wait states
    parameter int unsigned NoWaitAfter = 4
) (
    input logic clk_i,
    input logic rst_ni,
    output apb_req_t apb_req_o,
    input apb_rsp_t apb_rsp_i
);

  // Transfer and cover tallies
  int unsigned writes = 0;
  int unsigned reads = 0;
  int unsigned wait_states = 0;
  int unsigned errors = 0;
  int unsigned first_cycle_accesses = 0;
  logic reset_before;

  initial apb_req_o = '0;

  int unsigned cycles_out_of_reset;
  int unsigned no_wait_after = NoWaitAfter;

  // Take the wait-state limit from the command line, for the self-test
  initial void'($value$plusargs("apb_no_wait_after=%d", no_wait_after));

  // Count setup phases in the first cycle after a reset
  always @(posedge clk_i) begin
    if (rst_ni && reset_before && apb_req_o.psel) first_cycle_accesses++;
    reset_before <= !rst_ni;
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) cycles_out_of_reset <= 0;
    else if (cycles_out_of_reset < no_wait_after) cycles_out_of_reset <= cycles_out_of_reset + 1;
  end

  // One transfer: setup phase, then access phase until pready
  task automatic transfer(input logic write, input logic [ApbAddrW-1:0] address,
                          input logic [ApbDataW-1:0] write_data,
                          output logic [ApbDataW-1:0] read_data, output logic error);
    apb_req_t request;
    request = '0;
    request.paddr = address;
    request.pwrite = write;
    request.pwdata = write ? write_data : '0;
    request.pstrb = write ? '1 : '0;
    request.psel = 1'b1;
    apb_req_o <= request;
    @(posedge clk_i);
    request.penable = 1'b1;
    apb_req_o <= request;
    @(posedge clk_i);
    while (!apb_rsp_i.pready) begin
      wait_states++;
      @(posedge clk_i);
    end
    read_data = apb_rsp_i.prdata;
    error = apb_rsp_i.pslverr;
    if (error) errors++;
    apb_req_o <= '0;
  endtask

  task automatic write(input logic [ApbAddrW-1:0] address, input logic [ApbDataW-1:0] data,
                       output logic error);
    logic [ApbDataW-1:0] unused;
    writes++;
    transfer(1'b1, address, data, unused, error);
  endtask

  task automatic read(input logic [ApbAddrW-1:0] address, output logic [ApbDataW-1:0] data,
                      output logic error);
    reads++;
    transfer(1'b0, address, '0, data, error);
  endtask

  // Protocol assertions
`ifndef SYNTHESIS
  logic access;
  assign access = apb_req_o.psel && apb_req_o.penable;

  // Keep pready low while the block is in reset
  always @(posedge clk_i) begin
    if (!rst_ni && reset_checks_armed && apb_rsp_i.pready !== 1'b0)
      check_failed("apb", $sformatf("pready is %b while rst_ni is low", apb_rsp_i.pready));
  end

  SetupThenAccess :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      apb_req_o.psel && !apb_req_o.penable |=> apb_req_o.psel && apb_req_o.penable)
  else check_failed("apb", "setup phase not followed by access phase");

  StableDuringWait :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      access && !apb_rsp_i.pready |=> access && $stable(
      apb_req_o
  ))
  else check_failed("apb", "request changed during wait states");

  NoWaitStates :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      no_wait_after != 0 && cycles_out_of_reset >= no_wait_after && access |-> apb_rsp_i.pready)
  else
    check_failed("apb", $sformatf("wait state on %h, the block is out of reset", apb_req_o.paddr));

  PreadyKnown :
  assert property (@(posedge clk_i) disable iff (!rst_ni) apb_req_o.psel |-> !$isunknown(
      apb_rsp_i.pready
  ))
  else check_failed("apb", "pready unknown during a transfer");

  ResponseKnown :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      access && apb_rsp_i.pready |-> !$isunknown(
      apb_rsp_i.pslverr
  ) && (apb_req_o.pwrite || !$isunknown(
      apb_rsp_i.prdata
  )))
  else check_failed("apb", "prdata or pslverr unknown on completion");

  WaitStateSeen :
  cover property (@(posedge clk_i) disable iff (!rst_ni) access && !apb_rsp_i.pready);

  ErrorSeen :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      access && apb_rsp_i.pready && apb_rsp_i.pslverr);
`endif

endmodule

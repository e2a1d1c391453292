// APB requester for the unit testbenches

interface pbd_apb_if
  import pbd_apb_tb_pkg::*;
#(
    parameter bit RANDOM_PROT = 1'b0
) (
    input logic   i_clk,
    input longint i_cycle
);

  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [15:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [2:0] pprot = '0;
  logic pready;
  logic [31:0] prdata;
  logic pslverr;

  // Set by a bench that resets the requester in mid-transfer. The transfer then ends at the
  // next rising edge with an error, because pready stays low in reset.
  bit abandon = 1'b0;
  int accesses = 0;

  // Drive a setup phase
  function automatic void setup(input bit write, input logic [15:0] address,
                                input logic [31:0] data, input logic [3:0] strobe);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = address;
    pwdata = data;
    pstrb = write ? strobe : 4'b0000;
    if (RANDOM_PROT) pprot = 3'($urandom);
  endfunction

  // Raise penable and wait for the completing edge
  task automatic access_phase();
    @(negedge i_clk);
    penable = 1'b1;
    forever begin
      @(posedge i_clk);
      if (pready || abandon) break;
    end
  endtask

  function automatic void release_bus();
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
  endfunction

  // One transfer driven on the falling edge. With at_negedge set the caller is already at a
  // falling edge, so that the setup phase can be the first cycle after a reset.
  task automatic transfer(input bit write, input logic [15:0] address, input logic [31:0] data,
                          input logic [3:0] strobe, output logic [31:0] read_data, output bit error,
                          input bit at_negedge = 1'b0);
    if (!at_negedge) @(negedge i_clk);
    setup(write, address, data, strobe);
    access_phase();
    read_data = prdata;
    error = pslverr || abandon;
    accesses++;
    @(negedge i_clk);
    release_bus();
  endtask

  // Transfers run back to back with psel held high, each with its setup cycle and response
  task automatic back_to_back(ref transfer_t transfers[$]);
    @(negedge i_clk);
    foreach (transfers[index]) begin
      setup(transfers[index].write, transfers[index].address, transfers[index].data,
            transfers[index].strobe);
      @(posedge i_clk);
      transfers[index].setup = i_cycle;
      access_phase();
      transfers[index].read_data = prdata;
      transfers[index].error = pslverr || abandon;
      accesses++;
      @(negedge i_clk);
    end
    release_bus();
  endtask

endinterface

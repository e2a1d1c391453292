// APB testbench types

package pbd_apb_tb_pkg;

  localparam logic [15:0] WINDOW_FIRST = 16'h0800;
  localparam logic [15:0] WINDOW_LAST = 16'h0FFF;
  localparam int WINDOW_WAIT_STATES = 4;

  function automatic bit in_window(input logic [15:0] address);
    return address >= WINDOW_FIRST && address <= WINDOW_LAST;
  endfunction

  // One transfer of a back-to-back run, with its setup cycle and response
  typedef struct {
    bit write;
    logic [15:0] address;
    logic [31:0] data;
    logic [3:0] strobe;
    logic [31:0] read_data;
    bit error;
    longint setup;
  } transfer_t;

endpackage

// Testbench debug event interface

interface pbd_tb_debug_if (
    input logic        clk,
    input logic        rst_n,
    input logic [63:0] cycle,
    input logic [63:0] sample_count
);
  logic event_in;
  logic event_out;
  logic hold_allowed;
endinterface

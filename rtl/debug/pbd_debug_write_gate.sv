// Stop gate on the AXI write channels

module pbd_debug_write_gate
  import pbd_debug_pkg::*;
#(
    parameter int DATA_W = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // Events from the network
    input logic         i_stop,
    input logic         i_continue,
    input logic         i_step,
    input granularity_e i_granularity,

    // Write address, master side and link side
    input  logic              i_address_valid,
    output logic              o_address_ready,
    input  logic [DATA_W-1:0] i_address,
    output logic              o_address_valid,
    input  logic              i_address_ready,

    // Write data, master side and link side
    input  logic i_data_valid,
    output logic o_data_ready,
    input  logic i_data_last,
    output logic o_data_valid,
    input  logic i_data_ready,

    // Write response on the link side
    input logic i_response_valid,
    input logic i_response_ready,

    // Gate status
    output logic o_closed,
    output logic o_quiet,
    output logic o_held,
    output logic o_waiting,
    output logic o_passed,
    output logic o_unit_passed,
    output logic o_step_event,
    output logic o_data_passed,
    output logic o_response_passed
);

  logic signed [OUTSTANDING_W-1:0] data_owed_r;
  logic [OUTSTANDING_W-1:0] outstanding_r;
  logic address_passed;
  logic data_pass;
  logic data_last_passed;

  // Close on the address channel, so every issued write completes
  /* verilator lint_off PINCONNECTEMPTY */
  pbd_debug_gate #(
      .DATA_W   (DATA_W),
      .HAS_BURST(1'b0),
      .HAS_CHUNK(1'b0)
  ) u_gate (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_stop       (i_stop),
      .i_continue   (i_continue),
      .i_step       (i_step),
      .i_granularity(i_granularity),
      .i_hold       (1'b0),
      .i_valid      (i_address_valid),
      .o_ready      (o_address_ready),
      .i_data       (i_address),
      .i_burst_last (1'b0),
      .i_chunk_last (1'b0),
      .o_valid      (o_address_valid),
      .i_ready      (i_address_ready),
      .o_closed     (o_closed),
      .o_held       (o_held),
      .o_waiting    (o_waiting),
      .o_passed     (address_passed),
      .o_unit_passed(o_unit_passed),
      .o_step_event (o_step_event),
      .o_wait       ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Let data through beside its presented address or for an address already issued. Data
  // may finish before its address is taken, so the owed count can go below zero.
  assign data_pass = o_address_valid || (data_owed_r > 0);
  assign o_data_valid = i_data_valid && data_pass;
  assign o_data_ready = i_data_ready && data_pass;
  assign data_last_passed = o_data_valid && i_data_ready && i_data_last;
  assign o_data_passed = o_data_valid && i_data_ready;
  assign o_response_passed = i_response_valid && i_response_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      data_owed_r   <= '0;
      outstanding_r <= '0;
    end else begin
      data_owed_r <= data_owed_r + OUTSTANDING_W'(address_passed) -
          OUTSTANDING_W'(data_last_passed);
      outstanding_r <= outstanding_r + OUTSTANDING_W'(address_passed) - OUTSTANDING_W'(o_response_passed);
    end
  end

  assign o_quiet  = (outstanding_r == '0) && (data_owed_r == '0);
  assign o_passed = address_passed;

`ifndef SYNTHESIS
  a_data_beat_each_side :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_data_valid && i_data_ready) == (i_data_valid && o_data_ready));

  a_data_no_withdraw :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_data_valid && !i_data_ready |=> o_data_valid || !i_data_valid);

  a_response_of_issued_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_response_passed |-> outstanding_r != '0 || address_passed);
`endif

endmodule

// Stop gate on the AXI read channels

module pbd_debug_read_gate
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

    // Read address, master side and link side
    input  logic              i_address_valid,
    output logic              o_address_ready,
    input  logic [DATA_W-1:0] i_address,
    output logic              o_address_valid,
    input  logic              i_address_ready,

    // Read data on the link side
    input logic i_data_valid,
    input logic i_data_ready,
    input logic i_data_last,

    // Gate status
    output logic o_closed,
    output logic o_quiet,
    output logic o_held,
    output logic o_waiting,
    output logic o_passed,
    output logic o_unit_passed,
    output logic o_step_event
);

  logic [OUTSTANDING_W-1:0] outstanding_r;
  logic address_passed;
  logic done;

  // Close on the address channel only, so every issued read completes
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

  // Count reads in flight
  assign done = i_data_valid && i_data_ready && i_data_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      outstanding_r <= '0;
    end else begin
      outstanding_r <= outstanding_r + OUTSTANDING_W'(address_passed) - OUTSTANDING_W'(done);
    end
  end

  assign o_quiet  = (outstanding_r == '0);
  assign o_passed = address_passed;

`ifndef SYNTHESIS
  a_done_of_issued_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    done |-> outstanding_r != '0 || address_passed);

  a_count_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) outstanding_r != '1);
`endif

endmodule

// Read gate properties

`include "pbd_formal_defs.svh"

module pbd_debug_read_gate_props
  import pbd_debug_pkg::*;
#(
    parameter int DATA_W = 8
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic checking,

    input logic         i_stop,
    input logic         i_continue,
    input logic         i_step,
    input granularity_e i_granularity,

    input logic              i_address_valid,
    input logic              o_address_ready,
    input logic [DATA_W-1:0] i_address,
    input logic              o_address_valid,
    input logic              i_address_ready,

    input logic i_data_valid,
    input logic i_data_ready,
    input logic i_data_last,

    input logic o_closed,
    input logic o_quiet,
    input logic o_held,
    input logic o_waiting,
    input logic o_passed,
    input logic o_unit_passed,
    input logic o_step_event
);

  logic address_in;
  logic address_out;
  logic read_done;
  logic resume;
  logic shut;
  logic waiting_r;
  logic presented_r;
  logic [DATA_W-1:0] address_r;
  logic step_event_r;
  logic [OUTSTANDING_W-1:0] in_flight_r;

  assign address_in = i_address_valid && o_address_ready;
  assign address_out = o_address_valid && i_address_ready;
  assign read_done = i_data_valid && i_data_ready && i_data_last;
  assign resume = (i_continue || i_step) && !i_stop;
  assign shut = !o_address_valid && !o_address_ready;

  // Remember the previous cycle and count reads in flight at the link
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      waiting_r <= 1'b0;
      presented_r <= 1'b0;
      step_event_r <= 1'b0;
      in_flight_r <= '0;
    end else begin
      waiting_r <= i_address_valid && !o_address_ready;
      presented_r <= o_address_valid && !i_address_ready;
      step_event_r <= o_step_event;
      in_flight_r <= in_flight_r + OUTSTANDING_W'(address_out) - OUTSTANDING_W'(read_done);
    end
  end

  always_ff @(posedge i_clk) begin
    address_r <= i_address;
  end

  // Contract of the master: hold a read address until it is taken
  `PBD_ASSUME(m_address_held, !waiting_r || i_address_valid)
  `PBD_ASSUME(m_address_stable, !waiting_r || i_address == address_r)

  // Contract of the link: finish only issued reads, never more than the counter holds
  `PBD_ASSUME(m_done_issued, !read_done || in_flight_r != '0)
  `PBD_ASSUME(m_in_flight_bound, in_flight_r != '1)

  // No address dropped, duplicated, withdrawn or changed
  `PBD_ASSERT(p_address_once, address_out == address_in)
  `PBD_ASSERT(p_address_counted, o_passed == address_out)
  `PBD_ASSERT(p_address_kept, !presented_r || o_address_valid)
  `PBD_ASSERT(p_address_unchanged, !presented_r || i_address == address_r)

  // Nothing new starts while stopped, every granularity acts as element here
  `PBD_ASSERT(p_closed_shut, !o_closed || resume || shut)
  `PBD_ASSERT(p_stop_shut, !i_stop || presented_r || shut)
  `PBD_ASSERT(p_held_shut, !o_held || !o_address_valid)

  // Step exactly one read, then close
  `PBD_ASSERT(p_step_one, !o_step_event || o_unit_passed)
  `PBD_ASSERT(p_step_closes, !step_event_r || resume || shut)

  // Quiet exactly when no read is in flight
  `PBD_ASSERT(p_quiet, o_quiet == (in_flight_r == '0))

endmodule

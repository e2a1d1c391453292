// Valid/ready stop gate

module pbd_debug_gate
  import pbd_debug_pkg::*;
#(
    parameter int DATA_W = 8,
    parameter bit HAS_BURST = 1'b0,
    parameter bit HAS_CHUNK = 1'b0
) (
    input logic i_clk,
    input logic i_rst_n,

    // Events from the network
    input logic         i_stop,
    input logic         i_continue,
    input logic         i_step,
    input granularity_e i_granularity,
    input logic         i_hold,

    // Producer side
    input  logic              i_valid,
    output logic              o_ready,
    input  logic [DATA_W-1:0] i_data,
    input  logic              i_burst_last,
    input  logic              i_chunk_last,

    // Consumer side
    output logic o_valid,
    input  logic i_ready,

    // Gate status
    output logic o_closed,
    output logic o_held,
    output logic o_waiting,
    output logic o_passed,
    output logic o_unit_passed,
    output logic o_step_event,
    output logic o_wait
);

  granularity_e granularity_nxt;
  granularity_e granularity_r;
  logic open_r, open_nxt;
  logic open_now;
  logic draining_r, draining_nxt;
  logic presented_r;
  logic armed_r, armed_nxt;
  logic armed;
  logic stepped_r, stepped_nxt;
  logic rejoin;
  logic in_burst_r, in_burst_nxt;
  logic in_chunk_r, in_chunk_nxt;
  logic wait_r;
  logic resume;
  logic stopping;
  logic unit_open, unit_open_nxt;
  logic unit_end;
  logic pass;
  logic handshake;

  // Fall back to element where the stream has no such marker
  always_comb begin
    granularity_nxt = GRAN_ELEMENT;
    if (i_granularity == GRAN_BURST && HAS_BURST) granularity_nxt = GRAN_BURST;
    if (i_granularity == GRAN_TRANSACTION && HAS_CHUNK) granularity_nxt = GRAN_TRANSACTION;
  end

  // Find whether a burst or chunk is in progress at this granularity
  always_comb begin
    unit_open = 1'b0;
    unit_end  = 1'b1;
    case (granularity_r)
      GRAN_BURST: begin
        unit_open = in_burst_r;
        unit_end  = i_burst_last;
      end
      GRAN_TRANSACTION: begin
        unit_open = in_chunk_r;
        unit_end  = i_chunk_last;
      end
      default: ;
    endcase
  end

  // Follow the unit markers
  always_comb begin
    in_burst_nxt = in_burst_r;
    in_chunk_nxt = in_chunk_r;
    if (handshake) begin
      in_burst_nxt = HAS_BURST && !i_burst_last;
      in_chunk_nxt = HAS_CHUNK && !i_chunk_last;
    end
  end

  always_comb begin
    case (granularity_nxt)
      GRAN_BURST: unit_open_nxt = in_burst_nxt;
      GRAN_TRANSACTION: unit_open_nxt = in_chunk_nxt;
      default: unit_open_nxt = 1'b0;
    endcase
  end

  // A stop wins over a continue that arrives with it
  assign resume = (i_continue || i_step) && !i_stop;
  assign open_now = (open_r || resume) && !i_stop;

  // Hold a gate that closed itself behind a step like an open one. Without this a symbol gate
  // that waits for its marker behind the step gate never gets the beats it needs.
  assign rejoin = i_stop && stepped_r && i_hold;
  assign stepped_nxt = o_step_event || (stepped_r && !i_stop && !i_continue && !i_step);
  assign stopping = draining_r || (i_stop && open_r) || rejoin;

  // Drain to the marker, or for as long as a hold lasts
  assign draining_nxt = stopping && !resume && !o_step_event &&
      (i_hold || (unit_open && !(handshake && unit_end)));

  // Keep offering a beat already presented
  assign pass = open_now || presented_r || (stopping && (unit_open || i_hold));
  assign o_valid = i_valid && pass;
  assign o_ready = i_ready && pass;
  assign handshake = o_valid && i_ready;

  // Close the step gate behind its step, the network then stops the others
  assign open_nxt = open_now && !o_step_event;
  assign armed = (armed_r || i_step) && !i_stop;
  assign armed_nxt = armed && !(handshake && unit_end);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= 1'b1;
      draining_r <= 1'b0;
      presented_r <= 1'b0;
      armed_r <= 1'b0;
      stepped_r <= 1'b0;
      in_burst_r <= 1'b0;
      in_chunk_r <= 1'b0;
      granularity_r <= GRAN_ELEMENT;
      wait_r <= 1'b0;
    end else begin
      open_r <= open_nxt;
      draining_r <= draining_nxt;
      presented_r <= o_valid && !i_ready;
      armed_r <= armed_nxt;
      stepped_r <= stepped_nxt;
      in_burst_r <= in_burst_nxt;
      in_chunk_r <= in_chunk_nxt;
      granularity_r <= granularity_nxt;
      wait_r <= (open_nxt || draining_nxt) && unit_open_nxt;
    end
  end

  assign o_closed = !open_r && !draining_r && !presented_r;
  assign o_held = i_valid && !pass;
  assign o_waiting = presented_r && o_valid && !i_ready;
  assign o_passed = handshake;
  assign o_unit_passed = handshake && unit_end;
  assign o_step_event = armed && handshake && unit_end;

  // Open or stopping inside a unit, as a register
  assign o_wait = wait_r;

`ifndef SYNTHESIS
  a_one_beat_each_side :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_valid && i_ready) == (i_valid && o_ready));

  a_no_withdraw :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && !i_ready |=> o_valid || !i_valid);

  a_presented_beat_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && !i_ready |=> !i_valid || $stable(
      i_data
  ));

  a_closed_passes_nothing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_closed && !resume && !rejoin |-> !o_valid && !o_ready);

  a_step_closes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_step_event |=> !o_valid || resume || (i_stop && i_hold));

  a_element_stop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_stop && granularity_r == GRAN_ELEMENT && !presented_r && !i_hold |-> !o_valid);

  a_stepped_until_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_step_event || (stepped_r && !i_stop && !i_continue && !i_step) |=> stepped_r);

  a_stepped_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    stepped_r && !resume && !rejoin |-> !o_valid && !o_ready);

  a_stepped_joins_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    stepped_r && i_stop && i_hold |-> o_valid == i_valid && o_ready == i_ready);

  a_stepped_hold_drains :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rejoin |=> draining_r);

  a_wait_register :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wait == ((open_r || draining_r) && unit_open));
`endif

`ifdef FORMAL
  always_ff @(posedge i_clk) begin
    if (i_rst_n) assert (o_wait == ((open_r || draining_r) && unit_open));
  end
`endif

endmodule

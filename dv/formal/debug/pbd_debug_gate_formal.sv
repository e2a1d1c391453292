// Stop gate proof harness

module pbd_debug_gate_formal
  import pbd_debug_pkg::*;
(
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_stop,
    input logic       i_continue,
    input logic       i_step,
    input logic [1:0] i_granularity,
    input logic       i_hold,
    input logic       i_valid,
    input logic [3:0] i_data,
    input logic       i_burst_last,
    input logic       i_chunk_last,
    input logic       i_ready
);

  localparam int DATA_W = 4;

  logic o_ready;
  logic o_valid;
  logic closed;
  logic held;
  logic waiting;
  logic passed;
  logic unit_passed;
  logic step_event;
  logic gate_wait;
  granularity_e granularity;

  assign granularity = granularity_e'(i_granularity);

  pbd_debug_gate #(
      .DATA_W   (DATA_W),
      .HAS_BURST(1'b1),
      .HAS_CHUNK(1'b1)
  ) dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_stop       (i_stop),
      .i_continue   (i_continue),
      .i_step       (i_step),
      .i_granularity(granularity),
      .i_hold       (i_hold),
      .i_valid      (i_valid),
      .o_ready      (o_ready),
      .i_data       (i_data),
      .i_burst_last (i_burst_last),
      .i_chunk_last (i_chunk_last),
      .o_valid      (o_valid),
      .i_ready      (i_ready),
      .o_closed     (closed),
      .o_held       (held),
      .o_waiting    (waiting),
      .o_passed     (passed),
      .o_unit_passed(unit_passed),
      .o_step_event (step_event),
      .o_wait       (gate_wait)
  );

  logic started_r = 1'b0;
  logic past_valid_r = 1'b0;
  logic waiting_r = 1'b0;
  logic presented_r = 1'b0;
  logic [DATA_W-1:0] data_r = '0;
  logic burst_last_r = 1'b0;
  logic chunk_last_r = 1'b0;
  logic step_event_r = 1'b0;
  logic [1:0] granularity_r = 2'd0;
  logic stepped_r = 1'b0;
  logic resume;
  logic rejoin;
  logic element;

  // Remember the previous cycle
  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    past_valid_r <= i_rst_n;
    waiting_r <= i_valid && !o_ready;
    presented_r <= o_valid && !i_ready;
    data_r <= i_data;
    burst_last_r <= i_burst_last;
    chunk_last_r <= i_chunk_last;
    step_event_r <= step_event && i_rst_n;
    granularity_r <= i_rst_n ? i_granularity : 2'd0;
    stepped_r <= i_rst_n && (step_event || (stepped_r && !i_stop && !i_continue && !i_step));
  end

  assign resume  = (i_continue || i_step) && !i_stop;
  // A gate closed behind a step opens again only for a stop that arrives with a hold
  assign rejoin  = i_stop && i_hold && stepped_r;
  // The gate applies a granularity from the cycle after it is written
  assign element = (granularity_r == 2'd0) || (granularity_r == 2'd3);

  // Environment: reset first, a producer that holds its beat until it is taken
  always_comb begin
    if (!started_r) assume (!i_rst_n);
    if (started_r && past_valid_r && waiting_r) begin
      assume (i_valid);
      assume (i_data == data_r);
      assume (i_burst_last == burst_last_r);
      assume (i_chunk_last == chunk_last_r);
    end
  end

  // Properties
  always_ff @(posedge i_clk) begin
    if (started_r && i_rst_n) begin
      // no dropped or duplicated beat
      assert ((o_valid && i_ready) == (i_valid && o_ready));
      assert (passed == (o_valid && i_ready));
      if (past_valid_r && presented_r) begin
        // a presented beat is never withdrawn and never changes
        assert (o_valid);
        assert (i_data == data_r);
      end
      // nothing passes a closed gate, nothing starts through an element gate while stopped
      if (closed && !resume && !rejoin) assert (!o_valid && !o_ready);
      if (i_stop && element && !i_hold && !(past_valid_r && presented_r))
        assert (!o_valid && !o_ready);
      // a step lets exactly one unit through, then the gate closes
      if (step_event) assert (unit_passed);
      if (past_valid_r && step_event_r && !resume && !(i_stop && i_hold))
        assert (!o_valid && !o_ready);
      // after a step the gate stays closed until an event, and a held stop lets beats through
      if (stepped_r && !resume && !rejoin) assert (!o_valid && !o_ready);
      if (rejoin) assert (o_valid == i_valid && o_ready == i_ready);
    end
  end

endmodule

// AXI write stop gate proof harness

module pbd_debug_write_gate_formal
  import pbd_debug_pkg::*;
(
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_stop,
    input logic       i_continue,
    input logic       i_step,
    input logic [1:0] i_granularity,
    input logic       i_address_valid,
    input logic [3:0] i_address,
    input logic       i_address_ready,
    input logic       i_data_valid,
    input logic       i_data_last,
    input logic       i_data_ready,
    input logic       i_response_valid,
    input logic       i_response_ready
);

  logic address_ready;
  logic address_valid;
  logic data_ready;
  logic data_valid;
  logic closed;
  logic quiet;
  logic held;
  logic passed;
  logic unit_passed;
  logic step_event;
  logic data_passed;
  logic response_passed;

  pbd_debug_write_gate #(
      .DATA_W(4)
  ) dut (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_stop           (i_stop),
      .i_continue       (i_continue),
      .i_step           (i_step),
      .i_granularity    (granularity_e'(i_granularity)),
      .i_address_valid  (i_address_valid),
      .o_address_ready  (address_ready),
      .i_address        (i_address),
      .o_address_valid  (address_valid),
      .i_address_ready  (i_address_ready),
      .i_data_valid     (i_data_valid),
      .o_data_ready     (data_ready),
      .i_data_last      (i_data_last),
      .o_data_valid     (data_valid),
      .i_data_ready     (i_data_ready),
      .i_response_valid (i_response_valid),
      .i_response_ready (i_response_ready),
      .o_closed         (closed),
      .o_quiet          (quiet),
      .o_held           (held),
      .o_passed         (passed),
      .o_unit_passed    (unit_passed),
      .o_step_event     (step_event),
      .o_data_passed    (data_passed),
      .o_response_passed(response_passed)
  );

  logic started_r = 1'b0;
  logic past_valid_r = 1'b0;
  logic address_waiting_r = 1'b0;
  logic data_waiting_r = 1'b0;
  logic data_presented_r = 1'b0;
  logic [3:0] address_r = '0;
  logic data_last_r = 1'b0;
  logic [3:0] issued_r = '0;
  logic [3:0] answered_r = '0;
  logic [3:0] written_r = '0;

  // Remember the previous cycle and count addresses and responses
  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    past_valid_r <= i_rst_n;
    address_waiting_r <= i_address_valid && !address_ready;
    data_waiting_r <= i_data_valid && !data_ready;
    data_presented_r <= data_valid && !i_data_ready;
    address_r <= i_address;
    data_last_r <= i_data_last;
    if (!i_rst_n) begin
      issued_r   <= '0;
      answered_r <= '0;
      written_r  <= '0;
    end else begin
      issued_r   <= issued_r + 4'(address_valid && i_address_ready);
      answered_r <= answered_r + 4'(response_passed);
      written_r  <= written_r + 4'(data_valid && i_data_ready && i_data_last);
    end
  end

  // Environment: reset first, a master that holds address and data until taken, raises the data
  // of a write only with or after its address as the report writer does, keeps at most three
  // writes without data, and a link that answers issued writes only
  always_comb begin
    if (!started_r) assume (!i_rst_n);
    if (started_r && past_valid_r && address_waiting_r) begin
      assume (i_address_valid);
      assume (i_address == address_r);
    end
    if (started_r && past_valid_r && data_waiting_r) begin
      assume (i_data_valid);
      assume (i_data_last == data_last_r);
    end
    if (i_data_valid) begin
      assume ((i_address_valid && issued_r == written_r) ||
              (issued_r - written_r != 4'd0 && issued_r - written_r < 4'd8));
    end
    assume ((4'(issued_r - written_r) < 4'd4) || (4'(written_r - issued_r) <= 4'd1));
    if (i_response_valid) assume (issued_r != answered_r);
    assume (issued_r - answered_r < 4'd4);
  end

  // Properties
  always_ff @(posedge i_clk) begin
    if (started_r && i_rst_n) begin
      // no data beat dropped or duplicated, none withdrawn
      assert ((data_valid && i_data_ready) == (i_data_valid && data_ready));
      if (past_valid_r && data_presented_r) assert (data_valid || !i_data_valid);
      // no data leaves for an address that the gate holds
      if (data_valid && closed) assert (address_valid || dut.data_owed_r > 0);
      // the gate reports quiet only with no write in flight
      if (quiet) assert (issued_r == answered_r);
    end
  end

endmodule

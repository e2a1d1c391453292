// AXI read stop gate proof harness

module pbd_debug_read_gate_formal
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
    input logic       i_data_ready,
    input logic       i_data_last
);

  localparam int DATA_W = 4;

  granularity_e granularity;
  logic address_ready;
  logic address_valid;
  logic closed;
  logic quiet;
  logic held;
  logic waiting;
  logic passed;
  logic unit_passed;
  logic step_event;
  logic started_r = 1'b0;

  assign granularity = granularity_e'(i_granularity);

  pbd_debug_read_gate #(
      .DATA_W(DATA_W)
  ) dut (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_stop         (i_stop),
      .i_continue     (i_continue),
      .i_step         (i_step),
      .i_granularity  (granularity),
      .i_address_valid(i_address_valid),
      .o_address_ready(address_ready),
      .i_address      (i_address),
      .o_address_valid(address_valid),
      .i_address_ready(i_address_ready),
      .i_data_valid   (i_data_valid),
      .i_data_ready   (i_data_ready),
      .i_data_last    (i_data_last),
      .o_closed       (closed),
      .o_quiet        (quiet),
      .o_held         (held),
      .o_waiting      (waiting),
      .o_passed       (passed),
      .o_unit_passed  (unit_passed),
      .o_step_event   (step_event)
  );

  pbd_debug_read_gate_props #(
      .DATA_W(DATA_W)
  ) props (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .checking       (started_r),
      .i_stop         (i_stop),
      .i_continue     (i_continue),
      .i_step         (i_step),
      .i_granularity  (granularity),
      .i_address_valid(i_address_valid),
      .o_address_ready(address_ready),
      .i_address      (i_address),
      .o_address_valid(address_valid),
      .i_address_ready(i_address_ready),
      .i_data_valid   (i_data_valid),
      .i_data_ready   (i_data_ready),
      .i_data_last    (i_data_last),
      .o_closed       (closed),
      .o_quiet        (quiet),
      .o_held         (held),
      .o_waiting      (waiting),
      .o_passed       (passed),
      .o_unit_passed  (unit_passed),
      .o_step_event   (step_event)
  );

  // Start in reset
  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
  end

endmodule

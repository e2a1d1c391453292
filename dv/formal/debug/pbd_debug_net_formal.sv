// Event network proof harness

module pbd_debug_net_formal
  import pbd_debug_pkg::*;
#(
    parameter int GATES = NUM_GATES
) (
    input logic                     i_clk,
    input logic                     i_rst_n,
    input logic                     i_port_rst_n,
    input logic [ NUM_MONITORS-1:0] i_monitor_hit,
    input logic [ NUM_MONITORS-1:0] i_monitor_stop,
    input logic                     i_command_stop,
    input logic                     i_command_continue,
    input logic                     i_command_step,
    input logic                     i_step_end,
    input logic                     i_external,
    input logic                     i_external_enable,
    input logic [EVENT_SOURCES-1:0] i_event_out_select,
    input logic [       GATE_W-1:0] i_step_gate
);

  logic [CAUSE_W-1:0] cause;
  logic [GATES-1:0] stop;
  logic [GATES-1:0] continue_event;
  logic [GATES-1:0] step;
  logic stop_status;
  logic continue_status;
  logic debug_event;
  logic started_r = 1'b0;

  pbd_debug_net #(
      .GATES(GATES)
  ) dut (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_port_rst_n      (i_port_rst_n),
      .i_monitor_hit     (i_monitor_hit),
      .i_monitor_stop    (i_monitor_stop),
      .i_command_stop    (i_command_stop),
      .i_command_continue(i_command_continue),
      .i_command_step    (i_command_step),
      .i_step_end        (i_step_end),
      .i_external        (i_external),
      .i_external_enable (i_external_enable),
      .i_event_out_select(i_event_out_select),
      .i_step_gate       (i_step_gate),
      .o_cause           (cause),
      .o_stop            (stop),
      .o_continue        (continue_event),
      .o_step            (step),
      .o_stop_status     (stop_status),
      .o_continue_status (continue_status),
      .o_debug_event     (debug_event)
  );

  pbd_debug_net_props #(
      .GATES(GATES)
  ) props (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_port_rst_n      (i_port_rst_n),
      .checking          (started_r),
      .i_monitor_hit     (i_monitor_hit),
      .i_monitor_stop    (i_monitor_stop),
      .i_command_stop    (i_command_stop),
      .i_command_continue(i_command_continue),
      .i_command_step    (i_command_step),
      .i_step_end        (i_step_end),
      .i_external        (i_external),
      .i_external_enable (i_external_enable),
      .i_event_out_select(i_event_out_select),
      .i_step_gate       (i_step_gate),
      .o_cause           (cause),
      .o_stop            (stop),
      .o_continue        (continue_event),
      .o_step            (step),
      .o_stop_status     (stop_status),
      .o_continue_status (continue_status),
      .o_debug_event     (debug_event)
  );

  // Start with both resets low. The two resets are otherwise free, so the proof also covers the
  // port register leaving reset one edge before the network.
  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n && !i_port_rst_n);
  end

endmodule

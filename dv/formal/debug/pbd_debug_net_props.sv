// Event network properties

`include "pbd_formal_defs.svh"

module pbd_debug_net_props
  import pbd_debug_pkg::*;
#(
    parameter int GATES = NUM_GATES
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_port_rst_n,
    input logic checking,

    input logic [NUM_MONITORS-1:0] i_monitor_hit,
    input logic [NUM_MONITORS-1:0] i_monitor_stop,
    input logic                    i_command_stop,
    input logic                    i_command_continue,
    input logic                    i_command_step,
    input logic                    i_step_end,
    input logic                    i_external,

    input logic                     i_external_enable,
    input logic [EVENT_SOURCES-1:0] i_event_out_select,
    input logic [       GATE_W-1:0] i_step_gate,

    input logic [CAUSE_W-1:0] o_cause,

    input logic [GATES-1:0] o_stop,
    input logic [GATES-1:0] o_continue,
    input logic [GATES-1:0] o_step,
    input logic             o_stop_status,
    input logic             o_continue_status,

    input logic o_debug_event
);

  logic [EVENT_SOURCES-1:0] sources;
  logic [EVENT_SOURCES-1:0] causes;
  logic stop_source;
  logic continue_source;
  logic step_source;
  logic [EVENT_LATENCY-1:0] stop_history_r;
  logic [EVENT_LATENCY-1:0] continue_history_r;
  logic [EVENT_LATENCY-1:0] step_history_r;
  logic [GATE_W-1:0] step_gate_r;
  logic [EVENT_SOURCES-1:0] causes_r;
  logic event_out_r;
  logic stop_due;
  logic continue_due;
  logic step_due;
  logic [GATES-1:0] stop_expected;
  logic [GATES-1:0] continue_expected;
  logic [GATES-1:0] step_expected;

  // Classify the source cycle, a stop wins over a continue or step of the same cycle
  assign sources = {i_step_end, i_external, i_command_stop, i_monitor_hit};
  assign causes = {i_step_end, i_external && i_external_enable, i_command_stop, i_monitor_stop};
  assign stop_source = |causes;
  assign step_source = i_command_step && !stop_source;
  assign continue_source = i_command_continue && !i_command_step && !stop_source;

  // Delay every source by the network latency
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stop_history_r <= '0;
      continue_history_r <= '0;
      step_history_r <= '0;
      step_gate_r <= '0;
      causes_r <= '0;
    end else begin
      stop_history_r <= {stop_history_r[EVENT_LATENCY-2:0], stop_source};
      continue_history_r <= {continue_history_r[EVENT_LATENCY-2:0], continue_source};
      step_history_r <= {step_history_r[EVENT_LATENCY-2:0], step_source};
      causes_r <= causes;

      // Take the step gate in the cycle after the step command, when its register is written
      if (step_history_r[0]) step_gate_r <= i_step_gate;
    end
  end

  // Follow the chip-level event on the port reset
  always_ff @(posedge i_clk) begin
    if (!i_port_rst_n) begin
      event_out_r <= 1'b0;
    end else begin
      event_out_r <= |(sources & i_event_out_select);
    end
  end

  assign stop_due = stop_history_r[EVENT_LATENCY-1];
  assign continue_due = continue_history_r[EVENT_LATENCY-1];
  assign step_due = step_history_r[EVENT_LATENCY-1];

  // Expect every gate to see the event, the chosen gate a step and the others a continue
  always_comb begin
    for (int gate = 0; gate < GATES; gate++) begin
      stop_expected[gate] = stop_due;
      continue_expected[gate] = continue_due || (step_due && step_gate_r != GATE_W'(gate));
      step_expected[gate] = step_due && step_gate_r == GATE_W'(gate);
    end
  end

  // Contract of the debug registers: keep the step gate while a step crosses the network
  `PBD_ASSUME(m_step_gate_kept, !(|step_history_r[EVENT_LATENCY-2:1]) || i_step_gate == step_gate_r)

  // Every gate sees each event exactly EVENT_LATENCY cycles after its source cycle
  `PBD_ASSERT(p_stop_at_gates, o_stop == stop_expected)
  `PBD_ASSERT(p_continue_at_gates, o_continue == continue_expected)
  `PBD_ASSERT(p_step_at_gates, o_step == step_expected)
  `PBD_ASSERT(p_stop_status, o_stop_status == stop_due)
  `PBD_ASSERT(p_continue_status, o_continue_status == (continue_due || step_due))

  // Report the causes and the chip-level event one cycle after the source cycle
  `PBD_ASSERT(p_cause, o_cause == causes_r)
  `PBD_ASSERT(p_debug_event, o_debug_event == event_out_r)

endmodule

// Debug event network

module pbd_debug_net
  import pbd_debug_pkg::*;
#(
    parameter int GATES = NUM_GATES
) (
    input logic i_clk,
    input logic i_rst_n,
    // Port reset of the chip-level event output register
    input logic i_port_rst_n,

    // Sources, each in its source cycle
    input logic [NUM_MONITORS-1:0] i_monitor_hit,
    input logic [NUM_MONITORS-1:0] i_monitor_stop,
    input logic                    i_command_stop,
    input logic                    i_command_continue,
    input logic                    i_command_step,
    input logic                    i_step_end,
    input logic                    i_external,

    // Settings
    input logic                     i_external_enable,
    input logic [EVENT_SOURCES-1:0] i_event_out_select,
    input logic [       GATE_W-1:0] i_step_gate,

    // Stop causes, one cycle after the source cycle
    output logic [CAUSE_W-1:0] o_cause,

    // Events at the gates, EVENT_LATENCY cycles after the source cycle
    output logic [GATES-1:0] o_stop,
    output logic [GATES-1:0] o_continue,
    output logic [GATES-1:0] o_step,
    output logic             o_stop_status,
    output logic             o_continue_status,

    // Chip-level event output
    output logic o_debug_event
);

  localparam int MIDDLE_STAGES = EVENT_LATENCY - 2;

  logic [EVENT_SOURCES-1:0] sources;
  logic [EVENT_SOURCES-1:0] causes;
  logic stop_r[MIDDLE_STAGES+1];
  logic continue_r[MIDDLE_STAGES+1];
  logic step_r[MIDDLE_STAGES+1];
  logic [CAUSE_W-1:0] cause_r;
  logic event_out_r;
  logic [GATES-1:0] stop_gate_r;
  logic [GATES-1:0] continue_gate_r;
  logic [GATES-1:0] step_gate_r;
  logic stop_status_r;
  logic continue_status_r;

  // Gather the sources in the DBG_EVENT_OUT bit order
  assign sources = {i_step_end, i_external, i_command_stop, i_monitor_hit};
  assign causes  = {i_step_end, i_external && i_external_enable, i_command_stop, i_monitor_stop};

  // Merge the sources, a stop cancels a continue or step of the same cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stop_r[0] <= 1'b0;
      continue_r[0] <= 1'b0;
      step_r[0] <= 1'b0;
      cause_r <= '0;
    end else begin
      stop_r[0] <= |causes;
      continue_r[0] <= i_command_continue && !i_command_step && !(|causes);
      step_r[0] <= i_command_step && !(|causes);
      cause_r <= causes;
    end
  end

  // Register the chip-level event on the port reset, so that it is low from the first reset edge
  always_ff @(posedge i_clk) begin
    if (!i_port_rst_n) begin
      event_out_r <= 1'b0;
    end else begin
      event_out_r <= |(sources & i_event_out_select);
    end
  end

  // Carry the events across the instance
  for (genvar stage = 1; stage <= MIDDLE_STAGES; stage++) begin : g_stage
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        stop_r[stage] <= 1'b0;
        continue_r[stage] <= 1'b0;
        step_r[stage] <= 1'b0;
      end else begin
        stop_r[stage] <= stop_r[stage-1];
        continue_r[stage] <= continue_r[stage-1];
        step_r[stage] <= step_r[stage-1];
      end
    end
  end

  // Register the events at every gate, the step only at the chosen one
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stop_gate_r <= '0;
      continue_gate_r <= '0;
      step_gate_r <= '0;
      stop_status_r <= 1'b0;
      continue_status_r <= 1'b0;
    end else begin
      for (int gate = 0; gate < GATES; gate++) begin
        stop_gate_r[gate] <= stop_r[MIDDLE_STAGES];
        continue_gate_r[gate] <= continue_r[MIDDLE_STAGES] ||
            (step_r[MIDDLE_STAGES] && i_step_gate != GATE_W'(gate));
        step_gate_r[gate] <= step_r[MIDDLE_STAGES] && i_step_gate == GATE_W'(gate);
      end
      stop_status_r <= stop_r[MIDDLE_STAGES];
      continue_status_r <= continue_r[MIDDLE_STAGES] || step_r[MIDDLE_STAGES];
    end
  end

  assign o_cause = cause_r;
  assign o_stop = stop_gate_r;
  assign o_continue = continue_gate_r;
  assign o_step = step_gate_r;
  assign o_stop_status = stop_status_r;
  assign o_continue_status = continue_status_r;
  assign o_debug_event = event_out_r;

`ifndef SYNTHESIS
  a_one_kind_at_a_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(stop_r[MIDDLE_STAGES] && (continue_r[MIDDLE_STAGES] || step_r[MIDDLE_STAGES])));

  a_stop_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (|causes) |-> ##EVENT_LATENCY stop_status_r);
`endif

endmodule

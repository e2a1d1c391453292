// Debug unit netlist with the RTL ports

module pbd_debug
  import pbd_pkg::*;
  import pbd_debug_pkg::*;
#(
    parameter int UNGATED = 16
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_port_rst_n,

    input  logic [15:0] i_address,
    input  logic [31:0] i_write_data,
    input  logic [ 3:0] i_strobe,
    input  logic        i_write,
    output logic [31:0] o_read_value,
    output logic        o_read_defined,
    output logic        o_stopped_event,

    input  logic i_debug_event,
    output logic o_debug_event,

    output logic         [NUM_GATES-1:0] o_gate_stop,
    output logic         [NUM_GATES-1:0] o_gate_continue,
    output logic         [NUM_GATES-1:0] o_gate_step,
    output granularity_e                 o_granularity     [NUM_GATES],
    input  logic         [NUM_GATES-1:0] i_gate_closed,
    input  logic         [NUM_GATES-1:0] i_gate_held,
    input  logic         [NUM_GATES-1:0] i_gate_waiting,
    input  logic         [NUM_GATES-1:0] i_gate_passed,
    input  logic         [NUM_GATES-1:0] i_gate_unit_passed,
    input  logic         [NUM_GATES-1:0] i_gate_step_event,
    input  logic         [          1:0] i_links_quiet,
    input  logic         [  UNGATED-1:0] i_ungated_valid,
    input  logic         [NUM_UNITS-1:0] i_unit_idle,
    input  logic         [          7:0] i_unit_state      [NUM_UNITS],

    input logic                                  i_burst_valid,
    input burst_t                                i_burst,
    input detect_t                               i_detect,
    input outcome_t                              i_detect_outcome,
    input coarse_metrics_t                       i_coarse,
    input esn0_metrics_t                         i_esn0,
    input decode_job_t                           i_job,
    input engine_result_t                        i_result               [NUM_ENGINES],
    input logic                                  i_report_data_valid,
    input logic                                  i_report_data_last,
    input logic            [     AXI_DATA_W-1:0] i_report_data,
    input logic                                  i_report_response_valid,
    input logic            [                1:0] i_report_response,
    input logic                                  i_payload_last,
    input logic            [                7:0] i_payload_keep,
    input logic            [      CARRIER_W-1:0] i_payload_carrier,
    input logic            [PAYLOAD_TUSER_W-1:0] i_payload_user,

    input logic                   i_context_release_valid,
    input ctx_t                   i_context_release,
    input time_t                  i_stream_time          [NUM_CARRIERS],
    input logic        [PAGE_W:0] i_pages_in_use,
    input logic                   i_llr_grant_valid,
    input llr_grant_t             i_llr_grant,
    input logic                   i_llr_abort_valid,
    input ctx_t                   i_llr_abort,
    input logic                   i_llr_release_valid    [ NUM_ENGINES],
    input llrbuf_t                i_llr_release_buffer   [ NUM_ENGINES],
    input engine_job_t            i_engine_job           [ NUM_ENGINES],
    input logic                   i_paybuf_release_valid,
    input paybuf_t                i_paybuf_release,

    input  logic [                5:0] i_timeplan_carrier,
    input  logic [                3:0] i_ingest_carrier  [   NUM_CARRIERS],
    output ctx_t                       o_read_index,
    input  logic [                7:0] i_context_pages,
    input  logic [NUM_LLR_BUFFERS-1:0] i_queue_valid,
    input  ctx_t                       i_queue_ctx       [NUM_LLR_BUFFERS]
);

  // The layout has the ungated streams of pbd_top. Tie those that the bench lacks low.
  localparam int NETLIST_UNGATED = 19;
  localparam int GRANULARITY_W = $bits(granularity_e);

  // The netlist packs each unpacked array with element 0 in the top bits
  logic [NUM_GATES*GRANULARITY_W-1:0] granularity;
  logic [NUM_UNITS*8-1:0] unit_state;
  logic [NUM_ENGINES*$bits(engine_result_t)-1:0] result;
  logic [NUM_CARRIERS*$bits(time_t)-1:0] stream_time;
  logic [NUM_ENGINES-1:0] llr_release_valid;
  logic [NUM_ENGINES*$bits(llrbuf_t)-1:0] llr_release_buffer;
  logic [NUM_ENGINES*$bits(engine_job_t)-1:0] engine_job;
  logic [NUM_CARRIERS*4-1:0] ingest_carrier;
  logic [NUM_LLR_BUFFERS*$bits(ctx_t)-1:0] queue_ctx;
  logic [NETLIST_UNGATED-1:0] ungated_valid;

  assign ungated_valid = NETLIST_UNGATED'(i_ungated_valid);

  for (genvar gate = 0; gate < NUM_GATES; gate++) begin : g_gate
    localparam int BIT = NUM_GATES - 1 - gate;
    assign o_granularity[gate] = granularity_e'(granularity[BIT*GRANULARITY_W+:GRANULARITY_W]);
  end

  for (genvar unit = 0; unit < NUM_UNITS; unit++) begin : g_unit
    localparam int BIT = NUM_UNITS - 1 - unit;
    assign unit_state[BIT*8+:8] = i_unit_state[unit];
  end

  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_engine
    localparam int BIT = NUM_ENGINES - 1 - engine;
    assign result[BIT*$bits(engine_result_t)+:$bits(engine_result_t)] = i_result[engine];
    assign llr_release_valid[BIT] = i_llr_release_valid[engine];
    assign llr_release_buffer[BIT*$bits(llrbuf_t)+:$bits(llrbuf_t)] = i_llr_release_buffer[engine];
    assign engine_job[BIT*$bits(engine_job_t)+:$bits(engine_job_t)] = i_engine_job[engine];
  end

  for (genvar carrier = 0; carrier < NUM_CARRIERS; carrier++) begin : g_carrier
    localparam int BIT = NUM_CARRIERS - 1 - carrier;
    assign stream_time[BIT*$bits(time_t)+:$bits(time_t)] = i_stream_time[carrier];
    assign ingest_carrier[BIT*4+:4] = i_ingest_carrier[carrier];
  end

  for (genvar slot = 0; slot < NUM_LLR_BUFFERS; slot++) begin : g_slot
    localparam int BIT = NUM_LLR_BUFFERS - 1 - slot;
    assign queue_ctx[BIT*$bits(ctx_t)+:$bits(ctx_t)] = i_queue_ctx[slot];
  end

  pbd_debug_netlist netlist (
      .i_clk                  (i_clk),
      .i_rst_n                (i_rst_n),
      .i_port_rst_n           (i_port_rst_n),
      .i_address              (i_address),
      .i_write_data           (i_write_data),
      .i_strobe               (i_strobe),
      .i_write                (i_write),
      .o_read_value           (o_read_value),
      .o_read_defined         (o_read_defined),
      .o_stopped_event        (o_stopped_event),
      .i_debug_event          (i_debug_event),
      .o_debug_event          (o_debug_event),
      .o_gate_stop            (o_gate_stop),
      .o_gate_continue        (o_gate_continue),
      .o_gate_step            (o_gate_step),
      .o_granularity          (granularity),
      .i_gate_closed          (i_gate_closed),
      .i_gate_held            (i_gate_held),
      .i_gate_waiting         (i_gate_waiting),
      .i_gate_passed          (i_gate_passed),
      .i_gate_unit_passed     (i_gate_unit_passed),
      .i_gate_step_event      (i_gate_step_event),
      .i_links_quiet          (i_links_quiet),
      .i_ungated_valid        (ungated_valid),
      .i_unit_idle            (i_unit_idle),
      .i_unit_state           (unit_state),
      .i_burst_valid          (i_burst_valid),
      .i_burst                (i_burst),
      .i_detect               (i_detect),
      .i_detect_outcome       (i_detect_outcome),
      .i_coarse               (i_coarse),
      .i_esn0                 (i_esn0),
      .i_job                  (i_job),
      .i_result               (result),
      .i_report_data_valid    (i_report_data_valid),
      .i_report_data_last     (i_report_data_last),
      .i_report_data          (i_report_data),
      .i_report_response_valid(i_report_response_valid),
      .i_report_response      (i_report_response),
      .i_payload_last         (i_payload_last),
      .i_payload_keep         (i_payload_keep),
      .i_payload_carrier      (i_payload_carrier),
      .i_payload_user         (i_payload_user),
      .i_context_release_valid(i_context_release_valid),
      .i_context_release      (i_context_release),
      .i_stream_time          (stream_time),
      .i_pages_in_use         (i_pages_in_use),
      .i_llr_grant_valid      (i_llr_grant_valid),
      .i_llr_grant            (i_llr_grant),
      .i_llr_abort_valid      (i_llr_abort_valid),
      .i_llr_abort            (i_llr_abort),
      .i_llr_release_valid    (llr_release_valid),
      .i_llr_release_buffer   (llr_release_buffer),
      .i_engine_job           (engine_job),
      .i_paybuf_release_valid (i_paybuf_release_valid),
      .i_paybuf_release       (i_paybuf_release),
      .i_timeplan_carrier     (i_timeplan_carrier),
      .i_ingest_carrier       (ingest_carrier),
      .o_read_index           (o_read_index),
      .i_context_pages        (i_context_pages),
      .i_queue_valid          (i_queue_valid),
      .i_queue_ctx            (queue_ctx)
  );

endmodule

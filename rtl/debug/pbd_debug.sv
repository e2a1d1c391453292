// Debug run control

module pbd_debug
  import pbd_pkg::*;
  import pbd_debug_pkg::*;
#(
    parameter int UNGATED = 16
) (
    input logic i_clk,
    input logic i_rst_n,
    // Port reset of the chip-level event output register
    input logic i_port_rst_n,

    // Register window, held from the first access cycle, written in the completing cycle
    input  logic [15:0] i_address,
    input  logic [31:0] i_write_data,
    input  logic [ 3:0] i_strobe,
    input  logic        i_write,
    output logic [31:0] o_read_value,
    output logic        o_read_defined,
    output logic        o_stopped_event,

    // Chip-level events
    input  logic i_debug_event,
    output logic o_debug_event,

    // Stop gates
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

    // Monitored streams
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

    // State seen by the readout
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

    // State brought out by the units
    input  logic [                5:0] i_timeplan_carrier,
    input  logic [                3:0] i_ingest_carrier  [   NUM_CARRIERS],
    output ctx_t                       o_read_index,
    input  logic [                7:0] i_context_pages,
    input  logic [NUM_LLR_BUFFERS-1:0] i_queue_valid,
    input  ctx_t                       i_queue_ctx       [NUM_LLR_BUFFERS]
);

  localparam int STEP_GATE_MAX = NUM_GATES - 1;

  // Registers
  logic external_enable_r;
  logic [GATE_W-1:0] step_gate_r;
  logic [CAUSE_W-1:0] cause_r, cause_nxt;
  logic [EVENT_SOURCES-1:0] event_out_select_r;
  logic [31:0] step_count_r;
  logic [31:0] pass_count_r;
  logic [NUM_GATES-1:0] unit_passed_r;
  granularity_e granularity_r[NUM_GATES];
  monitor_config_t monitor_config_r[NUM_MONITORS];
  logic [2:0] read_object_r;
  logic [CTX_W-1:0] read_index_r;

  // Run state
  logic stop_in_force_r;
  logic [QUIET_W-1:0] quiet_count_r;
  logic settled;
  logic stopped;
  logic stopped_r;
  logic stopped_event_r;
  logic [NUM_ENGINES-1:0] engine_settled;
  logic [7:0] unit_state_r[NUM_UNITS];
  logic state_moved;

  // Events, each registered once before the network
  logic command_write;
  logic command_stop;
  logic command_continue;
  logic command_step;
  logic command_stop_r;
  logic command_continue_r;
  logic command_step_r;
  logic step_end_r;
  logic external_r;
  logic [CAUSE_W-1:0] cause_event;
  logic stop_status;
  logic continue_status;
  logic [NUM_MONITORS-1:0] monitor_hit;
  logic [NUM_MONITORS-1:0] monitor_stop;
  logic [31:0] monitor_hits[NUM_MONITORS];
  logic monitor_clear[NUM_MONITORS];
  logic [READ_OBJECT_W-1:0] read_data;
  logic result_passed[NUM_ENGINES];
  logic engine_job_passed[NUM_ENGINES];

  // Register reads
  logic [15:0] read_address_r;
  logic [31:0] read_value;
  logic read_defined;
  logic [31:0] read_value_r;
  logic read_defined_r;

  // Decode the commands of a DBG_CTRL write
  assign command_write = i_write && i_address == ADDR_DBG_CTRL && i_strobe[0];
  assign command_stop = command_write && i_write_data[CTRL_STOP];
  assign command_step = command_write && i_write_data[CTRL_STEP] && !i_write_data[CTRL_STOP];
  assign command_continue = command_write && i_write_data[CTRL_CONTINUE] &&
      !i_write_data[CTRL_STOP] && !i_write_data[CTRL_STEP];

  // Register every source ahead of the network
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      command_stop_r <= 1'b0;
      command_continue_r <= 1'b0;
      command_step_r <= 1'b0;
      step_end_r <= 1'b0;
      external_r <= 1'b0;
    end else begin
      command_stop_r <= command_stop;
      command_continue_r <= command_continue;
      command_step_r <= command_step;
      step_end_r <= |i_gate_step_event;
      external_r <= i_debug_event;
    end
  end

  pbd_debug_net u_net (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_port_rst_n      (i_port_rst_n),
      .i_monitor_hit     (monitor_hit),
      .i_monitor_stop    (monitor_stop),
      .i_command_stop    (command_stop_r),
      .i_command_continue(command_continue_r),
      .i_command_step    (command_step_r),
      .i_step_end        (step_end_r),
      .i_external        (external_r),
      .i_external_enable (external_enable_r),
      .i_event_out_select(event_out_select_r),
      .i_step_gate       (step_gate_r),
      .o_cause           (cause_event),
      .o_stop            (o_gate_stop),
      .o_continue        (o_gate_continue),
      .o_step            (o_gate_step),
      .o_stop_status     (stop_status),
      .o_continue_status (continue_status),
      .o_debug_event     (o_debug_event)
  );

  // Take the handshakes of the monitored streams at their gates
  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_passed
    assign result_passed[engine] = i_gate_passed[GATE_RESULT+engine];
    assign engine_job_passed[engine] = i_gate_passed[GATE_ENGINE_JOB+engine];
  end

  // Clear a monitor's hit count on any write to it
  for (genvar monitor = 0; monitor < NUM_MONITORS; monitor++) begin : g_clear
    assign monitor_clear[monitor] = i_write &&
        i_address == ADDR_MON_BASE + 16'(32 * monitor) + 16'h0010;
  end

  pbd_debug_monitors u_monitors (
      .i_clk                  (i_clk),
      .i_rst_n                (i_rst_n),
      .i_config               (monitor_config_r),
      .i_clear_hits           (monitor_clear),
      .i_burst_valid          (i_burst_valid),
      .i_burst                (i_burst),
      .i_detect_valid         (i_gate_passed[GATE_DETECT_RESULT]),
      .i_detect               (i_detect),
      .i_detect_outcome_valid (i_gate_passed[GATE_OUTCOME+2]),
      .i_detect_outcome       (i_detect_outcome),
      .i_coarse_valid         (i_gate_passed[GATE_COARSE_METRICS]),
      .i_coarse               (i_coarse),
      .i_esn0_valid           (i_gate_passed[GATE_DEMAP_ESN0]),
      .i_esn0                 (i_esn0),
      .i_job_valid            (i_gate_passed[GATE_DECODE_JOB]),
      .i_job                  (i_job),
      .i_result_valid         (result_passed),
      .i_result               (i_result),
      .i_report_data_valid    (i_report_data_valid),
      .i_report_data_last     (i_report_data_last),
      .i_report_data          (i_report_data),
      .i_report_response_valid(i_report_response_valid),
      .i_report_response      (i_report_response),
      .i_payload_valid        (i_gate_passed[GATE_PAYLOAD_OUT]),
      .i_payload_last         (i_payload_last),
      .i_payload_keep         (i_payload_keep),
      .i_payload_carrier      (i_payload_carrier),
      .i_payload_user         (i_payload_user),
      .o_hit                  (monitor_hit),
      .o_stop                 (monitor_stop),
      .o_hits                 (monitor_hits)
  );

  pbd_debug_readout u_readout (
      .i_clk                  (i_clk),
      .i_rst_n                (i_rst_n),
      .i_object               (read_object_r),
      .i_index                (read_index_r),
      .o_data                 (read_data),
      .i_burst_valid          (i_burst_valid),
      .i_burst                (i_burst),
      .i_context_release_valid(i_context_release_valid),
      .i_context_release      (i_context_release),
      .i_stream_time          (i_stream_time),
      .i_pages_in_use         (i_pages_in_use),
      .i_llr_grant_valid      (i_llr_grant_valid),
      .i_llr_grant            (i_llr_grant),
      .i_llr_abort_valid      (i_llr_abort_valid),
      .i_llr_abort            (i_llr_abort),
      .i_llr_release_valid    (i_llr_release_valid),
      .i_llr_release_buffer   (i_llr_release_buffer),
      .i_job_valid            (i_gate_passed[GATE_DECODE_JOB]),
      .i_engine_job_valid     (engine_job_passed),
      .i_engine_job           (i_engine_job),
      .i_result_valid         (result_passed),
      .i_result               (i_result),
      .i_paybuf_release_valid (i_paybuf_release_valid),
      .i_paybuf_release       (i_paybuf_release),
      .i_unit_idle            (i_unit_idle),
      .i_unit_state           (i_unit_state),
      .i_timeplan_carrier     (i_timeplan_carrier),
      .i_ingest_carrier       (i_ingest_carrier),
      .i_context_pages        (i_context_pages),
      .i_queue_valid          (i_queue_valid),
      .i_queue_ctx            (i_queue_ctx)
  );

  assign o_read_index = read_index_r;

  // Treat an engine as settled when idle or held at its output gates
  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_engine
    assign engine_settled[engine] = i_unit_idle[11+engine] ||
        i_gate_held[GATE_HARD+engine] || i_gate_held[GATE_RESULT+engine];
  end

  // Watch the main state register of every unit that has one
  function automatic logic [7:0] watched_bits(input int unit);
    return unit == UNIT_INGEST ? ~INGEST_TIME_BITS : 8'hff;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unit = 0; unit < NUM_UNITS; unit++) unit_state_r[unit] <= '0;
    end else begin
      unit_state_r <= i_unit_state;
    end
  end

  always_comb begin
    state_moved = 1'b0;
    for (int unit = 0; unit < NUM_UNITS; unit++) begin
      if (((unit_state_r[unit] ^ i_unit_state[unit]) & watched_bits(unit)) != 8'd0) begin
        state_moved = 1'b1;
      end
    end
  end

  // Count quiet cycles while every gate is closed and nothing drains. A gate that still offers a
  // beat its consumer does not take counts as closed, because that consumer waits on another
  // closed gate.
  assign settled = stop_in_force_r && (&(i_gate_closed | i_gate_waiting)) &&
      !(|i_gate_passed) && (&engine_settled) && (&i_links_quiet) && !(|i_ungated_valid) &&
      !state_moved && !stop_status && !continue_status;
  assign stopped = settled && (quiet_count_r == QUIET_W'(QUIET_CYCLES));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stop_in_force_r <= 1'b0;
      quiet_count_r <= '0;
      stopped_r <= 1'b0;
      stopped_event_r <= 1'b0;
    end else begin
      if (stop_status) stop_in_force_r <= 1'b1;
      else if (continue_status) stop_in_force_r <= 1'b0;
      if (!settled) quiet_count_r <= '0;
      else if (!stopped) quiet_count_r <= quiet_count_r + 1'b1;
      stopped_r <= stopped;
      stopped_event_r <= stopped && !stopped_r;
    end
  end

  assign o_stopped_event = stopped_event_r;

  // Keep the causes, a new cause wins over a clearing write
  always_comb begin
    cause_nxt = cause_r;
    if (i_write && i_address == ADDR_DBG_STATUS && i_strobe[1]) begin
      cause_nxt = cause_r & ~i_write_data[STATUS_CAUSE+:CAUSE_W];
    end
    cause_nxt = cause_nxt | cause_event;
  end

  // Count passes from a registered copy of the flags. The payload gate forms its flag from
  // m_axis_payload_tready, and the gate select and counter enable do not fit behind that port.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      unit_passed_r <= '0;
    end else begin
      unit_passed_r <= i_gate_unit_passed;
    end
  end

  // Write the registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      external_enable_r <= 1'b0;
      step_gate_r <= '0;
      cause_r <= '0;
      event_out_select_r <= '0;
      step_count_r <= '0;
      pass_count_r <= '0;
      read_object_r <= '0;
      read_index_r <= '0;
      for (int gate = 0; gate < NUM_GATES; gate++) granularity_r[gate] <= GRAN_ELEMENT;
      for (int monitor = 0; monitor < NUM_MONITORS; monitor++) monitor_config_r[monitor] <= '0;
    end else begin
      cause_r <= cause_nxt;
      if (step_end_r) step_count_r <= step_count_r + 1'b1;
      if (unit_passed_r[step_gate_r]) pass_count_r <= pass_count_r + 1'b1;

      if (i_write) begin
        case (i_address)
          ADDR_DBG_CTRL: begin
            if (i_strobe[1]) external_enable_r <= i_write_data[CTRL_EXT_STOP_ENABLE];
            if (i_strobe[2]) begin
              step_gate_r <= (i_write_data[CTRL_STEP_GATE+:GATE_W] > GATE_W'(STEP_GATE_MAX)) ?
                  GATE_W'(STEP_GATE_MAX) : i_write_data[CTRL_STEP_GATE+:GATE_W];
            end
          end
          ADDR_DBG_EVENT_OUT: begin
            if (i_strobe[0]) event_out_select_r <= i_write_data[EVENT_SOURCES-1:0];
          end
          ADDR_DBG_STEP_COUNT: step_count_r <= '0;
          ADDR_DBG_PASS_COUNT: pass_count_r <= '0;
          ADDR_DBG_READ_SELECT: begin
            if (i_strobe[0]) read_object_r <= i_write_data[2:0];
            if (i_strobe[1]) read_index_r <= i_write_data[8+:CTX_W];
          end
          default: begin
            // Granularity fields, a value of 3 stores element
            for (int gate = 0; gate < NUM_GATES; gate++) begin
              if (i_address == ADDR_DBG_GRANULARITY + 16'(4 * (gate / 16)) &&
                  i_strobe[(gate % 16) / 4]) begin
                case (i_write_data[2*(gate%16)+:2])
                  2'd1: granularity_r[gate] <= GRAN_BURST;
                  2'd2: granularity_r[gate] <= GRAN_TRANSACTION;
                  default: granularity_r[gate] <= GRAN_ELEMENT;
                endcase
              end
            end
            for (int monitor = 0; monitor < NUM_MONITORS; monitor++) begin
              if (i_address == ADDR_MON_BASE + 16'(32 * monitor)) begin
                if (i_strobe[0]) begin
                  monitor_config_r[monitor].enable <= i_write_data[MON_CTRL_ENABLE];
                  monitor_config_r[monitor].source <= i_write_data[MON_CTRL_SOURCE+:3];
                end
                if (i_strobe[1]) begin
                  monitor_config_r[monitor].stop <= i_write_data[MON_CTRL_STOP];
                  case (i_write_data[MON_CTRL_METRIC_MODE+:2])
                    2'd1: monitor_config_r[monitor].metric_mode <= METRIC_AT_LEAST;
                    2'd2: monitor_config_r[monitor].metric_mode <= METRIC_BELOW;
                    default: monitor_config_r[monitor].metric_mode <= METRIC_IGNORE;
                  endcase
                end
              end
              if (i_address == ADDR_MON_BASE + 16'(32 * monitor) + 16'h0004) begin
                if (i_strobe[0]) begin
                  monitor_config_r[monitor].carrier <= i_write_data[2:0];
                  monitor_config_r[monitor].carrier_mask <= i_write_data[6:4];
                end
                if (i_strobe[1]) begin
                  monitor_config_r[monitor].status <= i_write_data[11:8];
                  monitor_config_r[monitor].status_mask <= i_write_data[15:12];
                end
              end
              if (i_address == ADDR_MON_BASE + 16'(32 * monitor) + 16'h0008) begin
                if (i_strobe[0]) monitor_config_r[monitor].tag[7:0] <= i_write_data[7:0];
                if (i_strobe[1]) monitor_config_r[monitor].tag[15:8] <= i_write_data[15:8];
                if (i_strobe[2]) monitor_config_r[monitor].tag_mask[7:0] <= i_write_data[23:16];
                if (i_strobe[3]) monitor_config_r[monitor].tag_mask[15:8] <= i_write_data[31:24];
              end
              if (i_address == ADDR_MON_BASE + 16'(32 * monitor) + 16'h000C) begin
                for (int lane = 0; lane < 4; lane++) begin
                  if (i_strobe[lane]) begin
                    monitor_config_r[monitor].threshold[8*lane+:8] <= i_write_data[8*lane+:8];
                  end
                end
              end
            end
          end
        endcase
      end
    end
  end

  // Take the address into a register, then decode it and register the value. Both stages run
  // every cycle, so the value follows the address two cycles later.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_address_r <= '0;
      read_value_r   <= '0;
      read_defined_r <= 1'b0;
    end else begin
      read_address_r <= i_address;
      read_value_r   <= read_value;
      read_defined_r <= read_defined;
    end
  end

  assign o_read_value   = read_value_r;
  assign o_read_defined = read_defined_r;

  // Decode the address and select the read value
  always_comb begin
    read_value   = '0;
    read_defined = 1'b1;
    case (read_address_r)
      ADDR_DBG_CTRL: begin
        read_value[CTRL_EXT_STOP_ENABLE]   = external_enable_r;
        read_value[CTRL_STEP_GATE+:GATE_W] = step_gate_r;
      end
      ADDR_DBG_STATUS: begin
        read_value[STATUS_STOPPED] = stopped_r;
        read_value[STATUS_STOP_PENDING] = stop_in_force_r && !stopped_r;
        read_value[STATUS_CAUSE+:CAUSE_W] = cause_r;
      end
      ADDR_DBG_EVENT_OUT:  read_value[EVENT_SOURCES-1:0] = event_out_select_r;
      ADDR_DBG_STEP_COUNT: read_value = step_count_r;
      ADDR_DBG_PASS_COUNT: read_value = pass_count_r;
      ADDR_DBG_READ_SELECT: begin
        read_value[2:0] = read_object_r;
        read_value[8+:CTX_W] = read_index_r;
      end
      default: begin
        read_defined = 1'b0;
        if (read_address_r[1:0] == 2'b00) begin
          for (int word = 0; word < GATE_STOPPED_WORDS; word++) begin
            if (read_address_r == ADDR_DBG_GATE_STOPPED + 16'(4 * word)) begin
              read_defined = 1'b1;
              for (int bit_index = 0; bit_index < 32; bit_index++) begin
                if (32 * word + bit_index < NUM_GATES) begin
                  read_value[bit_index] = i_gate_closed[32*word+bit_index];
                end
              end
            end
          end
          for (int word = 0; word < GRANULARITY_WORDS; word++) begin
            if (read_address_r == ADDR_DBG_GRANULARITY + 16'(4 * word)) begin
              read_defined = 1'b1;
              for (int field = 0; field < 16; field++) begin
                if (16 * word + field < NUM_GATES) begin
                  read_value[2*field+:2] = granularity_r[16*word+field];
                end
              end
            end
          end
          for (int monitor = 0; monitor < NUM_MONITORS; monitor++) begin
            if (read_address_r[15:5] == ADDR_MON_BASE[15:5] + 11'(monitor)) begin
              case (read_address_r[4:2])
                3'd0: begin
                  read_defined = 1'b1;
                  read_value[MON_CTRL_ENABLE] = monitor_config_r[monitor].enable;
                  read_value[MON_CTRL_SOURCE+:3] = monitor_config_r[monitor].source;
                  read_value[MON_CTRL_METRIC_MODE+:2] = monitor_config_r[monitor].metric_mode;
                  read_value[MON_CTRL_STOP] = monitor_config_r[monitor].stop;
                end
                3'd1: begin
                  read_defined = 1'b1;
                  read_value[2:0] = monitor_config_r[monitor].carrier;
                  read_value[6:4] = monitor_config_r[monitor].carrier_mask;
                  read_value[11:8] = monitor_config_r[monitor].status;
                  read_value[15:12] = monitor_config_r[monitor].status_mask;
                end
                3'd2: begin
                  read_defined = 1'b1;
                  read_value = {monitor_config_r[monitor].tag_mask, monitor_config_r[monitor].tag};
                end
                3'd3: begin
                  read_defined = 1'b1;
                  read_value   = monitor_config_r[monitor].threshold;
                end
                3'd4: begin
                  read_defined = 1'b1;
                  read_value   = monitor_hits[monitor];
                end
                default: ;
              endcase
            end
          end
          if (read_address_r[15:5] == ADDR_DBG_READ_DATA[15:5]) begin
            read_defined = 1'b1;
            read_value   = read_data[32*read_address_r[4:2]+:32];
          end
        end
      end
    endcase
  end

  for (genvar gate = 0; gate < NUM_GATES; gate++) begin : g_granularity
    assign o_granularity[gate] = granularity_r[gate];
  end

`ifndef SYNTHESIS
  a_stopped_gates_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    stopped |-> &(i_gate_closed | i_gate_waiting));

  a_stopped_in_force :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stopped |-> stop_in_force_r);

  a_step_gate_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(step_gate_r) < NUM_GATES);
`endif

endmodule

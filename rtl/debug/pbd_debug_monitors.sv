// Debug monitors and their beats

module pbd_debug_monitors
  import pbd_pkg::*;
  import pbd_debug_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input monitor_config_t i_config    [NUM_MONITORS],
    input logic            i_clear_hits[NUM_MONITORS],

    // Monitors read only a few fields of each beat
    /* verilator lint_off UNUSEDSIGNAL */
    // Burst contexts at acceptance
    input logic   i_burst_valid,
    input burst_t i_burst,

    // Streams at their consumer side
    input logic            i_detect_valid,
    input detect_t         i_detect,
    input logic            i_detect_outcome_valid,
    input outcome_t        i_detect_outcome,
    input logic            i_coarse_valid,
    input coarse_metrics_t i_coarse,
    input logic            i_esn0_valid,
    input esn0_metrics_t   i_esn0,
    input logic            i_job_valid,
    input decode_job_t     i_job,
    input logic            i_result_valid        [NUM_ENGINES],
    input engine_result_t  i_result              [NUM_ENGINES],

    // Report write data and responses on the link side
    input logic                  i_report_data_valid,
    input logic                  i_report_data_last,
    input logic [AXI_DATA_W-1:0] i_report_data,
    input logic                  i_report_response_valid,
    input logic [           1:0] i_report_response,

    // Payload beats on the link side
    input logic                       i_payload_valid,
    input logic                       i_payload_last,
    input logic [                7:0] i_payload_keep,
    input logic [      CARRIER_W-1:0] i_payload_carrier,
    input logic [PAYLOAD_TUSER_W-1:0] i_payload_user,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic [NUM_MONITORS-1:0] o_hit,
    output logic [NUM_MONITORS-1:0] o_stop,
    output logic [            31:0] o_hits[NUM_MONITORS]
);

  localparam int REPORT_DEPTH = 8;
  localparam logic [MON_BEATS-1:0][2:0] BEAT_SOURCE = {
    3'(MON_SOURCE_PAYLOAD),
    3'(MON_SOURCE_REPORT),
    3'(MON_SOURCE_RESULT),
    3'(MON_SOURCE_RESULT),
    3'(MON_SOURCE_DECODE_JOB),
    3'(MON_SOURCE_ESN0),
    3'(MON_SOURCE_COARSE),
    3'(MON_SOURCE_DETECT),
    3'(MON_SOURCE_DETECT)
  };

  typedef struct packed {
    carrier_t carrier;
    logic [15:0] tag;
    logic [3:0] status;
    logic [31:0] latency;
  } report_fields_t;

  carrier_t context_carrier_r[NUM_CONTEXTS];
  logic [15:0] context_tag_r[NUM_CONTEXTS];
  monitor_beat_t beat[MON_BEATS];
  logic report_first_r;
  carrier_t report_carrier_r;
  logic [15:0] report_tag_r;
  logic [3:0] report_status_r;
  report_fields_t report_push;
  report_fields_t report_head;
  logic report_push_ready;
  logic report_head_valid;
  logic [$clog2(REPORT_DEPTH+1)-1:0] report_count;
  logic [15:0] payload_bytes_r;
  logic [3:0] keep_bytes;

  // Registered copies of the observed streams, of which the monitors read only a few fields
  /* verilator lint_off UNUSEDSIGNAL */
  logic burst_valid_r;
  burst_t burst_r;
  logic detect_valid_r;
  detect_t detect_r;
  logic detect_outcome_valid_r;
  outcome_t detect_outcome_r;
  logic coarse_valid_r;
  coarse_metrics_t coarse_r;
  logic esn0_valid_r;
  esn0_metrics_t esn0_r;
  logic job_valid_r;
  decode_job_t job_r;
  logic result_valid_r[NUM_ENGINES];
  engine_result_t result_r[NUM_ENGINES];
  logic report_data_valid_r;
  logic report_data_last_r;
  logic [AXI_DATA_W-1:0] report_data_r;
  logic report_response_valid_r;
  logic [1:0] report_response_r;
  logic payload_valid_r;
  logic payload_last_r;
  logic [7:0] payload_keep_r;
  carrier_t payload_carrier_r;
  logic [PAYLOAD_TUSER_W-1:0] payload_user_r;
  /* verilator lint_on UNUSEDSIGNAL */

  // Take every observed beat into a register before it is compared. A hit then reaches the
  // network one cycle after its handshake, and that cycle is part of the specified latency.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      burst_valid_r <= 1'b0;
      detect_valid_r <= 1'b0;
      detect_outcome_valid_r <= 1'b0;
      coarse_valid_r <= 1'b0;
      esn0_valid_r <= 1'b0;
      job_valid_r <= 1'b0;
      report_data_valid_r <= 1'b0;
      report_response_valid_r <= 1'b0;
      payload_valid_r <= 1'b0;
      for (int engine = 0; engine < NUM_ENGINES; engine++) result_valid_r[engine] <= 1'b0;
    end else begin
      burst_valid_r <= i_burst_valid;
      detect_valid_r <= i_detect_valid;
      detect_outcome_valid_r <= i_detect_outcome_valid;
      coarse_valid_r <= i_coarse_valid;
      esn0_valid_r <= i_esn0_valid;
      job_valid_r <= i_job_valid;
      report_data_valid_r <= i_report_data_valid;
      report_response_valid_r <= i_report_response_valid;
      payload_valid_r <= i_payload_valid;
      for (int engine = 0; engine < NUM_ENGINES; engine++) begin
        result_valid_r[engine] <= i_result_valid[engine];
      end
    end
  end

  // Copy the fields without a reset, because they are read only beside their valid
  always_ff @(posedge i_clk) begin
    burst_r <= i_burst;
    detect_r <= i_detect;
    detect_outcome_r <= i_detect_outcome;
    coarse_r <= i_coarse;
    esn0_r <= i_esn0;
    job_r <= i_job;
    result_r <= i_result;
    report_data_last_r <= i_report_data_last;
    report_data_r <= i_report_data;
    report_response_r <= i_report_response;
    payload_last_r <= i_payload_last;
    payload_keep_r <= i_payload_keep;
    payload_carrier_r <= i_payload_carrier;
    payload_user_r <= i_payload_user;
  end

  // Copy carrier and tag of every accepted burst
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int context_index = 0; context_index < NUM_CONTEXTS; context_index++) begin
        context_carrier_r[context_index] <= '0;
        context_tag_r[context_index] <= '0;
      end
    end else if (burst_valid_r) begin
      context_carrier_r[burst_r.ctx] <= burst_r.carrier;
      context_tag_r[burst_r.ctx] <= burst_r.tag;
    end
  end

  // Form one beat from a context and its fields
  function automatic monitor_beat_t context_beat(
      input logic valid, input ctx_t ctx, input carrier_t carrier, input logic [15:0] tag,
      input logic [3:0] status, input logic signed [31:0] metric);
    monitor_beat_t result;
    result.valid = valid;
    result.has_ctx = 1'b1;
    result.ctx = ctx;
    result.carrier = carrier;
    result.tag = tag;
    result.status = status;
    result.metric = metric;
    return result;
  endfunction

  // Gather the beats of every source
  always_comb begin
    beat[0] = context_beat(
      detect_valid_r,
      detect_r.ctx,
      context_carrier_r[detect_r.ctx],
      context_tag_r[detect_r.ctx],
      4'(STATUS_CRC_PASS),
      32'(detect_r.metric)
    );
    beat[1] = context_beat(
      detect_outcome_valid_r && detect_outcome_r.status == STATUS_NO_DETECT,
      detect_outcome_r.ctx,
      detect_outcome_r.carrier,
      detect_outcome_r.tag,
      4'(STATUS_NO_DETECT),
      '0
    );
    beat[2] = context_beat(
      coarse_valid_r,
      coarse_r.ctx,
      context_carrier_r[coarse_r.ctx],
      context_tag_r[coarse_r.ctx],
      '0,
      coarse_r.frequency_offset
    );
    beat[3] = context_beat(
      esn0_valid_r,
      esn0_r.ctx,
      context_carrier_r[esn0_r.ctx],
      context_tag_r[esn0_r.ctx],
      '0,
      32'(esn0_r.esn0_db)
    );
    beat[4] = context_beat(job_valid_r, job_r.ctx, job_r.carrier, context_tag_r[job_r.ctx], '0,
                           32'(job_r.code.e_bits));
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      beat[5+engine] = context_beat(
        result_valid_r[engine],
        result_r[engine].ctx,
        context_carrier_r[result_r[engine].ctx],
        context_tag_r[result_r[engine].ctx],
        {
          3'd0, !result_r[engine].converged
        },
        32'(result_r[engine].iterations)
      );
    end
    beat[7] = context_beat(
      report_response_valid_r && report_response_r == 2'b00 && report_head_valid,
      '0,
      report_head.carrier,
      report_head.tag,
      report_head.status,
      report_head.latency
    );
    beat[7].has_ctx = 1'b0;
    beat[8] = context_beat(
      payload_valid_r && payload_last_r,
      '0,
      payload_carrier_r,
      payload_user_r[15:0],
      '0,
      32'(payload_bytes_r) + 32'(keep_bytes)
    );
    beat[8].has_ctx = 1'b0;
  end

  // Keep the fields of each report from its data until its response
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      report_first_r <= 1'b1;
      report_carrier_r <= '0;
      report_tag_r <= '0;
      report_status_r <= '0;
    end else if (report_data_valid_r) begin
      report_first_r <= report_data_last_r;
      if (report_first_r) begin
        report_status_r  <= report_data_r[11:8];
        report_carrier_r <= report_data_r[18:16];
        report_tag_r     <= report_data_r[47:32];
      end
    end
  end

  assign report_push = '{
          carrier: report_carrier_r,
          tag: report_tag_r,
          status: report_status_r,
          latency: report_data_r[95:64]
      };

  pbd_fifo #(
      .WIDTH($bits(report_fields_t)),
      .DEPTH(REPORT_DEPTH)
  ) u_report_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_valid(report_data_valid_r && report_data_last_r && !report_first_r),
      .o_ready(report_push_ready),
      .i_data (report_push),
      .o_valid(report_head_valid),
      .i_ready(report_response_valid_r),
      .o_data (report_head),
      .o_count(report_count)
  );

  // Count payload bytes up to the last beat
  always_comb begin
    keep_bytes = '0;
    for (int lane = 0; lane < 8; lane++) keep_bytes = keep_bytes + 4'(payload_keep_r[lane]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      payload_bytes_r <= '0;
    end else if (payload_valid_r) begin
      payload_bytes_r <= payload_last_r ? '0 : payload_bytes_r + 16'(keep_bytes);
    end
  end

  for (genvar monitor = 0; monitor < NUM_MONITORS; monitor++) begin : g_monitor
    pbd_debug_monitor #(
        .BEATS      (MON_BEATS),
        .BEAT_SOURCE(BEAT_SOURCE)
    ) u_monitor (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_config    (i_config[monitor]),
        .i_beat      (beat),
        .i_clear_hits(i_clear_hits[monitor]),
        .o_hit       (o_hit[monitor]),
        .o_stop      (o_stop[monitor]),
        .o_hits      (o_hits[monitor])
    );
  end

`ifndef SYNTHESIS
  a_report_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    report_data_valid_r && report_data_last_r && !report_first_r |-> report_push_ready);

  a_response_has_report :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    report_response_valid_r |-> report_head_valid);

  a_report_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(report_count) <= REPORT_DEPTH);
`endif

endmodule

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

  // Copy carrier and tag of every accepted burst
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int context_index = 0; context_index < NUM_CONTEXTS; context_index++) begin
        context_carrier_r[context_index] <= '0;
        context_tag_r[context_index] <= '0;
      end
    end else if (i_burst_valid) begin
      context_carrier_r[i_burst.ctx] <= i_burst.carrier;
      context_tag_r[i_burst.ctx] <= i_burst.tag;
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
      i_detect_valid,
      i_detect.ctx,
      context_carrier_r[i_detect.ctx],
      context_tag_r[i_detect.ctx],
      4'(STATUS_CRC_PASS),
      32'(i_detect.metric)
    );
    beat[1] = context_beat(
      i_detect_outcome_valid && i_detect_outcome.status == STATUS_NO_DETECT,
      i_detect_outcome.ctx,
      i_detect_outcome.carrier,
      i_detect_outcome.tag,
      4'(STATUS_NO_DETECT),
      '0
    );
    beat[2] = context_beat(
      i_coarse_valid,
      i_coarse.ctx,
      context_carrier_r[i_coarse.ctx],
      context_tag_r[i_coarse.ctx],
      '0,
      i_coarse.frequency_offset
    );
    beat[3] = context_beat(
      i_esn0_valid,
      i_esn0.ctx,
      context_carrier_r[i_esn0.ctx],
      context_tag_r[i_esn0.ctx],
      '0,
      32'(i_esn0.esn0_db)
    );
    beat[4] = context_beat(i_job_valid, i_job.ctx, i_job.carrier, context_tag_r[i_job.ctx], '0,
                           32'(i_job.code.e_bits));
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      beat[5+engine] = context_beat(
        i_result_valid[engine],
        i_result[engine].ctx,
        context_carrier_r[i_result[engine].ctx],
        context_tag_r[i_result[engine].ctx],
        {
          3'd0, !i_result[engine].converged
        },
        32'(i_result[engine].iterations)
      );
    end
    beat[7] = context_beat(
      i_report_response_valid && i_report_response == 2'b00 && report_head_valid,
      '0,
      report_head.carrier,
      report_head.tag,
      report_head.status,
      report_head.latency
    );
    beat[7].has_ctx = 1'b0;
    beat[8] = context_beat(
      i_payload_valid && i_payload_last,
      '0,
      i_payload_carrier,
      i_payload_user[15:0],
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
    end else if (i_report_data_valid) begin
      report_first_r <= i_report_data_last;
      if (report_first_r) begin
        report_status_r  <= i_report_data[11:8];
        report_carrier_r <= i_report_data[18:16];
        report_tag_r     <= i_report_data[47:32];
      end
    end
  end

  assign report_push = '{
          carrier: report_carrier_r,
          tag: report_tag_r,
          status: report_status_r,
          latency: i_report_data[95:64]
      };

  pbd_fifo #(
      .WIDTH($bits(report_fields_t)),
      .DEPTH(REPORT_DEPTH)
  ) u_report_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_report_data_valid && i_report_data_last && !report_first_r),
      .o_ready(report_push_ready),
      .i_data (report_push),
      .o_valid(report_head_valid),
      .i_ready(i_report_response_valid),
      .o_data (report_head),
      .o_count(report_count)
  );

  // Count payload bytes up to the last beat
  always_comb begin
    keep_bytes = '0;
    for (int lane = 0; lane < 8; lane++) keep_bytes = keep_bytes + 4'(i_payload_keep[lane]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      payload_bytes_r <= '0;
    end else if (i_payload_valid) begin
      payload_bytes_r <= i_payload_last ? '0 : payload_bytes_r + 16'(keep_bytes);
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
    i_report_data_valid && i_report_data_last && !report_first_r |-> report_push_ready);

  a_response_has_report :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_report_response_valid |-> report_head_valid);

  a_report_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(report_count) <= REPORT_DEPTH);
`endif

endmodule

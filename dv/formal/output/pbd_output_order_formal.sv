// Output order proof harness

module pbd_output_order_formal
  import pbd_pkg::*;
  import pbd_output_pkg::*;
#(
    parameter int CONTEXTS = 3,
    parameter int CARRIERS = 2,
    parameter int PAYLOAD_BUFFERS = 2
) (
    input logic            i_clk,
    input logic            i_rst_n,
    input logic            i_burst_valid,
    input burst_t          i_burst,
    input logic            i_coarse_valid,
    input coarse_metrics_t i_coarse,
    input logic            i_esn0_valid,
    input esn0_metrics_t   i_esn0,
    input logic            i_verdict_valid,
    input verdict_t        i_verdict,
    input logic            i_reject_valid,
    input outcome_t        i_reject,
    input logic            i_report_ready,
    input logic            i_stream_ready,
    input logic            i_watch
);

  logic reject_ready;
  logic report_valid;
  report_entry_t report;
  logic stream_valid;
  stream_job_t stream;
  logic idle;
  logic started_r = 1'b0;

  pbd_output_order #(
      .REPORT_DEPTH(2),
      .STREAM_DEPTH(PAYLOAD_BUFFERS),
      .CONTEXTS    (CONTEXTS),
      .CARRIERS    (CARRIERS)
  ) dut (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_burst_valid  (i_burst_valid),
      .i_burst        (i_burst),
      .i_coarse_valid (i_coarse_valid),
      .i_coarse       (i_coarse),
      .i_esn0_valid   (i_esn0_valid),
      .i_esn0         (i_esn0),
      .i_verdict_valid(i_verdict_valid),
      .i_verdict      (i_verdict),
      .i_reject_valid (i_reject_valid),
      .o_reject_ready (reject_ready),
      .i_reject       (i_reject),
      .o_report_valid (report_valid),
      .i_report_ready (i_report_ready),
      .o_report       (report),
      .o_stream_valid (stream_valid),
      .i_stream_ready (i_stream_ready),
      .o_stream       (stream),
      .o_idle         (idle)
  );

  pbd_output_order_props #(
      .CONTEXTS       (CONTEXTS),
      .PAYLOAD_BUFFERS(PAYLOAD_BUFFERS)
  ) props (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .checking       (started_r),
      .i_burst_valid  (i_burst_valid),
      .i_burst        (i_burst),
      .i_verdict_valid(i_verdict_valid),
      .i_verdict      (i_verdict),
      .i_reject_valid (i_reject_valid),
      .i_reject       (i_reject),
      .o_report_valid (report_valid),
      .i_report_ready (i_report_ready),
      .o_report       (report),
      .o_stream_valid (stream_valid),
      .i_stream_ready (i_stream_ready),
      .o_stream       (stream),
      .o_idle         (idle),
      .i_watch        (i_watch)
  );

  // Start in reset
  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
  end

  // Keep the inputs within the reduced sizes
  always_comb begin
    assume (i_burst.ctx < ctx_t'(CONTEXTS));
    assume (i_burst.carrier < carrier_t'(CARRIERS));
    assume (i_verdict.ctx < ctx_t'(CONTEXTS));
    assume (i_verdict.payload_buffer < paybuf_t'(PAYLOAD_BUFFERS));
    assume (i_coarse.ctx < ctx_t'(CONTEXTS));
    assume (i_esn0.ctx < ctx_t'(CONTEXTS));
  end

endmodule

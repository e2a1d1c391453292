// Output order properties in every simulation that holds the unit

bind pbd_output_order pbd_output_order_props #(
    .CONTEXTS       (CONTEXTS),
    .PAYLOAD_BUFFERS(NUM_PAYLOAD_BUFFERS)
) u_order_props (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .checking       (1'b1),
    .i_burst_valid  (i_burst_valid),
    .i_burst        (i_burst),
    .i_verdict_valid(i_verdict_valid),
    .i_verdict      (i_verdict),
    .i_reject_valid (i_reject_valid),
    .i_reject       (i_reject),
    .o_report_valid (o_report_valid),
    .i_report_ready (i_report_ready),
    .o_report       (o_report),
    .o_stream_valid (o_stream_valid),
    .i_stream_ready (i_stream_ready),
    .o_stream       (o_stream),
    .o_idle         (o_idle),
    .i_watch        (1'b1)
);

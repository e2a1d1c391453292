// Burst cover points in every simulation that holds the output order unit

bind pbd_output_order pbd_burst_cover u_burst_cover (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_burst_valid (i_burst_valid),
    .i_burst       (i_burst),
    .o_report_valid(o_report_valid),
    .i_report_ready(i_report_ready),
    .o_report      (o_report)
);

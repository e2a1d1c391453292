// Decoder scheduler cover points in every simulation that holds the unit

bind pbd_decsched pbd_decsched_cover u_decsched_cover (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_engine_job_ready(i_engine_job_ready),
    .jobs_queued       (queue_count_r != '0),
    .paybuf_available  (paybuf_available)
);

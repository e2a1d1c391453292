// Decoder scheduler cover points

module pbd_decsched_cover
  import pbd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_engine_job_ready[NUM_ENGINES],
    input logic jobs_queued,
    input logic paybuf_available
);

  // Both engines decoding, and jobs waiting for a payload buffer
  c_both_engines_busy :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_engine_job_ready[0] && !i_engine_job_ready[1]);
  c_jobs_wait_for_payload_buffer :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) jobs_queued && !paybuf_available);

endmodule

// Decoder scheduler proof harness

module pbd_decsched_formal
  import pbd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic [ITER_W-1:0] i_iteration_limit,
    input logic i_early_stop_disable,
    input logic i_job_valid,
    input decode_job_t i_job,
    input logic i_engine_job_ready_0,
    input logic i_engine_job_ready_1,
    input logic i_paybuf_release_valid,
    input paybuf_t i_paybuf_release
);

  localparam int QUEUE_DEPTH = 4;
  localparam int PAYLOAD_BUFFERS = 2;
  localparam int LEVELS = $clog2(QUEUE_DEPTH);
  localparam int PROGRESS_LIMIT = LEVELS + 3;

  logic job_ready;
  logic engine_job_valid[NUM_ENGINES];
  logic engine_job_ready[NUM_ENGINES];
  engine_job_t engine_job[NUM_ENGINES];
  logic idle;

  assign engine_job_ready[0] = i_engine_job_ready_0;
  assign engine_job_ready[1] = i_engine_job_ready_1;

  pbd_decsched #(
      .QUEUE_DEPTH(QUEUE_DEPTH),
      .PAYLOAD_BUFFERS(PAYLOAD_BUFFERS)
  ) dut (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .i_iteration_limit     (i_iteration_limit),
      .i_early_stop_disable  (i_early_stop_disable),
      .i_job_valid           (i_job_valid),
      .o_job_ready           (job_ready),
      .i_job                 (i_job),
      .o_engine_job_valid    (engine_job_valid),
      .i_engine_job_ready    (engine_job_ready),
      .o_engine_job          (engine_job),
      .i_paybuf_release_valid(i_paybuf_release_valid),
      .i_paybuf_release      (i_paybuf_release),
      .o_idle                (idle)
  );

  // Track ownership, queue depth and waiting as the environment sees them
  logic started_r = 1'b0;
  logic [PAYLOAD_BUFFERS-1:0] owned_r;
  logic presented_r[NUM_ENGINES];
  logic ready_seen_r[NUM_ENGINES];
  logic [3:0] queued_r;
  logic [3:0] stall_r;
  logic new_job[NUM_ENGINES];
  logic any_new;
  logic push;
  logic open_engine;

  assign push = i_job_valid && job_ready;

  always_comb begin
    any_new = 1'b0;
    open_engine = 1'b0;
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      new_job[engine] = engine_job_valid[engine] && !presented_r[engine];
      any_new = any_new || new_job[engine];
      open_engine = open_engine || (!engine_job_valid[engine] && ready_seen_r[engine]);
    end
  end

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    if (!i_rst_n) begin
      owned_r  <= '0;
      queued_r <= '0;
      stall_r  <= '0;
      for (int engine = 0; engine < NUM_ENGINES; engine++) begin
        presented_r[engine]  <= 1'b0;
        ready_seen_r[engine] <= 1'b0;
      end
    end else begin
      for (int engine = 0; engine < NUM_ENGINES; engine++) begin
        if (new_job[engine]) owned_r[engine_job[engine].payload_buffer[0]] <= 1'b1;
        presented_r[engine]  <= engine_job_valid[engine] && !engine_job_ready[engine];
        ready_seen_r[engine] <= engine_job_ready[engine];
      end
      if (i_paybuf_release_valid) owned_r[i_paybuf_release[0]] <= 1'b0;
      queued_r <= queued_r + 4'(push) - 4'(any_new);
      if (queued_r != '0 && (owned_r != '1) && open_engine && !any_new) begin
        stall_r <= stall_r + 1'b1;
      end else begin
        stall_r <= '0;
      end
    end
  end

  // Environment: reset first, releases only of owned buffers
  always_comb begin
    if (!started_r)
      assume (!i_rst_n);
      else assume (i_rst_n);
    if (i_rst_n && i_paybuf_release_valid) begin
      assume (i_paybuf_release < PAYBUF_W'(PAYLOAD_BUFFERS));
      assume (owned_r[i_paybuf_release[0]]);
    end
  end

  // Properties
  always_ff @(posedge i_clk) begin
    if (started_r && i_rst_n) begin
      for (int engine = 0; engine < NUM_ENGINES; engine++) begin
        if (new_job[engine]) begin
          assert (engine_job[engine].payload_buffer < PAYBUF_W'(PAYLOAD_BUFFERS));
          assert (!owned_r[engine_job[engine].payload_buffer[0]]);
        end
      end
      assert (!(new_job[0] && new_job[1]));
      assert (!any_new || queued_r != '0);
      assert (queued_r <= 4'(QUEUE_DEPTH));
      assert (stall_r <= 4'(PROGRESS_LIMIT));
    end
  end

endmodule

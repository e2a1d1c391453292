// Pilot phase estimator and interpolation set-up

module pbd_track_closer
  import pbd_pkg::*;
  import pbd_symdp_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Measured blocks
    input  logic                           i_job_valid,
    output logic                           o_job_ready,
    input  close_job_t                     i_job,
    input  logic       [   DISTANCE_W-1:0] i_distance,
    input  logic       [RECIPROCAL_BITS:0] i_reciprocal,

    // Segment rotations toward the buffer readout
    output logic     o_readout_valid,
    input  logic     i_readout_ready,
    output readout_t o_readout,

    // Burst state at the end of a chunk
    output logic            o_save_valid,
    output ctx_t            o_save_ctx,
    output track_progress_t o_save
);

  localparam int CORDIC_ITERATIONS = 16;
  localparam int CORDIC_LATENCY = CORDIC_ITERATIONS + 2;
  localparam int COUNTER_W = 6;

  // Cycle of each step after the job is taken
  localparam int AT_PHASE = CORDIC_LATENCY;
  localparam int AT_DIFF = AT_PHASE + 1;
  localparam int AT_DELTA = AT_DIFF + 1;
  localparam int AT_SLOPE = AT_DELTA + 3;
  localparam int AT_OFFSET = AT_SLOPE + 3;
  localparam int AT_PUSH = AT_OFFSET + 1;

  logic busy_r;
  logic [COUNTER_W-1:0] step_r;
  // The saved state fields of the job are taken at once and not kept
  /* verilator lint_off UNUSEDSIGNAL */
  close_job_t job_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [DISTANCE_W-1:0] distance_r;
  logic [RECIPROCAL_BITS:0] reciprocal_r;

  // Phase of the previous block, whose centre only matters modulo the distance range
  logic [15:0] phase_r;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SYMBOL_INDEX_W:0] centre_r;
  logic signed [SLOPE_W-1:0] slope_r;

  logic cordic_valid;
  logic [15:0] cordic_phase;
  logic [15:0] measured_r;
  logic signed [SLOPE_W+DISTANCE_W:0] predicted;
  logic signed [SLOPE_W+DISTANCE_W+1:0] phase_product;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [15:0] diff_r;
  logic signed [SLOPE_W-1:0] delta_r;
  logic signed [SLOPE_W+RECIPROCAL_BITS+1:0] slope_product;
  logic signed [SLOPE_W-1:0] slope_new_r;
  logic signed [DISTANCE_W+1:0] offset_r;
  logic [PHASE_W-1:0] phase_first_r;
  logic take;
  logic push;

  assign o_job_ready = i_rst_n && !busy_r;
  assign take = i_job_valid && o_job_ready;
  assign push = busy_r && (32'(step_r) >= AT_PUSH) && i_readout_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      step_r <= '0;
    end else if (take) begin
      busy_r <= 1'b1;
      step_r <= '0;
    end else if (busy_r) begin
      if (push) begin
        busy_r <= 1'b0;
      end else if (32'(step_r) < AT_PUSH) begin
        step_r <= step_r + 1'b1;
      end
    end
  end

  // Take the job and the burst state it starts from
  always_ff @(posedge i_clk) begin
    if (take) begin
      job_r        <= i_job;
      distance_r   <= i_distance;
      reciprocal_r <= i_reciprocal;
      if (i_job.load_state) begin
        phase_r  <= i_job.phase;
        centre_r <= i_job.centre_before;
        slope_r  <= i_job.slope;
      end
    end else if (push) begin
      phase_r  <= measured_r;
      centre_r <= job_r.centre;
      slope_r  <= job_r.is_uw ? '0 : slope_new_r;
    end
  end

  // Measure the block phase
  pbd_track_cordic #(
      .IN_W      (CORR_W + 2),
      .ITERATIONS(CORDIC_ITERATIONS)
  ) u_cordic (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(busy_r && step_r == '0),
      .i_real ((CORR_W + 2)'(job_r.corr_real)),
      .i_imag ((CORR_W + 2)'(job_r.corr_imag)),
      .o_valid(cordic_valid),
      .o_phase(cordic_phase)
  );

  // Predict the phase change from the previous slope
  pbd_symdp_mult #(
      .A_W(SLOPE_W),
      .B_W(DISTANCE_W + 1)
  ) u_predict (
      .i_clk    (i_clk),
      .i_a      (slope_r),
      .i_b      ($signed({1'b0, distance_r})),
      .o_product(predicted)
  );

  // Unwrap the measurement against the prediction
  /* verilator lint_off UNUSEDSIGNAL */
  always_ff @(posedge i_clk) begin
    logic signed [SLOPE_W+DISTANCE_W:0] predicted_phase;
    predicted_phase = predicted >>> 8;
    if (cordic_valid) begin
      measured_r <= cordic_phase;
    end
    if (32'(step_r) == AT_DIFF) begin
      diff_r <= $signed(measured_r - phase_r - predicted_phase[15:0]);
    end
    if (32'(step_r) == AT_DELTA) begin
      delta_r <= SLOPE_W'(predicted_phase) + SLOPE_W'(diff_r);
    end
  end
  /* verilator lint_on UNUSEDSIGNAL */

  // Turn the phase change into a slope per half symbol
  pbd_symdp_mult #(
      .A_W(SLOPE_W),
      .B_W(RECIPROCAL_BITS + 2)
  ) u_slope (
      .i_clk    (i_clk),
      .i_a      (delta_r),
      .i_b      ($signed({1'b0, reciprocal_r})),
      .o_product(slope_product)
  );

  always_ff @(posedge i_clk) begin
    logic signed [SLOPE_W+RECIPROCAL_BITS+1:0] scaled;
    scaled = slope_product >>> 12;
    if (32'(step_r) == AT_SLOPE) begin
      if (scaled > (SLOPE_W + RECIPROCAL_BITS + 2)'((1 << (SLOPE_W - 1)) - 1)) begin
        slope_new_r <= SLOPE_W'((1 << (SLOPE_W - 1)) - 1);
      end else if (scaled < -(SLOPE_W + RECIPROCAL_BITS + 2)'(1 << (SLOPE_W - 1))) begin
        slope_new_r <= SLOPE_W'(-(1 << (SLOPE_W - 1)));
      end else begin
        slope_new_r <= scaled[SLOPE_W-1:0];
      end
    end
  end

  // Phase of the first symbol of the segment, which always lies just after the previous block
  always_ff @(posedge i_clk) begin
    logic [DISTANCE_W-1:0] difference;
    difference = {job_r.first_symbol[DISTANCE_W-2:0], 1'b0} - centre_r[DISTANCE_W-1:0];
    offset_r <= $signed({2'b00, difference});
  end

  pbd_symdp_mult #(
      .A_W(SLOPE_W),
      .B_W(DISTANCE_W + 2)
  ) u_offset (
      .i_clk    (i_clk),
      .i_a      (slope_new_r),
      .i_b      (offset_r),
      .o_product(phase_product)
  );

  always_ff @(posedge i_clk) begin
    if (32'(step_r) == AT_OFFSET) begin
      phase_first_r <= job_r.is_uw ? {measured_r, 8'd0} : {phase_r, 8'd0} + phase_product[PHASE_W-1:0];
    end
  end

  always_comb begin
    o_readout.ctx         = job_r.ctx;
    o_readout.start       = job_r.start;
    o_readout.count       = job_r.count;
    o_readout.phase_first = phase_first_r;
    o_readout.phase_step  = job_r.is_uw ? '0 : PHASE_W'(slope_new_r) << 1;
    o_readout.refine      = job_r.refine;
  end

  assign o_readout_valid = busy_r && (32'(step_r) >= AT_PUSH);

  // Save the burst state with the last segment of a chunk
  always_comb begin
    o_save.segment     = job_r.segment + 1'b1;
    o_save.next_symbol = job_r.first_symbol + SYMBOL_INDEX_W'(job_r.count);
    o_save.data_left   = job_r.data_left;
    o_save.phase       = measured_r;
    o_save.centre      = job_r.centre;
    o_save.slope       = job_r.is_uw ? '0 : slope_new_r;
  end

  assign o_save_valid = push && job_r.chunk_last;
  assign o_save_ctx   = job_r.ctx;

`ifndef SYNTHESIS
  a_phase_ready_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cordic_valid |-> busy_r && 32'(step_r) == AT_PHASE);
`endif

endmodule

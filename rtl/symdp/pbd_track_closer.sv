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
  localparam int AT_ERROR = AT_PHASE + 1;
  localparam int AT_UPDATE = AT_ERROR + 3;
  localparam int AT_OFFSET = AT_UPDATE + 3;
  localparam int AT_PUSH = AT_OFFSET + 1;

  // Tracker gains, the slope gain taken with the reciprocal distance
  localparam int GAIN_W = GAIN_BITS + 1;
  localparam int SLOPE_GAIN_W = GAIN_W + RECIPROCAL_BITS + 1 - BETA_SHIFT;
  localparam int GAIN_INDEX_W = $clog2(GAIN_SEGMENTS + 1);
  localparam int SLOPE_SUM_W = SLOPE_W + 2;

  logic busy_r;
  logic [COUNTER_W-1:0] step_r;
  // The saved state fields of the job are taken at once and not kept
  /* verilator lint_off UNUSEDSIGNAL */
  close_job_t job_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [DISTANCE_W-1:0] distance_r;
  logic [RECIPROCAL_BITS:0] reciprocal_r;

  // Tracked phase and slope at the previous block
  logic [15:0] phase_r;
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [SLOPE_W-1:0] slope_r;

  logic cordic_valid;
  logic [15:0] cordic_phase;
  logic [15:0] measured_r;
  logic signed [SLOPE_W+DISTANCE_W:0] predicted;
  logic signed [SLOPE_W+DISTANCE_W+1:0] phase_product;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [GAIN_W-1:0] alpha_r;
  logic [GAIN_W-1:0] beta_r;
  logic signed [GAIN_W+RECIPROCAL_BITS+2:0] step_product;
  logic [SLOPE_GAIN_W-1:0] step_gain_r;
  logic signed [15:0] error_r;
  logic [15:0] base_r;
  logic signed [GAIN_W+16:0] alpha_product;
  logic signed [SLOPE_GAIN_W+16:0] slope_product;
  logic [15:0] phase_change;
  logic signed [SLOPE_GAIN_W+16:0] slope_change;
  logic signed [SLOPE_SUM_W-1:0] slope_sum;
  logic [15:0] phase_new_r;
  logic signed [SLOPE_W-1:0] slope_new_r;
  logic signed [DISTANCE_W+1:0] offset_r;
  logic [PHASE_W-1:0] phase_first_r;
  logic take;
  logic push;

  assign o_job_ready = !busy_r;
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
        phase_r <= i_job.phase;
        slope_r <= i_job.slope;
      end
    end else if (push) begin
      phase_r <= phase_new_r;
      slope_r <= slope_new_r;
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

  // Look up the gains of the block
  always_ff @(posedge i_clk) begin
    logic [GAIN_INDEX_W-1:0] gain_index;
    gain_index = (job_r.segment > SEGMENT_W'(GAIN_SEGMENTS)) ? GAIN_INDEX_W'(GAIN_SEGMENTS) :
        job_r.segment[GAIN_INDEX_W-1:0];
    alpha_r <= TRACKER_ALPHA[gain_index];
    beta_r  <= TRACKER_BETA[gain_index];
  end

  // Scale the slope gain by the reciprocal distance while the CORDIC runs
  pbd_symdp_mult #(
      .A_W(GAIN_W + 1),
      .B_W(RECIPROCAL_BITS + 2)
  ) u_step (
      .i_clk    (i_clk),
      .i_a      ($signed({1'b0, beta_r})),
      .i_b      ($signed({1'b0, reciprocal_r})),
      .o_product(step_product)
  );

  /* verilator lint_off UNUSEDSIGNAL */
  always_ff @(posedge i_clk) begin
    logic [GAIN_W+RECIPROCAL_BITS+2:0] step_shifted;
    step_shifted = step_product >> BETA_SHIFT;
    step_gain_r <= step_shifted[SLOPE_GAIN_W-1:0];
  end
  /* verilator lint_on UNUSEDSIGNAL */

  // Take the innovation against the predicted phase
  /* verilator lint_off UNUSEDSIGNAL */
  always_ff @(posedge i_clk) begin
    logic signed [SLOPE_W+DISTANCE_W:0] predicted_phase;
    predicted_phase = predicted >>> 8;
    if (cordic_valid) begin
      measured_r <= cordic_phase;
    end
    if (32'(step_r) == AT_ERROR) begin
      error_r <= $signed(measured_r - phase_r - predicted_phase[15:0]);
      base_r  <= phase_r + predicted_phase[15:0];
    end
  end
  /* verilator lint_on UNUSEDSIGNAL */

  // Weight the innovation for the phase and for the slope
  pbd_symdp_mult #(
      .A_W(16),
      .B_W(GAIN_W + 1)
  ) u_alpha (
      .i_clk    (i_clk),
      .i_a      (error_r),
      .i_b      ($signed({1'b0, alpha_r})),
      .o_product(alpha_product)
  );

  pbd_symdp_mult #(
      .A_W(16),
      .B_W(SLOPE_GAIN_W + 1)
  ) u_slope (
      .i_clk    (i_clk),
      .i_a      (error_r),
      .i_b      ($signed({1'b0, step_gain_r})),
      .o_product(slope_product)
  );

  // Scale the weighted innovations. The slope change stays below 2^21, because the step gain is at
  // most 2^25 for every layout, so a sum two bits wider than the slope cannot wrap.
  /* verilator lint_off UNUSEDSIGNAL */
  always_comb begin
    logic signed [GAIN_W+16:0] phase_shifted;
    logic signed [SLOPE_GAIN_W+16:0] slope_shifted;
    phase_shifted = alpha_product >>> GAIN_BITS;
    slope_shifted = slope_product >>> SLOPE_SHIFT;
    phase_change  = phase_shifted[15:0];
    slope_change  = slope_shifted;
    slope_sum     = SLOPE_SUM_W'(slope_r) + slope_shifted[SLOPE_SUM_W-1:0];
  end
  /* verilator lint_on UNUSEDSIGNAL */

  // Update the phase and slope at the block, the UW starting with a slope of 0
  always_ff @(posedge i_clk) begin
    if (32'(step_r) == AT_UPDATE) begin
      if (job_r.is_uw) begin
        phase_new_r <= measured_r;
        slope_new_r <= '0;
      end else begin
        phase_new_r <= base_r + phase_change;
        if (slope_sum[SLOPE_SUM_W-1:SLOPE_W-1] == '0 || slope_sum[SLOPE_SUM_W-1:SLOPE_W-1] == '1) begin
          slope_new_r <= slope_sum[SLOPE_W-1:0];
        end else if (slope_sum[SLOPE_SUM_W-1]) begin
          slope_new_r <= SLOPE_W'(-(1 << (SLOPE_W - 1)));
        end else begin
          slope_new_r <= SLOPE_W'((1 << (SLOPE_W - 1)) - 1);
        end
      end
    end
  end

  // Offset of the first symbol of the segment from the closing block, always negative
  always_ff @(posedge i_clk) begin
    logic [DISTANCE_W:0] difference;
    difference = {job_r.first_symbol[DISTANCE_W-1:0], 1'b0} - job_r.centre[DISTANCE_W:0];
    offset_r <= $signed({difference[DISTANCE_W], difference});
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
      phase_first_r <= {phase_new_r, 8'd0} + phase_product[PHASE_W-1:0];
    end
  end

  always_comb begin
    o_readout.ctx         = job_r.ctx;
    o_readout.start       = job_r.start;
    o_readout.count       = job_r.count;
    o_readout.phase_first = phase_first_r;
    o_readout.phase_step  = PHASE_W'(slope_new_r) << 1;
    o_readout.refine      = job_r.refine;
    o_readout.modulation  = job_r.modulation;
  end

  assign o_readout_valid = busy_r && (32'(step_r) >= AT_PUSH);

  // Save the burst state with the last segment of a chunk
  always_comb begin
    o_save.segment     = job_r.segment + 1'b1;
    o_save.next_symbol = job_r.first_symbol + SYMBOL_INDEX_W'(job_r.count);
    o_save.data_left   = job_r.data_left;
    o_save.phase       = phase_new_r;
    o_save.centre      = job_r.centre;
    o_save.slope       = slope_new_r;
  end

  assign o_save_valid = push && job_r.chunk_last;
  assign o_save_ctx   = job_r.ctx;

`ifndef SYNTHESIS
  a_slope_change_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    busy_r && 32'(step_r) == AT_UPDATE && !job_r.is_uw |->
      slope_change < (SLOPE_GAIN_W + 17)'(1 << 21) && slope_change > -(SLOPE_GAIN_W + 17)'(1 << 21));

  a_phase_ready_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cordic_valid |-> busy_r && 32'(step_r) == AT_PHASE);
`endif

endmodule

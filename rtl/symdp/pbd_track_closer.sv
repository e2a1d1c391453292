// Pilot phase smoother and segment rotation set-up

module pbd_track_closer
  import pbd_pkg::*;
  import pbd_symdp_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Measured blocks with their gains
    input  logic       i_job_valid,
    output logic       o_job_ready,
    input  close_job_t i_job,

    // Segment rotations toward the buffer readout
    output logic     o_readout_valid,
    input  logic     i_readout_ready,
    output readout_t o_readout,

    // Line state at the end of a chunk
    output logic  o_save_valid,
    output ctx_t  o_save_ctx,
    output line_t o_save
);

  localparam int CORDIC_ITERATIONS = 16;
  localparam int CORDIC_LATENCY = CORDIC_ITERATIONS + 2;
  localparam int COUNTER_W = 6;
  localparam int START_OFFSET_W = DISTANCE_W + 2;
  localparam int SUM_W = LINE_W + 2;

  // Cycle of each step after the job is taken
  localparam int AT_PREDICT = 3;
  localparam int AT_PHASE = CORDIC_LATENCY;
  localparam int AT_ERROR = AT_PHASE + 1;
  localparam int AT_ROUND = AT_ERROR + 3;
  localparam int AT_UPDATE = AT_ROUND + 1;
  localparam int AT_OFFSET = AT_UPDATE + 1;
  localparam int AT_START = AT_OFFSET + 3;
  localparam int AT_PUSH = AT_START + 1;

  logic busy_r;
  logic [COUNTER_W-1:0] step_r;
  // The line of the job is taken at once and not kept
  /* verilator lint_off UNUSEDSIGNAL */
  close_job_t job_r;
  /* verilator lint_on UNUSEDSIGNAL */
  line_t line_r;
  line_t line_nxt;
  logic own_turn_r;
  held_segment_t released;

  logic cordic_valid;
  logic [15:0] cordic_phase;
  logic [15:0] measured_r;
  /* verilator lint_off UNUSEDSIGNAL */
  // Each product keeps only the bits of its own scale
  logic signed [LINE_W+DISTANCE_W:0] predicted;
  logic signed [ERROR_W+PHASE_GAIN_W:0] phase_product;
  logic signed [ERROR_W+SLOPE_GAIN_W:0] slope_product;
  logic signed [LINE_W+START_OFFSET_W-1:0] start_product;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [LINE_W-1:0] predicted_r;
  logic signed [ERROR_W-1:0] error_r;
  logic [LINE_W-1:0] phase_change_r;
  logic signed [LINE_W:0] slope_change_r;
  logic signed [START_OFFSET_W-1:0] offset_r;
  logic [PHASE_W-1:0] phase_first_r;
  logic take;
  logic at_push;
  logic push;
  logic finish;

  assign o_job_ready = !busy_r;
  assign take = i_job_valid && o_job_ready;
  assign released = own_turn_r ? job_r.own : job_r.previous;
  assign at_push = busy_r && (32'(step_r) == AT_PUSH);
  assign push = at_push && released.valid && i_readout_ready;

  // Finish after the last rotation, or at once when the job releases nothing more
  assign finish = at_push && (push || !released.valid) && (own_turn_r || !job_r.own.valid);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      step_r <= '0;
    end else if (take) begin
      busy_r <= 1'b1;
      step_r <= '0;
    end else if (busy_r) begin
      if (finish) begin
        busy_r <= 1'b0;
      end else if (at_push) begin
        if (push || !released.valid) begin
          step_r <= COUNTER_W'(AT_OFFSET);
        end
      end else begin
        step_r <= step_r + 1'b1;
      end
    end
  end

  // Take the job and the burst state it starts from
  always_ff @(posedge i_clk) begin
    if (take) begin
      job_r      <= i_job;
      own_turn_r <= !i_job.previous.valid;
      if (i_job.load_state) begin
        line_r <= i_job.line;
      end
    end else begin
      if (busy_r && 32'(step_r) == AT_UPDATE) begin
        line_r <= line_nxt;
      end
      if (at_push && (push || !released.valid)) begin
        own_turn_r <= 1'b1;
      end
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

  // Predict the phase at the block from the line
  pbd_symdp_mult #(
      .A_W(LINE_W),
      .B_W(DISTANCE_W + 1)
  ) u_predict (
      .i_clk    (i_clk),
      .i_a      (line_r.slope),
      .i_b      ($signed({1'b0, job_r.distance})),
      .o_product(predicted)
  );

  // Take the innovation against the prediction, unwrapped to half a cycle
  always_ff @(posedge i_clk) begin
    if (32'(step_r) == AT_PREDICT) begin
      predicted_r <= line_r.phase + predicted[LINE_W-1:0];
    end
    if (cordic_valid) begin
      measured_r <= cordic_phase;
    end
    if (32'(step_r) == AT_ERROR) begin
      error_r <= $signed({measured_r, 8'd0} - predicted_r[LINE_W-1:LINE_FRACTION]);
    end
  end

  // Weight the innovation for the phase and for the slope
  pbd_symdp_mult #(
      .A_W(ERROR_W),
      .B_W(PHASE_GAIN_W + 1)
  ) u_phase_gain (
      .i_clk    (i_clk),
      .i_a      (error_r),
      .i_b      ($signed({1'b0, job_r.phase_gain})),
      .o_product(phase_product)
  );

  pbd_symdp_mult #(
      .A_W(ERROR_W),
      .B_W(SLOPE_GAIN_W + 1)
  ) u_slope_gain (
      .i_clk    (i_clk),
      .i_a      (error_r),
      .i_b      ($signed({1'b0, job_r.slope_gain})),
      .o_product(slope_product)
  );

  // Round the weighted innovations. The slope change stays below 2^30, so a sum two bits wider
  // than the slope cannot wrap.
  /* verilator lint_off UNUSEDSIGNAL */
  always_ff @(posedge i_clk) begin
    logic signed [ERROR_W+PHASE_GAIN_W:0] phase_rounded;
    logic signed [ERROR_W+SLOPE_GAIN_W:0] slope_rounded;
    phase_rounded = phase_product + (ERROR_W + PHASE_GAIN_W + 1)'(1 << 15);
    slope_rounded = slope_product + (ERROR_W + SLOPE_GAIN_W + 1)'(1 << 23);
    if (32'(step_r) == AT_ROUND) begin
      phase_change_r <= phase_rounded[16+:LINE_W];
      slope_change_r <= (LINE_W + 1)'(slope_rounded >>> 24);
    end
  end
  /* verilator lint_on UNUSEDSIGNAL */

  // Update the line, the UW starting it with a slope of 0
  always_comb begin
    logic signed [SUM_W-1:0] slope_sum;
    slope_sum = SUM_W'(line_r.slope) + SUM_W'(slope_change_r);
    line_nxt  = line_r;
    if (job_r.is_uw) begin
      line_nxt.phase = {measured_r, 16'd0};
      line_nxt.slope = '0;
    end else if (job_r.absorb) begin
      line_nxt.phase = predicted_r + phase_change_r;
      if (slope_sum[SUM_W-1:LINE_W-1] == '0 || slope_sum[SUM_W-1:LINE_W-1] == '1) begin
        line_nxt.slope = slope_sum[LINE_W-1:0];
      end else if (slope_sum[SUM_W-1]) begin
        line_nxt.slope = LINE_W'(32'h8000_0000);
      end else begin
        line_nxt.slope = LINE_W'(32'h7fff_ffff);
      end
    end
  end

  // Offset of the first symbol of the released segment from the block centre
  always_ff @(posedge i_clk) begin
    logic [START_OFFSET_W-1:0] difference;
    difference = {released.first_symbol[START_OFFSET_W-2:0], 1'b0} - job_r.centre[START_OFFSET_W-1:0];
    offset_r <= $signed(difference);
  end

  pbd_symdp_mult #(
      .A_W(LINE_W),
      .B_W(START_OFFSET_W)
  ) u_start (
      .i_clk    (i_clk),
      .i_a      (line_r.slope),
      .i_b      (offset_r),
      .o_product(start_product)
  );

  /* verilator lint_off UNUSEDSIGNAL */
  // Only the integer bits of the start phase are read out
  always_ff @(posedge i_clk) begin
    logic [LINE_W-1:0] start_phase;
    start_phase = line_r.phase + start_product[LINE_W-1:0];
    if (32'(step_r) == AT_START) begin
      phase_first_r <= start_phase[LINE_W-1:LINE_FRACTION];
    end
  end
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    o_readout.ctx         = job_r.ctx;
    o_readout.start       = released.start;
    o_readout.count       = released.count;
    o_readout.phase_first = phase_first_r;
    o_readout.phase_step  = line_r.slope[LINE_FRACTION+PHASE_W-2:LINE_FRACTION-1];
    o_readout.follow      = released.follow;
    o_readout.refine      = job_r.refine;
    o_readout.modulation  = job_r.modulation;
  end

  assign o_readout_valid = at_push && released.valid;

  // Save the line with the last job of a chunk
  assign o_save_valid    = finish && job_r.chunk_last;
  assign o_save_ctx      = job_r.ctx;
  assign o_save          = line_r;

`ifndef SYNTHESIS
  a_slope_change_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    busy_r && 32'(step_r) == AT_UPDATE && job_r.absorb |->
      slope_change_r < (LINE_W + 1)'(1 << 30) && slope_change_r > -(LINE_W + 1)'(1 << 30));

  a_phase_ready_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cordic_valid |-> busy_r && 32'(step_r) == AT_PHASE);

  a_released_segment_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take |-> !(i_job.is_uw && i_job.previous.valid) && (i_job.is_uw || i_job.absorb || !i_job.previous.valid));

  a_readout_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_readout_valid && !i_readout_ready |=> o_readout_valid && $stable(
      o_readout
  ));
`endif

endmodule

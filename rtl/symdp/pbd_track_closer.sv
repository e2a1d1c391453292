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
    output line_t o_save,

    output logic o_idle
);

  localparam int CORDIC_ITERATIONS = 16;
  localparam int JOBS = 16;
  localparam int DONE_JOBS = 4;
  localparam int OUTPUTS = 8;
  localparam int COUNT_W = $clog2(JOBS + 1);
  localparam int OUTPUT_COUNT_W = $clog2(OUTPUTS + 1);
  localparam int START_OFFSET_W = DISTANCE_W + 2;
  localparam int PHASE_SUM_W = LINE_W + 16;
  localparam int SLOPE_SUM_W = LINE_W + 26;
  localparam int SET_UP_LATENCY = 3;
  localparam int DONE_COUNT_W = $clog2(DONE_JOBS + 1);

  // Job after its line update, waiting for its rotations
  typedef struct packed {
    ctx_t ctx;
    logic [SYMBOL_INDEX_W:0] centre;
    held_segment_t previous;
    held_segment_t own;
    logic refine;
    modulation_e modulation;
    line_t line;
  } done_job_t;

  // One rotation in set-up
  typedef struct packed {
    ctx_t ctx;
    logic [RING_W-1:0] start;
    logic [HALF_INDEX_W:0] count;
    logic follow;
    logic refine;
    modulation_e modulation;
    line_t line;
  } set_up_t;

  // Jobs and their measurements in order
  logic job_push;
  logic job_pop;
  logic queue_valid;
  logic queue_ready;
  logic [$bits(close_job_t)-1:0] queue_data;
  logic job_valid;
  logic [$bits(close_job_t)-1:0] job_data;
  logic [COUNT_W-1:0] job_count;
  close_job_t head;
  close_job_t queued_job;
  logic cordic_valid;
  logic [15:0] cordic_phase;
  logic measure_valid;
  logic [15:0] measured;

  // Line update, four cycles a block taken in
  logic [3:0] update_r;
  // The update reads only the gains and the fields that go on to the rotations
  /* verilator lint_off UNUSEDSIGNAL */
  close_job_t work_r;
  /* verilator lint_on UNUSEDSIGNAL */
  line_t line_r;
  line_t line_now;
  line_t start_line;
  logic fresh;
  logic start;
  logic start_absorb;
  logic [LINE_W-1:0] innovation_base_r;
  logic [LINE_W-1:0] phase_before_r;
  logic signed [LINE_W-1:0] slope_before_r;
  logic [LINE_W-1:0] predicted;
  /* verilator lint_off UNUSEDSIGNAL */
  // Bits 7:0 of the difference lie below the innovation
  logic [LINE_W-1:0] innovation_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [LINE_W-1:0] predicted_r;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the bits of the line are kept from each sum
  logic [PHASE_SUM_W-1:0] phase_sum;
  logic [SLOPE_SUM_W-1:0] slope_sum;
  logic [PHASE_SUM_W-1:0] unused_phase_difference;
  logic [SLOPE_SUM_W-1:0] unused_slope_difference;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [SLOPE_SUM_W-25:0] slope_wide;
  logic signed [LINE_W-1:0] slope_clamped;
  logic done_push;
  done_job_t done_job;

  // Rotation set-up
  logic done_valid;
  logic [DONE_COUNT_W-1:0] done_count;
  logic done_room;
  logic done_pop;
  logic done_later_r;
  logic advance;
  logic [$bits(done_job_t)-1:0] done_data;
  done_job_t done_head;
  logic own_turn_r;
  held_segment_t released;
  logic set_up_push;
  logic [SET_UP_LATENCY-1:0] set_up_valid_r;
  set_up_t set_up_r[SET_UP_LATENCY];
  logic signed [START_OFFSET_W-1:0] offset_r;
  /* verilator lint_off UNUSEDSIGNAL */
  // Each product keeps only the bits of its own scale
  logic signed [LINE_W+START_OFFSET_W-1:0] start_product;
  /* verilator lint_on UNUSEDSIGNAL */
  readout_t set_up_out;
  logic [OUTPUT_COUNT_W-1:0] output_count;
  logic [1:0] in_flight;
  logic output_ready;

  // Queue the jobs and measure their blocks in flight
  assign o_job_ready = (32'(job_count) + 32'(job_valid)) < JOBS;
  assign job_push = i_job_valid && o_job_ready;

  pbd_fifo #(
      .WIDTH($bits(close_job_t)),
      .DEPTH(JOBS)
  ) u_jobs (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_valid(job_push),
      /* verilator lint_off PINCONNECTEMPTY */
      .o_ready(),
      /* verilator lint_on PINCONNECTEMPTY */
      .i_data (queued_job),
      .o_valid(queue_valid),
      .i_ready(queue_ready),
      .o_data (queue_data),
      .o_count(job_count)
  );

  // Hold the next job in a register of its own, so that the queue's read select does not reach
  // the line update
  pbd_symdp_outreg #(
      .WIDTH($bits(close_job_t))
  ) u_next (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(queue_valid),
      .o_ready(queue_ready),
      .i_data (queue_data),
      .o_valid(job_valid),
      .i_ready(job_pop),
      .o_data (job_data)
  );

  assign head = close_job_t'(job_data);

  // Queue the job without its correlation, which goes to the CORDIC at once
  always_comb begin
    queued_job           = i_job;
    queued_job.corr_real = '0;
    queued_job.corr_imag = '0;
  end

  pbd_track_cordic #(
      .IN_W      (CORR_W + 2),
      .ITERATIONS(CORDIC_ITERATIONS)
  ) u_cordic (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(job_push),
      .i_real ((CORR_W + 2)'(i_job.corr_real)),
      .i_imag ((CORR_W + 2)'(i_job.corr_imag)),
      .o_valid(cordic_valid),
      .o_phase(cordic_phase)
  );

  pbd_fifo #(
      .WIDTH(16),
      .DEPTH(JOBS)
  ) u_measured (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_valid(cordic_valid),
      /* verilator lint_off PINCONNECTEMPTY */
      .o_ready(),
      /* verilator lint_on PINCONNECTEMPTY */
      .i_data (cordic_phase),
      .o_valid(measure_valid),
      .i_ready(job_pop),
      .o_data (measured),
      /* verilator lint_off PINCONNECTEMPTY */
      .o_count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Start the next job once the line of the one before is known and its rotations have room
  assign done_room = (32'(done_count) + 32'(done_later_r || update_r[3])) < DONE_JOBS;
  assign start = job_valid && measure_valid && (update_r[2:0] == '0) && done_room;
  assign job_pop = start;
  assign start_absorb = head.absorb && !head.is_uw;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      update_r <= '0;
    end else begin
      update_r <= {update_r[2:0], start && start_absorb};
    end
  end

  // The new line is read from the update sums in the cycle after them and registered
  assign fresh = update_r[3];

  always_comb begin
    line_now = line_r;
    if (fresh) begin
      line_now.phase = phase_sum[PHASE_SUM_W-1-:LINE_W];
      line_now.slope = slope_clamped;
    end
    start_line = head.load_state ? head.line : line_now;
  end

  // Predict the block phase from the line and take the innovation against it. With
  // m*2^16 + 255 as the base, bits 31:8 of the difference are wrap24((m << 8) - (pred >> 8)).
  always_ff @(posedge i_clk) begin
    if (start) begin
      work_r            <= head;
      innovation_base_r <= {measured, 16'd255} - start_line.phase;
      phase_before_r    <= start_line.phase;
      slope_before_r    <= start_line.slope;
    end
  end

  pbd_track_mac #(
      .A_W  (LINE_W),
      .B_W  (DISTANCE_W + 1),
      .OUT_W(LINE_W)
  ) u_predict (
      .i_clk       (i_clk),
      .i_a         (start_line.slope),
      .i_b         ($signed({1'b0, head.distance})),
      .i_add       (phase_before_r),
      .i_from      (innovation_base_r),
      .o_sum       (predicted),
      .o_difference(innovation_full)
  );

  always_ff @(posedge i_clk) begin
    predicted_r <= predicted;
  end

  // Weight the innovation and add it to the line, rounding in the same sums
  pbd_track_mac #(
      .A_W  (ERROR_W),
      .B_W  (PHASE_GAIN_W + 1),
      .OUT_W(PHASE_SUM_W)
  ) u_phase (
      .i_clk       (i_clk),
      .i_a         ($signed(innovation_full[LINE_W-1:LINE_FRACTION])),
      .i_b         ($signed({1'b0, work_r.phase_gain})),
      .i_add       ({predicted_r, 1'b1, 15'd0}),
      .i_from      ('0),
      .o_sum       (phase_sum),
      .o_difference(unused_phase_difference)
  );

  pbd_track_mac #(
      .A_W  (ERROR_W),
      .B_W  (SLOPE_GAIN_W + 1),
      .OUT_W(SLOPE_SUM_W)
  ) u_slope (
      .i_clk       (i_clk),
      .i_a         ($signed(innovation_full[LINE_W-1:LINE_FRACTION])),
      .i_b         ($signed({1'b0, work_r.slope_gain})),
      .i_add       (SLOPE_SUM_W'($signed({slope_before_r, 1'b1, 23'd0}))),
      .i_from      ('0),
      .o_sum       (slope_sum),
      .o_difference(unused_slope_difference)
  );

  assign slope_wide = $signed(slope_sum[SLOPE_SUM_W-1:24]);

  always_comb begin
    if (slope_wide > (SLOPE_SUM_W - 24)'(32'sh7fff_ffff)) begin
      slope_clamped = LINE_W'(32'h7fff_ffff);
    end else if (slope_wide < -(SLOPE_SUM_W - 24)'(33'sh0_8000_0000)) begin
      slope_clamped = LINE_W'(32'h8000_0000);
    end else begin
      slope_clamped = slope_wide[LINE_W-1:0];
    end
  end

  // Keep the line, the UW starting it with a slope of 0
  always_ff @(posedge i_clk) begin
    if (start && head.is_uw) begin
      line_r.phase <= {measured, 16'd0};
      line_r.slope <= '0;
    end else if (start && head.load_state) begin
      line_r <= head.line;
    end else if (fresh) begin
      line_r <= line_now;
    end
  end

  // Hand the job to the rotation set-up with its new line
  always_comb begin
    done_job.ctx        = work_r.ctx;
    done_job.centre     = work_r.centre;
    done_job.previous   = work_r.previous;
    done_job.own        = work_r.own;
    done_job.refine     = work_r.refine;
    done_job.modulation = work_r.modulation;
    done_job.line       = line_now;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_later_r <= 1'b0;
    end else begin
      done_later_r <= start && !start_absorb;
    end
  end

  assign done_push = fresh || done_later_r;

  pbd_fifo #(
      .WIDTH($bits(done_job_t)),
      .DEPTH(DONE_JOBS)
  ) u_done (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_valid(done_push),
      /* verilator lint_off PINCONNECTEMPTY */
      .o_ready(),
      /* verilator lint_on PINCONNECTEMPTY */
      .i_data (done_job),
      .o_valid(done_valid),
      .i_ready(done_pop),
      .o_data (done_data),
      .o_count(done_count)
  );

  // Save the line with the last job of a chunk
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_save_valid <= 1'b0;
    end else begin
      o_save_valid <= done_push && work_r.chunk_last;
    end
    o_save_ctx <= work_r.ctx;
    o_save     <= line_now;
  end

  // Release the segments of each job, the held one first, one a cycle
  assign done_head = done_job_t'(done_data);
  assign released = own_turn_r ? done_head.own : done_head.previous;
  assign advance = done_valid && (!released.valid || (32'(output_count) + 32'(in_flight) < OUTPUTS));
  assign set_up_push = advance && released.valid;
  assign done_pop = advance && (own_turn_r || !done_head.own.valid);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      own_turn_r <= 1'b0;
    end else if (advance) begin
      own_turn_r <= !done_pop;
    end
  end

  always_ff @(posedge i_clk) begin
    logic [START_OFFSET_W-1:0] difference;
    difference = {released.first_symbol[START_OFFSET_W-2:0], 1'b0} - done_head.centre[START_OFFSET_W-1:0];
    if (!i_rst_n) begin
      set_up_valid_r <= '0;
    end else begin
      set_up_valid_r <= {set_up_valid_r[SET_UP_LATENCY-2:0], set_up_push};
    end
    offset_r <= $signed(difference);
    set_up_r[0] <= '{
        ctx: done_head.ctx,
        start: released.start,
        count: released.count,
        follow: released.follow,
        refine: done_head.refine,
        modulation: done_head.modulation,
        line: done_head.line
    };
    for (int stage = 1; stage < SET_UP_LATENCY; stage++) begin
      set_up_r[stage] <= set_up_r[stage-1];
    end
  end

  always_comb begin
    in_flight = '0;
    for (int stage = 0; stage < SET_UP_LATENCY; stage++) begin
      in_flight = in_flight + 2'(set_up_valid_r[stage]);
    end
  end

  // Phase of the first symbol from the line
  pbd_symdp_mult #(
      .A_W(LINE_W),
      .B_W(START_OFFSET_W)
  ) u_start (
      .i_clk    (i_clk),
      .i_a      (set_up_r[0].line.slope),
      .i_b      (offset_r),
      .o_product(start_product)
  );

  /* verilator lint_off UNUSEDSIGNAL */
  // Only the integer bits of the start phase are read out
  always_comb begin
    logic [LINE_W-1:0] start_phase;
    set_up_t last;
    last                   = set_up_r[SET_UP_LATENCY-1];
    start_phase            = last.line.phase + start_product[LINE_W-1:0];
    set_up_out.ctx         = last.ctx;
    set_up_out.start       = last.start;
    set_up_out.count       = last.count;
    set_up_out.phase_first = start_phase[LINE_W-1:LINE_FRACTION];
    set_up_out.phase_step  = last.line.slope[LINE_FRACTION+PHASE_W-2:LINE_FRACTION-1];
    set_up_out.follow      = last.follow;
    set_up_out.refine      = last.refine;
    set_up_out.modulation  = last.modulation;
  end
  /* verilator lint_on UNUSEDSIGNAL */

  pbd_fifo #(
      .WIDTH($bits(readout_t)),
      .DEPTH(OUTPUTS)
  ) u_outputs (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_valid(set_up_valid_r[SET_UP_LATENCY-1]),
      .o_ready(output_ready),
      .i_data (set_up_out),
      .o_valid(o_readout_valid),
      .i_ready(i_readout_ready),
      .o_data (o_readout),
      .o_count(output_count)
  );

  assign o_idle = (job_count == '0) && !job_valid && !measure_valid && (update_r == '0) && !done_later_r && !done_valid
      && (set_up_valid_r == '0) && (output_count == '0);

`ifndef SYNTHESIS
  a_slope_change_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fresh |-> slope_wide - (SLOPE_SUM_W - 24)'(slope_before_r) < (SLOPE_SUM_W - 24)'(1 << 30)
        && slope_wide - (SLOPE_SUM_W - 24)'(slope_before_r) > -(SLOPE_SUM_W - 24)'(1 << 30));

  a_measure_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) measure_valid |-> job_valid);

  a_released_segment_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    job_push |-> !(i_job.is_uw && i_job.previous.valid) && (i_job.is_uw || i_job.absorb || !i_job.previous.valid));

  a_output_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    set_up_valid_r[SET_UP_LATENCY-1] |-> output_ready);

  a_done_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) done_push |-> done_count < DONE_COUNT_W'(DONE_JOBS));

  a_done_one_at_a_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(fresh && done_later_r));
`endif

endmodule

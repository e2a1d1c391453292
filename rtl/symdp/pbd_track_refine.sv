// Decision-directed phase correction of each held segment

module pbd_track_refine
  import pbd_pkg::*;
  import pbd_symdp_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Buffer writes from the input stage
    input logic                   i_write,
    input logic      [RING_W-1:0] i_write_address,
    input buffered_t              i_write_data,

    // Segments from the phase estimator
    input  logic     i_job_valid,
    output logic     o_job_ready,
    input  readout_t i_job,

    // First ring entry not yet written
    input logic [RING_W-1:0] i_frontier,

    // Corrected segments toward the readout
    output logic     o_job_valid,
    input  logic     i_job_ready,
    output readout_t o_job,

    output logic o_busy
);

  localparam int JOBS = 16;
  localparam int JOB_W = $bits(readout_t);
  localparam int JOB_COUNT_W = $clog2(JOBS + 1);
  localparam int READ_LATENCY = 2;
  localparam int CORDIC_LATENCY = 18;
  localparam int SUM_W = 26;
  localparam int MEAN_W = SUM_W + REFINE_RECIPROCAL_W + 1;
  localparam int ORDER_GAIN_W = 16;

  // Cycles from the sum to the correction, through the lookup and both multiplies
  localparam int FINISH_CORRECTION = 7;
  localparam int FINISH_W = FINISH_CORRECTION + 1;

  // Tag carried with each symbol through the rotation and the CORDIC
  typedef struct packed {
    logic data;
    logic first;
    logic last;
    modulation_e modulation;
  } refine_tag_t;

  localparam int TAG_W = $bits(refine_tag_t);

  logic active_r;
  logic follow_r;
  logic [HALF_INDEX_W:0] read_count_r;
  logic [PHASE_W-1:0] read_step_r;
  modulation_e read_modulation_r;
  logic [HALF_INDEX_W:0] index_r;
  logic [RING_W-1:0] pointer_r;
  logic [PHASE_W-1:0] phase_r;
  logic read;
  logic last_read;
  logic take;
  logic [READ_LATENCY-1:0] read_d_r;
  logic [PHASE_W-1:0] phase_d_r[READ_LATENCY];
  refine_tag_t tag_d_r[READ_LATENCY];
  logic [$bits(buffered_t)-1:0] read_data;
  // Only the kind and the symbol of a buffered entry are used here
  /* verilator lint_off UNUSEDSIGNAL */
  buffered_t read_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  refine_tag_t rotate_tag;
  logic rotated_valid;
  logic signed [SYMBOL_W+1:0] rotated_real;
  logic signed [SYMBOL_W+1:0] rotated_imag;
  refine_tag_t rotated_tag;
  logic angle_valid;
  logic [15:0] angle;
  refine_tag_t angle_tag_r[CORDIC_LATENCY];
  logic error_valid_r;
  refine_tag_t error_tag_r;
  logic signed [15:0] error_r;
  logic signed [SUM_W-1:0] sum_r;
  logic [REFINE_COUNT_W-1:0] data_count_r;
  logic finish_r;
  logic signed [SUM_W-1:0] finish_sum_r;
  logic [REFINE_COUNT_W-1:0] finish_count_r;
  modulation_e finish_modulation_r;
  logic [REFINE_RECIPROCAL_W-1:0] reciprocal_r;
  logic [ORDER_GAIN_W-1:0] order_gain_r;
  logic [ORDER_GAIN_W-1:0] order_gain_d_r[3];
  logic signed [MEAN_W-1:0] mean_product;
  logic signed [PHASE_W-1:0] mean_r;
  logic signed [PHASE_W+ORDER_GAIN_W:0] correction_product;
  logic [PHASE_W-1:0] correction_r;
  logic [FINISH_W-1:0] finish_d_r;
  logic result_push;
  logic job_fifo_ready;
  logic job_fifo_valid;
  logic [JOB_W-1:0] job_fifo_data;
  logic [JOB_COUNT_W-1:0] job_count;
  logic result_ready;
  logic result_valid;
  logic [PHASE_W-1:0] result_data;
  readout_t head_job;

  pbd_ram_1r1w #(
      .DEPTH(1 << RING_W),
      .WIDTH($bits(buffered_t))
  ) u_buffer (
      .i_clk          (i_clk),
      .i_write        (i_write),
      .i_write_address(i_write_address),
      .i_write_data   (i_write_data),
      .i_read         (read),
      .i_read_address (pointer_r),
      .o_read_data    (read_data)
  );

  // Take a segment while the job queue has room, in the cycle of the last read at the earliest
  assign read = active_r && (!follow_r || pointer_r != i_frontier);
  assign last_read = read && (index_r + 1'b1 == read_count_r);
  assign o_job_ready = (!active_r || last_read) && job_fifo_ready;
  assign take = i_job_valid && o_job_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
    end else if (take) begin
      active_r <= 1'b1;
    end else if (last_read) begin
      active_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      follow_r          <= i_job.follow;
      read_count_r      <= i_job.count;
      read_step_r       <= i_job.phase_step;
      read_modulation_r <= i_job.modulation;
      index_r           <= '0;
      pointer_r         <= i_job.start;
      phase_r           <= i_job.phase_first;
    end else if (read) begin
      index_r   <= index_r + 1'b1;
      pointer_r <= pointer_r + 1'b1;
      phase_r   <= phase_r + read_step_r;
    end
  end

  // Queue the segment until its correction is known
  pbd_fifo #(
      .WIDTH(JOB_W),
      .DEPTH(JOBS)
  ) u_jobs (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_valid(take),
      .o_ready(job_fifo_ready),
      .i_data (i_job),
      .o_valid(job_fifo_valid),
      .i_ready(o_job_valid && i_job_ready),
      .o_data (job_fifo_data),
      .o_count(job_count)
  );

  // Align the phase and tag with the buffer output
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_d_r <= '0;
    end else begin
      read_d_r <= {read_d_r[READ_LATENCY-2:0], read};
    end
    phase_d_r[0]          <= phase_r;
    tag_d_r[0].first      <= index_r == '0;
    tag_d_r[0].last       <= index_r + 1'b1 == read_count_r;
    tag_d_r[0].modulation <= read_modulation_r;
    tag_d_r[0].data       <= 1'b0;
    for (int i = 1; i < READ_LATENCY; i++) begin
      phase_d_r[i] <= phase_d_r[i-1];
      tag_d_r[i]   <= tag_d_r[i-1];
    end
  end

  assign read_entry = buffered_t'(read_data);

  always_comb begin
    rotate_tag      = tag_d_r[READ_LATENCY-1];
    rotate_tag.data = read_entry.kind == SYM_DATA;
  end

  // Derotate by the estimated phase
  pbd_symdp_rotate #(
      .IN_W (SYMBOL_W),
      .TAG_W(TAG_W)
  ) u_rotate (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_valid(read_d_r[READ_LATENCY-1]),
      .i_real (read_entry.symbol.i),
      .i_imag (read_entry.symbol.q),
      .i_phase(phase_d_r[READ_LATENCY-1]),
      .i_tag  (rotate_tag),
      .o_valid(rotated_valid),
      .o_real (rotated_real),
      .o_imag (rotated_imag),
      .o_tag  (rotated_tag)
  );

  // Measure the angle of every symbol
  pbd_track_cordic #(
      .IN_W      (SYMBOL_W + 2),
      .ITERATIONS(16)
  ) u_cordic (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(rotated_valid),
      .i_real (rotated_real),
      .i_imag (rotated_imag),
      .o_valid(angle_valid),
      .o_phase(angle)
  );

  always_ff @(posedge i_clk) begin
    angle_tag_r[0] <= rotated_tag;
    for (int i = 1; i < CORDIC_LATENCY; i++) begin
      angle_tag_r[i] <= angle_tag_r[i-1];
    end
  end

  // Fold the angle onto the nearest decision direction
  always_ff @(posedge i_clk) begin
    logic [15:0] folded;
    unique case (angle_tag_r[CORDIC_LATENCY-1].modulation)
      MOD_8PSK:   folded = angle << 3;
      MOD_16APSK: folded = (angle << 3) + (angle << 2) - 16'h8000;
      default:    folded = (angle << 2) - 16'h8000;
    endcase
    if (!i_rst_n) begin
      error_valid_r <= 1'b0;
    end else begin
      error_valid_r <= angle_valid;
    end
    error_tag_r <= angle_tag_r[CORDIC_LATENCY-1];
    error_r     <= $signed(folded);
  end

  // Sum the errors of the data symbols of the segment
  always_ff @(posedge i_clk) begin
    logic signed [SUM_W-1:0] sum_base;
    logic [REFINE_COUNT_W-1:0] count_base;
    sum_base   = error_tag_r.first ? '0 : sum_r;
    count_base = error_tag_r.first ? '0 : data_count_r;
    if (error_valid_r) begin
      sum_r        <= error_tag_r.data ? sum_base + SUM_W'(error_r) : sum_base;
      data_count_r <= error_tag_r.data ? count_base + 1'b1 : count_base;
    end
  end

  // Scale the sum by the reciprocal count and the decision order
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      finish_r <= 1'b0;
    end else begin
      finish_r <= error_valid_r && error_tag_r.last;
    end
    if (finish_r) begin
      finish_sum_r        <= sum_r;
      finish_count_r      <= data_count_r;
      finish_modulation_r <= error_tag_r.modulation;
    end
  end

  always_ff @(posedge i_clk) begin
    reciprocal_r <= REFINE_RECIPROCAL[finish_count_r];
    unique case (finish_modulation_r)
      MOD_8PSK:   order_gain_r <= ORDER_GAIN_W'(REFINE_ORDER_GAIN_8);
      MOD_16APSK: order_gain_r <= ORDER_GAIN_W'(REFINE_ORDER_GAIN_12);
      default:    order_gain_r <= ORDER_GAIN_W'(REFINE_ORDER_GAIN_4);
    endcase
    order_gain_d_r[0] <= order_gain_r;
    order_gain_d_r[1] <= order_gain_d_r[0];
    order_gain_d_r[2] <= order_gain_d_r[1];
  end

  pbd_symdp_mult #(
      .A_W(SUM_W),
      .B_W(REFINE_RECIPROCAL_W + 1)
  ) u_mean (
      .i_clk    (i_clk),
      .i_a      (finish_sum_r),
      .i_b      ($signed({1'b0, reciprocal_r})),
      .o_product(mean_product)
  );

  /* verilator lint_off UNUSEDSIGNAL */
  // Only the low bits of the shifted mean form the phase
  always_ff @(posedge i_clk) begin
    logic signed [MEAN_W-1:0] mean_shifted;
    mean_shifted = mean_product >>> REFINE_MEAN_SHIFT;
    mean_r <= mean_shifted[PHASE_W-1:0];
  end
  /* verilator lint_on UNUSEDSIGNAL */

  pbd_symdp_mult #(
      .A_W(PHASE_W),
      .B_W(ORDER_GAIN_W + 1)
  ) u_correction (
      .i_clk    (i_clk),
      .i_a      (mean_r),
      .i_b      ($signed({1'b0, order_gain_d_r[2]})),
      .o_product(correction_product)
  );

  /* verilator lint_off UNUSEDSIGNAL */
  // Only the low bits of the shifted correction form the phase
  always_ff @(posedge i_clk) begin
    logic signed [PHASE_W+ORDER_GAIN_W:0] correction_shifted;
    correction_shifted = correction_product >>> ORDER_GAIN_W;
    if (!i_rst_n) begin
      finish_d_r <= '0;
    end else begin
      finish_d_r <= {finish_d_r[FINISH_W-2:0], finish_r};
    end
    if (finish_d_r[FINISH_CORRECTION-1]) begin
      correction_r <= correction_shifted[PHASE_W-1:0];
    end
  end
  /* verilator lint_on UNUSEDSIGNAL */

  assign result_push = finish_d_r[FINISH_CORRECTION];

  // Hold the corrections in segment order
  pbd_fifo #(
      .WIDTH(PHASE_W),
      .DEPTH(JOBS)
  ) u_results (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_valid(result_push),
      .o_ready(result_ready),
      .i_data (correction_r),
      .o_valid(result_valid),
      .i_ready(o_job_valid && i_job_ready),
      .o_data (result_data),
      /* verilator lint_off PINCONNECTEMPTY */
      .o_count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Correct the phase of the oldest segment
  assign head_job = readout_t'(job_fifo_data);

  always_comb begin
    o_job             = head_job;
    o_job.phase_first = head_job.phase_first + result_data;
  end

  assign o_job_valid = job_fifo_valid && result_valid;
  assign o_busy = active_r || (job_count != '0);

`ifndef SYNTHESIS
  a_result_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) result_push |-> result_ready);

  a_result_has_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) result_valid |-> job_fifo_valid);
`endif

endmodule

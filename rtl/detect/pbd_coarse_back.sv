// Coarse estimator, frequency, phase and gain

module pbd_coarse_back
  import pbd_pkg::*;
  import pbd_detect_pkg::*;
#(
    parameter int PRODUCT_SHIFT_W = 5
) (
    input logic i_clk,
    input logic i_rst_n,

    // Interpolated segments of the burst in the front half
    input logic                        i_clear,
    input logic                        i_segment_valid,
    input logic  [SEGMENT_INDEX_W-1:0] i_segment_index,
    input zseg_t                       i_segment_i,
    input zseg_t                       i_segment_q,
    input logic  [SEGMENT_INDEX_W-1:0] i_span,
    input logic  [PRODUCT_SHIFT_W-1:0] i_product_shift,

    // Burst handed over after its last segment
    input  logic        i_start,
    input  coarse_job_t i_job,
    output logic        o_busy,

    // Initial state and report metrics
    output logic            o_init_valid,
    input  logic            i_init_ready,
    output burst_init_t     o_init,
    output logic            o_metrics_valid,
    input  logic            i_metrics_ready,
    output coarse_metrics_t o_metrics
);

  localparam int RACC_W = 32;
  localparam int RPROD_W = 2 * ZSEG_W;
  localparam int LEAD_W = $clog2(RACC_W);
  localparam int RECIP_EXP_W = $clog2(CORDIC_W);

  // Cycles from a state's first cycle until its normalised vector reaches the CORDIC
  localparam int NORMALISE_CYCLES = 3;

  // Steps of the frequency and final states, each after its multiplies have settled
  localparam int STEP_OMEGA = 4;
  localparam int FREQUENCY_DONE = STEP_OMEGA + 1;
  localparam int FINAL_DONE = 8;

  typedef logic signed [RACC_W-1:0] racc_t;
  typedef logic signed [ANGLE_W-1:0] angle_t;

  typedef enum logic [3:0] {
    BACK_IDLE,
    VECTOR1,
    ROTATE2,
    VECTOR3,
    FREQUENCY,
    PASS2,
    VECTOR4,
    FINAL,
    REPORT
  } back_e;

  back_e back_r;
  logic [7:0] back_count_r;
  logic back_done;

  // Burst registers
  ctx_t back_ctx_r;
  logic signed [7:0] back_lag_r;
  logic [15:0] back_metric_r;
  logic [15:0] back_nominal_r;
  logic signed [9:0] back_offset_r;
  logic [SEGMENT_INDEX_W:0] back_segments_r;
  logic [SEGMENT_INDEX_W-1:0] back_span_r;

  // Segment products
  logic zi_read;
  logic [SEGMENT_INDEX_W-1:0] zi_read_index;
  logic [2*ZSEG_W-1:0] zi_read_data;
  logic segment_valid_r;
  logic [SEGMENT_INDEX_W-1:0] segment_index_r;
  zseg_t zd_i_r;
  zseg_t zd_q_r;
  zseg_t zp_i_r;
  zseg_t zp_q_r;
  zseg_t back_i;
  zseg_t back_q;
  logic signed [RPROD_W-1:0] r1_product[4];
  logic signed [RPROD_W-1:0] rl_product[4];
  logic [4:0] r1_use_r;
  logic [4:0] rl_use_r;
  logic signed [RPROD_W:0] r1_sum_i_r;
  logic signed [RPROD_W:0] r1_sum_q_r;
  logic signed [RPROD_W:0] rl_sum_i_r;
  logic signed [RPROD_W:0] rl_sum_q_r;
  racc_t r1_term_i_r;
  racc_t r1_term_q_r;
  racc_t rl_term_i_r;
  racc_t rl_term_q_r;
  racc_t r1_i_r;
  racc_t r1_q_r;
  racc_t rl_i_r;
  racc_t rl_q_r;

  // Normaliser and CORDIC
  racc_t norm_in_i;
  racc_t norm_in_q;
  racc_t norm_i_r;
  racc_t norm_q_r;
  logic [LEAD_W-1:0] lead;
  logic signed [LEAD_W+1:0] norm_shift_r;
  logic signed [CORDIC_W-1:0] normal_i;
  logic signed [CORDIC_W-1:0] normal_q;
  logic cordic_valid;
  logic cordic_vector;
  logic signed [CORDIC_W-1:0] cordic_x;
  logic signed [CORDIC_W-1:0] cordic_y;
  angle_t cordic_z;
  logic cordic_valid_r;
  logic cordic_vector_r;
  logic signed [CORDIC_W-1:0] cordic_x_r;
  logic signed [CORDIC_W-1:0] cordic_y_r;
  angle_t cordic_z_r;
  logic cordic_out_valid;
  logic signed [CORDIC_W-1:0] cordic_out_x;
  logic signed [CORDIC_W-1:0] cordic_out_y;
  angle_t cordic_out_z;

  // Frequency, phase and gain
  angle_t theta1_r;
  logic signed [CORDIC_W-1:0] rot_x_r;
  logic signed [CORDIC_W-1:0] rot_y_r;
  logic signed [ANGLE_W+SEGMENT_INDEX_W:0] theta_span_r;
  logic signed [ANGLE_W+SEGMENT_INDEX_W:0] theta1_span;
  angle_t rotate_angle_r;
  logic [16:0] span_recip;
  logic [16:0] span_recip_r;
  logic signed [ANGLE_W+SEGMENT_INDEX_W+18:0] omega_product;
  logic signed [23:0] omega_r;
  angle_t pass2_angle_r;
  logic [SEGMENT_INDEX_W:0] pass2_issue_r;
  logic [SEGMENT_INDEX_W:0] pass2_done_r;
  racc_t p_i_r;
  racc_t p_q_r;
  logic signed [LEAD_W+1:0] p_shift_r;
  angle_t centre_phase_r;
  logic [CORDIC_W-1:0] magnitude_r;
  logic [RECIP_W-1:0] mag_mantissa;
  logic [RECIP_EXP_W-1:0] mag_exponent;
  logic signed [12:0] phase_weight_r;
  logic signed [36:0] phase_product;
  /* verilator lint_off UNUSEDSIGNAL */
  // Both products are of positive operands small enough to leave their top bits zero
  logic signed [SEGMENT_INDEX_W+19:0] gain_unit;
  logic signed [RECIP_W+18:0] gain_product;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [7:0] gain_shift_r;
  logic [33:0] gain_shifted;

  // Outputs
  logic init_valid_r;
  burst_init_t init_r;
  logic metrics_valid_r;
  coarse_metrics_t metrics_r;

  // Sequence the back half, which overlaps the next burst's stream
  always_comb begin
    back_done = 1'b0;
    case (back_r)
      VECTOR1, ROTATE2, VECTOR3: back_done = cordic_out_valid;
      FREQUENCY: back_done = (back_count_r == 8'(FREQUENCY_DONE));
      PASS2: back_done = (pass2_done_r == back_segments_r) && (back_count_r > 8'd3);
      VECTOR4: back_done = cordic_out_valid;
      FINAL: back_done = (back_count_r == 8'(FINAL_DONE));
      REPORT: back_done = !init_valid_r && !metrics_valid_r;
      default: back_done = 1'b0;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      back_r <= BACK_IDLE;
      back_count_r <= '0;
    end else if (back_r == BACK_IDLE) begin
      back_count_r <= '0;
      if (i_start) back_r <= VECTOR1;
    end else if (back_done) begin
      back_count_r <= '0;
      back_r <= (back_r == REPORT) ? BACK_IDLE : back_e'(back_r + 1'b1);
    end else begin
      back_count_r <= back_count_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      back_ctx_r <= i_job.ctx;
      back_lag_r <= i_job.lag;
      back_metric_r <= i_job.metric;
      back_nominal_r <= i_job.nominal;
      back_offset_r <= i_job.offset;
      back_segments_r <= i_job.segments;
      back_span_r <= i_job.span;
    end
  end

  // Keep the interpolated segments for the span product and the phase pass
  assign zi_read = i_segment_valid || (back_r == PASS2);
  assign zi_read_index = (back_r == PASS2) ? SEGMENT_INDEX_W'(back_count_r) : i_segment_index - i_span;

  pbd_ram_1r1w #(
      .DEPTH       (COARSE_SEGMENTS),
      .WIDTH       (2 * ZSEG_W),
      .READ_LATENCY(1)
  ) u_interpolated (
      .i_clk          (i_clk),
      .i_write        (i_segment_valid),
      .i_write_address(i_segment_index),
      .i_write_data   ({i_segment_q, i_segment_i}),
      .i_read         (zi_read),
      .i_read_address (zi_read_index),
      .o_read_data    (zi_read_data)
  );

  // Correlate each segment with the previous one and with the one a span back
  assign back_i = zi_read_data[0+:ZSEG_W];
  assign back_q = zi_read_data[ZSEG_W+:ZSEG_W];

  // Multiply each segment by the previous one and by the one a span back, conjugated
  for (genvar term = 0; term < 4; term++) begin : g_products
    zseg_t own;
    zseg_t previous;
    zseg_t spanned;

    assign own = (term == 0 || term == 3) ? zd_i_r : zd_q_r;
    assign previous = (term == 0 || term == 2) ? zp_i_r : zp_q_r;
    assign spanned = (term == 0 || term == 2) ? back_i : back_q;

    pbd_coarse_mult #(
        .A_W(ZSEG_W),
        .B_W(ZSEG_W)
    ) u_r1 (
        .i_clk(i_clk),
        .i_a  (own),
        .i_b  (previous),
        .o_p  (r1_product[term])
    );

    pbd_coarse_mult #(
        .A_W(ZSEG_W),
        .B_W(ZSEG_W)
    ) u_rl (
        .i_clk(i_clk),
        .i_a  (own),
        .i_b  (spanned),
        .o_p  (rl_product[term])
    );
  end

  always_ff @(posedge i_clk) begin
    segment_valid_r <= i_segment_valid;
    segment_index_r <= i_segment_index;
    if (i_segment_valid) begin
      zd_i_r <= i_segment_i;
      zd_q_r <= i_segment_q;
    end
    if (segment_valid_r) begin
      zp_i_r <= zd_i_r;
      zp_q_r <= zd_q_r;
    end
    r1_use_r <= {r1_use_r[3:0], segment_valid_r && (segment_index_r != '0)};
    rl_use_r <= {rl_use_r[3:0], segment_valid_r && (segment_index_r >= i_span)};
    r1_sum_i_r <= (RPROD_W + 1)'(r1_product[0]) + (RPROD_W + 1)'(r1_product[1]);
    r1_sum_q_r <= (RPROD_W + 1)'(r1_product[2]) - (RPROD_W + 1)'(r1_product[3]);
    rl_sum_i_r <= (RPROD_W + 1)'(rl_product[0]) + (RPROD_W + 1)'(rl_product[1]);
    rl_sum_q_r <= (RPROD_W + 1)'(rl_product[2]) - (RPROD_W + 1)'(rl_product[3]);

    // Drop only the bits that the burst's level makes safe to drop
    r1_term_i_r <= racc_t'(r1_sum_i_r >>> i_product_shift);
    r1_term_q_r <= racc_t'(r1_sum_q_r >>> i_product_shift);
    rl_term_i_r <= racc_t'(rl_sum_i_r >>> i_product_shift);
    rl_term_q_r <= racc_t'(rl_sum_q_r >>> i_product_shift);
    if (i_clear) begin
      r1_i_r <= '0;
      r1_q_r <= '0;
      rl_i_r <= '0;
      rl_q_r <= '0;
    end else begin
      if (r1_use_r[4]) begin
        r1_i_r <= r1_i_r + r1_term_i_r;
        r1_q_r <= r1_q_r + r1_term_q_r;
      end
      if (rl_use_r[4]) begin
        rl_i_r <= rl_i_r + rl_term_i_r;
        rl_q_r <= rl_q_r + rl_term_q_r;
      end
    end
  end

  // Normalise a vector before the CORDIC so that its angle keeps full precision
  always_comb begin
    case (back_r)
      ROTATE2: begin
        norm_in_i = rl_i_r;
        norm_in_q = rl_q_r;
      end
      VECTOR4: begin
        norm_in_i = p_i_r;
        norm_in_q = p_q_r;
      end
      default: begin
        norm_in_i = r1_i_r;
        norm_in_q = r1_q_r;
      end
    endcase
  end

  always_comb begin
    racc_t abs_i;
    racc_t abs_q;
    racc_t both;
    // Invert rather than negate, since one bit of error in the shift is harmless
    abs_i = norm_in_i[RACC_W-1] ? ~norm_in_i : norm_in_i;
    abs_q = norm_in_q[RACC_W-1] ? ~norm_in_q : norm_in_q;
    both  = abs_i | abs_q;
    lead  = LEAD_W'(leading_one(64'(unsigned'(both))));
  end

  always_ff @(posedge i_clk) begin
    norm_i_r <= norm_in_i;
    norm_q_r <= norm_in_q;
    norm_shift_r <= $signed({2'b0, lead}) - (LEAD_W + 2)'(NORM_TOP);
  end

  always_ff @(posedge i_clk) begin
    normal_i <= CORDIC_W'(norm_shift_r >= 0 ? norm_i_r >>> norm_shift_r : norm_i_r <<< -norm_shift_r);
    normal_q <= CORDIC_W'(norm_shift_r >= 0 ? norm_q_r >>> norm_shift_r : norm_q_r <<< -norm_shift_r);
  end

  // Feed the CORDIC
  always_comb begin
    cordic_valid = 1'b0;
    cordic_vector = 1'b1;
    cordic_x = normal_i;
    cordic_y = normal_q;
    cordic_z = '0;
    case (back_r)
      VECTOR1, VECTOR4: cordic_valid = (back_count_r == 8'(NORMALISE_CYCLES));
      ROTATE2: begin
        cordic_valid = (back_count_r == 8'(NORMALISE_CYCLES));
        cordic_vector = 1'b0;
        cordic_z = rotate_angle_r;
      end
      VECTOR3: begin
        cordic_valid = (back_count_r == 8'd0);
        cordic_x = rot_x_r;
        cordic_y = rot_y_r;
      end
      PASS2: begin
        cordic_valid = (back_count_r >= 8'd1) && (pass2_issue_r < back_segments_r);
        cordic_vector = 1'b0;
        cordic_x = CORDIC_W'($signed(zi_read_data[0+:ZSEG_W]));
        cordic_y = CORDIC_W'($signed(zi_read_data[ZSEG_W+:ZSEG_W]));
        cordic_z = pass2_angle_r;
      end
      default: cordic_valid = 1'b0;
    endcase
  end

  // Register the CORDIC input to keep the operand select out of its first stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cordic_valid_r <= 1'b0;
    end else begin
      cordic_valid_r <= cordic_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    cordic_vector_r <= cordic_vector;
    cordic_x_r <= cordic_x;
    cordic_y_r <= cordic_y;
    cordic_z_r <= cordic_z;
  end

  pbd_coarse_cordic u_cordic (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (cordic_valid_r),
      .i_vector(cordic_vector_r),
      .i_x     (cordic_x_r),
      .i_y     (cordic_y_r),
      .i_z     (cordic_z_r),
      .o_valid (cordic_out_valid),
      .o_x     (cordic_out_x),
      .o_y     (cordic_out_y),
      .o_z     (cordic_out_z)
  );

  // Resolve the span angle with the one-segment angle
  always_comb begin
    case (back_span_r)
      4'd2: span_recip = 17'd32768;
      4'd3: span_recip = 17'd21845;
      4'd4: span_recip = 17'd16384;
      4'd5: span_recip = 17'd13107;
      4'd6: span_recip = 17'd10923;
      4'd7: span_recip = 17'd9362;
      4'd8: span_recip = 17'd8192;
      default: span_recip = 17'd65536;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (back_r == VECTOR1 && cordic_out_valid) begin
      theta1_r <= cordic_out_z;
    end
    if (back_r == ROTATE2 && cordic_out_valid) begin
      rot_x_r <= cordic_out_x;
      rot_y_r <= cordic_out_y;
    end
    if (back_r == VECTOR3 && cordic_out_valid) begin
      theta_span_r <= theta1_span + (ANGLE_W + SEGMENT_INDEX_W + 1)'($signed(cordic_out_z));
    end
    rotate_angle_r <= -angle_t'(theta1_span);
    span_recip_r   <= span_recip;
    if (back_r == FREQUENCY && back_count_r == 8'(STEP_OMEGA)) begin
      omega_r <= 24'(omega_product >>> 16);
    end
  end

  pbd_detect_mult #(
      .A_W(ANGLE_W),
      .B_W(SEGMENT_INDEX_W + 1)
  ) u_theta_span (
      .i_clk(i_clk),
      .i_a  (theta1_r),
      .i_b  ($signed({1'b0, back_span_r})),
      .o_p  (theta1_span)
  );

  pbd_coarse_mult #(
      .A_W(ANGLE_W + SEGMENT_INDEX_W + 1),
      .B_W(18)
  ) u_omega (
      .i_clk(i_clk),
      .i_a  (theta_span_r),
      .i_b  ($signed({1'b0, span_recip_r})),
      .o_p  (omega_product)
  );

  // Derotate every segment by the estimated frequency and sum
  always_ff @(posedge i_clk) begin
    if (back_r == FREQUENCY) begin
      pass2_angle_r <= '0;
      pass2_issue_r <= '0;
      pass2_done_r <= '0;
      p_i_r <= '0;
      p_q_r <= '0;
    end else if (back_r == PASS2) begin
      if (cordic_valid) begin
        pass2_angle_r <= pass2_angle_r - angle_t'(omega_r);
        pass2_issue_r <= pass2_issue_r + 1'b1;
      end
      if (cordic_out_valid) begin
        pass2_done_r <= pass2_done_r + 1'b1;
        p_i_r <= p_i_r + racc_t'(cordic_out_x);
        p_q_r <= p_q_r + racc_t'(cordic_out_y);
      end
    end
  end

  // Phase at the start sample and gain from the summed vector
  always_ff @(posedge i_clk) begin
    if (back_r == VECTOR4 && back_count_r == 8'(NORMALISE_CYCLES - 1)) begin
      p_shift_r <= norm_shift_r;
    end
    if (back_r == VECTOR4 && cordic_out_valid) begin
      centre_phase_r <= cordic_out_z - angle_t'(1 << (ANGLE_W - 3));
      magnitude_r <= cordic_out_x;
    end
    phase_weight_r <= $signed({5'b0, back_offset_r[7:0]}) + 13'sd1792;
    gain_shift_r   <= 8'(mag_exponent) + 8'(p_shift_r) + 8'd4;
  end

  pbd_detect_mult #(
      .A_W(24),
      .B_W(13)
  ) u_phase (
      .i_clk(i_clk),
      .i_a  (omega_r),
      .i_b  (phase_weight_r),
      .o_p  (phase_product)
  );

  pbd_detect_mult #(
      .A_W(18),
      .B_W(SEGMENT_INDEX_W + 2)
  ) u_gain_unit (
      .i_clk(i_clk),
      .i_a  (18'sd5554),
      .i_b  ($signed({1'b0, back_segments_r})),
      .o_p  (gain_unit)
  );

  pbd_detect_mult #(
      .A_W(RECIP_W + 1),
      .B_W(18)
  ) u_gain (
      .i_clk(i_clk),
      .i_a  ($signed({1'b0, mag_mantissa})),
      .i_b  ($signed({1'b0, gain_unit[16:0]})),
      .o_p  (gain_product)
  );

  pbd_detect_recip #(
      .WIDTH(CORDIC_W)
  ) u_gain_recip (
      .i_clk     (i_clk),
      .i_value   (magnitude_r),
      .o_mantissa(mag_mantissa),
      .o_exponent(mag_exponent)
  );

  assign gain_shifted = gain_shift_r[7] ? 34'(gain_product) : 34'(gain_product) >> gain_shift_r;

  // Present the results
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_valid_r <= 1'b0;
      metrics_valid_r <= 1'b0;
    end else if (back_r == FINAL && back_done) begin
      init_valid_r <= 1'b1;
      metrics_valid_r <= 1'b1;
    end else begin
      if (i_init_ready) init_valid_r <= 1'b0;
      if (i_metrics_ready) metrics_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (back_r == FINAL && back_done) begin
      logic signed [ANGLE_W-1:0] start_phase;
      start_phase = centre_phase_r - angle_t'(phase_product >>> 12);
      init_r.ctx <= back_ctx_r;
      init_r.start_sample <= back_nominal_r + 16'($signed(back_offset_r) >>> 8);
      init_r.timing_fraction <= back_offset_r[7:0];
      init_r.frequency <= omega_r;
      init_r.phase <= 16'(start_phase >>> (ANGLE_W - 16));
      init_r.gain <= (gain_shifted > 34'hffff) ? 16'hffff : gain_shifted[15:0];
      init_r.uw_metric <= back_metric_r;
      metrics_r.ctx <= back_ctx_r;
      metrics_r.frequency_offset <= 32'($signed(omega_r)) <<< 1;
      metrics_r.timing_offset <= (32'($signed(back_lag_r)) <<< 8) + 32'($signed(back_offset_r));
      metrics_r.uw_metric <= back_metric_r;
    end
  end

  assign o_init_valid = init_valid_r;
  assign o_init = init_r;
  assign o_metrics_valid = metrics_valid_r;
  assign o_metrics = metrics_r;
  assign o_busy = (back_r != BACK_IDLE);

`ifndef SYNTHESIS
  a_init_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_init_valid && !i_init_ready |=> o_init_valid && $stable(
      o_init
  ));

  a_metrics_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_metrics_valid && !i_metrics_ready |=> o_metrics_valid && $stable(
      o_metrics
  ));

  a_cordic_result_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cordic_out_valid |-> back_r inside {VECTOR1, ROTATE2, VECTOR3, PASS2, VECTOR4});

  a_no_segments_while_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_segment_valid |-> back_r == BACK_IDLE);

  // The next burst's front half clears the span sums only after the normaliser has read them
  a_sums_read_before_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_clear |-> !(back_r == VECTOR1
        || (back_r == ROTATE2 && back_count_r < 8'(NORMALISE_CYCLES))));

  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> back_r == BACK_IDLE);
`endif

endmodule

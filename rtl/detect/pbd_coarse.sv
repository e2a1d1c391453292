// Coarse estimator

module pbd_coarse
  import pbd_pkg::*;
  import pbd_detect_pkg::*;
  import pbd_coarse_bias_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Burst contexts and settings
    input logic                                              i_burst_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only a few fields of the broadcast context are kept
    input burst_t                                            i_burst,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic   [    UW_ENTRIES-1:0][                 7:0] i_uw_length,
    input logic   [    UW_ENTRIES-1:0][2*UW_MAX_SYMBOLS-1:0] i_uw_symbols,
    input logic   [MF_UNIQUE_TAPS-1:0][        MF_TAP_W-1:0] i_mf_taps,

    // Detected bursts
    input  logic    i_result_valid,
    output logic    o_result_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // The noise field is for the report path only
    input  detect_t i_result,
    /* verilator lint_on UNUSEDSIGNAL */

    // Pool read port
    output logic                         o_read_valid,
    input  logic                         i_read_ready,
    output pool_read_t                   o_read,
    input  logic                         i_data_valid,
    input  logic       [POOL_DATA_W-1:0] i_data,

    // Initial state and report metrics
    output logic            o_init_valid,
    input  logic            i_init_ready,
    output burst_init_t     o_init,
    output logic            o_metrics_valid,
    input  logic            i_metrics_ready,
    output coarse_metrics_t o_metrics,

    output logic o_idle,
    output logic [7:0] o_debug_state
);

  localparam int WEIGHT_W = 12;
  localparam int AMP_LEAD_W = $clog2(AMP_W);
  localparam int PRODUCT_SHIFT_W = 5;
  localparam int PRODUCT_HEADROOM = 24;
  localparam int TERM_W = ZSEG_W + WEIGHT_W + 2;

  // Steps of the timing fit, counted from the first cycle in TIMING. The offset settles at step 6,
  // after the amplitude sums, the reciprocal and the two-stage multiply, and is taken two steps
  // later. The weights wait for the two-stage square of the corrected offset.
  localparam int STEP_LEAD = 0;
  localparam int STEP_PRODUCT_SHIFT = 1;
  localparam int STEP_OFFSET = 8;
  localparam int STEP_BIAS = STEP_OFFSET + 1;
  localparam int STEP_WEIGHTS = STEP_BIAS + 3;
  localparam int STEP_TIMING_DONE = STEP_WEIGHTS + 1;

  // Cycles from the last segment read until the back half has summed its last span product
  localparam int PASS1_TAIL = 12;

  typedef enum logic [2:0] {
    IDLE,
    SETUP,
    START,
    STREAM,
    TIMING,
    HOLD,
    PASS1
  } front_e;

  front_e state_r;
  logic [7:0] count_r;
  logic step_done;
  logic handoff;

  // Burst parameters
  logic [UW_INDEX_W-1:0] uw_index_table_r[NUM_CONTEXTS];
  ctx_t ctx_r;
  logic signed [7:0] lag_r;
  logic [15:0] uw_metric_r;
  logic [UW_INDEX_W-1:0] uw_index_r;
  logic [2*UW_MAX_SYMBOLS-1:0] uw_r;
  logic [7:0] used_r;
  logic [7:0] uw_length;
  logic [7:0] uw_used;
  logic [SEGMENT_INDEX_W:0] segments_r;
  logic [SEGMENT_INDEX_W-1:0] span_r;
  logic [15:0] nominal_r;
  logic late_phase_r;
  logic [15:0] first_sample;

  // Reader and filter
  logic job_valid;
  logic job_ready;
  read_job_t job;
  logic pair_valid;
  sample_pair_t pair;
  logic reader_busy;
  logic mf_valid;
  logic signed [1:0][MF_OUT_W-1:0] mf_i;
  logic signed [1:0][MF_OUT_W-1:0] mf_q;
  logic signed [1:0][MF_OUT_W-1:0] mf_i_prev_r;
  logic signed [1:0][MF_OUT_W-1:0] mf_q_prev_r;
  logic [PAIR_COUNT_W-1:0] beat_r;

  // Segment sums for the early, on-time and late phases
  logic signed [MF_OUT_W-1:0] tap_i[3];
  logic signed [MF_OUT_W-1:0] tap_q[3];
  logic [7:0] symbol_r;
  logic symbol_valid;
  zseg_t zacc_i_r[3];
  zseg_t zacc_q_r[3];
  zseg_t znxt_i[3];
  zseg_t znxt_q[3];
  logic seg_write;
  logic [SEGMENT_INDEX_W-1:0] seg_write_index;
  logic [6*ZSEG_W-1:0] seg_write_data;
  logic [3:0] seg_mag_valid_r;
  logic seg_mag_last_r[4];
  logic [AMP_W-1:0] seg_mag_r[3];
  zseg_t seg_i_r[3];
  zseg_t seg_q_r[3];
  logic [ZSEG_W:0] seg_abs_i_r[3];
  logic [ZSEG_W:0] seg_abs_q_r[3];
  logic [ZSEG_W:0] seg_big_r[3];
  logic [ZSEG_W:0] seg_small_r[3];
  logic [AMP_W-1:0] amp_r[3];
  logic stream_done_r;

  // Timing
  logic signed [AMP_W+1:0] num_r;
  logic signed [AMP_W+1:0] side_sum_r;
  logic signed [AMP_W+2:0] den_r;
  logic [RECIP_W-1:0] den_mantissa;
  logic [$clog2(AMP_W + 1)-1:0] den_exponent;
  logic signed [AMP_W+RECIP_W+2:0] offset_product;
  logic signed [AMP_W+RECIP_W+2:0] offset_shifted;
  logic signed [9:0] offset_raw_r;
  logic [7:0] offset_magnitude;
  logic signed [9:0] offset_bias;
  logic signed [9:0] offset_r;
  logic signed [19:0] offset_square;
  logic signed [WEIGHT_W-1:0] weight_r[3];
  logic [AMP_W-1:0] amp_any;
  logic [AMP_LEAD_W-1:0] amp_lead;
  logic [AMP_LEAD_W-1:0] amp_lead_r;
  logic [PRODUCT_SHIFT_W-1:0] product_shift_r;

  // Segment memories
  logic seg_read;
  logic [SEGMENT_INDEX_W-1:0] seg_read_index;
  logic [6*ZSEG_W-1:0] seg_read_data;

  // Pass 1
  logic [4:0] p1_valid_r;
  logic [SEGMENT_INDEX_W-1:0] p1_index_r[5];
  logic signed [ZSEG_W+WEIGHT_W-1:0] p1_term_i[3];
  logic signed [ZSEG_W+WEIGHT_W-1:0] p1_term_q[3];
  logic signed [TERM_W-1:0] p1_pair_i_r;
  logic signed [TERM_W-1:0] p1_pair_q_r;
  logic signed [TERM_W-1:0] p1_late_i_r;
  logic signed [TERM_W-1:0] p1_late_q_r;
  zseg_t zi_i_r;
  zseg_t zi_q_r;

  // Back half
  coarse_job_t job_out;
  logic back_busy;

  // Remember the unique word of each context
  always_ff @(posedge i_clk) begin
    if (i_burst_valid) begin
      uw_index_table_r[i_burst.ctx] <= i_burst.uw_index;
    end
  end

  assign o_result_ready = (state_r == IDLE);

  // Sequence the front half, which streams the unique word and interpolates the segments
  always_comb begin
    step_done = 1'b0;
    case (state_r)
      SETUP: step_done = 1'b1;
      START: step_done = job_ready;
      STREAM: step_done = stream_done_r;
      TIMING: step_done = (count_r == 8'(STEP_TIMING_DONE));
      HOLD: step_done = !back_busy;
      PASS1: step_done = (count_r == 8'({1'b0, segments_r}) + 8'(PASS1_TAIL));
      default: step_done = 1'b0;
    endcase
  end

  assign handoff = (state_r == PASS1) && step_done;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= IDLE;
      count_r <= '0;
    end else if (state_r == IDLE) begin
      count_r <= '0;
      if (i_result_valid) state_r <= SETUP;
    end else if (step_done) begin
      count_r <= '0;
      state_r <= (state_r == PASS1) ? IDLE : front_e'(state_r + 1'b1);
    end else begin
      count_r <= count_r + 1'b1;
    end
  end

  // Clamp the unique word to whole segments
  assign uw_length = i_uw_length[uw_index_r];
  assign uw_used   = uw_used_symbols(uw_length);

  // Capture the burst
  always_ff @(posedge i_clk) begin
    if (i_result_valid && o_result_ready) begin
      ctx_r <= i_result.ctx;
      lag_r <= i_result.lag;
      uw_metric_r <= i_result.metric;
      uw_index_r <= uw_index_table_r[i_result.ctx];
    end
    if (state_r == SETUP) begin
      used_r <= uw_used;
      segments_r <= uw_used[SEGMENT_W+SEGMENT_INDEX_W:SEGMENT_W];
      span_r <= uw_used[SEGMENT_W+SEGMENT_INDEX_W:SEGMENT_W+1];
      nominal_r <= 16'(NOMINAL_START) + 16'($signed(lag_r));
      late_phase_r <= !lag_r[0];
    end
  end

  // Read from nine samples before the first symbol, on an even sample
  assign job_valid = (state_r == START);
  assign job.ctx = ctx_r;
  assign first_sample = nominal_r - 16'(COARSE_LEAD_PAIRS) - 16'(late_phase_r);
  assign job.first_word = first_sample >> 2;
  assign job.skip_half = first_sample[1];
  assign job.pairs = PAIR_COUNT_W'(used_r) + PAIR_COUNT_W'(COARSE_LEAD_PAIRS);

  pbd_detect_reader u_reader (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_job_valid (job_valid),
      .o_job_ready (job_ready),
      .i_job       (job),
      .o_read_valid(o_read_valid),
      .i_read_ready(i_read_ready),
      .o_read      (o_read),
      .i_data_valid(i_data_valid),
      .i_data      (i_data),
      .o_pair_valid(pair_valid),
      .i_pair_ready(1'b1),
      .o_pair      (pair),
      .o_busy      (reader_busy)
  );

  pbd_coarse_mf u_filter (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_taps      (i_mf_taps),
      .i_pair_valid(pair_valid),
      .i_pair      (pair),
      .o_valid     (mf_valid),
      .o_i         (mf_i),
      .o_q         (mf_q)
  );

  // Pick the early, on-time and late outputs of each symbol
  always_comb begin
    if (late_phase_r) begin
      tap_i[0] = mf_i_prev_r[1];
      tap_q[0] = mf_q_prev_r[1];
      tap_i[1] = mf_i[0];
      tap_q[1] = mf_q[0];
      tap_i[2] = mf_i[1];
      tap_q[2] = mf_q[1];
    end else begin
      tap_i[0] = mf_i_prev_r[0];
      tap_q[0] = mf_q_prev_r[0];
      tap_i[1] = mf_i_prev_r[1];
      tap_q[1] = mf_q_prev_r[1];
      tap_i[2] = mf_i[0];
      tap_q[2] = mf_q[0];
    end
  end

  assign symbol_valid = mf_valid && (state_r == STREAM) &&
      (beat_r >= PAIR_COUNT_W'(COARSE_LEAD_PAIRS)) && (symbol_r < used_r);

  // Turn by the conjugate unique-word symbol and accumulate
  always_comb begin
    for (int phase = 0; phase < 3; phase++) begin
      zseg_t add_i;
      zseg_t add_q;
      zseg_t base_i;
      zseg_t base_q;
      base_i = (symbol_r[SEGMENT_W-1:0] == '0) ? '0 : zacc_i_r[phase];
      base_q = (symbol_r[SEGMENT_W-1:0] == '0) ? '0 : zacc_q_r[phase];
      add_i  = ZSEG_W'(tap_i[phase]);
      add_q  = ZSEG_W'(tap_q[phase]);
      case (uw_r[1:0])
        2'd0: begin
          znxt_i[phase] = base_i + add_i;
          znxt_q[phase] = base_q + add_q;
        end
        2'd1: begin
          znxt_i[phase] = base_i + add_q;
          znxt_q[phase] = base_q - add_i;
        end
        2'd2: begin
          znxt_i[phase] = base_i - add_q;
          znxt_q[phase] = base_q + add_i;
        end
        default: begin
          znxt_i[phase] = base_i - add_i;
          znxt_q[phase] = base_q - add_q;
        end
      endcase
    end
  end

  assign seg_write = symbol_valid && (&symbol_r[SEGMENT_W-1:0]);
  assign seg_write_index = symbol_r[SEGMENT_W+SEGMENT_INDEX_W-1:SEGMENT_W];
  assign seg_write_data = {znxt_q[2], znxt_i[2], znxt_q[1], znxt_i[1], znxt_q[0], znxt_i[0]};

  always_ff @(posedge i_clk) begin
    if (state_r == SETUP) begin
      uw_r <= i_uw_symbols[uw_index_r];
    end
    if (state_r == START) begin
      beat_r   <= '0;
      symbol_r <= '0;
    end else if (mf_valid && state_r == STREAM) begin
      beat_r <= beat_r + 1'b1;
      mf_i_prev_r <= mf_i;
      mf_q_prev_r <= mf_q;
      if (symbol_valid) begin
        symbol_r <= symbol_r + 1'b1;
        uw_r <= uw_r >> 2;
        for (int phase = 0; phase < 3; phase++) begin
          zacc_i_r[phase] <= znxt_i[phase];
          zacc_q_r[phase] <= znxt_q[phase];
        end
      end
    end
  end

  pbd_ram_1r1w #(
      .DEPTH       (COARSE_SEGMENTS),
      .WIDTH       (6 * ZSEG_W),
      .READ_LATENCY(1)
  ) u_segments (
      .i_clk          (i_clk),
      .i_write        (seg_write),
      .i_write_address(seg_write_index),
      .i_write_data   (seg_write_data),
      .i_read         (seg_read),
      .i_read_address (seg_read_index),
      .o_read_data    (seg_read_data)
  );

  // Sum approximate magnitudes of each phase over the segments
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seg_mag_valid_r <= '0;
      stream_done_r   <= 1'b0;
    end else begin
      seg_mag_valid_r <= {seg_mag_valid_r[2:0], seg_write};
      stream_done_r   <= seg_mag_valid_r[3] && seg_mag_last_r[3];
    end
  end

  always_ff @(posedge i_clk) begin
    seg_mag_last_r[0] <= (symbol_r == used_r - 1'b1);
    for (int stage = 1; stage < 4; stage++) begin
      seg_mag_last_r[stage] <= seg_mag_last_r[stage-1];
    end
    for (int phase = 0; phase < 3; phase++) begin
      seg_i_r[phase] <= znxt_i[phase];
      seg_q_r[phase] <= znxt_q[phase];
      seg_abs_i_r[phase] <= seg_i_r[phase][ZSEG_W-1] ? -(ZSEG_W + 1)'(seg_i_r[phase]) : (ZSEG_W + 1)'(seg_i_r[phase]);
      seg_abs_q_r[phase] <= seg_q_r[phase][ZSEG_W-1] ? -(ZSEG_W + 1)'(seg_q_r[phase]) : (ZSEG_W + 1)'(seg_q_r[phase]);
      seg_big_r[phase] <= (seg_abs_i_r[phase] > seg_abs_q_r[phase]) ? seg_abs_i_r[phase] : seg_abs_q_r[phase];
      seg_small_r[phase] <= (seg_abs_i_r[phase] > seg_abs_q_r[phase]) ? seg_abs_q_r[phase] : seg_abs_i_r[phase];
      seg_mag_r[phase] <= AMP_W'(seg_big_r[phase]) + AMP_W'(seg_small_r[phase] >> 2) +
          AMP_W'(seg_small_r[phase] >> 3);
    end
    if (state_r == START) begin
      for (int phase = 0; phase < 3; phase++) amp_r[phase] <= '0;
    end else if (seg_mag_valid_r[3]) begin
      for (int phase = 0; phase < 3; phase++) begin
        amp_r[phase] <= amp_r[phase] + seg_mag_r[phase];
      end
    end
  end

  // Fit a parabola through the three phase amplitudes
  always_ff @(posedge i_clk) begin
    num_r <= $signed({2'b0, amp_r[2]}) - $signed({2'b0, amp_r[0]});
    side_sum_r <= $signed({2'b0, amp_r[2]}) + $signed({2'b0, amp_r[0]});
    den_r <= $signed({2'b0, amp_r[1], 1'b0}) - (AMP_W + 3)'(side_sum_r);
  end

  pbd_detect_mult #(
      .A_W(AMP_W + 2),
      .B_W(RECIP_W + 1)
  ) u_offset (
      .i_clk(i_clk),
      .i_a  (num_r),
      .i_b  ($signed({1'b0, den_mantissa})),
      .o_p  (offset_product)
  );

  pbd_detect_recip #(
      .WIDTH(AMP_W + 1)
  ) u_timing_recip (
      .i_clk     (i_clk),
      .i_value   ((AMP_W + 1)'(den_r)),
      .o_mantissa(den_mantissa),
      .o_exponent(den_exponent)
  );

  assign offset_shifted = offset_product >>> (7'(den_exponent) + 7'd9);

  always_ff @(posedge i_clk) begin
    if (state_r == TIMING && count_r == 8'(STEP_OFFSET)) begin
      if (den_r <= 0) begin
        offset_raw_r <= '0;
      end else if (offset_shifted > 256) begin
        offset_raw_r <= 10'sd256;
      end else if (offset_shifted < -256) begin
        offset_raw_r <= -10'sd256;
      end else begin
        offset_raw_r <= 10'(offset_shifted);
      end
    end

    // Remove the pulse's bias
    if (state_r == TIMING && count_r == 8'(STEP_BIAS)) begin
      offset_r <= offset_raw_r + offset_bias;
    end

    // Quadratic interpolation weights in Q10
    if (state_r == TIMING && count_r == 8'(STEP_WEIGHTS)) begin
      weight_r[0] <= WEIGHT_W'((21'(offset_square) - (21'(offset_r) <<< 8)) >>> 7);
      weight_r[1] <= WEIGHT_W'((21'sd65536 - 21'(offset_square)) >>> 6);
      weight_r[2] <= WEIGHT_W'((21'(offset_square) + (21'(offset_r) <<< 8)) >>> 7);
    end
  end

  // Look up the bias of the three-point fit, which is odd in the offset
  assign offset_magnitude = offset_raw_r[9] ? 8'(-offset_raw_r) : 8'(offset_raw_r);

  always_comb begin
    offset_bias = '0;
    if (offset_raw_r >= -10'sd128 && offset_raw_r <= 10'sd128) begin
      offset_bias = offset_raw_r[9] ? -10'(timing_bias(offset_magnitude)) :
          10'(timing_bias(offset_magnitude));
    end
  end

  pbd_detect_mult #(
      .A_W(10),
      .B_W(10)
  ) u_square (
      .i_clk(i_clk),
      .i_a  (offset_r),
      .i_b  (offset_r),
      .o_p  (offset_square)
  );

  // Scale the segment products to the burst's level
  assign amp_any  = amp_r[0] | amp_r[1] | amp_r[2];

  assign amp_lead = AMP_LEAD_W'(leading_one(64'(amp_any)));

  // Keep the summed segment products under 2^31. With L the leading one of the largest phase
  // amplitude, they stay below 2^(2L + 6), so the shift is 2L less the headroom.
  always_ff @(posedge i_clk) begin
    if (state_r == TIMING && count_r == 8'(STEP_LEAD)) begin
      amp_lead_r <= amp_lead;
    end
    if (state_r == TIMING && count_r == 8'(STEP_PRODUCT_SHIFT)) begin
      product_shift_r <= (2 * int'(amp_lead_r) > PRODUCT_HEADROOM) ?
          PRODUCT_SHIFT_W'(2 * int'(amp_lead_r) - PRODUCT_HEADROOM) : '0;
    end
  end

  // Interpolate each segment at the estimated timing
  assign seg_read = (state_r == PASS1) && (count_r < 8'({1'b0, segments_r}));
  assign seg_read_index = SEGMENT_INDEX_W'(count_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p1_valid_r <= '0;
    end else begin
      p1_valid_r <= {p1_valid_r[3:0], seg_read};
    end
  end

  always_ff @(posedge i_clk) begin
    p1_index_r[0] <= seg_read_index;
    for (int stage = 1; stage < 5; stage++) begin
      p1_index_r[stage] <= p1_index_r[stage-1];
    end
    p1_pair_i_r <= TERM_W'(p1_term_i[0]) + TERM_W'(p1_term_i[1]);
    p1_pair_q_r <= TERM_W'(p1_term_q[0]) + TERM_W'(p1_term_q[1]);
    p1_late_i_r <= TERM_W'(p1_term_i[2]);
    p1_late_q_r <= TERM_W'(p1_term_q[2]);
    zi_i_r <= ZSEG_W'((p1_pair_i_r + p1_late_i_r) >>> (WEIGHT_W - 2));
    zi_q_r <= ZSEG_W'((p1_pair_q_r + p1_late_q_r) >>> (WEIGHT_W - 2));
  end

  for (genvar phase = 0; phase < 3; phase++) begin : g_weight
    pbd_detect_mult #(
        .A_W(ZSEG_W),
        .B_W(WEIGHT_W)
    ) u_i (
        .i_clk(i_clk),
        .i_a  ($signed(seg_read_data[2*phase*ZSEG_W+:ZSEG_W])),
        .i_b  (weight_r[phase]),
        .o_p  (p1_term_i[phase])
    );

    pbd_detect_mult #(
        .A_W(ZSEG_W),
        .B_W(WEIGHT_W)
    ) u_q (
        .i_clk(i_clk),
        .i_a  ($signed(seg_read_data[(2*phase+1)*ZSEG_W+:ZSEG_W])),
        .i_b  (weight_r[phase]),
        .o_p  (p1_term_q[phase])
    );
  end

  // Hand the segments and then the burst to the back half
  assign job_out.ctx = ctx_r;
  assign job_out.lag = lag_r;
  assign job_out.metric = uw_metric_r;
  assign job_out.nominal = nominal_r;
  assign job_out.offset = offset_r;
  assign job_out.segments = segments_r;
  assign job_out.span = span_r;

  pbd_coarse_back #(
      .PRODUCT_SHIFT_W(PRODUCT_SHIFT_W)
  ) u_back (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_clear        (state_r == HOLD),
      .i_segment_valid(p1_valid_r[4]),
      .i_segment_index(p1_index_r[4]),
      .i_segment_i    (zi_i_r),
      .i_segment_q    (zi_q_r),
      .i_span         (span_r),
      .i_product_shift(product_shift_r),
      .i_start        (handoff),
      .i_job          (job_out),
      .o_busy         (back_busy),
      .o_init_valid   (o_init_valid),
      .i_init_ready   (i_init_ready),
      .o_init         (o_init),
      .o_metrics_valid(o_metrics_valid),
      .i_metrics_ready(i_metrics_ready),
      .o_metrics      (o_metrics)
  );

  assign o_idle = (state_r == IDLE) && !back_busy && !reader_busy;
  assign o_debug_state = 8'(state_r);

`ifndef SYNTHESIS
  a_pairs_in_stream :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pair_valid |-> state_r == STREAM);

  a_segments_owned_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == PASS1 |-> !back_busy);

  a_span_read_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    p1_valid_r[4] |-> {1'b0, p1_index_r[4]} < segments_r);

  a_product_shift_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == PASS1 |=> $stable(
      product_shift_r
  ));
`endif

endmodule

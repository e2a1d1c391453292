// Segmented differential correlator bank

module pbd_detect_correlator
  import pbd_pkg::*;
  import pbd_detect_pkg::*;
#(
    parameter int LAGS = NUM_LAGS,
    localparam int GROUP_LANES = group_lanes(LAGS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Burst start and unique word
    input logic                        i_start,
    input logic [2*UW_MAX_SYMBOLS-1:0] i_uw_symbols,
    input logic [                 7:0] i_uw_used,

    // Raw sample pairs from the first detector sample on
    input logic         i_pair_valid,
    input sample_pair_t i_pair,

    // Lag metrics, one group of lags a cycle after the last segment
    output logic                                 o_group_valid,
    output logic [  SEGMENT_W-1:0]               o_group_index,
    output logic [GROUP_LANES-1:0][  PEAK_W-1:0] o_group_metric,
    output logic                                 o_group_last,
    output logic [GROUP_LANES-1:0][METRIC_W-1:0] o_group_magnitude,

    // Sums of one lag, read back after the search
    input  logic        [  SEGMENT_W-1:0] i_select_group,
    input  logic        [LAG_INDEX_W-1:0] i_select_lane,
    output logic signed [     DIFF_W-1:0] o_select_i,
    output logic signed [     DIFF_W-1:0] o_select_q,
    output logic        [     PAIR_W-1:0] o_select_pairs
);

  localparam int TAPS = LAGS + 1;
  localparam int EDGE_LAG = (LAGS - 1) / 2;
  localparam int LEAD_PAIRS = detect_lead_pairs(LAGS);
  localparam int FRONT_DELAY = 4;
  localparam int LOG_LEAD_W = $clog2(PAIR_W);

  typedef logic signed [SEGMENT_SUM_W-1:0] acc_t;
  typedef logic signed [PRODUCT_IN_W-1:0] seg_t;
  typedef logic signed [2*PRODUCT_IN_W-1:0] prod_t;
  typedef logic signed [PRODUCT_W-1:0] term_t;
  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic [POWER_W-1:0] power_t;
  typedef logic [ENERGY_SUM_W-1:0] energy_sum_t;
  typedef logic [ENERGY_W-1:0] energy_t;
  typedef logic [PAIR_W-1:0] pair_t;

  // Burst counters
  logic [2*UW_MAX_SYMBOLS-1:0] uw_r, uw_nxt;
  logic [7:0] uw_used_r;
  logic [PAIR_COUNT_W-1:0] pair_count_r, pair_count_nxt;
  logic [7:0] symbol_r, symbol_nxt;
  logic [5:0] segment_r, segment_nxt;

  // Prefilter history
  raw_t [2:0] hist_i_r;
  raw_t [2:0] hist_q_r;
  filtered_t [1:0] filt_i;
  filtered_t [1:0] filt_q;
  logic push;

  // Front delay, matched to the squares of the filtered samples
  logic [FRONT_DELAY-1:0] push_d_r;
  filtered_t [FRONT_DELAY-1:0][1:0] delay_i_r;
  filtered_t [FRONT_DELAY-1:0][1:0] delay_q_r;
  logic [FRONT_DELAY-1:0] step_valid_d_r;
  logic [FRONT_DELAY-1:0] step_load_d_r;
  logic [FRONT_DELAY-1:0] step_end_d_r;
  logic [FRONT_DELAY-1:0] step_last_d_r;
  logic [FRONT_DELAY-1:0][1:0] step_rotation_d_r;
  logic signed [1:0][1:0][2*FILTERED_W-1:0] square_r;
  power_t [1:0] power_r;

  // Filtered window and its sample powers
  filtered_t [TAPS-1:0] win_i_r;
  filtered_t [TAPS-1:0] win_q_r;
  power_t [TAPS-1:0] win_power_r;

  // Correlation step
  logic step_valid_r, step_valid_nxt;
  logic step_load_nxt;
  logic step_end_r, step_end_nxt;
  logic step_last_r, step_last_nxt;
  logic [1:0] step_rotation_nxt;
  acc_t [LAGS-1:0] acc_i_r;
  acc_t [LAGS-1:0] acc_q_r;
  energy_sum_t [LAGS-1:0] acc_energy_r;

  // Segment banks
  seg_t [SEGMENT_SYMBOLS-1:0][GROUP_LANES-1:0] cur_i_r;
  seg_t [SEGMENT_SYMBOLS-1:0][GROUP_LANES-1:0] cur_q_r;
  seg_t [SEGMENT_SYMBOLS-1:0][GROUP_LANES-1:0] prev_i_r;
  seg_t [SEGMENT_SYMBOLS-1:0][GROUP_LANES-1:0] prev_q_r;
  energy_t [SEGMENT_SYMBOLS-1:0][GROUP_LANES-1:0] cur_energy_r;
  energy_t [SEGMENT_SYMBOLS-1:0][GROUP_LANES-1:0] prev_energy_r;
  logic pass_active_r;
  logic [SEGMENT_W-1:0] pass_count_r;
  logic pass_multiply_r;
  logic pass_last_r;
  logic load_bank;

  // Product pipeline
  logic [2:0] mul_valid_r;
  logic [2:0] mul_last_r;
  logic [2:0][SEGMENT_W-1:0] mul_group_r;
  prod_t [GROUP_LANES-1:0] rr;
  prod_t [GROUP_LANES-1:0] qq;
  prod_t [GROUP_LANES-1:0] qr;
  prod_t [GROUP_LANES-1:0] rq;
  logic signed [GROUP_LANES-1:0][2*ENERGY_W+1:0] ee;
  term_t [GROUP_LANES-1:0] term_i_r;
  term_t [GROUP_LANES-1:0] term_q_r;
  logic [GROUP_LANES-1:0][PAIR_TERM_W-1:0] term_pair_r;
  diff_t [SEGMENT_SYMBOLS-1:0][GROUP_LANES-1:0] diff_i_r;
  diff_t [SEGMENT_SYMBOLS-1:0][GROUP_LANES-1:0] diff_q_r;
  pair_t [SEGMENT_SYMBOLS-1:0][GROUP_LANES-1:0] pair_sum_r;
  diff_t [GROUP_LANES-1:0] sum_i;
  diff_t [GROUP_LANES-1:0] sum_q;
  pair_t [GROUP_LANES-1:0] sum_pair;

  // Magnitude and log pipeline
  localparam int MAG_STAGES = 6;
  logic [MAG_STAGES-1:0] mag_valid_r;
  logic [MAG_STAGES-1:0] mag_last_r;
  logic [MAG_STAGES-1:0][SEGMENT_W-1:0] mag_group_r;
  diff_t [GROUP_LANES-1:0] final_i_r;
  diff_t [GROUP_LANES-1:0] final_q_r;
  pair_t [2:0][GROUP_LANES-1:0] final_pair_r;
  logic [GROUP_LANES-1:0][METRIC_W-1:0] magnitude_r;
  logic [GROUP_LANES-1:0][METRIC_W-1:0] magnitude_d_r;
  logic [GROUP_LANES-1:0][METRIC_W-1:0] magnitude_e_r;
  pair_t [GROUP_LANES-1:0] pair_d_r;
  pair_t [GROUP_LANES-1:0] pair_e_r;
  logic [GROUP_LANES-1:0][LOG_LEAD_W-1:0] lead_magnitude_r;
  logic [GROUP_LANES-1:0][LOG_LEAD_W-1:0] lead_pair_r;
  logic [GROUP_LANES-1:0] zero_magnitude_r;
  logic [GROUP_LANES-1:0][LOG_W-1:0] log_magnitude_r;
  logic [GROUP_LANES-1:0][LOG_W-1:0] log_pair_r;
  logic [GROUP_LANES-1:0] zero_log_r;
  logic [GROUP_LANES-1:0][METRIC_W-1:0] abs_i_r;
  logic [GROUP_LANES-1:0][METRIC_W-1:0] abs_q_r;
  logic [GROUP_LANES-1:0][METRIC_W-1:0] big_r;
  logic [GROUP_LANES-1:0][METRIC_W-1:0] eighths_i;
  logic [GROUP_LANES-1:0][METRIC_W-1:0] eighths_q;
  logic [GROUP_LANES-1:0][METRIC_W-1:0] small_eighths_r;
  logic [GROUP_LANES-1:0][METRIC_W-1:0] magnitude;

  // Count pairs, symbols and segments
  always_comb begin
    uw_nxt = uw_r;
    pair_count_nxt = pair_count_r;
    symbol_nxt = symbol_r;
    segment_nxt = segment_r;
    step_valid_nxt = 1'b0;
    step_load_nxt = 1'b0;
    step_end_nxt = 1'b0;
    step_last_nxt = 1'b0;
    step_rotation_nxt = 2'd0;
    push = 1'b0;

    if (i_start) begin
      uw_nxt = i_uw_symbols;
      pair_count_nxt = '0;
      symbol_nxt = '0;
      segment_nxt = '0;
    end else if (i_pair_valid) begin
      pair_count_nxt = pair_count_r + 1'b1;
      push = (pair_count_r >= PAIR_COUNT_W'(LEAD_PAIRS));
      if (pair_count_r >= PAIR_COUNT_W'(LEAD_PAIRS + EDGE_LAG) && symbol_r < uw_used_r) begin
        step_valid_nxt = 1'b1;
        step_load_nxt = (symbol_r[SEGMENT_W-1:0] == '0);
        step_end_nxt = &symbol_r[SEGMENT_W-1:0];
        step_last_nxt = (symbol_r == uw_used_r - 1'b1);
        symbol_nxt = symbol_r + 1'b1;
        uw_nxt = uw_r >> 2;

        // Map the conjugate symbol to a quarter turn
        case (uw_r[1:0])
          2'd0: step_rotation_nxt = 2'd0;
          2'd1: step_rotation_nxt = 2'd3;
          2'd2: step_rotation_nxt = 2'd1;
          default: step_rotation_nxt = 2'd2;
        endcase
      end
    end

    if (step_valid_r && step_end_r) begin
      segment_nxt = segment_r + 1'b1;
    end
  end

  // Delay the steps as long as the sample powers take
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_valid_d_r <= '0;
      step_valid_r <= 1'b0;
      push_d_r <= '0;
    end else begin
      step_valid_d_r <= {step_valid_d_r[FRONT_DELAY-2:0], step_valid_nxt};
      step_valid_r <= step_valid_d_r[FRONT_DELAY-1];
      push_d_r <= {push_d_r[FRONT_DELAY-2:0], push};
    end
  end

  always_ff @(posedge i_clk) begin
    uw_r <= uw_nxt;
    pair_count_r <= pair_count_nxt;
    symbol_r <= symbol_nxt;
    segment_r <= segment_nxt;
    step_load_d_r <= {step_load_d_r[FRONT_DELAY-2:0], step_load_nxt};
    step_end_d_r <= {step_end_d_r[FRONT_DELAY-2:0], step_end_nxt};
    step_last_d_r <= {step_last_d_r[FRONT_DELAY-2:0], step_last_nxt};
    step_rotation_d_r <= {step_rotation_d_r[FRONT_DELAY-2:0], step_rotation_nxt};
    step_end_r <= step_end_d_r[FRONT_DELAY-1];
    step_last_r <= step_last_d_r[FRONT_DELAY-1];
    if (i_start) begin
      uw_used_r <= i_uw_used;
    end
  end

  // Filter over one symbol with taps 1, 2, 1
  always_comb begin
    filt_i[0] = FILTERED_W'(hist_i_r[2]) + (FILTERED_W'(hist_i_r[1]) <<< 1) + FILTERED_W'(hist_i_r[0]);
    filt_q[0] = FILTERED_W'(hist_q_r[2]) + (FILTERED_W'(hist_q_r[1]) <<< 1) + FILTERED_W'(hist_q_r[0]);
    filt_i[1] = FILTERED_W'(hist_i_r[1]) + (FILTERED_W'(hist_i_r[0]) <<< 1) + FILTERED_W'(i_pair.first.i);
    filt_q[1] = FILTERED_W'(hist_q_r[1]) + (FILTERED_W'(hist_q_r[0]) <<< 1) + FILTERED_W'(i_pair.first.q);
  end

  // Square the registered filter outputs
  for (genvar half = 0; half < 2; half++) begin : g_square
    pbd_detect_mult #(
        .A_W(FILTERED_W),
        .B_W(FILTERED_W)
    ) u_square_i (
        .i_clk(i_clk),
        .i_a  (delay_i_r[0][half]),
        .i_b  (delay_i_r[0][half]),
        .o_p  (square_r[half][0])
    );

    pbd_detect_mult #(
        .A_W(FILTERED_W),
        .B_W(FILTERED_W)
    ) u_square_q (
        .i_clk(i_clk),
        .i_a  (delay_q_r[0][half]),
        .i_b  (delay_q_r[0][half]),
        .o_p  (square_r[half][1])
    );
  end

  always_ff @(posedge i_clk) begin
    for (int half = 0; half < 2; half++) begin
      power_r[half] <= power_t'(((2 * FILTERED_W + 1)'(unsigned'(square_r[half][0]))
                                 + (2 * FILTERED_W + 1)'(unsigned'(square_r[half][1]))) >> POWER_DROP);
    end
  end

  // Delay the filtered samples to meet their powers
  always_ff @(posedge i_clk) begin
    delay_i_r[0] <= filt_i;
    delay_q_r[0] <= filt_q;
    for (int stage = 1; stage < FRONT_DELAY; stage++) begin
      delay_i_r[stage] <= delay_i_r[stage-1];
      delay_q_r[stage] <= delay_q_r[stage-1];
    end
  end

  // Shift history and window
  always_ff @(posedge i_clk) begin
    if (i_pair_valid) begin
      hist_i_r[2] <= hist_i_r[0];
      hist_q_r[2] <= hist_q_r[0];
      hist_i_r[1] <= i_pair.first.i;
      hist_q_r[1] <= i_pair.first.q;
      hist_i_r[0] <= i_pair.second.i;
      hist_q_r[0] <= i_pair.second.q;
    end
    if (push_d_r[FRONT_DELAY-1]) begin
      for (int tap = 0; tap < TAPS - 2; tap++) begin
        win_i_r[tap] <= win_i_r[tap+2];
        win_q_r[tap] <= win_q_r[tap+2];
        win_power_r[tap] <= win_power_r[tap+2];
      end
      for (int half = 0; half < 2; half++) begin
        win_i_r[TAPS-2+half] <= delay_i_r[FRONT_DELAY-1][half];
        win_q_r[TAPS-2+half] <= delay_q_r[FRONT_DELAY-1][half];
        win_power_r[TAPS-2+half] <= power_r[half];
      end
    end
  end

  // Accumulate one symbol into every lag, in banks with their own copies of the step controls
  localparam int BANK_LAGS = 9;
  localparam int BANKS = (LAGS + BANK_LAGS - 1) / BANK_LAGS;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    localparam int FIRST = bank * BANK_LAGS;
    localparam int SIZE = (LAGS - FIRST < BANK_LAGS) ? LAGS - FIRST : BANK_LAGS;

    pbd_detect_lag_bank #(
        .LAGS(SIZE)
    ) u_bank (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_step_valid   (step_valid_d_r[FRONT_DELAY-1]),
        .i_step_load    (step_load_d_r[FRONT_DELAY-1]),
        .i_step_rotation(step_rotation_d_r[FRONT_DELAY-1]),
        .i_win_i        (win_i_r[FIRST+:SIZE]),
        .i_win_q        (win_q_r[FIRST+:SIZE]),
        .i_win_power    (win_power_r[FIRST+:SIZE]),
        .o_acc_i        (acc_i_r[FIRST+:SIZE]),
        .o_acc_q        (acc_q_r[FIRST+:SIZE]),
        .o_acc_energy   (acc_energy_r[FIRST+:SIZE])
    );
  end

  // Hand each finished segment to the product bank
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_bank <= 1'b0;
    end else begin
      load_bank <= step_valid_r && step_end_r;
    end
  end

  logic load_first_r;
  logic load_last_r;

  always_ff @(posedge i_clk) begin
    load_first_r <= (segment_r == '0);
    load_last_r  <= step_last_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pass_active_r <= 1'b0;
      pass_count_r  <= '0;
    end else if (load_bank) begin
      pass_active_r <= 1'b1;
      pass_count_r  <= '0;
    end else if (pass_active_r) begin
      pass_count_r <= pass_count_r + 1'b1;
      if (&pass_count_r) begin
        pass_active_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (load_bank) begin
      pass_multiply_r <= !load_first_r;
      pass_last_r <= load_last_r;
    end
  end

  // Rotate the banks by one group a cycle
  always_ff @(posedge i_clk) begin
    if (load_bank) begin
      for (int group = 0; group < SEGMENT_SYMBOLS; group++) begin
        for (int lane = 0; lane < GROUP_LANES; lane++) begin
          if (group * GROUP_LANES + lane < LAGS) begin
            cur_i_r[group][lane] <= seg_t'(acc_i_r[group*GROUP_LANES+lane] >>> SEGMENT_DROP);
            cur_q_r[group][lane] <= seg_t'(acc_q_r[group*GROUP_LANES+lane] >>> SEGMENT_DROP);
            cur_energy_r[group][lane] <= energy_t'(acc_energy_r[group*GROUP_LANES+lane] >> ENERGY_DROP);
          end else begin
            cur_i_r[group][lane] <= '0;
            cur_q_r[group][lane] <= '0;
            cur_energy_r[group][lane] <= '0;
          end
        end
      end
    end else if (pass_active_r) begin
      for (int group = 0; group < SEGMENT_SYMBOLS - 1; group++) begin
        cur_i_r[group] <= cur_i_r[group+1];
        cur_q_r[group] <= cur_q_r[group+1];
        cur_energy_r[group] <= cur_energy_r[group+1];
      end
    end

    if (pass_active_r) begin
      for (int group = 0; group < SEGMENT_SYMBOLS - 1; group++) begin
        prev_i_r[group] <= prev_i_r[group+1];
        prev_q_r[group] <= prev_q_r[group+1];
        prev_energy_r[group] <= prev_energy_r[group+1];
      end
      prev_i_r[SEGMENT_SYMBOLS-1] <= cur_i_r[0];
      prev_q_r[SEGMENT_SYMBOLS-1] <= cur_q_r[0];
      prev_energy_r[SEGMENT_SYMBOLS-1] <= cur_energy_r[0];
    end
  end

  // Multiply the head group by the previous segment
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mul_valid_r <= '0;
    end else begin
      mul_valid_r <= {mul_valid_r[1:0], pass_active_r && pass_multiply_r};
    end
  end

  always_ff @(posedge i_clk) begin
    mul_last_r <= {mul_last_r[1:0], pass_last_r};
    mul_group_r[0] <= pass_count_r;
    for (int stage = 1; stage < 3; stage++) begin
      mul_group_r[stage] <= mul_group_r[stage-1];
    end
    for (int lane = 0; lane < GROUP_LANES; lane++) begin
      term_i_r[lane] <= term_t'(((2 * PRODUCT_IN_W + 1)'(rr[lane]) + (2 * PRODUCT_IN_W + 1)'(qq[lane])) >>> PRODUCT_DROP);
      term_q_r[lane] <= term_t'(((2 * PRODUCT_IN_W + 1)'(qr[lane]) - (2 * PRODUCT_IN_W + 1)'(rq[lane])) >>> PRODUCT_DROP);
      term_pair_r[lane] <= PAIR_TERM_W'(ee[lane]);
    end
  end

  for (genvar lane = 0; lane < GROUP_LANES; lane++) begin : g_product
    pbd_detect_mult #(
        .A_W(PRODUCT_IN_W),
        .B_W(PRODUCT_IN_W)
    ) u_rr (
        .i_clk(i_clk),
        .i_a  (cur_i_r[0][lane]),
        .i_b  (prev_i_r[0][lane]),
        .o_p  (rr[lane])
    );

    pbd_detect_mult #(
        .A_W(PRODUCT_IN_W),
        .B_W(PRODUCT_IN_W)
    ) u_qq (
        .i_clk(i_clk),
        .i_a  (cur_q_r[0][lane]),
        .i_b  (prev_q_r[0][lane]),
        .o_p  (qq[lane])
    );

    pbd_detect_mult #(
        .A_W(PRODUCT_IN_W),
        .B_W(PRODUCT_IN_W)
    ) u_qr (
        .i_clk(i_clk),
        .i_a  (cur_q_r[0][lane]),
        .i_b  (prev_i_r[0][lane]),
        .o_p  (qr[lane])
    );

    pbd_detect_mult #(
        .A_W(PRODUCT_IN_W),
        .B_W(PRODUCT_IN_W)
    ) u_rq (
        .i_clk(i_clk),
        .i_a  (cur_i_r[0][lane]),
        .i_b  (prev_q_r[0][lane]),
        .o_p  (rq[lane])
    );

    pbd_detect_mult #(
        .A_W(ENERGY_W + 1),
        .B_W(ENERGY_W + 1)
    ) u_ee (
        .i_clk(i_clk),
        .i_a  ($signed({1'b0, cur_energy_r[0][lane]})),
        .i_b  ($signed({1'b0, prev_energy_r[0][lane]})),
        .o_p  (ee[lane])
    );
  end

  // Accumulate products into the rotating sum bank
  always_comb begin
    for (int lane = 0; lane < GROUP_LANES; lane++) begin
      sum_i[lane] = diff_i_r[0][lane] + DIFF_W'(term_i_r[lane]);
      sum_q[lane] = diff_q_r[0][lane] + DIFF_W'(term_q_r[lane]);
      sum_pair[lane] = pair_sum_r[0][lane] + PAIR_W'(term_pair_r[lane]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      for (int group = 0; group < SEGMENT_SYMBOLS; group++) begin
        for (int lane = 0; lane < GROUP_LANES; lane++) begin
          diff_i_r[group][lane]   <= '0;
          diff_q_r[group][lane]   <= '0;
          pair_sum_r[group][lane] <= '0;
        end
      end
    end else if (mul_valid_r[2]) begin
      for (int group = 0; group < SEGMENT_SYMBOLS - 1; group++) begin
        diff_i_r[group]   <= diff_i_r[group+1];
        diff_q_r[group]   <= diff_q_r[group+1];
        pair_sum_r[group] <= pair_sum_r[group+1];
      end
      diff_i_r[SEGMENT_SYMBOLS-1]   <= sum_i;
      diff_q_r[SEGMENT_SYMBOLS-1]   <= sum_q;
      pair_sum_r[SEGMENT_SYMBOLS-1] <= sum_pair;
    end
  end

  // Take the magnitude of the final sums
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mag_valid_r <= '0;
    end else begin
      mag_valid_r <= {mag_valid_r[MAG_STAGES-2:0], mul_valid_r[2] && mul_last_r[2]};
    end
  end

  always_ff @(posedge i_clk) begin
    mag_group_r[0] <= mul_group_r[2];
    mag_last_r[0]  <= &mul_group_r[2];
    for (int stage = 1; stage < MAG_STAGES; stage++) begin
      mag_group_r[stage] <= mag_group_r[stage-1];
      mag_last_r[stage]  <= mag_last_r[stage-1];
    end
    for (int lane = 0; lane < GROUP_LANES; lane++) begin
      final_i_r[lane] <= sum_i[lane];
      final_q_r[lane] <= sum_q[lane];
      final_pair_r[0][lane] <= sum_pair[lane];
      final_pair_r[1][lane] <= final_pair_r[0][lane];
      final_pair_r[2][lane] <= final_pair_r[1][lane];
      abs_i_r[lane] <= final_i_r[lane][DIFF_W-1] ? -METRIC_W'(final_i_r[lane]) : METRIC_W'(final_i_r[lane]);
      abs_q_r[lane] <= final_q_r[lane][DIFF_W-1] ? -METRIC_W'(final_q_r[lane]) : METRIC_W'(final_q_r[lane]);
      big_r[lane] <= (abs_i_r[lane] > abs_q_r[lane]) ? abs_i_r[lane] : abs_q_r[lane];
      small_eighths_r[lane] <= (abs_i_r[lane] > abs_q_r[lane]) ? eighths_q[lane] : eighths_i[lane];
    end
  end

  // Approximate the magnitude as max plus three eighths of min
  always_comb begin
    for (int lane = 0; lane < GROUP_LANES; lane++) begin
      eighths_i[lane] = (abs_i_r[lane] >> 2) + (abs_i_r[lane] >> 3);
      eighths_q[lane] = (abs_q_r[lane] >> 2) + (abs_q_r[lane] >> 3);
      magnitude[lane] = big_r[lane] + small_eighths_r[lane];
    end
  end

  // Take the log of the magnitude and of the pair energy: leading one, then eight bits below it
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the bits below the leading one are kept
  function automatic logic [LOG_W-1:0] log_of(input pair_t value,
                                              input logic [LOG_LEAD_W-1:0] lead);
    pair_t shifted;
    shifted = value << (LOG_LEAD_W'(PAIR_W - 1) - lead);
    return {lead, shifted[PAIR_W-2-:LOG_FRACTION]};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < GROUP_LANES; lane++) begin
      magnitude_r[lane] <= magnitude[lane];
      pair_d_r[lane] <= final_pair_r[2][lane];
      lead_magnitude_r[lane] <= LOG_LEAD_W'(leading_one(64'(magnitude_r[lane])));
      lead_pair_r[lane] <= LOG_LEAD_W'(leading_one(64'(pair_d_r[lane])));
      magnitude_d_r[lane] <= magnitude_r[lane];
      magnitude_e_r[lane] <= magnitude_d_r[lane];
      pair_e_r[lane] <= pair_d_r[lane];
      zero_magnitude_r[lane] <= (magnitude_r[lane] == '0);
      log_magnitude_r[lane] <= log_of(PAIR_W'(magnitude_d_r[lane]), lead_magnitude_r[lane]);
      log_pair_r[lane] <= (pair_e_r[lane] == '0) ? '0 : log_of(pair_e_r[lane], lead_pair_r[lane]);
      zero_log_r[lane] <= zero_magnitude_r[lane];
    end
  end

  // Subtract the logs: twice the magnitude's less the pair energy's
  logic out_valid_r;
  logic out_last_r;
  logic [SEGMENT_W-1:0] out_group_r;
  logic [GROUP_LANES-1:0][PEAK_W-1:0] out_metric_r;
  logic [GROUP_LANES-1:0][METRIC_W-1:0] out_magnitude_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else begin
      out_valid_r <= mag_valid_r[MAG_STAGES-1];
    end
  end

  always_ff @(posedge i_clk) begin
    out_last_r  <= mag_last_r[MAG_STAGES-1];
    out_group_r <= mag_group_r[MAG_STAGES-1];
    for (int lane = 0; lane < GROUP_LANES; lane++) begin
      out_metric_r[lane] <= zero_log_r[lane] ? '0 : PEAK_W'((PEAK_W'(log_magnitude_r[lane]) << 1)
                                                              + PEAK_W'(LOG_OFFSET) - PEAK_W'(log_pair_r[lane]));
      out_magnitude_r[lane] <= magnitude_e_r[lane];
    end
  end

  assign o_group_valid = out_valid_r;
  assign o_group_index = out_group_r;
  assign o_group_metric = out_metric_r;
  assign o_group_last = out_last_r;
  assign o_group_magnitude = out_magnitude_r;

  // Read back one lag's sums from the banks, which hold until the next start
  diff_t [GROUP_LANES-1:0] select_row_i_r;
  diff_t [GROUP_LANES-1:0] select_row_q_r;
  pair_t [GROUP_LANES-1:0] select_row_pair_r;
  logic [LAG_INDEX_W-1:0] select_lane_r;
  diff_t select_i_r;
  diff_t select_q_r;
  pair_t select_pair_r;

  always_ff @(posedge i_clk) begin
    select_row_i_r <= diff_i_r[i_select_group];
    select_row_q_r <= diff_q_r[i_select_group];
    select_row_pair_r <= pair_sum_r[i_select_group];
    select_lane_r <= i_select_lane;
    select_i_r <= '0;
    select_q_r <= '0;
    select_pair_r <= '0;
    for (int lane = 0; lane < GROUP_LANES; lane++) begin
      if (select_lane_r == LAG_INDEX_W'(lane)) begin
        select_i_r <= select_row_i_r[lane];
        select_q_r <= select_row_q_r[lane];
        select_pair_r <= select_row_pair_r[lane];
      end
    end
  end

  assign o_select_i = select_i_r;
  assign o_select_q = select_q_r;
  assign o_select_pairs = select_pair_r;

`ifndef SYNTHESIS
  a_pass_fits_segment :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    load_bank |-> !pass_active_r || (&pass_count_r));

  a_start_when_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_start |-> !pass_active_r && !step_valid_r && (step_valid_d_r == '0) && (push_d_r == '0)
        && (mul_valid_r == '0) && (mag_valid_r == '0));
`endif

endmodule

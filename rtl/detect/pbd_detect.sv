// Preamble detector

module pbd_detect
  import pbd_pkg::*;
  import pbd_detect_pkg::*;
#(
    parameter int LAGS        = NUM_LAGS,
    parameter int CARRIERS    = NUM_CARRIERS,
    parameter int CONTEXTS    = NUM_CONTEXTS,
    parameter int OUTSTANDING = READ_OUTSTANDING
) (
    input logic i_clk,
    input logic i_rst_n,

    // Burst contexts and settings
    input logic                                          i_burst_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only a few fields of the broadcast context are kept
    input burst_t                                        i_burst,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic   [UW_ENTRIES-1:0][                 7:0] i_uw_length,
    input logic   [UW_ENTRIES-1:0][2*UW_MAX_SYMBOLS-1:0] i_uw_symbols,
    input logic   [          15:0]                       i_threshold,
    input logic   [           3:0]                       i_noise_shift,

    // Complete windows
    input  logic i_window_valid,
    output logic o_window_ready,
    input  ctx_t i_window,

    // Pool read port
    output logic                         o_read_valid,
    input  logic                         i_read_ready,
    output pool_read_t                   o_read,
    input  logic                         i_data_valid,
    input  logic       [POOL_DATA_W-1:0] i_data,

    // Detected bursts
    output logic    o_result_valid,
    input  logic    i_result_ready,
    output detect_t o_result,

    // Missed bursts
    output logic          o_release_valid,
    input  logic          i_release_ready,
    output pool_release_t o_release,
    output logic          o_outcome_valid,
    input  logic          i_outcome_ready,
    output outcome_t      o_outcome,

    output logic o_idle,
    output logic [7:0] o_debug_state
);

  localparam int DECIDE_CYCLES = 14;
  localparam int ENTRY_W = $bits(context_entry_t);
  localparam int LEAD_W = $clog2(PAIR_W);
  localparam int SHIFT_W = LEAD_W + 1;
  localparam int TOP_W = 24;
  localparam int POWER_SUM_W = 2 * NORMAL_W;
  localparam int LIMIT_W = TOP_W + 16;
  localparam int RATIO_W = POWER_SUM_W - 8 + RECIP_W;
  localparam int EXP_W = $clog2(TOP_W);

  // Search of this instance
  localparam int EDGE_LAG = (LAGS - 1) / 2;
  localparam int GROUP_LANES = group_lanes(LAGS);
  localparam int FIRST_SAMPLE = detect_first_sample(LAGS);
  localparam int LEAD_PAIRS = detect_lead_pairs(LAGS);
  localparam int MEAN_SHIFT = $clog2(LAGS - 1) - SUM_DROP;
  localparam int CARRIER_INDEX_W = $clog2(CARRIERS);
  localparam int CONTEXT_INDEX_W = $clog2(CONTEXTS);

  typedef enum logic [2:0] {
    IDLE,
    LOOKUP,
    START,
    RUN,
    DECIDE,
    REPORT
  } state_e;

  state_e state_r, state_nxt;
  ctx_t ctx_r;
  context_entry_t entry;
  context_entry_t entry_r;
  logic [2*UW_MAX_SYMBOLS-1:0] uw_symbols;
  logic [7:0] uw_length;
  logic [7:0] uw_used;

  // Reader and correlator
  logic job_valid;
  logic job_ready;
  read_job_t job;
  logic pair_valid;
  sample_pair_t pair;
  logic reader_busy;
  logic group_valid;
  logic [SEGMENT_W-1:0] group_index;
  logic [GROUP_LANES-1:0][PEAK_W-1:0] group_metric;
  logic group_last;
  logic [GROUP_LANES-1:0][METRIC_W-1:0] group_magnitude;
  logic peak_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the lag of the peak is used, its metric is recomputed exactly
  logic [PEAK_W-1:0] peak;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [LAG_INDEX_W-1:0] peak_index;
  logic [METRIC_SUM_W-1:0] peak_sum;
  logic [SEGMENT_W-1:0] select_group;
  logic [LAG_INDEX_W-1:0] select_lane;
  logic [SEGMENT_W-1:0] select_group_r;
  logic [LAG_INDEX_W-1:0] select_lane_r;
  logic signed [DIFF_W-1:0] select_i;
  logic signed [DIFF_W-1:0] select_q;
  logic [PAIR_W-1:0] select_pairs;

  // Decision pipeline
  logic [DECIDE_CYCLES-1:0] decide_r;
  logic [LAG_INDEX_W-1:0] peak_index_r;
  logic signed [DIFF_W-1:0] peak_i_r;
  logic signed [DIFF_W-1:0] peak_q_r;
  logic [PAIR_W-1:0] peak_pairs_r;
  logic [LEAD_W-1:0] lead;
  logic [LEAD_W-1:0] lead_r;
  logic [SHIFT_W-1:0] right_shift;
  logic signed [DIFF_W+15-1:0] wide_i;
  logic signed [DIFF_W+15-1:0] wide_q;
  logic [PAIR_W+30-1:0] wide_pairs;
  logic signed [NORMAL_W-1:0] normal_i_r;
  logic signed [NORMAL_W-1:0] normal_q_r;
  logic [TOP_W-1:0] top_r;
  logic top_zero_r;
  /* verilator lint_off UNUSEDSIGNAL */
  // Squares and products of non-negative values leave their top bits zero
  logic signed [2*NORMAL_W-1:0] square_i;
  logic signed [2*NORMAL_W-1:0] square_q;
  logic signed [LIMIT_W+1:0] limit;
  logic signed [RATIO_W+1:0] ratio;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [POWER_SUM_W-1:0] power_r;
  logic [TOP_W-1:0] top_d_r;
  logic [15:0] threshold_r;
  logic accept_r;
  logic [RECIP_W-1:0] recip_mantissa;
  logic [EXP_W-1:0] recip_exponent;
  logic [EXP_W-1:0] ratio_exponent_r[2];
  logic [15:0] metric_r;

  // Carrier noise estimate and the test against it
  logic [METRIC_W-1:0] mean_r;
  logic [CARRIER_INDEX_W-1:0] carrier;
  logic [METRIC_W-1:0] noise_r[CARRIERS];
  logic [CARRIERS-1:0] noise_known_r;
  logic [METRIC_W-1:0] noise_old_r;
  logic noise_known_old_r;
  logic signed [METRIC_W:0] delta_r;
  logic [METRIC_W-1:0] noise_new_r;
  logic [METRIC_W-1:0] noise_use_r;
  logic [3:0] noise_shift_r;
  logic [15:0] normal_threshold_r;
  logic [METRIC_W-1:0] raw_abs_i_r;
  logic [METRIC_W-1:0] raw_abs_q_r;
  logic [METRIC_W-1:0] raw_big_r;
  logic [METRIC_W-1:0] raw_small_r;
  logic [METRIC_W-1:0] raw_magnitude_r;
  /* verilator lint_off UNUSEDSIGNAL */
  // The product of two non-negative values leaves its top bits zero
  logic signed [METRIC_W+17:0] raw_limit;
  /* verilator lint_on UNUSEDSIGNAL */
  logic raw_pass_r;

  // Output registers
  logic result_valid_r;
  detect_t result_r;
  logic release_valid_r;
  logic outcome_valid_r;
  outcome_t outcome_r;

  // Remember each context
  pbd_ram_1r1w #(
      .DEPTH       (CONTEXTS),
      .WIDTH       (ENTRY_W),
      .READ_LATENCY(1)
  ) u_contexts (
      .i_clk          (i_clk),
      .i_write        (i_burst_valid),
      .i_write_address(i_burst.ctx[CONTEXT_INDEX_W-1:0]),
      .i_write_data   ({i_burst.carrier, i_burst.uw_index, i_burst.tag, i_burst.desc_index}),
      .i_read         (i_window_valid && o_window_ready),
      .i_read_address (i_window[CONTEXT_INDEX_W-1:0]),
      .o_read_data    (entry)
  );

  assign o_window_ready = (state_r == IDLE);
  assign uw_symbols = i_uw_symbols[entry_r.uw_index];
  assign uw_length = i_uw_length[entry_r.uw_index];
  assign carrier = entry_r.carrier[CARRIER_INDEX_W-1:0];

  // Clamp the unique word to whole segments
  assign uw_used = uw_used_symbols(uw_length);

  // Step through one burst
  always_comb begin
    state_nxt = state_r;
    case (state_r)
      IDLE: if (i_window_valid) state_nxt = LOOKUP;
      LOOKUP: state_nxt = START;
      START: if (job_ready) state_nxt = RUN;
      RUN: if (peak_valid) state_nxt = DECIDE;
      DECIDE: if (decide_r[DECIDE_CYCLES-1]) state_nxt = REPORT;
      REPORT:
      if (!result_valid_r && !release_valid_r && !outcome_valid_r) begin
        state_nxt = IDLE;
      end
      default: state_nxt = IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= IDLE;
    end else begin
      state_r <= state_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_window_valid && o_window_ready) begin
      ctx_r <= i_window;
    end
    if (state_r == LOOKUP) begin
      entry_r <= entry;
    end
  end

  // Start the read and the correlator together
  assign job_valid = (state_r == START);
  assign job.ctx = ctx_r;
  assign job.first_word = 16'(FIRST_SAMPLE / SAMPLES_PER_WORD);
  assign job.skip_half = 1'b0;
  assign job.pairs = PAIR_COUNT_W'(LEAD_PAIRS + EDGE_LAG) + PAIR_COUNT_W'(uw_used);

  pbd_detect_reader #(
      .OUTSTANDING(OUTSTANDING)
  ) u_reader (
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

  pbd_detect_correlator #(
      .LAGS(LAGS)
  ) u_correlator (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_start          (job_valid && job_ready),
      .i_uw_symbols     (uw_symbols),
      .i_uw_used        (uw_used),
      .i_pair_valid     (pair_valid),
      .i_pair           (pair),
      .o_group_valid    (group_valid),
      .o_group_index    (group_index),
      .o_group_metric   (group_metric),
      .o_group_last     (group_last),
      .o_group_magnitude(group_magnitude),
      .i_select_group   (select_group_r),
      .i_select_lane    (select_lane_r),
      .o_select_i       (select_i),
      .o_select_q       (select_q),
      .o_select_pairs   (select_pairs)
  );

  pbd_detect_peak #(
      .LAGS(LAGS)
  ) u_peak (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_group_valid    (group_valid),
      .i_group_index    (group_index),
      .i_group_metric   (group_metric),
      .i_group_last     (group_last),
      .i_group_magnitude(group_magnitude),
      .o_valid          (peak_valid),
      .o_peak           (peak),
      .o_peak_index     (peak_index),
      .o_sum            (peak_sum)
  );

  // Split the peak lag into its group and lane. Register both, because the group selects one
  // row of the correlator's sums for every lag of a group.
  always_comb begin
    select_group = '0;
    select_lane  = peak_index;
    for (int group = 1; group < SEGMENT_SYMBOLS; group++) begin
      if (peak_index >= LAG_INDEX_W'(group * GROUP_LANES)) begin
        select_group = SEGMENT_W'(group);
        select_lane  = peak_index - LAG_INDEX_W'(group * GROUP_LANES);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    select_group_r <= select_group;
    select_lane_r  <= select_lane;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      decide_r <= '0;
    end else begin
      decide_r <= {decide_r[DECIDE_CYCLES-2:0], peak_valid && (state_r == RUN)};
    end
  end

  always_ff @(posedge i_clk) begin
    if (peak_valid) begin
      peak_index_r <= peak_index;
      mean_r <= METRIC_W'(peak_sum >> MEAN_SHIFT);
      noise_old_r <= noise_r[carrier];
      noise_known_old_r <= noise_known_r[carrier];
    end
    threshold_r <= i_threshold;
    noise_shift_r <= i_noise_shift;
    normal_threshold_r <= noise_known_old_r ? GUARD_THRESHOLD : FIRST_THRESHOLD;
  end

  // Test the peak's magnitude against the carrier's estimate, once it has one
  always_ff @(posedge i_clk) begin
    noise_use_r <= noise_known_old_r ? noise_old_r : mean_r;
    delta_r <= $signed({1'b0, mean_r}) - $signed({1'b0, noise_old_r});
    noise_new_r <= noise_known_old_r ? METRIC_W'($signed(
        {1'b0, noise_old_r}
    ) + (delta_r >>> noise_shift_r)) : mean_r;
    raw_abs_i_r <= peak_i_r[DIFF_W-1] ? -METRIC_W'(peak_i_r) : METRIC_W'(peak_i_r);
    raw_abs_q_r <= peak_q_r[DIFF_W-1] ? -METRIC_W'(peak_q_r) : METRIC_W'(peak_q_r);
    raw_big_r <= (raw_abs_i_r > raw_abs_q_r) ? raw_abs_i_r : raw_abs_q_r;
    raw_small_r <= (raw_abs_i_r > raw_abs_q_r) ? raw_abs_q_r : raw_abs_i_r;
    raw_magnitude_r <= raw_big_r + (raw_small_r >> 2) + (raw_small_r >> 3);
    raw_pass_r <= ((METRIC_W + 18)'({raw_magnitude_r, 8'd0}) > (METRIC_W + 18)'(unsigned'(raw_limit)))
        && (noise_use_r != '0);
  end

  pbd_detect_mult #(
      .A_W(METRIC_W + 1),
      .B_W(17)
  ) u_raw_limit (
      .i_clk(i_clk),
      .i_a  ($signed({1'b0, noise_use_r})),
      .i_b  ($signed({1'b0, threshold_r})),
      .o_p  (raw_limit)
  );

  // Seed and average the estimate from windows without a detection only. A carrier whose
  // windows so far all held bursts has no estimate, and its windows take the normalised test
  // alone, because an estimate taken from a burst would hide the weaker bursts after it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      noise_known_r <= '0;
    end else if (decide_r[DECIDE_CYCLES-1] && !accept_r) begin
      noise_known_r[carrier] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (decide_r[DECIDE_CYCLES-1] && !accept_r) begin
      noise_r[carrier] <= noise_new_r;
    end
  end

  // Normalise the pair energy at the peak to 31 or 32 bits, and its sums by half that shift
  assign lead = LEAD_W'(leading_one(64'(select_pairs)));

  assign right_shift = SHIFT_W'((SHIFT_W'(lead_r) + SHIFT_W'(2 * 15 - NORMAL_LEAD)) >> 1);
  assign wide_i = (DIFF_W + 15)'(peak_i_r) <<< 15;
  assign wide_q = (DIFF_W + 15)'(peak_q_r) <<< 15;
  assign wide_pairs = (PAIR_W + 30)'(peak_pairs_r) << 30;

  function automatic logic signed [NORMAL_W-1:0] saturate(input logic signed [DIFF_W+15-1:0] value);
    if (value > (DIFF_W + 15)'(2 ** (NORMAL_W - 1) - 1)) begin
      return NORMAL_W'(2 ** (NORMAL_W - 1) - 1);
    end else if (value < -(DIFF_W + 15)'(2 ** (NORMAL_W - 1))) begin
      return -NORMAL_W'(2 ** (NORMAL_W - 1));
    end
    return NORMAL_W'(value);
  endfunction

  always_ff @(posedge i_clk) begin
    peak_i_r <= select_i;
    peak_q_r <= select_q;
    peak_pairs_r <= select_pairs;
    lead_r <= lead;
    normal_i_r <= saturate(wide_i >>> right_shift);
    normal_q_r <= saturate(wide_q >>> right_shift);
    top_r <= TOP_W'((wide_pairs >> {right_shift, 1'b0}) >> 8);
    top_zero_r <= (peak_pairs_r == '0);
  end

  // Square the sums
  pbd_detect_mult #(
      .A_W(NORMAL_W),
      .B_W(NORMAL_W)
  ) u_square_i (
      .i_clk(i_clk),
      .i_a  (normal_i_r),
      .i_b  (normal_i_r),
      .o_p  (square_i)
  );

  pbd_detect_mult #(
      .A_W(NORMAL_W),
      .B_W(NORMAL_W)
  ) u_square_q (
      .i_clk(i_clk),
      .i_a  (normal_q_r),
      .i_b  (normal_q_r),
      .o_p  (square_q)
  );

  always_ff @(posedge i_clk) begin
    power_r <= POWER_SUM_W'(unsigned'(square_i)) + POWER_SUM_W'(unsigned'(square_q));
    top_d_r <= top_r;
  end

  // Test |D|^2 against the threshold times the pair energy, and combine with the estimate's test
  pbd_detect_mult #(
      .A_W(TOP_W + 1),
      .B_W(17)
  ) u_limit (
      .i_clk(i_clk),
      .i_a  ($signed({1'b0, top_d_r})),
      .i_b  ($signed({1'b0, normal_threshold_r})),
      .o_p  (limit)
  );

  always_ff @(posedge i_clk) begin
    accept_r <= ((POWER_SUM_W + 2)'(power_r) << 2) > (POWER_SUM_W + 2)'(unsigned'(limit)) && !top_zero_r
        && (!noise_known_old_r || raw_pass_r);
  end

  // Report the ratio the threshold applies to, in Q8.8
  pbd_detect_recip #(
      .WIDTH(TOP_W)
  ) u_recip (
      .i_clk     (i_clk),
      .i_value   (top_d_r),
      .o_mantissa(recip_mantissa),
      .o_exponent(recip_exponent)
  );

  pbd_detect_mult #(
      .A_W(POWER_SUM_W - 8 + 1),
      .B_W(RECIP_W + 1)
  ) u_ratio (
      .i_clk(i_clk),
      .i_a  ($signed({1'b0, power_r[POWER_SUM_W-1:8]})),
      .i_b  ($signed({1'b0, recip_mantissa})),
      .o_p  (ratio)
  );

  logic [RATIO_W-1:0] ratio_shifted;

  always_ff @(posedge i_clk) begin
    ratio_exponent_r[0] <= recip_exponent;
    ratio_exponent_r[1] <= ratio_exponent_r[0];
  end

  assign ratio_shifted = RATIO_W'(ratio) >> ((EXP_W + 1)'(ratio_exponent_r[1]) + (EXP_W + 1)'(6));

  always_ff @(posedge i_clk) begin
    if (top_zero_r) begin
      metric_r <= '0;
    end else begin
      metric_r <= (ratio_shifted > RATIO_W'(16'hffff)) ? 16'hffff : ratio_shifted[15:0];
    end
  end

  // Present the result or the miss
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      result_valid_r  <= 1'b0;
      release_valid_r <= 1'b0;
      outcome_valid_r <= 1'b0;
    end else begin
      if (state_r == DECIDE && decide_r[DECIDE_CYCLES-1]) begin
        result_valid_r  <= accept_r;
        release_valid_r <= !accept_r;
        outcome_valid_r <= !accept_r;
      end else begin
        if (i_result_ready) result_valid_r <= 1'b0;
        if (i_release_ready) release_valid_r <= 1'b0;
        if (i_outcome_ready) outcome_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == DECIDE && decide_r[DECIDE_CYCLES-1]) begin
      result_r.ctx <= ctx_r;
      result_r.lag <= 8'($signed({1'b0, peak_index_r}) - EDGE_LAG);
      result_r.metric <= metric_r;
      result_r.noise <= (noise_use_r > METRIC_W'(16'hffff)) ? 16'hffff : noise_use_r[15:0];
      outcome_r.ctx <= ctx_r;
      outcome_r.has_ctx <= 1'b1;
      outcome_r.status <= STATUS_NO_DETECT;
      outcome_r.desc_type <= DESC_BURST;
      outcome_r.carrier <= entry_r.carrier;
      outcome_r.tag <= entry_r.tag;
      outcome_r.desc_index <= entry_r.desc_index;
    end
  end

  assign o_result_valid = result_valid_r;
  assign o_result = result_r;
  assign o_release_valid = release_valid_r;
  assign o_release.ctx = outcome_r.ctx;
  assign o_release.word_limit = '0;
  assign o_release.release_all = 1'b1;
  assign o_outcome_valid = outcome_valid_r;
  assign o_outcome = outcome_r;
  assign o_idle = (state_r == IDLE) && !reader_busy;
  assign o_debug_state = 8'(state_r);

  // Reject sizes outside the reduced-layout rules
  // A reduced search keeps an even edge lag, a power of two between the edges for the mean, and
  // at least two lanes. The indexes are narrowed to the carrier and context counts.
  if (LAGS < 9 || LAGS > NUM_LAGS || 2 ** $clog2(LAGS - 1) != LAGS - 1) begin : g_lags_not_allowed
    $error("pbd_detect: LAGS (%0d) must be 2^k + 1 from 9 to %0d", LAGS, NUM_LAGS);
  end
  if (CARRIERS < 2 || CARRIERS > NUM_CARRIERS || 2 ** CARRIER_INDEX_W != CARRIERS)
  begin : g_carriers_not_allowed
    $error(
        "pbd_detect: CARRIERS (%0d) must be a power of two from 2 to %0d", CARRIERS, NUM_CARRIERS
    );
  end
  if (CONTEXTS < 2 || CONTEXTS > NUM_CONTEXTS || 2 ** CONTEXT_INDEX_W != CONTEXTS)
  begin : g_contexts_not_allowed
    $error(
        "pbd_detect: CONTEXTS (%0d) must be a power of two from 2 to %0d", CONTEXTS, NUM_CONTEXTS
    );
  end
  if (OUTSTANDING < 2 || OUTSTANDING > READ_OUTSTANDING) begin : g_outstanding_not_allowed
    $error("pbd_detect: OUTSTANDING (%0d) must be from 2 to %0d", OUTSTANDING, READ_OUTSTANDING);
  end

`ifndef SYNTHESIS
  a_result_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_result_valid && !i_result_ready |=> o_result_valid && $stable(
      o_result
  ));

  a_release_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_release_valid && !i_release_ready |=> o_release_valid && $stable(
      o_release
  ));

  a_outcome_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_outcome_valid && !i_outcome_ready |=> o_outcome_valid && $stable(
      o_outcome
  ));

  a_one_verdict :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(o_result_valid && (o_release_valid || o_outcome_valid)));

  // The decision and the metric have settled when the result is taken
  a_decision_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) decide_r[DECIDE_CYCLES-1] |=> $stable(
      accept_r
  ) && $stable(
      metric_r
  ));

  a_pairs_in_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pair_valid |-> state_r == RUN);

  a_peak_in_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) peak_valid |-> state_r == RUN);
`endif

endmodule

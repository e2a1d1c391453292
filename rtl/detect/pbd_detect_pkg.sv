// Detector and coarse estimator types

package pbd_detect_pkg;

  // The detector and the estimator each use part of this package
  /* verilator lint_off UNUSEDPARAM */

  import pbd_pkg::*;

  // Search geometry
  localparam int NOMINAL_START = 2 * SEARCH_SYMBOLS + FILTER_HISTORY_SAMPLES;
  localparam int LAG_MAX = 2 * SEARCH_SYMBOLS;
  localparam int NUM_LAGS = SEARCH_LAGS;
  localparam int LAG_INDEX_W = $clog2(NUM_LAGS);

  // Correlator form
  localparam int SEGMENT_SYMBOLS = 8;
  localparam int SEGMENT_W = $clog2(SEGMENT_SYMBOLS);
  localparam int UW_MIN_USED = 2 * SEGMENT_SYMBOLS;

  // Lags of each group that the product multipliers take in one cycle
  function automatic int group_lanes(input int lags);
    return (lags + SEGMENT_SYMBOLS - 1) / SEGMENT_SYMBOLS;
  endfunction

  localparam int GROUP_LAGS = group_lanes(NUM_LAGS);
  localparam int FILTERED_W = SAMPLE_W + 2;
  localparam int SEGMENT_SUM_W = FILTERED_W + SEGMENT_W;
  localparam int SEGMENT_DROP = 3;
  localparam int PRODUCT_IN_W = SEGMENT_SUM_W - SEGMENT_DROP;
  localparam int PRODUCT_DROP = 8;
  localparam int PRODUCT_W = 2 * PRODUCT_IN_W + 1 - PRODUCT_DROP;
  localparam int DIFF_W = PRODUCT_W + 4;
  localparam int METRIC_W = DIFF_W + 1;
  localparam int SUM_DROP = 2;
  localparam int METRIC_SUM_W = METRIC_W - SUM_DROP + LAG_INDEX_W;

  // Segment energies and their products
  localparam int POWER_DROP = 8;
  localparam int POWER_W = 2 * FILTERED_W - POWER_DROP;
  localparam int ENERGY_SUM_W = POWER_W + SEGMENT_W;
  localparam int ENERGY_DROP = 2;
  localparam int ENERGY_W = ENERGY_SUM_W - ENERGY_DROP;
  localparam int PAIR_TERM_W = 2 * ENERGY_W;
  localparam int PAIR_W = PAIR_TERM_W + 4;

  // Peak search metric, a log ratio with eight fraction bits
  localparam int LOG_FRACTION = 8;
  localparam int LOG_W = $clog2(PAIR_W) + LOG_FRACTION;
  localparam int PEAK_W = 16;
  localparam int LOG_OFFSET = 48 << LOG_FRACTION;

  // Decision on the peak lag
  localparam int NORMAL_LEAD = 30;
  localparam int NORMAL_W = 19;

  // Normalised thresholds, Q8.8 on 4 |D|^2 / pair energy: a carrier's first windows, and the
  // guard that every detection must also pass
  localparam logic [15:0] FIRST_THRESHOLD = 16'h004d;
  localparam logic [15:0] GUARD_THRESHOLD = 16'h0040;

  // Read geometry, in pairs of samples
  localparam int PAIR_COUNT_W = 9;
  localparam int READ_OUTSTANDING = 8;

  // First raw sample the detector reads, even and word aligned, and the pairs ahead of the
  // earliest lag, for a search of the given number of lags centred on the nominal start
  function automatic int detect_first_sample(input int lags);
    return ((NOMINAL_START - (lags - 1) / 2 - 1) / SAMPLES_PER_WORD) * SAMPLES_PER_WORD;
  endfunction

  function automatic int detect_lead_pairs(input int lags);
    return (NOMINAL_START - (lags - 1) / 2 - detect_first_sample(lags) + 2) / 2;
  endfunction

  localparam int DETECT_FIRST_SAMPLE = detect_first_sample(NUM_LAGS);
  localparam int DETECT_LEAD_PAIRS = detect_lead_pairs(NUM_LAGS);

  // Coarse estimator
  localparam int MF_OUT_W = 18;
  localparam int ZSEG_W = MF_OUT_W + SEGMENT_W;
  localparam int AMP_W = ZSEG_W + 1 + 4;
  localparam int CORDIC_W = 30;
  localparam int CORDIC_STAGES = 18;
  localparam int ANGLE_W = 20;
  localparam int NORM_TOP = 26;
  localparam int COARSE_LEAD_PAIRS = 9;
  localparam int COARSE_SEGMENTS = UW_MAX_SYMBOLS / SEGMENT_SYMBOLS;
  localparam int SEGMENT_INDEX_W = $clog2(COARSE_SEGMENTS);

  // Reciprocal table
  localparam int RECIP_INDEX_W = 7;
  localparam int RECIP_W = 17;

  // Use whole segments of the unique word only, and at least two, so that a bad length setting
  // cannot stall the search or the estimate
  function automatic logic [7:0] uw_used_symbols(input logic [7:0] length);
    if (length < 8'(UW_MIN_USED)) begin
      return 8'(UW_MIN_USED);
    end else if (length > 8'(UW_MAX_SYMBOLS)) begin
      return 8'(UW_MAX_SYMBOLS);
    end
    return length & ~8'(SEGMENT_SYMBOLS - 1);
  endfunction

  // Find the highest set bit of a value up to 64 bits wide, 0 when none is set
  localparam int LEADING_ONE_W = 6;

  function automatic logic [LEADING_ONE_W-1:0] leading_one(input logic [63:0] value);
    logic [LEADING_ONE_W-1:0] lead;
    lead = '0;
    for (int bit_index = 0; bit_index < 64; bit_index++) begin
      if (value[bit_index]) lead = LEADING_ONE_W'(bit_index);
    end
    return lead;
  endfunction

  typedef logic signed [SAMPLE_W-1:0] raw_t;
  typedef logic signed [FILTERED_W-1:0] filtered_t;

  typedef struct packed {
    sample_t second;
    sample_t first;
  } sample_pair_t;

  typedef struct packed {
    ctx_t ctx;
    logic [15:0] first_word;
    logic skip_half;
    logic [PAIR_COUNT_W-1:0] pairs;
  } read_job_t;

  typedef logic signed [ZSEG_W-1:0] zseg_t;

  // Burst handed from the estimator's front half to its back half
  typedef struct packed {
    ctx_t ctx;
    logic signed [7:0] lag;
    logic [15:0] metric;
    logic [15:0] nominal;
    logic signed [9:0] offset;
    logic [SEGMENT_INDEX_W:0] segments;
    logic [SEGMENT_INDEX_W-1:0] span;
  } coarse_job_t;

  typedef struct packed {
    carrier_t carrier;
    logic [UW_INDEX_W-1:0] uw_index;
    logic [15:0] tag;
    logic [31:0] desc_index;
  } context_entry_t;

  /* verilator lint_on UNUSEDPARAM */

endpackage

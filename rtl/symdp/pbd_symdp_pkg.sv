// Symbol datapath and tracking types

package pbd_symdp_pkg;

  // The datapath and tracking share this package, so either top alone leaves some of it unused
  /* verilator lint_off UNUSEDPARAM */

  import pbd_pkg::*;

  // Fixed-point formats
  localparam int PHASE_W = 24;
  localparam int TRIG_INDEX_W = 10;
  localparam int TRIG_W = 16;
  localparam int TRIG_SHIFT = 14;
  localparam int ROTATED_W = 14;
  localparam int POSITION_W = 32;
  localparam int OFFSET_W = 18;
  localparam int OFFSET_LIMIT = 65536;
  localparam int STEP_W = 16;
  localparam int MU_W = 8;
  localparam int SEGMENT_W = 9;
  localparam int SYMBOL_INDEX_W = 16;

  // Loop constants
  localparam int TIMING_DELAY_PERIODS = 2;
  localparam int TIMING_SPAN = 30;
  localparam int TIMING_SLOTS = 16;
  localparam int TIMING_SLOT_W = 4;
  localparam int TIMING_DELAY_W = 5;
  localparam int GARDNER_SHIFT = 10;
  localparam int SLOPE_W = 24;
  localparam int DD_DELAY = 32;
  localparam int DD_SHIFT = 8;

  // Sample margins around a symbol, in samples. The last symbol of a segment needs at most 11 samples
  // after its nominal position (one of timing offset, two of interpolation, eight of filter), so the
  // datapath waits for 11 of the 12 tail samples that the pool stores. Once the timing offset of a
  // burst's last segment is known, its last symbol waits only for 10 samples past the integer part
  // of its position.
  localparam int EXACT_MARGIN = 10;
  localparam int HISTORY_MARGIN = FILTER_HISTORY_SAMPLES;
  localparam int TAIL_MARGIN = FILTER_TAIL_SAMPLES - 1;
  localparam int NEED_MARGIN = TAIL_MARGIN + 1;

  localparam int QUARTER_ENTRIES = 257;

  typedef logic signed [TRIG_W-1:0] trig_table_t[QUARTER_ENTRIES];

  // Quarter-wave cosine in Q2.14, entry k at 2*pi*k/1024
  function automatic trig_table_t make_quarter_table();
    trig_table_t table_values;
    for (int k = 0; k < QUARTER_ENTRIES; k++) begin
      table_values[k] =
          TRIG_W'($rtoi($floor(16384.0 * $cos(2.0 * 3.141592653589793 * k / 1024.0) + 0.5)));
    end
    return table_values;
  endfunction

  localparam trig_table_t QUARTER_TABLE = make_quarter_table();

  // A timing step applies at the first segment that starts TIMING_SPAN symbols or more after the
  // end of the segment that measured it. The periods after the UW are equal, so that segment
  // lies a fixed number of segments on, 2 for periods of TIMING_SPAN symbols or more.
  typedef logic [TIMING_DELAY_W-1:0] delay_table_t[TIMING_SPAN];

  function automatic delay_table_t make_delay_table();
    delay_table_t table_values;
    for (int period = 0; period < TIMING_SPAN; period++) begin
      table_values[period] = (period < 2) ? TIMING_DELAY_W'(TIMING_SLOTS)
          : TIMING_DELAY_W'(1 + (TIMING_SPAN + period - 1) / period);
    end
    return table_values;
  endfunction

  localparam delay_table_t TIMING_DELAY_TABLE = make_delay_table();

  function automatic logic [TIMING_DELAY_W-1:0] timing_delay(input logic [8:0] pilot_pitch,
                                                             input logic [3:0] pilot_length);
    logic [9:0] period;
    period = 10'(pilot_pitch) + 10'(pilot_length);
    if (period >= 10'(TIMING_SPAN)) begin
      return TIMING_DELAY_W'(TIMING_DELAY_PERIODS);
    end
    return TIMING_DELAY_TABLE[period[4:0]];
  endfunction

  // Clamp a timing offset to one sample either way
  function automatic logic signed [OFFSET_W-1:0] limit_offset(input logic signed [OFFSET_W:0] sum);
    if (sum >= (OFFSET_W + 1)'(OFFSET_LIMIT)) begin
      return OFFSET_W'(OFFSET_LIMIT - 1);
    end else if (sum < -(OFFSET_W + 1)'(OFFSET_LIMIT)) begin
      return -OFFSET_W'(OFFSET_LIMIT);
    end
    return sum[OFFSET_W-1:0];
  endfunction

  // Phase smoother: line state, layout sums and gains
  localparam int LINE_W = 32;
  localparam int LINE_FRACTION = 8;
  localparam int WEIGHT_W = 12;
  localparam int FIRST_W = 28;
  localparam int SECOND_W = 44;
  localparam int DETERMINANT_W = 56;
  localparam int NORM_W = 23;
  localparam int GAIN_RECIPROCAL_W = 26;
  localparam int PHASE_GAIN_W = 25;
  localparam int SLOPE_GAIN_W = 31;
  localparam int PHASE_GAIN_SHIFT = 23;
  localparam int SLOPE_GAIN_SHIFT = 15;
  localparam int ERROR_W = 24;
  localparam int DISTANCE_W = 11;

  localparam int CENTRE_W = SYMBOL_INDEX_W + 1;
  localparam int MOMENT_W = 29;
  localparam int GAINS_DEPTH = 16;

  // Layout walk of the smoother gains at one block. The moments are taken about the UW centre,
  // and centre counts from there, while position is the block centre in the burst.
  typedef struct packed {
    logic more;
    logic [CENTRE_W-1:0] centre;
    logic [CENTRE_W-1:0] position;
    logic [DISTANCE_W-1:0] distance;
    logic [13:0] rest;
    logic [WEIGHT_W-1:0] weight;
    logic [MOMENT_W-1:0] first;
    logic [SECOND_W-1:0] second;
  } gains_walk_t;

  // Gains of one block, with the walk at the block after it
  typedef struct packed {
    logic [PHASE_GAIN_W-1:0] phase_gain;
    logic [SLOPE_GAIN_W-1:0] slope_gain;
    logic [CENTRE_W-1:0] position;
    logic [DISTANCE_W-1:0] distance;
    gains_walk_t after;
  } gains_entry_t;

  typedef struct packed {
    logic [LINE_W-1:0] phase;
    logic signed [LINE_W-1:0] slope;
  } line_t;

  // Decision-directed correction of a segment: the mean folded angle error over its data symbols,
  // taken as sum * round(2^24 / count) >> 16 and divided by the decision order
  localparam int REFINE_COUNT_W = 9;
  localparam int REFINE_MIN_COUNT = 16;
  localparam int REFINE_RECIPROCAL_W = 25;
  localparam int REFINE_MEAN_SHIFT = 16;
  localparam int REFINE_ORDER_GAIN_4 = 16384;
  localparam int REFINE_ORDER_GAIN_8 = 8192;
  localparam int REFINE_ORDER_GAIN_12 = 5461;

  typedef logic [REFINE_RECIPROCAL_W-1:0] refine_table_t[1<<REFINE_COUNT_W];

  // Leave a segment of fewer than REFINE_MIN_COUNT data symbols uncorrected. A fit over so few
  // symbols removes a large share of their own quadrature noise, so the demapper's Es/N0 reads
  // high (about 3 dB at one data symbol a segment) and the soft decisions lose their angle.

  function automatic refine_table_t make_refine_table();
    refine_table_t table_values;
    for (int count = 0; count < (1 << REFINE_COUNT_W); count++) begin
      table_values[count] = (count < REFINE_MIN_COUNT || count > 256) ? '0 :
          REFINE_RECIPROCAL_W'(((1 << 25) + count) / (2 * count));
    end
    return table_values;
  endfunction

  localparam refine_table_t REFINE_RECIPROCAL = make_refine_table();

  // Static fields of a burst kept by the datapath
  typedef struct packed {
    carrier_t carrier;
    logic [15:0] tag;
    logic [31:0] desc_index;
    logic [7:0] uw_length;
    logic [8:0] pilot_pitch;
    logic [3:0] pilot_length;
    logic [13:0] data_symbols;
    logic [15:0] sample_count;
  } burst_static_t;

  // Initial state from the coarse estimator
  typedef struct packed {
    logic [15:0] start_sample;
    logic [7:0] timing_fraction;
    logic signed [23:0] frequency;
    logic [15:0] phase;
    logic [15:0] gain;
  } burst_start_t;

  // Position of a burst between chunks
  typedef struct packed {
    logic [SYMBOL_INDEX_W-1:0] next_symbol;
    logic [SEGMENT_W-1:0] next_segment;
    logic [13:0] data_left;
    logic signed [OFFSET_W-1:0] offset;
  } burst_progress_t;

  // One symbol request from the generator to the interpolators
  typedef struct packed {
    ctx_t ctx;
    symbol_kind_e kind;
    logic chunk_last;
    logic burst_last;
  } symbol_tag_t;

  // Tracking view of a burst
  typedef struct packed {
    logic [UW_INDEX_W-1:0] uw_index;
    logic [7:0] uw_length;
    logic [3:0] pilot_length;
    logic [7:0] pilot_blocks;
    logic [8:0] pilot_pitch;
    logic [13:0] data_symbols;
    modulation_e modulation;
  } track_static_t;

  // Input side of a burst between chunks, with the layout walk at the next block to take in
  typedef struct packed {
    logic [SEGMENT_W-1:0] segment;
    logic [SYMBOL_INDEX_W-1:0] next_symbol;
    logic [SEGMENT_W-1:0] absorbed;
    logic [SYMBOL_INDEX_W:0] centre;
    gains_walk_t walk;
  } track_progress_t;

  // Pilot block measurement handed to the phase estimator
  localparam int CORR_W = 26;
  localparam int HALF_INDEX_W = 9;
  localparam int RING_W = 11;

  // A buffered segment waiting for its rotation. A segment released before its symbols arrive
  // is marked follow, so that the refinement pass reads behind the writes.
  typedef struct packed {
    logic valid;
    logic follow;
    logic [RING_W-1:0] start;
    logic [HALF_INDEX_W:0] count;
    logic [SYMBOL_INDEX_W-1:0] first_symbol;
  } held_segment_t;

  typedef struct packed {
    ctx_t ctx;
    logic is_uw;
    logic absorb;
    logic signed [CORR_W-1:0] corr_real;
    logic signed [CORR_W-1:0] corr_imag;
    logic [SYMBOL_INDEX_W:0] centre;
    logic [DISTANCE_W-1:0] distance;
    logic [PHASE_GAIN_W-1:0] phase_gain;
    logic [SLOPE_GAIN_W-1:0] slope_gain;
    held_segment_t previous;
    held_segment_t own;
    logic chunk_last;
    logic refine;
    modulation_e modulation;
    logic load_state;
    line_t line;
  } close_job_t;

  // Rotation of one buffered segment
  typedef struct packed {
    ctx_t ctx;
    logic [RING_W-1:0] start;
    logic [HALF_INDEX_W:0] count;
    logic [PHASE_W-1:0] phase_first;
    logic [PHASE_W-1:0] phase_step;
    logic follow;
    logic refine;
    modulation_e modulation;
  } readout_t;

  // Buffered symbol
  typedef struct packed {
    symbol_kind_e kind;
    logic chunk_last;
    logic burst_last;
    symbol_t symbol;
  } buffered_t;

  // Saturation helper
  function automatic logic signed [SYMBOL_W-1:0] saturate_symbol(input logic signed [39:0] value);
    if (value > 40'sd32767) begin
      return 16'sd32767;
    end else if (value < -40'sd32768) begin
      return -16'sd32768;
    end
    return value[SYMBOL_W-1:0];
  endfunction

  /* verilator lint_on UNUSEDPARAM */

endpackage

// Demapper and rate recovery types

package pbd_demap_pkg;

  /* verilator lint_off UNUSEDPARAM */
  // Both units share these constants and each module uses a subset

  import pbd_pkg::*;

  // Rate recovery
  localparam int INFO_BUFFER_COLUMNS = BG2_INFO_COLUMNS - 2;
  localparam int DIVIDER_W = 16;

  typedef enum logic [2:0] {
    BUF_FREE   = 3'd0,
    BUF_SETUP  = 3'd1,
    BUF_WRITE  = 3'd2,
    BUF_QUEUED = 3'd3,
    BUF_DECODE = 3'd4
  } buffer_state_e;

  typedef struct packed {
    logic [COLUMN_W-1:0] column;
    logic [ZC_W-1:0] lane;
  } row_position_t;

  typedef struct packed {
    logic [ZC_W-1:0] zc;
    logic has_filler;
    logic [COLUMN_W-1:0] filler_column;
    logic [ZC_W-1:0] filler_lane;
  } buffer_shape_t;

  typedef struct packed {
    llrbuf_t buffer;
    logic [2:0] qm;
    buffer_shape_t shape;
    row_position_t [QM_MAX-1:0] row;
  } raterec_context_t;

  typedef struct packed {
    row_position_t position;
    logic leaving;
  } row_step_t;

  // First positions of a burst's rows, sent by rate recovery at set-up
  typedef struct packed {
    ctx_t ctx;
    raterec_context_t rows;
  } raterec_start_t;

  typedef struct packed {
    logic [KPRIME_W-1:0] kprime;
    logic [ZC_W-1:0] zc;
    logic [KPRIME_W-1:0] filler;
    logic [NCB_W-1:0] ncb;
    logic [2:0] qm;
    logic [13:0] data_symbols;
  } code_shape_t;

  typedef struct packed {
    stime_t end_time;
    carrier_t carrier;
    code_t code;
  } job_info_t;

  typedef struct packed {
    ctx_t ctx;
    llrbuf_t buffer;
    logic chunk_end;
    logic burst_end;
    logic discard;
  } marker_t;

  // Column word header, with the lane mask and data on separate ports sized by the lane count
  typedef struct packed {
    logic marker;
    marker_t tag;
    logic [COLUMN_W-1:0] column;
  } column_header_t;

  // Demapper
  localparam int UW_COUNT_W = 8;
  localparam int UW_ERROR_W = 24;
  localparam int CORRELATION_W = 32;
  localparam int POWER_W = 40;
  localparam int ENERGY_SUM_W = 28;
  localparam int UNIT_ENERGY = 4096;
  localparam int SCALE_W = 16;
  localparam int SHIFT_W = 5;
  localparam int QPSK_AMPLITUDE = 2896;
  localparam int LLR_GAIN = 181;
  localparam int ERROR_FLOOR = 512;
  localparam int KNOWN_CORRELATION_W = 32;
  localparam int KNOWN_POWER_W = 36;
  localparam int KNOWN_COUNT_W = 12;
  localparam int DATA_COUNT_W = 14;
  localparam int RING_W = 4;
  localparam int SEGMENT_BITS = 4;
  localparam int SEGMENT_W = 23;
  localparam int QUADRATURE_W = 19;
  localparam int FIT_W = 41;
  localparam int FIT_SHIFT = 13;
  localparam int MANTISSA_W = 32;
  localparam int EXPONENT_W = 8;
  localparam int RING_STEPS = 9;
  localparam int RING_MIN = 8192;
  localparam int ESN0_DB_W = 16;
  localparam logic [63:0] APSK_RESET_LABELS = 64'h2310AF94_CD76BE85;

  localparam int APSK_POINTS = 16;
  localparam int APSK_BITS = 4;
  localparam int RADIUS_W = 13;
  localparam int OFFSET_W = 12;

  typedef struct packed {
    logic [RADIUS_W-1:0] inner_half;
    logic [RADIUS_W-1:0] outer_cos;
    logic [RADIUS_W-1:0] outer_sin;
    logic [RADIUS_W-1:0] outer_half;
    logic [OFFSET_W-1:0] inner_offset;
    logic [OFFSET_W-1:0] outer_offset;
    logic [RADIUS_W-1:0] inner_energy;
    logic [RADIUS_W-1:0] outer_energy;
  } apsk_shape_t;

  // Complex correlation of the open segment of data symbols and the energy of the closed ones
  typedef struct packed {
    logic [FIT_W-1:0] fitted;
    logic signed [SEGMENT_W-1:0] real_sum;
    logic signed [SEGMENT_W-1:0] imag_sum;
    logic [SEGMENT_BITS-1:0] count;
  } segment_t;

  typedef struct packed {
    logic apsk_valid;
    apsk_shape_t apsk;
    logic scale_valid;
    logic [UW_COUNT_W-1:0] uw_count;
    logic [UW_ERROR_W-1:0] uw_error;
    logic [SCALE_W-1:0] scale;
    logic [SHIFT_W-1:0] shift;
    logic [CORRELATION_W-1:0] correlation;
    logic [POWER_W-1:0] power;
    logic [ENERGY_SUM_W-1:0] energy;
    logic [DATA_COUNT_W-1:0] data_count;
    logic signed [KNOWN_CORRELATION_W-1:0] known_correlation;
    logic [KNOWN_POWER_W-1:0] known_power;
    logic [KNOWN_COUNT_W-1:0] known_count;
    segment_t segment;
  } demap_context_t;

  typedef struct packed {
    ctx_t ctx;
    modulation_e modulation;
    logic aided;
    logic [SCALE_W-1:0] scale;
    logic [SHIFT_W-1:0] shift;
    logic [CORRELATION_W-1:0] correlation;
    logic [POWER_W-1:0] power;
    logic [ENERGY_SUM_W-1:0] energy;
    logic [DATA_COUNT_W-1:0] data_count;
    logic signed [KNOWN_CORRELATION_W-1:0] known_correlation;
    logic [KNOWN_POWER_W-1:0] known_power;
    logic [KNOWN_COUNT_W-1:0] known_count;
    logic [RING_W-1:0] ring;
    logic labels_match;
    segment_t segment;
  } esn0_sums_t;

  // Refitted signal and total power as mantissas with their exponents
  typedef struct packed {
    logic [MANTISSA_W-1:0] signal;
    logic signed [EXPONENT_W-1:0] signal_exponent;
    logic [MANTISSA_W-1:0] total;
    logic signed [EXPONENT_W-1:0] total_exponent;
  } refit_t;

  // A record of a fitted walk carries the walk's ratio in refit_ratio
  typedef struct packed {
    esn0_sums_t sums;
    logic refit;
    logic sent;
    refit_t refit_ratio;
    logic signed [ESN0_DB_W-1:0] combined_db;
  } esn0_final_t;

  typedef logic [UW_ENTRIES-1:0][2*UW_MAX_SYMBOLS-1:0] uw_table_t;

  // Symbol store and the fit over decoded symbols
  localparam int STORE_SYMBOL_W = 9;
  localparam int STORE_ROUND_SHIFT = 6;
  localparam int STORE_LIMIT = 1024;
  localparam int STORE_INDEX_W = $clog2(STORE_LIMIT);
  localparam int STORE_READ_LATENCY = 2;
  localparam int FIT_SEGMENT = 32;
  localparam int FIT_SEGMENT_W = $clog2(FIT_SEGMENT);
  localparam int FIT_SEGMENTS = STORE_LIMIT / FIT_SEGMENT;
  localparam int SEGMENT_INDEX_W = $clog2(FIT_SEGMENTS);
  localparam int SEGMENT_COUNT_W = SEGMENT_INDEX_W + 1;
  localparam int POINT_W = 16;

  typedef struct packed {
    logic signed [STORE_SYMBOL_W-1:0] i;
    logic signed [STORE_SYMBOL_W-1:0] q;
  } stored_symbol_t;

  typedef stored_symbol_t [FIT_SEGMENT-1:0] stored_segment_t;
  typedef logic [QM_MAX-1:0][FIT_SEGMENT-1:0] segment_bits_t;

  typedef struct packed {
    ctx_t ctx;
    logic [$clog2(NUM_ENGINES)-1:0] engine;
    logic [PASS_W-1:0] pass;
    modulation_e modulation;
    logic [63:0] labels;
    logic [DATA_COUNT_W-1:0] data_count;
  } walk_request_t;

  typedef struct packed {
    ctx_t   ctx;
    logic   fitted;
    refit_t ratio;
  } walk_result_t;

  // One conversion of three sums to Es/N0 through a table
  typedef struct packed {
    logic aided;
    logic refit;
    refit_t refit_ratio;
    modulation_e modulation;
    logic [RING_W-1:0] ring;
    logic [CORRELATION_W-1:0] correlation;
    logic [POWER_W-1:0] power;
    logic [ENERGY_SUM_W-1:0] energy;
  } esn0_request_t;

  // Highest set bit of a value up to 64 bits wide, 0 when none is set
  function automatic logic [5:0] leading_one(input logic [63:0] value);
    logic [5:0] position;
    position = '0;
    for (int bit_index = 0; bit_index < 64; bit_index++) begin
      if (value[bit_index]) position = 6'(bit_index);
    end
    return position;
  endfunction

  // Next position of an interleaver row in the circular buffer
  // A row leaves its column after its last lane, or before the filler start, from which it jumps
  // to the first parity column.
  function automatic row_step_t row_step(input row_position_t position, input buffer_shape_t shape);
    row_step_t step;
    logic end_filler;
    logic end_column;
    logic [COLUMN_W-1:0] column_next;
    end_column = (position.lane == shape.zc - 1'b1);
    end_filler = shape.has_filler && shape.filler_lane != '0
        && position.column == shape.filler_column && position.lane == shape.filler_lane - 1'b1;
    column_next = position.column + 1'b1;
    step.leaving = end_column || end_filler;
    step.position.lane = position.lane + 1'b1;
    step.position.column = position.column;
    if (end_filler) begin
      step.position = '{column: COLUMN_W'(INFO_BUFFER_COLUMNS), lane: '0};
    end else if (end_column) begin
      step.position.lane = '0;
      if (shape.has_filler && shape.filler_lane == '0 && column_next == shape.filler_column) begin
        step.position.column = COLUMN_W'(INFO_BUFFER_COLUMNS);
      end else if (position.column == COLUMN_W'(LLR_COLUMNS - 1)) begin
        step.position.column = '0;
      end else begin
        step.position.column = column_next;
      end
    end
    return step;
  endfunction

  // Saturated sum of two LLRs
  function automatic llr_t llr_add(input llr_t a, input llr_t b);
    logic signed [LLR_W:0] sum;
    sum = {a[LLR_W-1], a} + {b[LLR_W-1], b};
    if (sum > (LLR_W + 1)'(signed'(LLR_MAX))) return llr_t'(LLR_MAX);
    if (sum < -(LLR_W + 1)'(signed'(LLR_MAX))) return llr_t'(-LLR_MAX);
    return sum[LLR_W-1:0];
  endfunction

  /* verilator lint_on UNUSEDPARAM */

endpackage

// Time plan engine types

package pbd_timeplan_pkg;

  import pbd_pkg::*;

  // Descriptor layout
  localparam int DESC_W = 2 * AXI_DATA_W;
  localparam int INDEX_W = 32;
  localparam logic [7:0] TYPE_BURST = 8'h01;
  localparam logic [7:0] TYPE_RATE_CHANGE = 8'h02;

  // Burst limits
  localparam int PAYLOAD_MIN = 24;
  localparam int PAYLOAD_MAX = PAYLOAD_BITS_MAX;

  // Region offsets in samples around the UW start and the last symbol
  localparam int WINDOW_LEAD_SAMPLES = 2 * SEARCH_SYMBOLS + FILTER_HISTORY_SAMPLES;
  localparam int WINDOW_TAIL_SAMPLES = 2 * SEARCH_SYMBOLS + FILTER_TAIL_SAMPLES;

  // Pending rate changes kept per carrier
  localparam int PENDING_CHANGES = 2;
  localparam int PENDING_W = $clog2(PENDING_CHANGES + 1);

  // Capacity rule
  localparam int DECODE_ITERATIONS = 10;
  localparam int HAZARD_CYCLES = 20;
  localparam int LOAD_CRC_CYCLES = 200;
  localparam int CAPACITY_WINDOW = 18200;
  localparam int CAPACITY_LIMIT = 21200;
  localparam int COST_W = 12;
  localparam int LOAD_W = 17;

  // NR lifting sizes up to 192, ascending, with their set index
  localparam int LIFT_SIZES = 43;
  localparam logic [LIFT_SIZES-1:0][7:0] LIFT_Z = {
    8'd192,
    8'd176,
    8'd160,
    8'd144,
    8'd128,
    8'd120,
    8'd112,
    8'd104,
    8'd96,
    8'd88,
    8'd80,
    8'd72,
    8'd64,
    8'd60,
    8'd56,
    8'd52,
    8'd48,
    8'd44,
    8'd40,
    8'd36,
    8'd32,
    8'd30,
    8'd28,
    8'd26,
    8'd24,
    8'd22,
    8'd20,
    8'd18,
    8'd16,
    8'd15,
    8'd14,
    8'd13,
    8'd12,
    8'd11,
    8'd10,
    8'd9,
    8'd8,
    8'd7,
    8'd6,
    8'd5,
    8'd4,
    8'd3,
    8'd2
  };
  localparam logic [LIFT_SIZES-1:0][2:0] LIFT_SET = {
    3'd1,
    3'd5,
    3'd2,
    3'd4,
    3'd0,
    3'd7,
    3'd3,
    3'd6,
    3'd1,
    3'd5,
    3'd2,
    3'd4,
    3'd0,
    3'd7,
    3'd3,
    3'd6,
    3'd1,
    3'd5,
    3'd2,
    3'd4,
    3'd0,
    3'd7,
    3'd3,
    3'd6,
    3'd1,
    3'd5,
    3'd2,
    3'd4,
    3'd0,
    3'd7,
    3'd3,
    3'd6,
    3'd1,
    3'd5,
    3'd2,
    3'd4,
    3'd0,
    3'd3,
    3'd1,
    3'd2,
    3'd0,
    3'd1,
    3'd0
  };

  // BG2 circulants in rows 0..r-1 (row weights of TS 38.212 Table 5.3.2-3)
  localparam logic [BG2_ROWS:0][7:0] BG2_CIRCULANTS_UPTO = {
    8'd197,
    8'd193,
    8'd189,
    8'd185,
    8'd181,
    8'd178,
    8'd174,
    8'd170,
    8'd166,
    8'd162,
    8'd158,
    8'd155,
    8'd150,
    8'd147,
    8'd143,
    8'd140,
    8'd135,
    8'd132,
    8'd128,
    8'd124,
    8'd121,
    8'd117,
    8'd113,
    8'd109,
    8'd105,
    8'd100,
    8'd95,
    8'd91,
    8'd86,
    8'd81,
    8'd77,
    8'd72,
    8'd67,
    8'd62,
    8'd58,
    8'd52,
    8'd46,
    8'd40,
    8'd36,
    8'd26,
    8'd18,
    8'd8,
    8'd0
  };

  // Worst-case decode cycles by rows used
  function automatic logic [BG2_ROWS:0][COST_W-1:0] decode_cost_table();
    logic [BG2_ROWS:0][COST_W-1:0] table_value;
    for (int rows = 0; rows <= BG2_ROWS; rows++) begin
      table_value[rows] = COST_W'(DECODE_ITERATIONS * (int'(BG2_CIRCULANTS_UPTO[rows]) + HAZARD_CYCLES)
                                  + LOAD_CRC_CYCLES);
    end
    return table_value;
  endfunction

  localparam logic [BG2_ROWS:0][COST_W-1:0] DECODE_COST = decode_cost_table();

  typedef enum logic [1:0] {
    KIND_BURST = 2'd0,
    KIND_RATE  = 2'd1,
    KIND_OTHER = 2'd2
  } desc_kind_e;

  // Descriptor as read from the ring
  typedef struct packed {
    logic [INDEX_W-1:0] index;
    logic [DESC_W-1:0]  data;
  } desc_raw_t;

  // Descriptor after the field checks
  typedef struct packed {
    logic [INDEX_W-1:0] index;
    desc_kind_e kind;
    logic [7:0] type_byte;
    carrier_t carrier;
    logic [15:0] tag;
    time_t event_time;
    logic field_invalid;
    logic rate_enable;
    logic [2:0] rate_k;
    modulation_e modulation;
    logic [RATE_INDEX_W-1:0] rate_index;
    logic [UW_INDEX_W-1:0] uw_index;
    logic [7:0] uw_length;
    logic [8:0] pilot_pitch;
    logic [3:0] pilot_length;
    logic [13:0] data_symbols;
    logic [7:0] pilot_blocks;
    logic [15:0] total_symbols;
    logic [15:0] sample_count;
    logic [15:0] end_span;
    logic [15:0] edge_span;
    code_t code;
    logic [COST_W-1:0] cost;
  } checked_t;

  // Check pipeline record
  typedef struct packed {
    checked_t rec;
    logic [3:0] kb;
    logic [14:0] ten_kprime;
    logic [19:0] nine_e;
    logic [LIFT_SIZES-1:0] zc_fit;
    logic [11:0] ten_zc;
    logic [16:0] coded_span;
    logic [15:0] base_symbols;
    logic [16:0] total_wide;
  } check_work_t;

  // Carrier rate and one pending change
  typedef struct packed {
    logic enable;
    logic [2:0] rate_k;
  } rate_t;

  typedef struct packed {
    time_t effective_time;
    rate_t rate;
  } pending_t;

  // First half of a 64-bit a < b
  typedef struct packed {
    logic hi_less;
    logic hi_equal;
    logic lo_less;
  } compare_t;

  function automatic compare_t compare_begin(input time_t a, input time_t b);
    compare_t result;
    result.hi_less  = a[63:32] < b[63:32];
    result.hi_equal = a[63:32] == b[63:32];
    result.lo_less  = a[31:0] < b[31:0];
    return result;
  endfunction

  function automatic logic compare_less(input compare_t partial);
    return partial.hi_less || (partial.hi_equal && partial.lo_less);
  endfunction

endpackage

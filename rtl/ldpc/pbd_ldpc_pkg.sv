// LDPC engine types

package pbd_ldpc_pkg;

  // Fixed-point formats
  localparam int APP_W = 8;
  localparam int APP_MAX = 127;
  localparam int MAG_W = 6;
  localparam int MAG_MAX = 63;

  // Layer and schedule sizes
  localparam int MAX_DEGREE = 10;
  localparam int POSITION_W = 4;
  localparam int SHIFT_W = 8;
  localparam int LAYER_W = 6;
  localparam int ENTRY_W = 8;

  // State slots, a power of two, and a block of 16 Q buffer words per slot
  localparam int STATE_SLOTS = 4;
  localparam int SLOT_WORDS = 16;

  // Chunks of four circulants recorded for the final parity check, 60 for all 42 BG2 rows
  localparam int CHECK_CHUNKS = 64;

  typedef logic signed [APP_W-1:0] app_t;

  // Compressed check-node state of one lane
  typedef struct packed {
    logic [MAX_DEGREE-1:0] sign;
    logic [POSITION_W-1:0] index;
    logic [MAG_W-1:0]      min2;
    logic [MAG_W-1:0]      min1;
  } check_state_t;

  // Schedule entry at the head of the prefetch pipeline
  typedef struct packed {
    logic [pbd_pkg::COLUMN_W-1:0] column;
    logic [SHIFT_W-1:0]           shift;
    logic [pbd_pkg::ROWS_W-1:0]   row;
    logic [POSITION_W-1:0]        position;
    logic [POSITION_W-1:0]        writeback;
    logic [POSITION_W-1:0]        degree;
    logic                         first;
    logic                         last;
    logic                         iteration_last;
    logic [pbd_pkg::ITER_W-1:0]   iteration;
  } entry_t;

  /* verilator lint_off UNUSEDSIGNAL */
  // Pick an edge's message magnitude, the second minimum at the first minimum's position. The
  // caller reads the edge's sign from the state itself.
  function automatic logic [MAG_W-1:0] message_magnitude(input check_state_t state,
                                                         input logic [POSITION_W-1:0] position);
    return (position == state.index) ? state.min2 : state.min1;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Add a signed message to an APP or Q value and saturate
  function automatic app_t add_message(input app_t value, input logic [MAG_W-1:0] magnitude,
                                       input logic negative);
    logic signed [APP_W:0] wide_value;
    logic signed [APP_W:0] wide_magnitude;
    logic signed [APP_W:0] sum;
    wide_value = (APP_W + 1)'(value);
    wide_magnitude = $signed({(APP_W + 1 - MAG_W)'(0), magnitude});
    sum = negative ? wide_value - wide_magnitude : wide_value + wide_magnitude;
    if (sum > (APP_W + 1)'(APP_MAX)) begin
      return APP_W'(APP_MAX);
    end else if (sum < -(APP_W + 1)'(APP_MAX)) begin
      return -APP_W'(APP_MAX);
    end
    return APP_W'(sum);
  endfunction

  // Turn a shift difference into the shifter's amount, modulo Zc, and its boundary lane, which is
  // Zc less the amount
  typedef struct packed {
    logic [SHIFT_W-1:0]       delta;
    logic [pbd_pkg::ZC_W-1:0] boundary;
  } rotation_t;

  function automatic rotation_t shift_rotation(input logic signed [SHIFT_W:0] difference,
                                               input logic [pbd_pkg::ZC_W-1:0] zc);
    rotation_t rotation;
    if (difference < 0) begin
      rotation.delta = SHIFT_W'(difference) + SHIFT_W'(zc);
      rotation.boundary = pbd_pkg::ZC_W'(-difference);
    end else begin
      rotation.delta = SHIFT_W'(difference);
      rotation.boundary = zc - pbd_pkg::ZC_W'(difference);
    end
    return rotation;
  endfunction

  // Scale a min-sum magnitude by 0.75, rounding to nearest with halves up
  function automatic logic [MAG_W-1:0] scale_magnitude(input logic [MAG_W-1:0] magnitude);
    logic [MAG_W+1:0] triple;
    triple = {2'b00, magnitude} + {1'b0, magnitude, 1'b0} + (MAG_W + 2)'(2);
    return MAG_W'(triple >> 2);
  endfunction

endpackage

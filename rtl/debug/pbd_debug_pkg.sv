// Debug run control types and register map

package pbd_debug_pkg;
  import pbd_pkg::*;

  // Gates, events and monitors
  localparam int NUM_GATES = 33;
  localparam int GATE_W = 6;
  localparam int EVENT_LATENCY = 4;
  localparam int NUM_MONITORS = 4;
  localparam int EVENT_SOURCES = 7;
  localparam int QUIET_CYCLES = 256;
  localparam int QUIET_W = 9;
  localparam int OUTSTANDING_W = 6;
  localparam int NUM_UNITS = 11 + NUM_ENGINES;

  // The ingest's time base bits (stream time, reference and anchor valid) follow the time
  // inputs, which keep running during a stop, so the quiet rule does not watch them.
  localparam int UNIT_INGEST = 0;
  localparam logic [7:0] INGEST_TIME_BITS = 8'h07;
  localparam int READ_OBJECT_W = 256;

  typedef enum logic [1:0] {
    GRAN_ELEMENT     = 2'd0,
    GRAN_BURST       = 2'd1,
    GRAN_TRANSACTION = 2'd2
  } granularity_e;

  // Burst is coarser than transaction, and a code without a meaning is element
  function automatic granularity_e coarser_granularity(input granularity_e first,
                                                       input granularity_e second);
    if (first == GRAN_BURST || second == GRAN_BURST) return GRAN_BURST;
    if (first == GRAN_TRANSACTION || second == GRAN_TRANSACTION) return GRAN_TRANSACTION;
    return GRAN_ELEMENT;
  endfunction

  // Gate numbers
  localparam int GATE_SAMPLE_IN = 0;
  localparam int GATE_DESC_READ = 1;
  localparam int GATE_REPORT_WRITE = 2;
  localparam int GATE_PAYLOAD_OUT = 3;
  localparam int GATE_RATE = 4;
  localparam int GATE_POOL_SAMPLE = 5;
  localparam int GATE_WINDOW = 6;
  localparam int GATE_FILL = 7;
  localparam int GATE_DETECT_READ = 8;
  localparam int GATE_COARSE_READ = 9;
  localparam int GATE_DATAPATH_READ = 10;
  localparam int GATE_DETECT_RELEASE = 11;
  localparam int GATE_DATAPATH_RELEASE = 12;
  localparam int GATE_DETECT_RESULT = 13;
  localparam int GATE_COARSE_INIT = 14;
  localparam int GATE_COARSE_METRICS = 15;
  localparam int GATE_DATAPATH_SYMBOL = 16;
  localparam int GATE_TRACK_TIMING = 17;
  localparam int GATE_TRACK_SYMBOL = 18;
  localparam int GATE_DEMAP_LLR = 19;
  localparam int GATE_DEMAP_ESN0 = 20;
  localparam int GATE_LLR_REQUEST = 21;
  localparam int GATE_DECODE_JOB = 22;
  localparam int GATE_ENGINE_JOB = 23;
  localparam int GATE_HARD = 25;
  localparam int GATE_RESULT = 27;
  localparam int GATE_OUTCOME = 29;

  // Monitor sources
  localparam int MON_SOURCE_DETECT = 0;
  localparam int MON_SOURCE_COARSE = 1;
  localparam int MON_SOURCE_ESN0 = 2;
  localparam int MON_SOURCE_DECODE_JOB = 3;
  localparam int MON_SOURCE_RESULT = 4;
  localparam int MON_SOURCE_REPORT = 5;
  localparam int MON_SOURCE_PAYLOAD = 6;
  localparam int MON_BEATS = 9;

  // Readout objects
  localparam int OBJECT_CONTEXT = 0;
  localparam int OBJECT_CARRIER = 1;
  localparam int OBJECT_POOL = 2;
  localparam int OBJECT_BUFFERS = 3;
  localparam int OBJECT_QUEUE = 4;
  localparam int OBJECT_UNITS = 5;
  localparam int OBJECT_ENGINE = 6;

  // Register addresses
  localparam logic [15:0] ADDR_DBG_CTRL = 16'h0800;
  localparam logic [15:0] ADDR_DBG_STATUS = 16'h0804;
  localparam logic [15:0] ADDR_DBG_EVENT_OUT = 16'h0808;
  localparam logic [15:0] ADDR_DBG_STEP_COUNT = 16'h080C;
  localparam logic [15:0] ADDR_DBG_PASS_COUNT = 16'h0810;
  localparam logic [15:0] ADDR_DBG_GATE_STOPPED = 16'h0820;
  localparam logic [15:0] ADDR_DBG_GRANULARITY = 16'h0830;
  localparam logic [15:0] ADDR_MON_BASE = 16'h0900;
  localparam logic [15:0] ADDR_DBG_READ_SELECT = 16'h0A00;
  localparam logic [15:0] ADDR_DBG_READ_DATA = 16'h0A20;
  localparam int GATE_STOPPED_WORDS = 2;
  localparam int GRANULARITY_WORDS = 3;

  // Register fields
  localparam int CTRL_STOP = 0;
  localparam int CTRL_CONTINUE = 1;
  localparam int CTRL_STEP = 2;
  localparam int CTRL_EXT_STOP_ENABLE = 8;
  localparam int CTRL_STEP_GATE = 16;
  localparam int STATUS_STOPPED = 0;
  localparam int STATUS_STOP_PENDING = 1;
  localparam int STATUS_CAUSE = 8;
  localparam int CAUSE_W = 7;
  localparam int MON_CTRL_ENABLE = 0;
  localparam int MON_CTRL_SOURCE = 4;
  localparam int MON_CTRL_METRIC_MODE = 8;
  localparam int MON_CTRL_STOP = 12;

  typedef enum logic [1:0] {
    METRIC_IGNORE = 2'd0,
    METRIC_AT_LEAST = 2'd1,
    METRIC_BELOW = 2'd2
  } metric_mode_e;

  // One beat seen by the monitors
  typedef struct packed {
    logic valid;
    logic has_ctx;
    ctx_t ctx;
    carrier_t carrier;
    logic [15:0] tag;
    logic [3:0] status;
    logic signed [31:0] metric;
  } monitor_beat_t;

  // Monitor settings
  typedef struct packed {
    logic enable;
    logic [2:0] source;
    metric_mode_e metric_mode;
    logic stop;
    carrier_t carrier;
    carrier_t carrier_mask;
    logic [3:0] status;
    logic [3:0] status_mask;
    logic [15:0] tag;
    logic [15:0] tag_mask;
    logic signed [31:0] threshold;
  } monitor_config_t;

endpackage

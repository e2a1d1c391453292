// Register map

package pbd_csr_pkg;

  localparam logic [31:0] ID_VALUE = 32'h5042_444D;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;

  // Single registers
  localparam logic [15:0] ADDR_ID = 16'h0000;
  localparam logic [15:0] ADDR_VERSION = 16'h0004;
  localparam logic [15:0] ADDR_CTRL = 16'h0008;
  localparam logic [15:0] ADDR_STATUS = 16'h000C;
  localparam logic [15:0] ADDR_IRQ_STATUS = 16'h0010;
  localparam logic [15:0] ADDR_IRQ_ENABLE = 16'h0014;
  localparam logic [15:0] ADDR_FRAME_PERIOD = 16'h0018;
  localparam logic [15:0] ADDR_FRAME_REF_LO = 16'h0020;
  localparam logic [15:0] ADDR_FRAME_REF_HI = 16'h0024;
  localparam logic [15:0] ADDR_DESC_BASE_LO = 16'h0030;
  localparam logic [15:0] ADDR_DESC_BASE_HI = 16'h0034;
  localparam logic [15:0] ADDR_DESC_SIZE_LOG2 = 16'h0038;
  localparam logic [15:0] ADDR_DESC_PRODUCER = 16'h003C;
  localparam logic [15:0] ADDR_DESC_CONSUMER = 16'h0040;
  localparam logic [15:0] ADDR_REPORT_BASE_LO = 16'h0050;
  localparam logic [15:0] ADDR_REPORT_BASE_HI = 16'h0054;
  localparam logic [15:0] ADDR_REPORT_SIZE_LOG2 = 16'h0058;
  localparam logic [15:0] ADDR_REPORT_PRODUCER = 16'h005C;
  localparam logic [15:0] ADDR_REPORT_CONSUMER = 16'h0060;
  localparam logic [15:0] ADDR_SETUP_MARGIN = 16'h0070;
  localparam logic [15:0] ADDR_DETECT = 16'h0074;
  localparam logic [15:0] ADDR_ITERATION_LIMIT = 16'h0078;
  localparam logic [15:0] ADDR_LOOP_GAINS = 16'h007C;
  localparam logic [15:0] ADDR_REPORTS_DISCARDED = 16'h0340;
  localparam logic [15:0] ADDR_DROPPED_SAMPLES = 16'h0344;
  localparam logic [15:0] ADDR_MAX_LATENCY = 16'h0348;
  localparam logic [15:0] ADDR_PAGES_IN_USE = 16'h034C;

  // Register arrays, base and stride in bytes
  localparam logic [15:0] ADDR_UW_LENGTH = 16'h0080;
  localparam logic [15:0] ADDR_MF_TAP = 16'h00A0;
  localparam logic [15:0] ADDR_UW_SYMBOLS = 16'h0100;
  localparam logic [15:0] ADDR_APSK_RATIO = 16'h0200;
  localparam logic [15:0] ADDR_APSK_LABELS = 16'h0280;
  localparam logic [15:0] ADDR_REPORT_COUNT = 16'h0300;
  localparam int REPORT_COUNTERS = 9;

  // Field positions
  localparam int CTRL_ENABLE = 0;
  localparam int CTRL_EARLY_STOP_DISABLE = 1;
  localparam int STATUS_IDLE = 0;
  localparam int STATUS_DESC_READ_ERROR = 1;
  localparam int STATUS_FRAME_MISMATCH = 3;
  localparam int STATUS_UNIT_IDLE = 16;
  localparam int IRQ_REPORT_WRITTEN = 0;
  localparam int IRQ_DESC_READ_ERROR = 1;
  localparam int IRQ_REPORT_WRITE_ERROR = 2;
  localparam int IRQ_FRAME_MISMATCH = 3;
  localparam int IRQ_DEBUG_STOPPED = 4;
  localparam int IRQ_EVENTS = 5;
  localparam int STICKY_EVENTS = 4;
  localparam logic [15:0] ADDR_DEBUG_WINDOW = 16'h0800;

  // The debug unit takes the window address in the first access cycle and shows the value two
  // cycles later. The register file takes that value in the fourth access cycle, so a read sees
  // a DBG_READ_SELECT write that completed just before its setup phase.
  localparam int DEBUG_WAIT_STATES = 4;
  localparam int WAIT_W = 2;
  localparam int RING_SIZE_LOG2_MAX = 16;
  localparam int RING_BASE_ALIGN = 5;

  // Reset values of the plain registers
  localparam logic [31:0] FRAME_PERIOD_RESET = 32'd600_064;
  localparam int FRAME_PERIOD_ALIGN = 7;
  localparam logic [4:0] RING_SIZE_LOG2_RESET = 5'd8;
  localparam logic [31:0] SETUP_MARGIN_RESET = 32'd6_000;
  localparam logic [15:0] DETECT_THRESHOLD_RESET = 16'h0680;
  localparam logic [3:0] NOISE_SHIFT_RESET = 4'd2;
  localparam logic [7:0] GARDNER_GAIN_RESET = 8'h10;
  localparam logic [7:0] DD_GAIN_RESET = 8'h20;

endpackage

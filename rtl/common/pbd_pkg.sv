// Shared types and sizes

package pbd_pkg;

  // Instance sizes
  localparam int NUM_CARRIERS = 8;
  localparam int CARRIER_W = 3;
  localparam int NUM_CONTEXTS = 32;
  localparam int CTX_W = 5;
  localparam int NUM_PAGES = 128;
  localparam int PAGE_W = 7;
  localparam int PAGE_WORDS = 64;
  localparam int POOL_WORDS = NUM_PAGES * PAGE_WORDS;
  localparam int POOL_ADDR_W = 13;
  localparam int POOL_BANKS = 4;
  localparam int SAMPLES_PER_WORD = 4;
  localparam int PAGE_TABLE_ENTRIES = 16;
  localparam int NUM_LLR_BUFFERS = 16;
  localparam int LLRBUF_W = 4;
  localparam int NUM_PAYLOAD_BUFFERS = 8;
  localparam int PAYBUF_W = 3;
  localparam int NUM_ENGINES = 2;

  // Sample and symbol formats
  localparam int SAMPLE_W = 12;
  localparam int POOL_DATA_W = SAMPLES_PER_WORD * 2 * SAMPLE_W;
  localparam int SYMBOL_W = 16;
  localparam int SYMBOL_ONE = 4096;
  localparam int LLR_W = 6;
  localparam int LLR_MAX = 31;
  localparam int QM_MAX = 4;

  // Time base
  localparam int TIME_W = 64;
  localparam int STIME_W = 32;
  localparam int FRAME_NUMBER_W = 16;
  localparam int RATE_K_MIN = 2;
  localparam int RATE_K_MAX = 7;
  localparam logic [TIME_W-1:0] FAR_AHEAD_TICKS = 64'h0000_0000_4000_0000;

  // Burst format
  localparam int UW_ENTRIES = 8;
  localparam int UW_INDEX_W = 3;
  localparam int UW_MIN_SYMBOLS = 32;
  localparam int UW_MAX_SYMBOLS = 128;
  localparam int SEARCH_SYMBOLS = 32;
  localparam int SEARCH_LAGS = 4 * SEARCH_SYMBOLS + 1;
  localparam int PILOT_PITCH_MAX = 256;
  localparam int PILOT_LENGTH_MAX = 15;
  localparam int MIN_BURST_SYMBOLS = 128;
  localparam int MAX_DATA_SYMBOLS = 16383;
  localparam int MF_TAPS = 17;
  localparam int MF_UNIQUE_TAPS = (MF_TAPS + 1) / 2;
  localparam int MF_TAP_W = 16;
  localparam int FILTER_HISTORY_SAMPLES = 12;
  localparam int FILTER_TAIL_SAMPLES = 12;
  localparam int APSK_TABLES = 16;
  localparam int RATE_INDEX_W = 4;

  // NR LDPC base graph 2 subset
  localparam int LANES = 192;
  localparam int ZC_MAX = 192;
  localparam int ZC_W = 8;
  localparam int ILS_W = 3;
  localparam int BG2_ROWS = 42;
  localparam int BG2_COLUMNS = 52;
  localparam int BG2_INFO_COLUMNS = 10;
  localparam int BG2_CORE_ROWS = 4;
  localparam int BG2_CIRCULANTS = 197;
  localparam int LLR_COLUMNS = BG2_COLUMNS - 2;
  localparam int COLUMN_W = 6;
  localparam int ROWS_W = 6;
  localparam int LLR_WORD_W = LANES * LLR_W;

  // Sum of channel LLR magnitudes that disagree with the decoded codeword
  localparam int DISAGREEMENT_W = 19;
  localparam int PASS_W = 3;
  localparam int MAX_ITERATIONS = 10;
  localparam int ITER_W = 4;
  localparam int CRC_W = 24;
  localparam int KPRIME_MAX = BG2_INFO_COLUMNS * ZC_MAX;
  localparam int PAYLOAD_BITS_MAX = KPRIME_MAX - CRC_W;
  localparam int KPRIME_W = 11;
  localparam int E_W = 16;
  localparam int NCB_W = 14;

  // Descriptor and report records
  localparam int DESC_BYTES = 32;
  localparam int AXI_DATA_W = 128;
  localparam int AXI_ADDR_W = 64;
  localparam int AXI_ID_W = 4;
  localparam int PAYLOAD_TUSER_W = 32;
  localparam int SAMPLE_TUSER_W = 1 + FRAME_NUMBER_W;

  typedef logic [CARRIER_W-1:0] carrier_t;
  typedef logic [CTX_W-1:0] ctx_t;

  // Context generation, advanced at every allocation of a context
  localparam int GEN_W = 2;
  typedef logic [GEN_W-1:0] gen_t;
  typedef logic [PAGE_W-1:0] page_t;
  typedef logic [LLRBUF_W-1:0] llrbuf_t;
  typedef logic [PAYBUF_W-1:0] paybuf_t;
  typedef logic [TIME_W-1:0] time_t;
  typedef logic [STIME_W-1:0] stime_t;
  typedef logic signed [SAMPLE_W-1:0] sample_comp_t;
  typedef logic signed [SYMBOL_W-1:0] symbol_comp_t;
  typedef logic signed [LLR_W-1:0] llr_t;

  typedef enum logic [1:0] {
    MOD_QPSK   = 2'd0,
    MOD_8PSK   = 2'd1,
    MOD_16APSK = 2'd2
  } modulation_e;

  typedef enum logic [7:0] {
    DESC_BURST       = 8'h01,
    DESC_RATE_CHANGE = 8'h02
  } desc_type_e;

  // Report status, shared by every unit that can end a burst
  typedef enum logic [3:0] {
    STATUS_CRC_PASS      = 4'd0,
    STATUS_CRC_FAIL      = 4'd1,
    STATUS_NO_DETECT     = 4'd2,
    STATUS_OVER_CAPACITY = 4'd3,
    STATUS_OVERRUN       = 4'd4,
    STATUS_INVALID       = 4'd5,
    STATUS_LATE          = 4'd6,
    STATUS_OVERLAP       = 4'd7,
    STATUS_RATE_ACK      = 4'd8
  } status_e;

  typedef enum logic [1:0] {
    SYM_UW    = 2'd0,
    SYM_DATA  = 2'd1,
    SYM_PILOT = 2'd2,
    SYM_AHEAD = 2'd3
  } symbol_kind_e;

  typedef struct packed {
    sample_comp_t q;
    sample_comp_t i;
  } sample_t;

  typedef struct packed {
    symbol_comp_t q;
    symbol_comp_t i;
  } symbol_t;

  // NR code parameters derived by the time plan engine
  typedef struct packed {
    logic [KPRIME_W-1:0] payload_bits;
    logic [KPRIME_W-1:0] kprime;
    logic [ZC_W-1:0] zc;
    logic [ILS_W-1:0] ils;
    logic [KPRIME_W-1:0] filler;
    logic [E_W-1:0] e_bits;
    logic [NCB_W-1:0] ncb;
    logic [ROWS_W-1:0] rows;
    logic [2:0] qm;
  } code_t;

  // Burst context, broadcast once at acceptance
  typedef struct packed {
    ctx_t ctx;
    carrier_t carrier;
    logic [15:0] seq_number;
    logic [15:0] tag;
    logic [31:0] desc_index;
    logic [2:0] rate_k;
    stime_t start_time;
    stime_t window_start;
    stime_t end_time;
    stime_t sample_end;
    logic [15:0] sample_count;
    modulation_e modulation;
    logic [RATE_INDEX_W-1:0] rate_index;
    logic [UW_INDEX_W-1:0] uw_index;
    logic [7:0] uw_length;
    logic [8:0] pilot_pitch;
    logic [3:0] pilot_length;
    logic [13:0] data_symbols;
    logic [7:0] pilot_blocks;
    logic [15:0] total_symbols;
    code_t code;
    gen_t gen;
  } burst_t;

  // Stamped sample from the ingest to the buffer manager
  typedef struct packed {
    carrier_t carrier;
    stime_t stamp;
    sample_t sample;
  } stamped_sample_t;

  // Rate change for the ingest
  typedef struct packed {
    carrier_t carrier;
    logic enable;
    logic [2:0] rate_k;
    time_t effective_time;
  } rate_change_t;

  // Outcome of a descriptor or burst, on the way to the report writer
  typedef struct packed {
    ctx_t ctx;
    logic has_ctx;
    status_e status;
    desc_type_e desc_type;
    carrier_t carrier;
    logic [15:0] tag;
    logic [31:0] desc_index;
  } outcome_t;

  // Pool read port, addressed per burst
  typedef struct packed {
    ctx_t ctx;
    logic [15:0] word;
  } pool_read_t;

  typedef struct packed {
    ctx_t ctx;
    logic [15:0] word_limit;
    logic release_all;
  } pool_release_t;

  typedef struct packed {
    ctx_t ctx;
    logic [15:0] samples;
    logic complete;
    gen_t gen;
  } pool_fill_t;

  // Detector result
  typedef struct packed {
    ctx_t ctx;
    logic signed [7:0] lag;
    logic [15:0] metric;
    logic [15:0] noise;
  } detect_t;

  // Initial state of a burst from the coarse estimator
  typedef struct packed {
    ctx_t ctx;
    logic [15:0] start_sample;
    logic [7:0] timing_fraction;
    logic signed [23:0] frequency;
    logic [15:0] phase;
    logic [15:0] gain;
    logic [15:0] uw_metric;
  } burst_init_t;

  // Report metrics gathered by the output unit
  typedef struct packed {
    ctx_t ctx;
    logic signed [31:0] frequency_offset;
    logic signed [31:0] timing_offset;
    logic [15:0] uw_metric;
  } coarse_metrics_t;

  typedef struct packed {
    ctx_t ctx;
    logic signed [15:0] esn0_db;
  } esn0_metrics_t;

  // Symbol stream from the datapath through tracking to the demapper
  typedef struct packed {
    ctx_t ctx;
    symbol_kind_e kind;
    symbol_t symbol;
    symbol_t half;
    logic chunk_last;
    logic burst_last;
  } symbol_beat_t;

  // Timing correction from tracking, applied to a later pilot period of the same burst
  typedef struct packed {
    ctx_t ctx;
    logic [7:0] period;
    logic signed [15:0] step;
  } timing_update_t;

  // LLRs of one data symbol, bit 0 of the symbol in lane 0
  typedef struct packed {
    ctx_t ctx;
    llr_t [QM_MAX-1:0] llr;
    logic chunk_last;
    logic burst_last;
  } llr_beat_t;

  // LLR buffer ownership between the chunk scheduler and rate recovery
  typedef struct packed {
    ctx_t ctx;
    llrbuf_t buffer;
  } llr_grant_t;

  // Buffer handed to the decoder scheduler
  typedef struct packed {
    ctx_t ctx;
    llrbuf_t buffer;
    stime_t end_time;
    carrier_t carrier;
    code_t code;
  } decode_job_t;

  // Job dispatched to one engine
  typedef struct packed {
    ctx_t ctx;
    llrbuf_t buffer;
    paybuf_t payload_buffer;
    logic [ZC_W-1:0] zc;
    logic [ILS_W-1:0] ils;
    logic [ROWS_W-1:0] rows;
    logic [KPRIME_W-1:0] kprime;
    logic [ITER_W-1:0] iteration_limit;
    logic early_stop;
  } engine_job_t;

  // Hard decisions of one information column, then the engine's result
  typedef struct packed {
    ctx_t ctx;
    paybuf_t payload_buffer;
    logic [3:0] column;
    logic [LANES-1:0] bits;
    logic last;
  } hard_beat_t;

  typedef struct packed {
    ctx_t ctx;
    paybuf_t payload_buffer;
    logic [ITER_W-1:0] iterations;
    logic converged;
    logic [DISAGREEMENT_W-1:0] disagreement;
    logic [PASS_W-1:0] pass;
  } engine_result_t;

  // Hard decisions of one buffer column from an engine's final pass, toward the demapper
  typedef struct packed {
    logic [PASS_W-1:0] pass;
    logic [ZC_W-1:0] zc;
    logic [COLUMN_W-1:0] column;
    logic [LANES-1:0] bits;
  } decoded_column_t;

  // Configuration from the register file
  typedef struct packed {
    logic enable;
    logic early_stop_disable;
    logic [31:0] frame_period;
    logic [AXI_ADDR_W-1:0] desc_base;
    logic [4:0] desc_size_log2;
    logic [31:0] desc_producer;
    logic [AXI_ADDR_W-1:0] report_base;
    logic [4:0] report_size_log2;
    logic [31:0] report_consumer;
    logic [31:0] setup_margin;
    logic [15:0] detect_threshold;
    logic [3:0] noise_shift;
    logic [ITER_W-1:0] iteration_limit;
    logic [7:0] gardner_gain;
    logic [7:0] dd_gain;
    logic [UW_ENTRIES-1:0][7:0] uw_length;
    logic [UW_ENTRIES-1:0][2*UW_MAX_SYMBOLS-1:0] uw_symbols;
    logic [MF_UNIQUE_TAPS-1:0][MF_TAP_W-1:0] mf_taps;
    logic [APSK_TABLES-1:0][15:0] apsk_ratio;
    logic [APSK_TABLES-1:0][63:0] apsk_labels;
  } config_t;

  // Register file view of the instance
  typedef struct packed {
    logic [31:0] desc_consumer;
    logic [31:0] report_producer;
    time_t frame_reference;
    logic [PAGE_W:0] pages_in_use;
  } status_t;

  // Sticky errors and events toward the register file
  typedef struct packed {
    logic desc_read_error;
    logic report_write_error;
    logic frame_mismatch;
    logic report_written;
  } event_t;

  // Bits per symbol
  function automatic logic [2:0] bits_per_symbol(input modulation_e modulation);
    case (modulation)
      MOD_QPSK: return 3'd2;
      MOD_8PSK: return 3'd3;
      MOD_16APSK: return 3'd4;
      default: return 3'd0;
    endcase
  endfunction

endpackage

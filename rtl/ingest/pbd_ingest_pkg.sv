// Ingest and pool internal types

package pbd_ingest_pkg;
  import pbd_pkg::*;

  // Pool geometry
  localparam int BANK_W = $clog2(POOL_BANKS);
  localparam int BANK_DEPTH = POOL_WORDS / POOL_BANKS;
  localparam int BANK_ADDR_W = POOL_ADDR_W - BANK_W;
  localparam int PAGE_OFFSET_W = $clog2(PAGE_WORDS);
  localparam int PAGE_INDEX_W = 10;
  localparam int TABLE_INDEX_W = $clog2(PAGE_TABLE_ENTRIES);
  localparam int READ_PORTS = 3;
  localparam int PORT_W = 2;
  localparam int SLOTS = 2;
  localparam int BURST_WORD_W = 14;
  localparam int WORD_COUNT_W = 16;
  localparam int SAMPLE_COUNT_W = 16;
  localparam int POSITION_W = 2;

  // Slow windows write their open word at each of their last samples
  localparam int OPEN_WORD_MIN_K = 6;
  localparam int OPEN_WORD_SAMPLES = 136;

  // Last window sample: search history, 64 lag samples, the unique word and the filter tail
  localparam int WINDOW_BASE_SAMPLES =
      2 * SEARCH_SYMBOLS + FILTER_HISTORY_SAMPLES + 2 * SEARCH_SYMBOLS + FILTER_TAIL_SAMPLES;

  typedef logic [PAGE_INDEX_W-1:0] page_index_t;
  typedef logic [BANK_W-1:0] bank_t;
  typedef logic [BANK_ADDR_W-1:0] bank_addr_t;
  typedef logic [POOL_DATA_W-1:0] pool_data_t;

  // Gathered word on its way to the bank writer
  typedef struct packed {
    ctx_t ctx;
    gen_t gen;
    logic [BURST_WORD_W-1:0] word;
    logic [POSITION_W-1:0] position;
    logic last;
    pool_data_t data;
  } pool_word_t;

  // Bank request of one read port
  typedef struct packed {
    bank_t bank;
    bank_addr_t address;
  } bank_request_t;

endpackage

// Symbol datapath and tracking testbench

module pbd_symdp_tb;

  import pbd_pkg::*;
  import pbd_debug_pkg::*;

  localparam int MAX_BURSTS = 26;
  localparam int MAX_WORDS = 4096;
  localparam int MAX_SYMBOLS = 2048;
  localparam int MAX_JOBS = 16;
  localparam int FIELDS = 18;
  localparam int TOLERANCE = 0;
  localparam int CASES = 26;
  localparam int NOISE_BURST = 18;
  localparam real NOISE_RATIO_LOW = 0.6;
  localparam real NOISE_RATIO_HIGH = 1.6;

  // Burst fields in the order of bursts.hex
  localparam int F_UW = 0;
  localparam int F_PITCH = 1;
  localparam int F_PILOTS = 2;
  localparam int F_DATA = 3;
  localparam int F_BLOCKS = 4;
  localparam int F_TOTAL = 5;
  localparam int F_SAMPLES = 6;
  localparam int F_START = 7;
  localparam int F_FRACTION = 8;
  localparam int F_FREQUENCY = 9;
  localparam int F_PHASE = 10;
  localparam int F_GAIN = 11;
  localparam int F_UW_INDEX = 12;
  localparam int F_END_TIME = 13;
  localparam int F_RATE = 14;
  localparam int F_WORDS = 15;
  localparam int F_MODULATION = 16;
  localparam int F_EXACT_NEED = 17;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  // Stimulus memories
  logic [31:0] burst_mem[MAX_BURSTS*FIELDS];
  logic [95:0] word_mem[MAX_BURSTS*MAX_WORDS];
  logic [71:0] dp_mem[MAX_BURSTS*MAX_SYMBOLS];
  logic [31:0] tr_mem[MAX_BURSTS*MAX_SYMBOLS];
  logic [31:0] sent_mem[MAX_BURSTS*MAX_SYMBOLS];
  logic [255:0] config_mem[32];

  // Configuration
  logic [MF_UNIQUE_TAPS-1:0][MF_TAP_W-1:0] mf_taps;
  logic [UW_ENTRIES-1:0][2*UW_MAX_SYMBOLS-1:0] uw_symbols;
  logic [7:0] gardner_gain;
  logic [7:0] dd_gain;

  // Design ports
  logic burst_valid;
  burst_t burst;
  logic init_valid, init_ready;
  burst_init_t init;
  logic fill_valid, fill_ready;
  pool_fill_t fill;
  logic [NUM_CONTEXTS-1:0] aborted;
  logic read_valid, read_ready;
  pool_read_t read;
  logic data_valid;
  logic [POOL_DATA_W-1:0] data;
  logic release_valid, release_ready;
  pool_release_t release_beat;
  logic llr_request_valid, llr_request_ready;
  ctx_t llr_request;
  logic llr_grant_valid;
  llr_grant_t llr_grant;
  logic llr_abort_valid;
  ctx_t llr_abort;
  logic chunk_done_valid;
  ctx_t chunk_done;
  logic track_saved_valid;
  ctx_t track_saved;
  logic demap_saved_valid;
  ctx_t demap_saved;
  logic timing_valid, timing_ready;
  timing_update_t timing;
  logic dp_valid, dp_ready;
  symbol_beat_t dp_beat;
  logic tr_valid, tr_ready;
  symbol_beat_t tr_beat;
  logic track_in_valid, track_in_ready;
  logic track_out_valid, track_out_ready;
  logic gate_stop, gate_continue;
  logic gate_stop_datapath, gate_continue_datapath;
  logic gate_stop_tracking, gate_continue_tracking;
  granularity_e gate_granularity;
  logic dp_gate_wait;
  logic gate_dp_closed, gate_tr_closed;
  logic outcome_valid, outcome_ready;
  outcome_t outcome;
  logic symdp_idle, track_idle;

  pbd_symdp u_symdp (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_burst_valid      (burst_valid),
      .i_burst            (burst),
      .i_mf_taps          (mf_taps),
      .i_init_valid       (init_valid),
      .o_init_ready       (init_ready),
      .i_init             (init),
      .i_fill_valid       (fill_valid),
      .o_fill_ready       (fill_ready),
      .i_fill             (fill),
      .i_aborted          (aborted),
      .o_read_valid       (read_valid),
      .i_read_ready       (read_ready),
      .o_read             (read),
      .i_data_valid       (data_valid),
      .i_data             (data),
      .o_release_valid    (release_valid),
      .i_release_ready    (release_ready),
      .o_release          (release_beat),
      .o_llr_request_valid(llr_request_valid),
      .i_llr_request_ready(llr_request_ready),
      .o_llr_request      (llr_request),
      .i_llr_grant_valid  (llr_grant_valid),
      .i_llr_grant        (llr_grant),
      .o_llr_abort_valid  (llr_abort_valid),
      .o_llr_abort        (llr_abort),
      .i_chunk_done_valid (chunk_done_valid),
      .i_chunk_done       (chunk_done),
      .i_track_saved_valid(track_saved_valid),
      .i_track_saved      (track_saved),
      .i_demap_saved_valid(demap_saved_valid),
      .i_demap_saved      (demap_saved),
      .i_timing_valid     (timing_valid),
      .o_timing_ready     (timing_ready),
      .i_timing           (timing),
      .o_symbol_valid     (dp_valid),
      .i_symbol_ready     (dp_ready),
      .o_symbol           (dp_beat),
      .o_outcome_valid    (outcome_valid),
      .i_outcome_ready    (outcome_ready),
      .o_outcome          (outcome),
      .o_idle             (symdp_idle)
  );

  pbd_track u_track (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_burst_valid (burst_valid),
      .i_burst       (burst),
      .i_uw_symbols  (uw_symbols),
      .i_gardner_gain(gardner_gain),
      .i_dd_gain     (dd_gain),
      .i_apsk_ratio  ('0),
      .i_apsk_labels ('0),
      .i_symbol_valid(track_in_valid),
      .o_symbol_ready(track_in_ready),
      .i_symbol      (dp_beat),
      .o_timing_valid(timing_valid),
      .i_timing_ready(timing_ready),
      .o_timing      (timing),
      .o_symbol_valid(track_out_valid),
      .i_symbol_ready(track_out_ready),
      .o_symbol      (tr_beat),
      .o_saved_valid (track_saved_valid),
      .o_saved       (track_saved),
      .o_idle        (track_idle)
  );

  // Stop gates on the symbol streams, as the top level places them
  pbd_debug_gate #(
      .DATA_W   ($bits(symbol_beat_t)),
      .HAS_BURST(1'b1),
      .HAS_CHUNK(1'b1)
  ) u_gate_datapath (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_stop       (gate_stop || gate_stop_datapath),
      .i_continue   (gate_continue || gate_continue_datapath),
      .i_step       (1'b0),
      .i_granularity(gate_granularity),
      .i_hold       (1'b0),
      .i_valid      (dp_valid),
      .o_ready      (dp_ready),
      .i_data       (dp_beat),
      .i_burst_last (dp_beat.burst_last),
      .i_chunk_last (dp_beat.chunk_last),
      .o_valid      (track_in_valid),
      .i_ready      (track_in_ready),
      .o_closed     (gate_dp_closed),
      .o_held       (),
      .o_waiting    (),
      .o_passed     (),
      .o_unit_passed(),
      .o_step_event (),
      .o_wait       (dp_gate_wait)
  );

  pbd_debug_gate #(
      .DATA_W   ($bits(symbol_beat_t)),
      .HAS_BURST(1'b1),
      .HAS_CHUNK(1'b1)
  ) u_gate_tracking (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_stop       (gate_stop || gate_stop_tracking),
      .i_continue   (gate_continue || gate_continue_tracking),
      .i_step       (1'b0),
      .i_granularity(gate_granularity),
      .i_hold       (dp_gate_wait),
      .i_valid      (track_out_valid),
      .o_ready      (track_out_ready),
      .i_data       (tr_beat),
      .i_burst_last (tr_beat.burst_last),
      .i_chunk_last (tr_beat.chunk_last),
      .o_valid      (tr_valid),
      .i_ready      (tr_ready),
      .o_closed     (gate_tr_closed),
      .o_held       (),
      .o_waiting    (),
      .o_passed     (),
      .o_unit_passed(),
      .o_step_event (),
      .o_wait       ()
  );

  // Scenario
  string test_name;
  string cases_dir;
  int seed;
  int single_burst;
  int last_needed;
  int stall_percent;
  longint cycle;
  longint max_cycles;
  int errors;

  int job_count;
  int job_burst[MAX_JOBS];
  int job_ctx[MAX_JOBS];
  int job_carrier[MAX_JOBS];
  longint job_start[MAX_JOBS];
  int job_fill_period[MAX_JOBS];
  int job_abort_at[MAX_JOBS];
  longint job_abort_cycle[MAX_JOBS];
  int job_phase[MAX_JOBS];
  int job_reference[MAX_JOBS];

  // Per-job progress
  bit job_accepted[MAX_JOBS];
  bit job_init_sent[MAX_JOBS];
  longint job_init_time[MAX_JOBS];
  int job_fill_samples[MAX_JOBS];
  bit job_fill_complete[MAX_JOBS];
  bit job_fill_reported[MAX_JOBS];
  longint job_fill_next[MAX_JOBS];
  longint job_last_fill_time[MAX_JOBS];
  int job_dp_count[MAX_JOBS];
  int job_ahead_left[MAX_JOBS];
  int job_ahead_next[MAX_JOBS];
  bit job_ahead_due[MAX_JOBS];
  bit job_ahead_first[MAX_JOBS];
  int job_chunk_ends[MAX_JOBS][$];
  int ahead_symbols;
  int ahead_first_blocks;
  int job_tr_count[MAX_JOBS];
  int job_chunks[MAX_JOBS];
  bit job_aborted[MAX_JOBS];
  int job_outcomes[MAX_JOBS];
  int job_release_all[MAX_JOBS];
  int job_llr_aborts[MAX_JOBS];
  int job_word_limit[MAX_JOBS];
  int job_chunks_open[MAX_JOBS];
  bit job_in_chunk[MAX_JOBS];
  bit job_uw_chunk[MAX_JOBS];
  bit job_uw_track_saved[MAX_JOBS];
  bit job_uw_demap_saved[MAX_JOBS];
  bit job_tr_data[MAX_JOBS];
  int uw_chunks;
  longint job_last_sample_time[MAX_JOBS];
  longint job_exact_sample_time[MAX_JOBS];
  int job_dispatch_fill[MAX_JOBS];
  bit exact_need;
  longint job_done_time[MAX_JOBS];
  int job_max_error[MAX_JOBS];
  real job_radial_sum[MAX_JOBS];
  real job_radial_power[MAX_JOBS];
  real job_quadrature_sum[MAX_JOBS];
  real job_quadrature_power[MAX_JOBS];
  int job_data_count[MAX_JOBS];
  logic [31:0] job_record[MAX_JOBS][MAX_SYMBOLS];
  int ctx_job[NUM_CONTEXTS];
  int ctx_allocations[NUM_CONTEXTS];
  int job_gen[MAX_JOBS];
  bit stale_sent = 0;

  // Abort sweep around the last period
  int sweep_job = -1;
  int abort_delay;
  longint sweep_reference = -1;
  longint sweep_abort_time = -1;
  longint sweep_notice_time = -1;
  longint sweep_dispatch_time = -1;
  bit sweep_release_open = 0;

  // Pool read model
  typedef struct {
    int job;
    int word;
    int known;
    longint due;
  } pending_read_t;
  pending_read_t read_queue[$];
  bit sample_fill;
  int fill_scale;
  int open_reads = 0;

  // LLR model, with a count of free buffers when it is not negative
  int grant_queue[$];
  longint grant_due[$];
  int llr_free = -1;
  int grant_order[$];
  longint order_next_release = -1;
  int done_queue[$];
  longint done_due[$];
  int save_queue[$];
  longint save_due[$];

  int start_order[$];

  // Measurements
  longint busy_cycles;
  longint dp_symbols;
  longint dispatches;
  longint first_dp_cycle;
  longint last_dp_cycle;
  int last_chunk_ctx;
  int chunk_switches;

  function automatic logic [31:0] field(int b, int f);
    return burst_mem[b*FIELDS+f];
  endfunction

  // End times in an order unlike the context numbers, one of them across the 32-bit wrap
  function automatic logic [31:0] edf_end_time(int j);
    case (j)
      0: return 32'hFFFF_FF00;
      1: return 32'h0000_0300;
      2: return 32'hFFFF_FFF0;
      3: return 32'h0000_0100;
      default: return 32'h0000_0200;
    endcase
  endfunction

  // Four carriers whose later bursts sit on lower contexts, one end time across the 32-bit wrap
  // and one tie between carriers
  function automatic logic [31:0] order_end_time(int j);
    case (j)
      0: return 32'hFFFF_F000;
      1: return 32'hFFFF_F100;
      2: return 32'hFFFF_FF80;
      3: return 32'h0000_0100;
      4: return 32'h0000_0300;
      5: return 32'h0000_0500;
      6: return 32'h0000_0700;
      7: return 32'h0000_0100;
      default: return 32'h0000_0200;
    endcase
  endfunction

  function automatic bit stall();
    return stall_percent > 0 && ($urandom_range(99) < stall_percent);
  endfunction

  task automatic add_job(int b, int ctx, longint start, int fill_period, int phase, int reference);
    job_burst[job_count]       = b;
    job_ctx[job_count]         = ctx;
    job_carrier[job_count]     = job_count;
    job_start[job_count]       = start;
    job_fill_period[job_count] = fill_period;
    job_abort_at[job_count]    = -1;
    job_abort_cycle[job_count] = -1;
    job_phase[job_count]       = phase;
    job_reference[job_count]   = reference;
    job_count++;
  endtask

  task automatic clear_job(int j);
    job_accepted[j]      = 0;
    job_init_sent[j]     = 0;
    job_fill_samples[j]  = 0;
    job_fill_complete[j] = 0;
    job_fill_reported[j] = 0;
    job_fill_next[j]     = 0;
    job_dp_count[j]      = 0;
    job_ahead_left[j]    = 0;
    job_ahead_next[j]    = 0;
    job_ahead_due[j]     = 0;
    job_ahead_first[j]   = 0;
    job_chunk_ends[j].delete();
    job_tr_count[j]          = 0;
    job_chunks[j]            = 0;
    job_aborted[j]           = 0;
    job_outcomes[j]          = 0;
    job_release_all[j]       = 0;
    job_llr_aborts[j]        = 0;
    job_word_limit[j]        = 0;
    job_chunks_open[j]       = 0;
    job_in_chunk[j]          = 0;
    job_uw_chunk[j]          = 0;
    job_uw_track_saved[j]    = 0;
    job_uw_demap_saved[j]    = 0;
    job_tr_data[j]           = 0;
    job_last_sample_time[j]  = -1;
    job_exact_sample_time[j] = -1;
    job_dispatch_fill[j]     = -1;
    job_done_time[j]         = -1;
    job_max_error[j]         = 0;
    job_radial_sum[j]        = 0.0;
    job_radial_power[j]      = 0.0;
    job_quadrature_sum[j]    = 0.0;
    job_quadrature_power[j]  = 0.0;
    job_data_count[j]        = 0;
  endtask

  // Load the stimulus
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "basic";
    if (!$value$plusargs("cases=%s", cases_dir)) cases_dir = "build/symdp/cases";
    if (!$value$plusargs("stall=%d", stall_percent)) stall_percent = 0;
    sample_fill = $test$plusargs("sample_fill");
    exact_need  = $test$plusargs("exact_need");
    if (!$value$plusargs("fill_scale=%d", fill_scale)) fill_scale = 1;
    if (!$value$plusargs("cycles=%d", max_cycles)) max_cycles = 400000;
    if (!$value$plusargs("abort_delay=%d", abort_delay)) abort_delay = 0;
    $display("symdp tb: test %s, cases from %s", test_name, cases_dir);
    $readmemh({cases_dir, "/bursts.hex"}, burst_mem);
    $readmemh({cases_dir, "/config.hex"}, config_mem);
    for (int b = 0; b < CASES; b++) begin
      $readmemh($sformatf("%s/words_%0d.hex", cases_dir, b), word_mem, b * MAX_WORDS);
      $readmemh($sformatf("%s/dp_%0d.hex", cases_dir, b), dp_mem, b * MAX_SYMBOLS);
      $readmemh($sformatf("%s/tr_%0d.hex", cases_dir, b), tr_mem, b * MAX_SYMBOLS);
      $readmemh($sformatf("%s/sent_%0d.hex", cases_dir, b), sent_mem, b * MAX_SYMBOLS);
    end
    if ($isunknown(burst_mem[0]) || $isunknown(config_mem[0])) begin
      $display("ERROR: stimulus files missing in %s", cases_dir);
      $fatal(1);
    end
    for (int k = 0; k < MF_UNIQUE_TAPS; k++) mf_taps[k] = config_mem[k][15:0];
    for (int e = 0; e < UW_ENTRIES; e++) uw_symbols[e] = config_mem[MF_UNIQUE_TAPS+e];
    gardner_gain = config_mem[MF_UNIQUE_TAPS+UW_ENTRIES][7:0];
    dd_gain = config_mem[MF_UNIQUE_TAPS+UW_ENTRIES+1][7:0];
  end

  // Build the scenario
  initial begin
    #0;
    job_count = 0;
    case (test_name)
      "basic": begin
        for (int b = 0; b < 7; b++) add_job(b, 3 * b + 1, 20 + 40 * b, 0, 0, -1);
      end
      "apsk": begin
        add_job(8, 2, 20, 0, 0, -1);
        add_job(9, 6, 30, 0, 0, -1);
        add_job(8, 9, 10, 7, 1, 0);
        add_job(9, 17, 10, 9, 1, 1);
      end
      "psk8": begin
        add_job(11, 3, 20, 0, 0, -1);
        add_job(11, 12, 10, 9, 1, 0);
      end
      "cuts": begin
        for (int b = 0; b < 7; b++) add_job(b, b, 20 + 10 * b, 0, 0, -1);
        for (int b = 0; b < 7; b++) add_job(b, 31 - b, 10 + 30 * b, 8 + 3 * b, 1, b);
      end
      "short_cuts": begin
        // Periods of two and three symbols keep up to 16 timing steps of a burst in flight
        add_job(14, 0, 20, 0, 0, -1);
        add_job(18, 1, 30, 0, 0, -1);
        add_job(14, 2, 10, 9, 1, 0);
        add_job(18, 3, 40, 13, 1, 1);
      end
      "r3": begin
        add_job(1, 4, 20, 0, 0, -1);
        add_job(2, 5, 20, 0, 0, -1);
        add_job(1, 9, 0, 16, 1, 0);
        add_job(2, 10, 0, 16, 1, 1);
      end
      "abort": begin
        add_job(0, 2, 20, 12, 0, -1);
        add_job(6, 7, 20, 12, 0, -1);
        job_abort_at[1] = 300;
        add_job(3, 8, 40, 0, 0, -1);
        // Add a burst whose last needed sample opens its pool word, because the exact need of
        // the other last segments ends on a closed word
        if (sample_fill) add_job(7, 9, 60, 12, 0, -1);
      end
      "abort_reuse": begin
        // The second burst takes the context of the aborted first one once it is reported
        add_job(6, 7, 20, 12, 0, -1);
        job_abort_at[0] = 300;
        add_job(6, 7, 10, 0, 1, -1);
        add_job(3, 8, 10, 0, 1, -1);
      end
      "abort_uw_hold": begin
        // The second burst takes the context of the first, which is aborted after its UW chunk
        // while tracking's output is stopped
        add_job(19, 7, 20, 12, 0, -1);
        job_abort_at[0] = int'(field(19, F_UW));
        add_job(19, 7, 10, 0, 1, -1);
        add_job(20, 8, 10, 0, 1, -1);
      end
      "abort_order": begin
        // Two bursts that wait for samples are aborted two cycles apart, the higher context first
        add_job(0, 9, 20, 100000, 0, -1);
        add_job(6, 3, 20, 100000, 0, -1);
        job_abort_cycle[0] = 600;
        job_abort_cycle[1] = 602;
        add_job(3, 5, 1000, 0, 0, -1);
      end
      "abort_end": begin
        add_job(0, 2, 20, 12, 0, -1);
        add_job(6, 7, 20, 12, 0, -1);
        add_job(3, 8, 40, 0, 0, -1);
        sweep_job = 1;
      end
      "backpressure": begin
        for (int b = 0; b < 7; b++) add_job(b, 2 * b + 3, 20 + 5 * b, (b % 2 == 0) ? 0 : 6, 0, -1);
      end
      "reset": begin
        for (int b = 0; b < 7; b++) add_job(b, b + 12, 20 + 5 * b, 6, 0, -1);
      end
      "stale_fill": begin
        // The second burst reuses the first one's context while a notice of the first waits
        add_job(0, 5, 20, 0, 0, -1);
        add_job(1, 5, 10, 200, 1, -1);
      end
      "no_buffer": begin
        add_job(0, 3, 300, 0, 0, -1);
        for (int b = 1; b < 7; b++) add_job(b, b + 20, 20 + 20 * b, 4, 0, -1);
      end
      "order": begin
        // One burst read with every sample stored, then with slow arrival, stalls and stops
        int fill_period;
        if (!$value$plusargs("burst=%d", single_burst)) single_burst = 19;
        if (!$value$plusargs("fill=%d", fill_period)) fill_period = 8;
        add_job(single_burst, 3, 20, 0, 0, -1);
        add_job(single_burst, 9, 10, fill_period, 1, 0);
      end
      "one_period": begin
        add_job(12, 3, 20, 0, 0, -1);
        add_job(12, 9, 10, 8, 1, 0);
      end
      "last_period": begin
        add_job(13, 5, 20, 0, 0, -1);
      end
      "last_period_cuts": begin
        add_job(13, 5, 20, 0, 0, -1);
        add_job(13, 11, 10, 8, 1, 0);
      end
      "single", "catchup": begin
        if (!$value$plusargs("burst=%d", single_burst)) single_burst = 0;
        add_job(single_burst, 1, 20, 0, 0, -1);
      end
      "through": begin
        // Slow arrival, so that most chunks end before a period
        int fill_period;
        if (!$value$plusargs("burst=%d", single_burst)) single_burst = 16;
        if (!$value$plusargs("fill=%d", fill_period)) fill_period = 8;
        add_job(single_burst, 1, 20, 0, 0, -1);
        add_job(single_burst, 6, 10, fill_period, 1, 0);
      end
      "noise_balance": begin
        add_job(NOISE_BURST, 1, 20, 0, 0, -1);
      end
      "full_rate": begin
        // One pool word of four samples every four cycles is the whole input rate
        if (!$value$plusargs("burst=%d", single_burst)) single_burst = 14;
        add_job(single_burst, 1, 20, 4, 0, -1);
      end
      "resume_stop": begin
        // The stopped run must match the first run, which no stop touches
        if (!$value$plusargs("burst=%d", single_burst)) single_burst = 4;
        add_job(single_burst, 1, 20, 0, 0, -1);
        add_job(single_burst, 6, 10, 0, 1, 0);
      end
      "gate_stop": begin
        add_job(6, 1, 20, 0, 0, -1);
        add_job(6, 2, 10, 8, 1, 0);
      end
      "buffer_order": begin
        // Two bursts take the only buffers, and their contexts are reused out of order below
        add_job(5, 4, 20, 0, 0, -1);
        add_job(5, 1, 30, 0, 0, -1);
        job_carrier[0] = 4;
        job_carrier[1] = 5;
        // Initial states follow the job order, 40 cycles apart, as bursts of a carrier do
        add_job(5, 20, 10, 0, 1, -1);
        add_job(5, 17, 50, 0, 1, -1);
        add_job(5, 9, 90, 0, 1, -1);
        add_job(5, 4, 130, 0, 1, -1);
        add_job(5, 1, 170, 0, 1, -1);
        add_job(5, 13, 210, 0, 1, -1);
        add_job(5, 6, 250, 0, 1, -1);
        job_carrier[2] = 2;
        job_carrier[3] = 0;
        job_carrier[4] = 1;
        job_carrier[5] = 0;
        job_carrier[6] = 1;
        job_carrier[7] = 3;
        job_carrier[8] = 2;
        llr_free = 2;
      end
      "edf": begin
        add_job(6, 0, 5, 0, 0, -1);
        add_job(1, 11, 40, 0, 0, -1);
        add_job(4, 12, 45, 0, 0, -1);
        add_job(5, 13, 50, 0, 0, -1);
        add_job(2, 14, 55, 0, 0, -1);
      end
      "eight_ends": begin
        // Time the bursts so that their last needed samples arrive together at 2.34 Mbaud
        for (int b = 0; b < 8; b++) begin
          int last_word;
          last_word = (int'(field(b, F_START)) + 2 * (int'(field(b, F_TOTAL)) - 1) + 11) / 4;
          add_job(b, 2 * b + 1, longint'(700 - last_word) * 512, 512, 0, -1);
        end
      end
      "eight_worst": begin
        for (int j = 0; j < 8; j++) add_job(7, 4 * j + 2, 20 + j, 512, 0, -1);
      end
      "throughput": begin
        add_job(6, 1, 20, 0, 0, -1);
        add_job(0, 2, 20, 0, 0, -1);
      end
      "latency": begin
        add_job(7, 6, 20, 512, 0, -1);
      end
      "first_chunk": begin
        if (!$value$plusargs("burst=%d", single_burst)) single_burst = 19;
        add_job(single_burst, 6, 20, 512, 0, -1);
      end
      default: begin
        $display("ERROR: unknown test %s", test_name);
        $fatal(1);
      end
    endcase
    for (int j = 0; j < job_count; j++) clear_job(j);
  end

  // Count cycles and stop a hung run
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > max_cycles) begin
      $display("ERROR: watchdog at cycle %0d", cycle);
      for (int j = 0; j < job_count; j++) begin
        $display("  job %0d: burst %0d ctx %0d dp %0d tr %0d chunks %0d", j, job_burst[j],
                 job_ctx[j], job_dp_count[j], job_tr_count[j], job_chunks[j]);
      end
      $fatal(1);
    end
  end

  function automatic bit phase_open(int phase);
    for (int j = 0; j < job_count; j++) begin
      if (job_phase[j] < phase && job_done_time[j] < 0 && !(job_aborted[j]
          && job_outcomes[j] > 0 && job_release_all[j] > 0))
        return 0;
    end
    return 1;
  endfunction

  // Drive bursts, inits and fills
  longint phase_base[4];
  always @(posedge clk) begin
    burst_valid <= 1'b0;
    if (!rst_n) begin
      init_valid <= 1'b0;
      fill_valid <= 1'b0;
    end else begin
      // Accept bursts in their phase
      for (int j = 0; j < job_count; j++) begin
        if (!job_accepted[j] && phase_open(job_phase[j]) && !burst_valid) begin
          if (phase_base[job_phase[j]] < 0) phase_base[job_phase[j]] = cycle;
          if (cycle >= phase_base[job_phase[j]] + job_start[j]) begin
            int b;
            b = job_burst[j];
            burst <= '0;
            burst.ctx <= CTX_W'(job_ctx[j]);
            burst.carrier <= CARRIER_W'(job_carrier[j]);
            burst.tag <= 16'(j + 100);
            burst.desc_index <= 32'(j + 1000);
            burst.rate_k <= 3'(field(b, F_RATE));
            burst.end_time <= (test_name == "edf") ? edf_end_time(
                j
            ) : (test_name == "buffer_order") ? order_end_time(
                j
            ) : field(
                b, F_END_TIME
            ) + 32'(job_start[j] * 7);
            burst.sample_count <= 16'(field(b, F_SAMPLES));
            burst.modulation <= modulation_e'(field(b, F_MODULATION));
            burst.uw_index <= UW_INDEX_W'(field(b, F_UW_INDEX));
            burst.uw_length <= 8'(field(b, F_UW));
            burst.pilot_pitch <= 9'(field(b, F_PITCH));
            burst.pilot_length <= 4'(field(b, F_PILOTS));
            burst.data_symbols <= 14'(field(b, F_DATA));
            burst.pilot_blocks <= 8'(field(b, F_BLOCKS));
            burst.total_symbols <= 16'(field(b, F_TOTAL));
            job_gen[j] = ctx_allocations[job_ctx[j]];
            ctx_allocations[job_ctx[j]]++;
            burst.gen   <= gen_t'(job_gen[j]);
            burst_valid <= 1'b1;
            job_accepted[j]     = 1;
            job_init_time[j]    = cycle + 10 + $urandom_range(20);
            job_fill_next[j]    = cycle + 2;
            ctx_job[job_ctx[j]] = j;
            break;
          end
        end
      end

      // Present the initial state
      if (init_valid && init_ready) init_valid <= 1'b0;
      if (!init_valid || init_ready) begin
        for (int j = 0; j < job_count; j++) begin
          if (job_accepted[j] && !job_init_sent[j] && cycle >= job_init_time[j]) begin
            int b;
            b = job_burst[j];
            init.ctx             <= CTX_W'(job_ctx[j]);
            init.start_sample    <= 16'(field(b, F_START));
            init.timing_fraction <= 8'(field(b, F_FRACTION));
            init.frequency       <= 24'(field(b, F_FREQUENCY));
            init.phase           <= 16'(field(b, F_PHASE));
            init.gain            <= 16'(field(b, F_GAIN));
            init.uw_metric       <= '0;
            init_valid           <= 1'b1;
            job_init_sent[j] = 1;
            break;
          end
        end
      end

      // Grow the fill and report it
      for (int j = 0; j < job_count; j++) begin
        if (job_accepted[j] && !job_fill_complete[j] && cycle >= job_fill_next[j]) begin
          // Grow by a word, or by a sample as the pool does at the end of a slow burst
          if (job_fill_period[j] == 0) begin
            job_fill_samples[j] = int'(field(job_burst[j], F_SAMPLES));
          end else begin
            job_fill_samples[j] += sample_fill ? 1 : SAMPLES_PER_WORD;
          end
          if (job_fill_samples[j] >= int'(field(job_burst[j], F_SAMPLES))) begin
            job_fill_samples[j]  = int'(field(job_burst[j], F_SAMPLES));
            job_fill_complete[j] = 1;
          end
          job_fill_reported[j] = 0;
          // The last sample a burst needs lies 11 past its last symbol
          last_needed = int'(field(job_burst[j], F_START)) +
              2 * (int'(field(job_burst[j], F_TOTAL)) - 1) + 11;
          if (job_last_sample_time[j] < 0 && job_fill_samples[j] > last_needed) begin
            job_last_sample_time[j] = cycle;
          end
          // The model gives the last sample that the last symbol uses at its own timing offset
          if (job_exact_sample_time[j] < 0 && job_fill_samples[j] > int'(field(
                  job_burst[j], F_EXACT_NEED
              ))) begin
            job_exact_sample_time[j] = cycle;
          end
          job_fill_next[j] = cycle + (sample_fill ?
              (job_fill_period[j] * fill_scale + 3) / SAMPLES_PER_WORD : job_fill_period[j]);
          job_last_fill_time[j] = cycle;
        end
      end
      if (fill_valid && fill_ready) fill_valid <= 1'b0;
      if ((!fill_valid || fill_ready) && test_name == "stale_fill" && !stale_sent &&
          job_init_sent[1] && cycle >= job_init_time[1] + 30) begin
        // Repeat the first burst's last notice once the context holds the second burst
        fill.ctx      <= CTX_W'(job_ctx[0]);
        fill.samples  <= 16'(field(job_burst[0], F_SAMPLES));
        fill.complete <= 1'b1;
        fill.gen      <= gen_t'(job_gen[0]);
        fill_valid    <= 1'b1;
        $display("stale notice for ctx %0d sent at cycle %0d", job_ctx[0], cycle);
        stale_sent = 1;
      end else if (!fill_valid || fill_ready) begin
        for (int j = 0; j < job_count; j++) begin
          if (job_accepted[j] && !job_fill_reported[j] && !job_aborted[j]) begin
            fill.ctx      <= CTX_W'(job_ctx[j]);
            fill.samples  <= 16'(job_fill_samples[j]);
            fill.complete <= job_fill_complete[j];
            fill.gen      <= gen_t'(job_gen[j]);
            fill_valid    <= 1'b1;
            job_fill_reported[j] = 1;
            break;
          end
        end
      end
    end
  end

  // Serve pool reads in order with a random latency
  always @(posedge clk) begin
    data_valid <= 1'b0;
    if (!rst_n) begin
      read_queue.delete();
      read_ready <= 1'b0;
    end else begin
      if (read_valid && read_ready) begin
        pending_read_t entry;
        entry.job   = ctx_job[read.ctx];
        entry.word  = int'(read.word);
        // Return only the samples stored when the read arrives, as an open pool word does
        entry.known = job_fill_samples[entry.job] - SAMPLES_PER_WORD * entry.word;
        if (entry.known > SAMPLES_PER_WORD || job_fill_complete[entry.job]) begin
          entry.known = SAMPLES_PER_WORD;
        end
        if (entry.known < 0) entry.known = 0;
        if (entry.known < SAMPLES_PER_WORD) open_reads++;
        entry.due = cycle + 2 + $urandom_range(stall_percent > 0 ? 6 : 1);
        if (read_queue.size() > 0 && read_queue[$].due > entry.due) entry.due = read_queue[$].due;
        if (job_aborted[entry.job] && job_chunks_open[entry.job] == 0 && entry.job != sweep_job)
        begin
          $display("ERROR: read of aborted ctx %0d with no chunk open", read.ctx);
          errors++;
        end
        if (entry.word >= int'(field(
                job_burst[entry.job], F_WORDS
            )) || (SAMPLES_PER_WORD * entry.word >= job_fill_samples[entry.job])) begin
          $display("ERROR: read of word %0d of ctx %0d beyond the fill %0d", entry.word, read.ctx,
                   job_fill_samples[entry.job]);
          errors++;
        end
        if (entry.word < job_word_limit[entry.job]) begin
          $display("ERROR: read of released word %0d of ctx %0d", entry.word, read.ctx);
          errors++;
        end
        read_queue.push_back(entry);
      end
      if (read_queue.size() > 0 && read_queue[0].due <= cycle) begin
        pending_read_t head;
        head = read_queue.pop_front();
        data_valid <= 1'b1;
        data <= word_mem[job_burst[head.job]*MAX_WORDS+head.word] &
            ~({POOL_DATA_W{1'b1}} << (2 * SAMPLE_W * head.known));
      end
      read_ready <= !stall() && order_read_hold == 0;
    end
  end

  function automatic bit others_done();
    for (int j = 1; j < job_count; j++) begin
      if (job_done_time[j] < 0) return 0;
    end
    return 1;
  endfunction

  function automatic bit waiting_inits_sent();
    for (int j = 0; j < job_count; j++) begin
      if (job_phase[j] > 0 && !job_init_sent[j]) return 0;
    end
    return 1;
  endfunction

  // Grant LLR buffers and report chunks that left rate recovery
  always @(posedge clk) begin
    llr_grant_valid   <= 1'b0;
    chunk_done_valid  <= 1'b0;
    demap_saved_valid <= 1'b0;
    if (!rst_n) begin
      save_queue.delete();
      save_due.delete();
      grant_queue.delete();
      grant_due.delete();
      done_queue.delete();
      done_due.delete();
      llr_request_ready <= 1'b0;
    end else begin
      if (llr_request_valid && llr_request_ready) begin
        grant_queue.push_back(int'(llr_request));
        grant_due.push_back(cycle + 3 + $urandom_range(stall_percent > 0 ? 40 : 2));
        if (llr_free > 0) llr_free--;
      end
      // Free one buffer and then two every 400 cycles once every later burst waits for one
      if (test_name == "buffer_order" && job_accepted[job_count-1] && waiting_inits_sent()) begin
        if (order_next_release < 0) begin
          order_next_release = cycle + 100;
          $display("cycle %0d: all %0d later bursts wait with no buffer free", cycle,
                   job_count - 2);
        end else if (cycle >= order_next_release && grant_order.size() < job_count) begin
          llr_free += (grant_order.size() > 2) ? 2 : 1;
          order_next_release = cycle + 400;
        end
      end
      // Hold back the first job's buffer until every other burst is through
      if (test_name == "no_buffer" && grant_queue.size() > 0 && grant_queue[0] == job_ctx[0]
          && !others_done()) begin
        grant_due[0] = cycle + 1;
      end
      if (grant_queue.size() > 0 && grant_due[0] <= cycle) begin
        llr_grant_valid  <= 1'b1;
        llr_grant.ctx    <= CTX_W'(grant_queue[0]);
        llr_grant.buffer <= '0;
        grant_order.push_back(ctx_job[grant_queue[0]]);
        $display("cycle %0d: buffer granted to ctx %0d (job %0d)", cycle, grant_queue[0],
                 ctx_job[grant_queue[0]]);
        void'(grant_queue.pop_front());
        void'(grant_due.pop_front());
      end
      // A chunk without data symbols gives no LLR, so rate recovery never reports it
      if (tr_valid && tr_ready && tr_beat.kind == SYM_DATA) begin
        job_tr_data[ctx_job[tr_beat.ctx]] = 1;
      end
      if (tr_valid && tr_ready && tr_beat.chunk_last) begin
        if (job_tr_data[ctx_job[tr_beat.ctx]]) begin
          done_queue.push_back(int'(tr_beat.ctx));
          done_due.push_back(cycle + 4 + $urandom_range(stall_percent > 0 ? 30 : 2));
        end
        job_tr_data[ctx_job[tr_beat.ctx]] = 0;
      end
      // Save every chunk in the demapper a few cycles after its last symbol
      if (tr_valid && tr_ready && tr_beat.chunk_last) begin
        save_queue.push_back(int'(tr_beat.ctx));
        save_due.push_back(cycle + 3 + $urandom_range(stall_percent > 0 ? 8 : 1));
      end
      if (save_queue.size() > 0 && save_due[0] <= cycle) begin
        demap_saved_valid <= 1'b1;
        demap_saved       <= CTX_W'(save_queue[0]);
        if (job_uw_chunk[ctx_job[save_queue[0]]]) job_uw_demap_saved[ctx_job[save_queue[0]]] = 1;
        void'(save_queue.pop_front());
        void'(save_due.pop_front());
      end

      // The UW chunk of a burst of two periods ends when both tracking and the demapper have
      // saved it
      if (track_saved_valid && job_uw_chunk[ctx_job[track_saved]]) begin
        job_uw_track_saved[ctx_job[track_saved]] = 1;
      end
      for (int j = 0; j < job_count; j++) begin
        if (job_uw_chunk[j] && job_uw_track_saved[j] && job_uw_demap_saved[j]) begin
          job_uw_chunk[j] = 0;
          job_uw_track_saved[j] = 0;
          job_uw_demap_saved[j] = 0;
          job_chunks_open[j]--;
        end
      end
      if (done_queue.size() > 0 && done_due[0] <= cycle) begin
        chunk_done_valid <= 1'b1;
        chunk_done       <= CTX_W'(done_queue[0]);
        job_chunks_open[ctx_job[done_queue[0]]]--;
        void'(done_queue.pop_front());
        void'(done_due.pop_front());
      end
      llr_request_ready <= !stall() && llr_free != 0;
    end
  end

  // Find the segment of a symbol and whether it closes it
  function automatic int segment_of(int b, int n);
    int uw, period;
    uw = int'(field(b, F_UW));
    period = int'(field(b, F_PITCH)) + int'(field(b, F_PILOTS));
    return (n < uw) ? 0 : (n - uw) / period + 1;
  endfunction

  function automatic bit closes_segment(int b, int n);
    int uw, period;
    uw = int'(field(b, F_UW));
    period = int'(field(b, F_PITCH)) + int'(field(b, F_PILOTS));
    return (n == uw - 1) || (n >= uw && (n - uw + 1) % period == 0) || (n == int'(field(
        b, F_TOTAL
    )) - 1);
  endfunction

  // First symbol of the closing block of a pilot period
  function automatic int block_first(int b, int g);
    int uw, pitch, period, data_left;
    uw = int'(field(b, F_UW));
    pitch = int'(field(b, F_PITCH));
    period = pitch + int'(field(b, F_PILOTS));
    data_left = int'(field(b, F_DATA)) - (g - 1) * pitch;
    return uw + (g - 1) * period + ((data_left > pitch) ? pitch : data_left);
  endfunction

  // Check the datapath symbols exactly against the reference. A look-ahead block repeats the
  // closing block of a later period and must equal that block as read in its own period. One
  // follows the period before the last and every period that ends a chunk before the end of the
  // burst, unless the chunk started with the closing block of the last period. Only the last
  // symbol of the burst or of a look-ahead block at a chunk end carries chunk_last.
  always @(posedge clk) begin
    if (rst_n && dp_valid && dp_ready) begin
      int j, b, n, g, blocks;
      bit ahead;
      logic [71:0] expect_line;
      j = ctx_job[dp_beat.ctx];
      b = job_burst[j];
      blocks = int'(field(b, F_BLOCKS));
      ahead = dp_beat.kind == SYM_AHEAD;

      // Work out which block a look-ahead pass repeats
      if (ahead && job_ahead_left[j] == 0) begin
        g = segment_of(b, job_dp_count[j]);
        if (!job_in_chunk[j]) begin
          if (g != blocks - 1 || g < 1 || job_dp_count[j] != int'(field(
                  b, F_UW
              )) + (g - 1) * (int'(field(
                  b, F_PITCH
              )) + int'(field(
                  b, F_PILOTS
              )))) begin
            $display("ERROR: ctx %0d look-ahead block at the start of a chunk at symbol %0d",
                     dp_beat.ctx, job_dp_count[j]);
            errors++;
          end
          job_ahead_next[j]  = block_first(b, g + 1);
          job_ahead_first[j] = 1;
          ahead_first_blocks++;
        end else begin
          if (job_dp_count[j] == 0 || !closes_segment(
                  b, job_dp_count[j] - 1
              ) || (segment_of(
                  b, job_dp_count[j] - 1
              ) < 1 && blocks > 2) || g > blocks) begin
            $display("ERROR: ctx %0d look-ahead block after symbol %0d", dp_beat.ctx,
                     job_dp_count[j] - 1);
            errors++;
          end
          job_ahead_next[j] = block_first(b, g);
        end
        job_ahead_left[j] = int'(field(b, F_PILOTS));
        job_ahead_due[j]  = 0;
      end else if (!ahead && job_ahead_due[j]) begin
        $display("ERROR: ctx %0d symbol %0d where a look-ahead block was due", dp_beat.ctx,
                 job_dp_count[j]);
        errors++;
        job_ahead_due[j] = 0;
      end else if (ahead && job_ahead_left[j] == 0) begin
        $display("ERROR: ctx %0d unexpected look-ahead symbol", dp_beat.ctx);
        errors++;
      end

      n = ahead ? job_ahead_next[j] : job_dp_count[j];
      expect_line = dp_mem[b*MAX_SYMBOLS+n];
      if (n >= int'(field(b, F_TOTAL))) begin
        $display("ERROR: ctx %0d sent symbol %0d past the end", dp_beat.ctx, n);
        errors++;
      end else if (dp_beat.symbol.i !== expect_line[15:0] || dp_beat.symbol.q !== expect_line[31:16]
          || dp_beat.half.i !== expect_line[47:32] || dp_beat.half.q !== expect_line[63:48]
          || (!ahead && dp_beat.kind !== symbol_kind_e'(expect_line[65:64]))
          || (ahead && expect_line[65:64] != 2'(SYM_PILOT))) begin
        if (errors < 20) begin
          $display(
              "ERROR: datapath ctx %0d symbol %0d%s: got %0d %0d half %0d %0d kind %0d, expected %0d %0d half %0d %0d kind %0d",
              dp_beat.ctx, n, ahead ? " (look-ahead)" : "", $signed(dp_beat.symbol.i),
              $signed(dp_beat.symbol.q), $signed(dp_beat.half.i), $signed(dp_beat.half.q),
              dp_beat.kind, $signed(expect_line[15:0]), $signed(expect_line[31:16]),
              $signed(expect_line[47:32]), $signed(expect_line[63:48]), expect_line[65:64]);
        end
        errors++;
      end
      if (job_dp_count[j] == 0 && !job_in_chunk[j]) begin
        start_order.push_back(j);
        job_uw_chunk[j] = blocks == 2;
        if (blocks == 2) uw_chunks++;
      end
      if (!job_in_chunk[j]) begin
        job_in_chunk[j] = 1;
        job_chunks_open[j]++;
      end

      if (ahead) begin
        if (dp_beat.burst_last || (dp_beat.chunk_last && (job_ahead_left[j] != 1
            || job_ahead_first[j]))) begin
          $display("ERROR: ctx %0d look-ahead symbol %0d with chunk_last %0d burst_last %0d",
                   dp_beat.ctx, n, dp_beat.chunk_last, dp_beat.burst_last);
          errors++;
        end
        job_ahead_next[j]++;
        job_ahead_left[j]--;
        ahead_symbols++;
      end else begin
        if (dp_beat.burst_last !== (n == int'(field(b, F_TOTAL)) - 1)) begin
          $display("ERROR: ctx %0d burst_last %0d at symbol %0d", dp_beat.ctx, dp_beat.burst_last,
                   n);
          errors++;
        end
        if (dp_beat.chunk_last !== dp_beat.burst_last) begin
          $display("ERROR: ctx %0d chunk_last %0d on symbol %0d inside the burst", dp_beat.ctx,
                   dp_beat.chunk_last, n);
          errors++;
        end
        g = segment_of(b, n);
        if (g == blocks - 1 && closes_segment(b, n) && !job_ahead_first[j]) begin
          job_ahead_due[j] = 1;
        end
        dp_symbols++;
        job_dp_count[j]++;

        // Expect the UW chunk to end on the UW already, because tracking can send the UW before
        // the look-ahead block has passed the datapath
        if (blocks == 2 && job_chunks[j] == 0 && job_dp_count[j] == int'(field(b, F_UW))) begin
          job_chunk_ends[j].push_back(job_dp_count[j] - 1);
        end
      end

      // Close the chunk, and expect tracking to end it on the last symbol of the period it sends.
      // The first chunk of a burst of two periods holds the UW alone.
      if (dp_beat.chunk_last) begin
        if (blocks == 2 && job_chunks[j] == 0 && job_dp_count[j] != int'(field(b, F_UW))) begin
          $display("ERROR: ctx %0d first chunk of two periods ends after symbol %0d, not the UW",
                   dp_beat.ctx, job_dp_count[j] - 1);
          errors++;
        end
        job_in_chunk[j]    = 0;
        job_ahead_first[j] = 0;
        if (!(blocks == 2 && job_chunks[j] == 0)) job_chunk_ends[j].push_back(job_dp_count[j] - 1);
        job_chunks[j]++;
        if (last_chunk_ctx >= 0 && last_chunk_ctx != int'(dp_beat.ctx)) chunk_switches++;
        last_chunk_ctx = int'(dp_beat.ctx);
      end
      if (first_dp_cycle < 0) first_dp_cycle = cycle;
      last_dp_cycle = cycle;
    end
  end

  // Check the tracked symbols against the reference within the tolerance
  always @(posedge clk) begin
    if (!rst_n) begin
      tr_ready <= 1'b0;
    end else begin
      if (tr_valid && tr_ready) begin
        int j, b, n, error_i, error_q, got_i, got_q, expect_i, expect_q;
        logic [31:0] expect_word;
        j = ctx_job[tr_beat.ctx];
        b = job_burst[j];
        n = job_tr_count[j];
        expect_word = tr_mem[b*MAX_SYMBOLS+n];
        got_i = int'(shortint'(tr_beat.symbol.i));
        got_q = int'(shortint'(tr_beat.symbol.q));
        expect_i = int'(shortint'(expect_word[15:0]));
        expect_q = int'(shortint'(expect_word[31:16]));
        error_i = got_i - expect_i;
        error_q = got_q - expect_q;
        if (error_i < 0) error_i = -error_i;
        if (error_q < 0) error_q = -error_q;
        if (error_i > job_max_error[j]) job_max_error[j] = error_i;
        if (error_q > job_max_error[j]) job_max_error[j] = error_q;
        if (error_i > TOLERANCE || error_q > TOLERANCE) begin
          if (errors < 20) begin
            $display("ERROR: tracking ctx %0d symbol %0d: got %0d %0d, expected %0d %0d",
                     tr_beat.ctx, n, got_i, got_q, expect_i, expect_q);
          end
          errors++;
        end
        if (job_reference[j] >= 0) begin
          if (tr_beat.symbol !== job_record[job_reference[j]][n]) begin
            if (errors < 20) begin
              $display("ERROR: ctx %0d symbol %0d differs from the run with other chunk cuts",
                       tr_beat.ctx, n);
            end
            errors++;
          end
        end
        job_record[j][n] = tr_beat.symbol;

        // Split the error of a data symbol along and across its transmitted point
        if (dp_mem[b*MAX_SYMBOLS+n][65:64] == 2'd1) begin
          real sent_i, sent_q, radius, radial, quadrature;
          sent_i = real'(int'(shortint'(sent_mem[b*MAX_SYMBOLS+n][15:0])));
          sent_q = real'(int'(shortint'(sent_mem[b*MAX_SYMBOLS+n][31:16])));
          radius = $sqrt(sent_i * sent_i + sent_q * sent_q);
          radial = ((real'(got_i) - sent_i) * sent_i + (real'(got_q) - sent_q) * sent_q) / radius;
          quadrature = ((real'(got_q) - sent_q) * sent_i - (real'(got_i) - sent_i) * sent_q) / radius;
          job_radial_sum[j] += radial;
          job_radial_power[j] += radial * radial;
          job_quadrature_sum[j] += quadrature;
          job_quadrature_power[j] += quadrature * quadrature;
          job_data_count[j]++;
        end
        if (tr_beat.chunk_last) begin
          if (job_chunk_ends[j].size() == 0 || job_chunk_ends[j][0] != n) begin
            $display("ERROR: tracking ctx %0d chunk_last on symbol %0d, expected %0d", tr_beat.ctx,
                     n, job_chunk_ends[j].size() > 0 ? job_chunk_ends[j][0] : -1);
            errors++;
          end
          if (job_chunk_ends[j].size() > 0) void'(job_chunk_ends[j].pop_front());
        end else if (job_chunk_ends[j].size() > 0 && job_chunk_ends[j][0] == n) begin
          $display("ERROR: tracking ctx %0d symbol %0d misses its chunk_last", tr_beat.ctx, n);
          errors++;
          void'(job_chunk_ends[j].pop_front());
        end
        if (tr_beat.burst_last) begin
          job_done_time[j] = cycle;
          $display("cycle %0d: job %0d (burst %0d, ctx %0d) done after %0d chunks", cycle, j,
                   job_burst[j], tr_beat.ctx, job_chunks[j]);
        end
        job_tr_count[j]++;
      end
      tr_ready <= !stall();
    end
  end

  // Take releases and outcomes
  always @(posedge clk) begin
    if (!rst_n) begin
      release_ready <= 1'b0;
      outcome_ready <= 1'b0;
    end else begin
      if (release_valid && release_ready) begin
        int j;
        j = ctx_job[release_beat.ctx];
        if (release_beat.release_all) begin
          job_release_all[j]++;
          if (j == sweep_job) begin
            sweep_release_open = job_chunks_open[j] != 0;
          end else if (job_chunks_open[j] != 0 && job_aborted[j]) begin
            $display("ERROR: ctx %0d released while a chunk is in flight", release_beat.ctx);
            errors++;
          end
        end else begin
          if (int'(release_beat.word_limit) < job_word_limit[j]) begin
            $display("ERROR: ctx %0d release went back to %0d", release_beat.ctx,
                     release_beat.word_limit);
            errors++;
          end
          job_word_limit[j] = int'(release_beat.word_limit);
        end
      end
      if (outcome_valid && outcome_ready) begin
        int j;
        j = ctx_job[outcome.ctx];
        job_outcomes[j]++;
        if (outcome.status != STATUS_OVERRUN || !outcome.has_ctx || outcome.tag != 16'(j + 100)
            || outcome.desc_index != 32'(j + 1000) || outcome.carrier != CARRIER_W'(job_carrier[j])) begin
          $display("ERROR: bad outcome for ctx %0d", outcome.ctx);
          errors++;
        end
        if (!job_aborted[j] || job_chunks_open[j] != 0) begin
          $display("ERROR: outcome for ctx %0d with %0d chunks open, aborted %0d", outcome.ctx,
                   job_chunks_open[j], job_aborted[j]);
          errors++;
        end
      end
      if (llr_abort_valid) begin
        job_llr_aborts[ctx_job[llr_abort]]++;
      end
      release_ready <= !stall();
      outcome_ready <= !stall();
    end
  end

  // Abort a burst once it has sent enough symbols
  always @(posedge clk) begin
    if (!rst_n) begin
      aborted <= '0;
    end else begin
      // Sweep the abort from four words before the last needed sample is stored
      if (sweep_job >= 0) begin
        int j, last_needed;
        j = sweep_job;
        last_needed = int'(field(job_burst[j], F_START)) +
            2 * (int'(field(job_burst[j], F_TOTAL)) - 1) + 11;
        if (sweep_reference < 0 && job_fill_samples[j] > last_needed - 16) begin
          sweep_reference = cycle;
        end
        if (sweep_notice_time < 0 && fill_valid && fill_ready && int'(fill.ctx) == job_ctx[j]
            && int'(fill.samples) > last_needed) begin
          sweep_notice_time = cycle;
        end
        if (u_symdp.dispatch && int'(u_symdp.sched_pick) == job_ctx[j]) begin
          sweep_dispatch_time = cycle;
          // The datapath sees the abort one cycle after it is driven
          if (job_aborted[j] && cycle > sweep_abort_time + 1) begin
            $display("ERROR: ctx %0d dispatched at cycle %0d after its abort at cycle %0d",
                     job_ctx[j], cycle, sweep_abort_time);
            errors++;
          end
        end
        // The pool can abort a burst only while it still stores the burst's words
        if (sweep_reference >= 0 && !job_aborted[j] && !job_fill_complete[j]
            && cycle == sweep_reference + abort_delay) begin
          job_aborted[j] = 1;
          aborted[job_ctx[j]] <= 1'b1;
          sweep_abort_time = cycle;
          $display("cycle %0d: sweep abort of ctx %0d, %0d cycles after the reference", cycle,
                   job_ctx[j], abort_delay);
        end
      end
      for (int j = 0; j < job_count; j++) begin
        if (job_abort_at[j] >= 0 && !job_aborted[j] && job_dp_count[j] >= job_abort_at[j]
            && job_in_chunk[j]) begin
          job_aborted[j] = 1;
          aborted[job_ctx[j]] <= 1'b1;
          $display("cycle %0d: abort ctx %0d after %0d symbols, %0d chunks open", cycle,
                   job_ctx[j], job_dp_count[j], job_chunks_open[j]);
        end
        if (job_abort_cycle[j] >= 0 && !job_aborted[j] && job_accepted[j]
            && cycle >= job_abort_cycle[j]) begin
          job_aborted[j] = 1;
          aborted[job_ctx[j]] <= 1'b1;
          $display("cycle %0d: abort ctx %0d after %0d symbols", cycle, job_ctx[j],
                   job_dp_count[j]);
        end
      end

      // Clear the abort once the burst's release_all has closed it, as the pool does
      for (int j = 0; j < job_count; j++) begin
        if (job_aborted[j] && job_release_all[j] > 0 && ctx_job[job_ctx[j]] == j) begin
          aborted[job_ctx[j]] <= 1'b0;
        end
      end
    end
  end

  // Count the look-ahead blocks read on from a period and those read in a pass of their own
  int through_blocks;
  int ahead_passes;
  bit through_seen;
  always @(posedge clk) begin
    if (!rst_n) begin
      through_seen = 0;
    end else begin
      if (u_symdp.reader_through && !through_seen) through_blocks++;
      through_seen = u_symdp.reader_through;
      if (u_symdp.state_r == u_symdp.CHUNK_AHEAD_SYMBOL) ahead_passes++;
    end
  end

  // Measure the chunk overhead
  longint stall_track, stall_window, stall_credit, stall_step;
  longint dispatch_cycle, lead_cycles, tail_cycles, last_symbol_cycle;
  bit waiting_first, waiting_idle;
  always @(posedge clk) begin
    if (rst_n) begin
      if (u_symdp.dispatch) begin
        dispatch_cycle = cycle;
        waiting_first  = 1;
        for (int j = 0; j < job_count; j++) begin
          if (job_accepted[j] && job_ctx[j] == int'(u_symdp.sched_pick)) begin
            job_dispatch_fill[j] = job_fill_samples[j];
          end
        end
      end
      if (waiting_first && u_symdp.issue) begin
        lead_cycles += cycle - dispatch_cycle;
        waiting_first = 0;
      end
      if (u_symdp.generator_done) begin
        last_symbol_cycle = cycle;
        waiting_idle = 1;
      end
      if (waiting_idle && u_symdp.state_r == u_symdp.CHUNK_IDLE) begin
        tail_cycles += cycle - last_symbol_cycle;
        waiting_idle = 0;
      end
      if (dp_valid && !dp_ready) stall_track++;
      if (u_symdp.u_symgen.cand_valid_r && !u_symdp.u_symgen.cand_issue && u_symdp.issue_allowed)
        stall_window++;
      if (u_symdp.u_symgen.cand_valid_r && !u_symdp.issue_allowed) stall_credit++;
      if (u_symdp.u_symgen.state_r == u_symdp.u_symgen.GEN_SEGMENT) stall_step++;
      if (u_symdp.state_r != u_symdp.CHUNK_IDLE) busy_cycles++;
      if (u_symdp.dispatch) dispatches++;
    end
  end

  // In the second run, stop both symbol gates at element granularity a few symbols before the
  // closing block of the period before the last and continue after a hold. The datapath fills up
  // behind the gate, so that the look-ahead block of the last period reaches tracking right
  // behind that closing block.
  localparam int RESUME_HOLD_CYCLES = 200;
  int resume_back;
  int resume_state;
  int resume_wait;
  int resume_symbols;
  int resume_stops;
  int resume_close_blocks;
  longint last_block_take;

  // Stop both symbol gates at transaction granularity whenever the datapath offers the first
  // symbol of a look-ahead block of the second burst, and continue once both gates are closed
  localparam int GATE_STOP_LIMIT = 4000;
  localparam int GATE_HOLD_CYCLES = 300;
  int gate_state;
  int gate_wait;
  int gate_stops;
  int gate_stops_at_ahead_end;
  int gate_worst_wait;
  bit last_passed_ahead_end;

  always @(posedge clk) begin
    gate_stop     <= 1'b0;
    gate_continue <= 1'b0;
    if (!rst_n) begin
      gate_state     <= 0;
      resume_state   <= 0;
      resume_symbols <= 0;
    end else if (test_name == "resume_stop") begin
      case (resume_state)
        0: begin
          if (dp_valid && dp_ready && dp_beat.kind != SYM_AHEAD
              && job_phase[ctx_job[dp_beat.ctx]] == 1) begin
            int b, stop_at;
            b = job_burst[ctx_job[dp_beat.ctx]];
            stop_at = block_first(b, int'(field(b, F_BLOCKS)) - 1) + int'(field(b, F_PILOTS)) - 1 -
                resume_back;
            resume_symbols <= resume_symbols + 1;
            if (resume_symbols == stop_at - 1) begin
              gate_stop    <= 1'b1;
              resume_wait  <= 0;
              resume_state <= 1;
              resume_stops++;
              $display("cycle %0d: gates stopped ahead of symbol %0d of ctx %0d", cycle, stop_at,
                       dp_beat.ctx);
            end
          end
        end
        1: begin
          resume_wait <= resume_wait + 1;
          if (resume_wait >= RESUME_HOLD_CYCLES) begin
            if (!gate_dp_closed) begin
              $display("ERROR: the datapath gate is still open %0d cycles after the stop",
                       resume_wait);
              errors++;
            end
            $display("cycle %0d: gates continued", cycle);
            gate_continue <= 1'b1;
            resume_state  <= 2;
          end
        end
        default: ;
      endcase
    end else if (test_name == "gate_stop") begin
      if (dp_valid && dp_ready) begin
        last_passed_ahead_end = dp_beat.kind == SYM_AHEAD && dp_beat.chunk_last;
      end
      case (gate_state)
        0: begin
          if (dp_valid && dp_beat.kind == SYM_AHEAD && job_phase[ctx_job[dp_beat.ctx]] == 1
              && job_ahead_left[ctx_job[dp_beat.ctx]] == 0) begin
            gate_stop  <= 1'b1;
            gate_wait  <= 0;
            gate_state <= 1;
            gate_stops++;
          end
        end
        1: begin
          gate_wait <= gate_wait + 1;
          if (gate_dp_closed && gate_tr_closed && gate_wait > 0) begin
            $display(
                "measure: cycle %0d, gate stop %0d complete after %0d cycles, %0s", cycle,
                gate_stops, gate_wait,
                last_passed_ahead_end ? "the datapath gate closed behind a look-ahead block that ends a chunk" : "the datapath gate closed between chunks");
            if (gate_wait > gate_worst_wait) gate_worst_wait = gate_wait;
            if (last_passed_ahead_end) gate_stops_at_ahead_end++;
            gate_wait  <= 0;
            gate_state <= 2;
          end else if (gate_wait > GATE_STOP_LIMIT) begin
            $display(
                "ERROR: gate stop %0d not complete after %0d cycles (datapath gate %0s, tracking gate %0s)",
                gate_stops, gate_wait, gate_dp_closed ? "closed" : "open",
                gate_tr_closed ? "closed" : "open");
            errors++;
            gate_continue <= 1'b1;
            gate_state    <= 3;
          end
        end
        2: begin
          gate_wait <= gate_wait + 1;
          if ((dp_valid && dp_ready) || (tr_valid && tr_ready)) begin
            $display("ERROR: a symbol passed a closed gate at cycle %0d", cycle);
            errors++;
          end
          if (gate_wait >= GATE_HOLD_CYCLES) begin
            gate_continue <= 1'b1;
            gate_state    <= 3;
          end
        end
        default: begin
          // Wait for the look-ahead block that caused the stop to pass
          if (!(dp_valid && dp_beat.kind == SYM_AHEAD)) gate_state <= 0;
        end
      endcase
    end
  end

  // Stop the datapath gate alone at element granularity for a while whenever the datapath offers
  // a look-ahead block of the second run, so that tracking reads out what it holds before the
  // block arrives
  int order_state;
  int order_wait;
  int order_stops;
  int order_read_hold = 0;
  int order_read_holds;

  // Hold the pool reads of the second run for a while after its last UW symbol, as a busy pool
  // can, so that tracking reads out the UW before the look-ahead block arrives
  always @(posedge clk) begin
    if (order_read_hold > 0) order_read_hold <= order_read_hold - 1;
    if (rst_n && test_name == "order" && dp_valid && dp_ready && dp_beat.kind == SYM_UW
        && job_phase[ctx_job[dp_beat.ctx]] == 1
        && job_dp_count[ctx_job[dp_beat.ctx]] == int'(field(
            job_burst[ctx_job[dp_beat.ctx]], F_UW
        )) - 1) begin
      order_read_hold <= GATE_HOLD_CYCLES;
      order_read_holds++;
    end
  end

  always @(posedge clk) begin
    gate_stop_datapath     <= 1'b0;
    gate_continue_datapath <= 1'b0;
    if (!rst_n) begin
      order_state <= 0;
    end else if (test_name == "order") begin
      case (order_state)
        0: begin
          if (dp_valid && dp_beat.kind == SYM_AHEAD && job_phase[ctx_job[dp_beat.ctx]] == 1
              && job_ahead_left[ctx_job[dp_beat.ctx]] == 0) begin
            gate_stop_datapath <= 1'b1;
            order_wait <= 0;
            order_state <= 1;
            order_stops++;
          end
        end
        1: begin
          order_wait <= order_wait + 1;
          if (gate_dp_closed && dp_valid && dp_ready) begin
            $display("ERROR: a symbol passed the closed datapath gate at cycle %0d", cycle);
            errors++;
          end
          if (order_wait >= GATE_HOLD_CYCLES) begin
            gate_continue_datapath <= 1'b1;
            order_state            <= 2;
          end
        end
        default: begin
          if (!(dp_valid && dp_beat.kind == SYM_AHEAD)) order_state <= 0;
        end
      endcase
    end
  end

  // Stop tracking's output at element granularity before the first burst's UW leaves tracking,
  // and continue a while after the burst was aborted
  localparam int UW_HOLD_CYCLES = 1500;
  int uw_hold_state;
  longint uw_hold_abort;
  longint uw_track_saved_time;
  longint uw_continue_time;

  always @(posedge clk) begin
    gate_stop_tracking     <= 1'b0;
    gate_continue_tracking <= 1'b0;
    if (!rst_n) begin
      uw_hold_state <= 0;
    end else if (test_name == "abort_uw_hold") begin
      if (track_saved_valid && ctx_job[track_saved] == 0 && uw_track_saved_time < 0) begin
        uw_track_saved_time = cycle;
      end
      case (uw_hold_state)
        0: begin
          if (job_accepted[0]) begin
            gate_stop_tracking <= 1'b1;
            uw_hold_state      <= 1;
          end
        end
        1: begin
          if (job_aborted[0]) begin
            uw_hold_abort = cycle;
            uw_hold_state <= 2;
          end
        end
        2: begin
          if (cycle >= uw_hold_abort + UW_HOLD_CYCLES) begin
            gate_continue_tracking <= 1'b1;
            uw_continue_time = cycle;
            $display("cycle %0d: tracking output continued", cycle);
            uw_hold_state <= 3;
          end
        end
        default: ;
      endcase
    end
  end

  // Count the look-ahead blocks inside a chunk that tracking takes in the cycle after the last
  // symbol of the period before
  always @(posedge clk) begin
    if (!rst_n) begin
      last_block_take = -2;
    end else if (u_track.take) begin
      if (u_track.ahead_resume && last_block_take == cycle - 1) resume_close_blocks++;
      if (u_track.is_last) last_block_take = cycle;
    end
  end

  // Check that nothing leaves or is accepted from the cycle after a reset edge
  bit reset_edge = 1'b0;

  always @(posedge clk) begin
    if (reset_edge && (init_ready || fill_ready || timing_ready)) begin
      $display("ERROR: a ready is high after a reset edge at cycle %0d", cycle);
      errors++;
    end
    if (reset_edge && (dp_valid || tr_valid || read_valid || release_valid || outcome_valid
        || llr_request_valid || llr_abort_valid || timing_valid)) begin
      $display("ERROR: output valid after a reset edge at cycle %0d", cycle);
      errors++;
    end
    reset_edge = !rst_n;
  end

  function automatic bit all_done();
    for (int j = 0; j < job_count; j++) begin
      if (job_aborted[j]) begin
        if (job_outcomes[j] == 0 && job_done_time[j] < 0) return 0;
      end else if (job_done_time[j] < 0) begin
        return 0;
      end
    end
    return 1;
  endfunction

  // Run the test
  initial begin
    longint reset_at;
    errors = 0;
    cycle = 0;
    busy_cycles = 0;
    lead_cycles = 0;
    tail_cycles = 0;
    waiting_first = 0;
    waiting_idle = 0;
    dp_symbols = 0;
    ahead_symbols = 0;
    uw_chunks = 0;
    order_stops = 0;
    order_read_holds = 0;
    ahead_first_blocks = 0;
    gate_stops = 0;
    gate_stops_at_ahead_end = 0;
    gate_worst_wait = 0;
    last_passed_ahead_end = 0;
    resume_stops = 0;
    resume_close_blocks = 0;
    uw_track_saved_time = -1;
    uw_continue_time = -1;
    if (!$value$plusargs("resume_back=%d", resume_back)) resume_back = 0;
    gate_granularity = (test_name == "gate_stop") ? GRAN_TRANSACTION : GRAN_ELEMENT;
    dispatches = 0;
    through_blocks = 0;
    ahead_passes = 0;
    first_dp_cycle = -1;
    last_dp_cycle = -1;
    last_chunk_ctx = -1;
    chunk_switches = 0;
    for (int p = 0; p < 4; p++) phase_base[p] = -1;
    for (int c = 0; c < NUM_CONTEXTS; c++) ctx_job[c] = 0;
    burst_valid = 0;
    init_valid = 0;
    fill_valid = 0;
    chunk_done_valid = 0;
    llr_grant_valid = 0;
    data_valid = 0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    // Reset in the middle of a chunk, then replay every burst
    if (test_name == "reset") begin
      reset_at = 3000 + $urandom_range(500);
      while (!(cycle >= reset_at && u_symdp.state_r == u_symdp.CHUNK_RUN)) @(posedge clk);
      $display("cycle %0d: reset in mid-chunk of ctx %0d", cycle, u_symdp.active_ctx_r);
      rst_n <= 1'b0;
      repeat (6) @(posedge clk);
      for (int j = 0; j < job_count; j++) begin
        clear_job(j);
        job_start[j] = j;
      end
      for (int p = 0; p < 4; p++) phase_base[p] = -1;
      rst_n <= 1'b1;
      @(posedge clk);
      $display("cycle %0d: replaying all bursts after reset", cycle);
    end

    while (!all_done()) @(posedge clk);
    repeat (200) @(posedge clk);

    if (sweep_job >= 0 && sweep_abort_time < 0) begin
      $display("sweep: fill complete before the abort %0d cycles after the reference, none sent",
               abort_delay);
    end

    // Check completeness of every burst
    for (int j = 0; j < job_count; j++) begin
      int total;
      total = int'(field(job_burst[j], F_TOTAL));
      $display("job %0d: burst %0d ctx %0d, %0d symbols, %0d chunks, max tracking error %0d LSB",
               j, job_burst[j], job_ctx[j], job_tr_count[j], job_chunks[j], job_max_error[j]);
      if (!job_aborted[j]) begin
        if (job_tr_count[j] != total || job_dp_count[j] != total) begin
          $display("ERROR: job %0d got %0d/%0d symbols of %0d", j, job_dp_count[j],
                   job_tr_count[j], total);
          errors++;
        end
        if (job_release_all[j] != 1) begin
          $display("ERROR: job %0d released all %0d times", j, job_release_all[j]);
          errors++;
        end
        if (job_outcomes[j] != 0) begin
          $display("ERROR: job %0d has an outcome without an abort", j);
          errors++;
        end
      end else if (job_dp_count[j] >= int'(field(job_burst[j], F_TOTAL))) begin
        // An abort after the commit to the last period is moot
        $display(
            "job %0d: abort at cycle %0d is moot, last words notified at cycle %0d, last dispatch at cycle %0d",
            j, sweep_abort_time, sweep_notice_time, sweep_dispatch_time);
        if (j != sweep_job || sweep_abort_time < sweep_notice_time) begin
          $display("ERROR: job %0d aborted before its last words were stored still finished", j);
          errors++;
        end
        if (job_tr_count[j] != job_dp_count[j] || job_outcomes[j] != 0
            || job_release_all[j] != 1 || job_llr_aborts[j] != 0) begin
          $display(
              "ERROR: finished job %0d: %0d/%0d symbols, %0d outcomes, %0d release_all, %0d llr aborts",
              j, job_tr_count[j], job_dp_count[j], job_outcomes[j], job_release_all[j],
              job_llr_aborts[j]);
          errors++;
        end
      end else begin
        if (j == sweep_job) begin
          $display(
              "job %0d: abort at cycle %0d ends it with overrun, last words notified at cycle %0d, last dispatch at cycle %0d",
              j, sweep_abort_time, sweep_notice_time, sweep_dispatch_time);
        end
        if (j == sweep_job && sweep_release_open) begin
          $display("ERROR: overrun job %0d released while a chunk was in flight", j);
          errors++;
        end
        if (job_outcomes[j] != 1 || job_release_all[j] != 1 || job_llr_aborts[j] != 1) begin
          $display("ERROR: aborted job %0d: %0d outcomes, %0d release_all, %0d llr aborts", j,
                   job_outcomes[j], job_release_all[j], job_llr_aborts[j]);
          errors++;
        end
      end
    end
    if (!symdp_idle || !track_idle) begin
      $display("ERROR: not idle at the end (datapath %0d, tracking %0d)", symdp_idle, track_idle);
      errors++;
    end

    // Report the measurements
    $display("measure: %0d symbols in %0d chunks, %0d busy cycles, %.3f symbols per busy cycle",
             dp_symbols, dispatches, busy_cycles, real'(dp_symbols) / real'(busy_cycles));
    $display("measure: %0d look-ahead symbols, %0d blocks read first in a chunk", ahead_symbols,
             ahead_first_blocks);
    $display("measure: busy cycles beyond one a symbol %.1f per chunk",
             real'(busy_cycles - dp_symbols) / real'(dispatches));
    $display(
        "measure: chunk overhead %.1f cycles (dispatch to first symbol %.1f, last symbol to next dispatch %.1f)",
        real'(lead_cycles + tail_cycles) / real'(dispatches),
        real'(lead_cycles) / real'(dispatches), real'(tail_cycles) / real'(dispatches));
    $display("measure: %0d switches between bursts at chunk ends", chunk_switches);
    $display(
        "measure: stalls by tracking %0d, by samples %0d, by output credit %0d, segment starts %0d",
        stall_track, stall_window, stall_credit, stall_step);
    if (test_name == "no_buffer" && job_done_time[0] < job_done_time[job_count-1]) begin
      $display("ERROR: the burst without a buffer finished before the others");
      errors++;
    end
    if (test_name == "edf") begin
      int expected_order[5] = '{0, 2, 3, 4, 1};
      for (int k = 0; k < 5; k++) begin
        if (k >= start_order.size() || start_order[k] != expected_order[k]) begin
          $display("ERROR: place %0d of the start order went to job %0d, expected job %0d", k,
                   k < start_order.size() ? start_order[k] : -1, expected_order[k]);
          errors++;
        end
      end
      $display("measure: start order %p", start_order);
    end
    if (test_name == "buffer_order") begin
      int expected[$];
      // Sort the later bursts by end time, lower context on a tie. The first of them ends first
      // and is asked for as soon as it waits, so this is the order of their grants.
      for (int j = 2; j < job_count; j++) begin
        int place;
        place = expected.size();
        for (int k = 0; k < expected.size(); k++) begin
          int lead;
          lead = int'(order_end_time(j) - order_end_time(expected[k]));
          if (lead < 0 || (lead == 0 && job_ctx[j] < job_ctx[expected[k]])) begin
            place = k;
            break;
          end
        end
        expected.insert(place, j);
      end
      $display("measure: grant order %p, expected %p after jobs 0 and 1", grant_order, expected);
      for (int k = 0; k < expected.size(); k++) begin
        if (k + 2 >= grant_order.size() || grant_order[k+2] != expected[k]) begin
          $display("ERROR: grant %0d went to job %0d, expected job %0d", k + 2,
                   k + 2 < grant_order.size() ? grant_order[k+2] : -1, expected[k]);
          errors++;
        end
      end
      // Check every carrier's bursts in sequence order at the grant and at the last symbol
      for (int j = 0; j < job_count; j++) begin
        for (int k = j + 1; k < job_count; k++) begin
          int grant_j, grant_k;
          if (job_carrier[j] != job_carrier[k]) continue;
          grant_j = -1;
          grant_k = -1;
          foreach (grant_order[g]) begin
            if (grant_order[g] == j) grant_j = g;
            if (grant_order[g] == k) grant_k = g;
          end
          if (grant_j < 0 || grant_k < 0 || grant_j > grant_k) begin
            $display("ERROR: carrier %0d: job %0d granted at place %0d, later job %0d at place %0d",
                     job_carrier[j], j, grant_j, k, grant_k);
            errors++;
          end
          if (job_done_time[j] < 0 || job_done_time[k] < 0 || job_done_time[j] > job_done_time[k])
          begin
            $display("ERROR: carrier %0d: job %0d done at cycle %0d, later job %0d at cycle %0d",
                     job_carrier[j], j, job_done_time[j], k, job_done_time[k]);
            errors++;
          end
        end
      end
    end
    // A burst of one period reads its block once more after the UW, and a burst read in one
    // chunk has one, after the period before the last
    if (test_name == "one_period" && (ahead_symbols != 2 * int'(field(
            12, F_PILOTS
        )) || job_chunks[0] != 1 || job_chunks[1] != 1)) begin
      $display(
          "ERROR: %0d look-ahead symbols and %0d, %0d chunks in two runs of a burst of one period",
          ahead_symbols, job_chunks[0], job_chunks[1]);
      errors++;
    end
    // The chunks of a burst follow from its layout alone: one chunk for one period, the UW and
    // then the rest for two, and for more a last chunk that starts with the last block once the
    // samples arrive slowly
    if (test_name == "order") begin
      int b, periods, pilots;
      b = job_burst[0];
      periods = int'(field(b, F_BLOCKS));
      pilots = int'(field(b, F_PILOTS));
      $display(
          "measure: %0d periods, chunks %0d and %0d, %0d look-ahead symbols, %0d blocks read first, %0d UW chunks, %0d stops",
          periods, job_chunks[0], job_chunks[1], ahead_symbols, ahead_first_blocks, uw_chunks,
          order_stops);
      if (order_stops < 1 || order_read_holds != 1) begin
        $display("ERROR: no stop before a look-ahead block, or no hold of the reads after the UW");
        errors++;
      end
      if (periods == 1 && (job_chunks[0] != 1 || job_chunks[1] != 1 || ahead_symbols != 2 * pilots
          || ahead_first_blocks != 0)) begin
        $display(
            "ERROR: a burst of one period must be read in one chunk with one look-ahead block");
        errors++;
      end
      if (periods == 2 && (job_chunks[0] != 2 || job_chunks[1] != 2 || uw_chunks != 2
          || ahead_first_blocks != 2 || ahead_symbols != 4 * pilots)) begin
        $display(
            "ERROR: a burst of two periods must be read as its UW and then the rest, last block first");
        errors++;
      end
      if (periods >= 3 && (uw_chunks != 0 || ahead_first_blocks < 1 || job_chunks[1] < 2)) begin
        $display(
            "ERROR: a burst of %0d periods read slowly must end with a chunk that reads its last block first",
            periods);
        errors++;
      end
    end
    if (test_name == "last_period" && (job_chunks[0] != 1 || ahead_symbols != int'(field(
            13, F_PILOTS
        )))) begin
      $display("ERROR: %0d chunks and %0d look-ahead symbols, expected one chunk and one block",
               job_chunks[0], ahead_symbols);
      errors++;
    end
    if (test_name == "gate_stop") begin
      $display(
          "measure: %0d gate stops, %0d closed right after a look-ahead block ending a chunk, longest %0d cycles",
          gate_stops, gate_stops_at_ahead_end, gate_worst_wait);
      if (gate_stops < 3 || gate_stops_at_ahead_end < 1) begin
        $display(
            "ERROR: expected at least three stops and one at a look-ahead block ending a chunk");
        errors++;
      end
    end

    if (test_name == "abort_uw_hold") begin
      $display(
          "measure: UW chunk saved by tracking at cycle %0d, tracking output continued at %0d, %0d overrun reports",
          uw_track_saved_time, uw_continue_time, job_outcomes[0]);
      if (uw_track_saved_time < 0 || uw_continue_time < 0 || uw_track_saved_time >= uw_continue_time
          || !job_aborted[0] || job_outcomes[0] != 1 || job_done_time[1] < 0) begin
        $display(
            "ERROR: expected the UW chunk saved by tracking while its output was stopped, one overrun report and the next burst done");
        errors++;
      end
    end

    if (test_name == "resume_stop") begin
      $display(
          "measure: %0d gate stops, %0d look-ahead blocks inside a chunk taken right behind the period before",
          resume_stops, resume_close_blocks);
      if (resume_stops != 1 || resume_close_blocks < 1) begin
        $display("ERROR: expected one stop and a look-ahead block right behind the period before");
        errors++;
      end
    end

    // At the full input rate the datapath must take at least the input's 0.5 symbols a cycle,
    // so it may be busy for at most two cycles a symbol
    if (test_name == "full_rate") begin
      $display(
          "measure: pitch %0d, %0d symbols in %0d busy cycles, %.3f symbols per busy cycle against 0.5",
          field(single_burst, F_PITCH), dp_symbols, busy_cycles,
          real'(dp_symbols) / real'(busy_cycles));
      if (2 * dp_symbols < busy_cycles) begin
        $display("ERROR: the datapath falls below the input rate");
        errors++;
      end
    end
    // With its samples in the pool the datapath must outrun the input, or it never catches up
    if (test_name == "catchup") begin
      $display(
          "measure: catch-up at pitch %0d, %0d symbols in %0d busy cycles, %.3f symbols per busy cycle",
          field(single_burst, F_PITCH), dp_symbols, busy_cycles,
          real'(dp_symbols) / real'(busy_cycles));
      if (2 * dp_symbols <= busy_cycles) begin
        $display("ERROR: the datapath does not outrun the input's 0.5 symbols a cycle");
        errors++;
      end
    end
    // A chunk that ends before a period of a short pitch reads on to its closing block, and one
    // of a long pitch restarts at it
    if (test_name == "through") begin
      $display("measure: pitch %0d, %0d look-ahead blocks read on, %0d look-ahead passes", field(
               single_burst, F_PITCH), through_blocks, ahead_passes);
      // Only a chunk that runs into the last period may still read a block in a pass of its own
      if (field(
              single_burst, F_PITCH
          ) <= 32 && (through_blocks < 3 || ahead_passes > job_count)) begin
        $display("ERROR: expected look-ahead blocks read on from their period");
        errors++;
      end
      if (field(single_burst, F_PITCH) > 32 && (through_blocks != 0 || ahead_passes < 3)) begin
        $display("ERROR: expected only look-ahead passes");
        errors++;
      end
    end
    // White noise leaves as much error across the transmitted point as along it. A phase
    // correction fitted to very few data symbols removes the error across it.
    if (test_name == "noise_balance") begin
      real count, radial_variance, quadrature_variance, ratio;
      int data_expected;
      count = real'(job_data_count[0]);
      radial_variance = job_radial_power[0] / count - (job_radial_sum[0] / count) ** 2;
      quadrature_variance = job_quadrature_power[0] / count - (job_quadrature_sum[0] / count) ** 2;
      ratio = quadrature_variance / radial_variance;
      $display(
          "measure: pitch %0d, %0d data symbols, error variance across %.0f and along %.0f, ratio %.3f (%.2f to %.2f)",
          field(NOISE_BURST, F_PITCH), job_data_count[0], quadrature_variance, radial_variance,
          ratio, NOISE_RATIO_LOW, NOISE_RATIO_HIGH);
      data_expected = int'(field(NOISE_BURST, F_DATA));
      if (job_data_count[0] != data_expected || !(ratio >= NOISE_RATIO_LOW && ratio <= NOISE_RATIO_HIGH)) begin
        $display("ERROR: the tracked data symbols do not keep the noise of both dimensions");
        errors++;
      end
    end
    if (test_name == "r3" && chunk_switches < 4) begin
      $display("ERROR: the chunks of the two bursts did not alternate");
      errors++;
    end
    if (test_name == "eight_ends" || test_name == "eight_worst") begin
      longint worst;
      worst = 0;
      for (int j = 0; j < job_count; j++) begin
        $display("measure: job %0d last sample to last tracked symbol %0d cycles", j,
                 job_done_time[j] - job_last_sample_time[j]);
        if (job_done_time[j] - job_last_sample_time[j] > worst) begin
          worst = job_done_time[j] - job_last_sample_time[j];
        end
      end
      $display("measure: eight bursts, worst last sample to last tracked symbol %0d cycles", worst);
    end
    if (test_name == "latency" || test_name == "first_chunk") begin
      $display("measure: last sample of the burst to its last tracked symbol %0d cycles",
               job_done_time[0] - job_last_sample_time[0]);
      $display("measure: exact last sample of the burst to its last tracked symbol %0d cycles",
               job_done_time[0] - job_exact_sample_time[0]);
    end

    // Expect the last chunk on the last sample that the model's last symbol uses, below the
    // fixed bound of 11 samples past its nominal position. A burst of two periods reads its UW in
    // a chunk of its own, which measures the step of the second period long before the end.
    if (exact_need) begin
      int b, exact, bound, expected, periods;
      b = job_burst[0];
      exact = int'(field(b, F_EXACT_NEED)) + 1;
      bound = int'(field(b, F_START)) + 2 * (int'(field(b, F_TOTAL)) - 1) + 12;
      expected = exact;
      periods = (int'(field(b, F_DATA)) + int'(field(b, F_PITCH)) - 1) / int'(field(b, F_PITCH));
      $display(
          "last chunk dispatched at a fill of %0d samples, exact need %0d, expected %0d, fixed bound %0d",
          job_dispatch_fill[0], exact, expected, bound);
      if (expected >= bound) begin
        $display(
            "ERROR: the burst's last symbol needs the fixed bound, so the case misses the exact need");
        errors++;
      end
      if (job_dispatch_fill[0] != expected) begin
        $display("ERROR: last chunk dispatched at %0d samples, expected %0d", job_dispatch_fill[0],
                 expected);
        errors++;
      end
      if (test_name == "first_chunk" && job_chunks[0] != periods) begin
        $display("ERROR: the burst took %0d chunks, expected %0d", job_chunks[0], periods);
        errors++;
      end
    end
    $display("%0d reads of open pool words", open_reads);
    // A burst read in one chunk reads its last words hundreds of cycles after the dispatch, when
    // later samples have filled them
    if (sample_fill && open_reads == 0 && test_name != "first_chunk") begin
      $display("ERROR: no read found an open pool word");
      errors++;
    end

    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("ERROR: %0d errors", errors);
      $fatal(1);
    end
  end

endmodule

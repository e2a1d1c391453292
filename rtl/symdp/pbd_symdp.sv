// Symbol datapath

module pbd_symdp
  import pbd_pkg::*;
  import pbd_symdp_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Burst acceptance and configuration
    input logic                                      i_burst_valid,
    input burst_t                                    i_burst,
    input logic   [MF_UNIQUE_TAPS-1:0][MF_TAP_W-1:0] i_mf_taps,

    // Initial state from the coarse estimator
    input  logic        i_init_valid,
    output logic        o_init_ready,
    // The UW metric is for the report and is not used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  burst_init_t i_init,
    /* verilator lint_on UNUSEDSIGNAL */

    // Pool fill, aborts, reads and releases
    input  logic                             i_fill_valid,
    output logic                             o_fill_ready,
    input  pool_fill_t                       i_fill,
    input  logic          [NUM_CONTEXTS-1:0] i_aborted,
    output logic                             o_read_valid,
    input  logic                             i_read_ready,
    output pool_read_t                       o_read,
    input  logic                             i_data_valid,
    input  logic          [ POOL_DATA_W-1:0] i_data,
    output logic                             o_release_valid,
    input  logic                             i_release_ready,
    output pool_release_t                    o_release,

    // LLR buffer ownership
    output logic       o_llr_request_valid,
    input  logic       i_llr_request_ready,
    output ctx_t       o_llr_request,
    input  logic       i_llr_grant_valid,
    input  llr_grant_t i_llr_grant,
    output logic       o_llr_abort_valid,
    output ctx_t       o_llr_abort,
    input  logic       i_chunk_done_valid,
    input  ctx_t       i_chunk_done,
    input  logic       i_track_saved_valid,
    input  ctx_t       i_track_saved,
    input  logic       i_demap_saved_valid,
    input  ctx_t       i_demap_saved,

    // Timing corrections from tracking
    input  logic           i_timing_valid,
    output logic           o_timing_ready,
    input  timing_update_t i_timing,

    // Symbols toward tracking
    output logic         o_symbol_valid,
    input  logic         i_symbol_ready,
    output symbol_beat_t o_symbol,

    // Overrun outcomes
    output logic           o_outcome_valid,
    input  logic           i_outcome_ready,
    output outcome_t       o_outcome,
    output logic           o_idle,
    output logic     [7:0] o_debug_state
);

  localparam int OUTPUT_DEPTH = 32;
  localparam int PREPARE_STEPS = 5;
  localparam int OUTPUT_COUNT_W = $clog2(OUTPUT_DEPTH + 1);
  localparam int STATIC_W = $bits(burst_static_t);
  localparam int START_W = $bits(burst_start_t);
  localparam int PROGRESS_W = $bits(burst_progress_t);
  localparam int BEAT_W = $bits(symbol_beat_t);
  localparam int TAG_W = $bits(symbol_tag_t);

  typedef enum logic [4:0] {
    CHUNK_IDLE,
    CHUNK_WAIT,
    CHUNK_LOAD,
    CHUNK_FIRST_AHEAD,
    CHUNK_WORD,
    CHUNK_OFFSET,
    CHUNK_PRODUCT,
    CHUNK_PRODUCT_WAIT,
    CHUNK_PHASE,
    CHUNK_START,
    CHUNK_RUN,
    CHUNK_DRAIN,
    CHUNK_NEXT,
    CHUNK_RESTART,
    CHUNK_AHEAD_SYMBOL,
    CHUNK_SAVE_COUNT,
    CHUNK_SAVE,
    ABORT_WAIT,
    ABORT_LOAD,
    ABORT_SEND
  } chunk_state_e;

  chunk_state_e state_r, state_nxt;
  logic ports_ready_r;

  // Burst state memories
  logic static_write;
  burst_static_t static_write_data;
  logic state_read;
  ctx_t state_read_ctx;
  logic [STATIC_W-1:0] static_read_data;
  // The outcome takes some static fields and the chunk set-up takes the others
  /* verilator lint_off UNUSEDSIGNAL */
  burst_static_t static_read;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [START_W-1:0] start_read_data;
  logic [PROGRESS_W-1:0] progress_read_data;
  logic progress_write;

  // Running chunk
  ctx_t active_ctx_r;
  logic active_started_r;
  // The chunk set-up takes only the layout fields, and the phase only the low product bits
  /* verilator lint_off UNUSEDSIGNAL */
  burst_static_t static_r;
  logic signed [40:0] phase_product;
  /* verilator lint_on UNUSEDSIGNAL */
  burst_start_t start_r;
  burst_progress_t progress_r;
  logic [16:0] history_start;
  logic [15:0] history_r;
  logic [15:0] first_word_r;
  logic signed [16:0] phase_offset_r;
  logic [15:0] filter_first_r;
  logic [POSITION_W-1:0] position_r;
  logic [PHASE_W-1:0] phase_start_r;
  logic [8:0] save_data_r;
  logic [13:0] save_rest_r;
  logic [15:0] save_second_r;
  logic restart_follows;
  logic [PREPARE_STEPS-1:0] prepare_r;
  logic prepared_r;
  logic [15:0] setup_symbol;
  logic setup_word;
  logic setup_offset;
  logic setup_phase;
  logic lookahead_r;
  logic ahead_first_r;
  logic ahead_first;
  logic uw_alone_r;
  logic resume_r;
  logic reader_resume;
  logic through_r;
  logic reader_through;
  logic [15:0] save_history_r;
  logic [15:0] save_end_r;
  logic [15:0] save_symbol_r;
  logic [16:0] save_base_r;
  logic [15:0] save_need_r;
  burst_progress_t saved_r;
  logic saved_done_r;
  logic chunk_start;
  logic phase_load;
  logic flush;

  // Scheduler links
  logic sched_pick_valid;
  ctx_t sched_pick;
  logic sched_pick_started;
  logic dispatch;
  logic init_busy;
  logic init_take;
  logic first_tail_valid;
  ctx_t first_tail_ctx;
  logic [15:0] first_tail_need;
  logic [15:0] active_fill_count;
  logic active_fill_complete;
  logic active_abort;
  logic save;
  logic abort_valid;
  ctx_t abort_ctx;
  logic abort_llr;
  logic abort_taken;
  ctx_t abort_ctx_r;
  logic abort_llr_r;
  logic any_owned;

  // Timing steps by context and segment modulo TIMING_SLOTS
  logic signed [STEP_W-1:0] step_r[NUM_CONTEXTS][TIMING_SLOTS];
  logic [TIMING_SLOTS-1:0] step_valid_r[NUM_CONTEXTS];
  logic active_step_valid_r[TIMING_SLOTS];
  logic signed [STEP_W-1:0] active_step_r[TIMING_SLOTS];
  logic step_take;
  logic [TIMING_SLOT_W-1:0] step_slot;

  // Need of the last segment, bounded while its timing steps are on their way
  localparam int TAIL_STAGES = 5;
  localparam logic signed [STEP_W-1:0] STEP_MAX = {1'b0, {(STEP_W - 1) {1'b1}}};
  logic [TIMING_DELAY_W-1:0] save_delay_r;
  logic save_first_step_r;
  logic save_second_step_r;
  logic save_last_next_r;
  logic [NUM_CONTEXTS-1:0] tail_pending_r;
  logic [NUM_CONTEXTS-1:0] tail_first_step_r;
  logic [NUM_CONTEXTS-1:0] tail_second_step_r;
  logic [TIMING_SLOT_W-1:0] tail_slot_r[NUM_CONTEXTS];
  logic signed [OFFSET_W-1:0] tail_offset_r[NUM_CONTEXTS];
  logic [7:0] tail_fraction_r[NUM_CONTEXTS];
  logic [15:0] tail_need_r[NUM_CONTEXTS];
  logic [1:0] tail_relief_r[NUM_CONTEXTS];
  logic [1:0] tail_generation_r[NUM_CONTEXTS];
  ctx_t tail_pointer_r;
  logic tail_pick;
  logic tail_stored;
  logic [TIMING_SLOT_W-1:0] tail_next_slot;
  logic [TAIL_STAGES-1:0] tail_valid_r;
  ctx_t tail_ctx_r[TAIL_STAGES];
  logic [1:0] tail_generation_stage_r[TAIL_STAGES];
  logic [TAIL_STAGES-1:0] tail_final_r;
  logic signed [OFFSET_W-1:0] tail_offset_stage_r[3];
  logic signed [STEP_W-1:0] tail_step_r[2];
  logic signed [STEP_W-1:0] tail_second_r;
  // Only the whole samples of the sum are used
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [OFFSET_W:0] tail_sum_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [1:0] tail_relief_stage_r;
  logic relief_valid_r;
  logic relief_valid;
  logic relief_final_r;
  logic [1:0] relief_generation_r;
  ctx_t relief_ctx_r;
  logic [15:0] relief_need_r;
  logic [1:0] relief_r;
  logic [1:0] active_relief_r;

  // Reader and derotator
  logic [SEGMENT_W-1:0] head_segment;
  logic end_valid;
  logic [SEGMENT_W-1:0] end_segment;
  logic [15:0] sample_limit;
  logic pair_valid;
  sample_t pair[2];
  logic [PHASE_W-1:0] pair_phase[2];
  logic reader_busy;
  logic rotated_valid[2];
  logic signed [ROTATED_W-1:0] rotated_real[2];
  logic signed [ROTATED_W-1:0] rotated_imag[2];

  // Filter and interpolators
  logic filter_valid;
  logic signed [SYMBOL_W-1:0] filter_real[2];
  logic signed [SYMBOL_W-1:0] filter_imag[2];
  logic issue_allowed;
  logic issue;
  logic signed [SYMBOL_W-1:0] window_real[5];
  logic signed [SYMBOL_W-1:0] window_imag[5];
  logic [MU_W-1:0] mu;
  symbol_tag_t issue_tag;
  logic generator_done;
  burst_progress_t generator_progress;
  logic generator_burst_done;
  logic interp_valid;
  symbol_tag_t interp_tag;
  logic signed [SYMBOL_W-1:0] symbol_real;
  logic signed [SYMBOL_W-1:0] symbol_imag;
  logic signed [SYMBOL_W-1:0] half_real;
  logic signed [SYMBOL_W-1:0] half_imag;

  // Output queue
  logic [OUTPUT_COUNT_W-1:0] in_flight_r;
  logic [OUTPUT_COUNT_W-1:0] queue_count;
  logic queue_ready;
  logic queue_valid;
  logic [BEAT_W-1:0] queue_data;
  logic out_ready;
  symbol_beat_t interp_beat;

  // Release and outcome outputs
  logic release_push;
  pool_release_t release_data;
  logic release_ready;
  logic outcome_push;
  outcome_t outcome_data;
  logic outcome_ready;
  logic llr_abort_valid_r;

  // Accept nothing until one cycle after reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ports_ready_r <= 1'b0;
    end else begin
      ports_ready_r <= 1'b1;
    end
  end

  assign o_fill_ready   = ports_ready_r;
  assign o_timing_ready = ports_ready_r;
  assign o_init_ready   = ports_ready_r && !init_busy;
  assign init_take      = i_init_valid && o_init_ready;

  assign static_read    = burst_static_t'(static_read_data);

  // Store the static fields at acceptance
  always_comb begin
    static_write_data.carrier      = i_burst.carrier;
    static_write_data.tag          = i_burst.tag;
    static_write_data.desc_index   = i_burst.desc_index;
    static_write_data.uw_length    = i_burst.uw_length;
    static_write_data.pilot_pitch  = i_burst.pilot_pitch;
    static_write_data.pilot_length = i_burst.pilot_length;
    static_write_data.data_symbols = i_burst.data_symbols;
    static_write_data.sample_count = i_burst.sample_count;
  end

  assign static_write = i_burst_valid;

  pbd_ram_1r1w #(
      .DEPTH(NUM_CONTEXTS),
      .WIDTH(STATIC_W)
  ) u_static_ram (
      .i_clk          (i_clk),
      .i_write        (static_write),
      .i_write_address(i_burst.ctx),
      .i_write_data   (static_write_data),
      .i_read         (state_read),
      .i_read_address (state_read_ctx),
      .o_read_data    (static_read_data)
  );

  pbd_ram_1r1w #(
      .DEPTH(NUM_CONTEXTS),
      .WIDTH(START_W)
  ) u_start_ram (
      .i_clk(i_clk),
      .i_write(init_take),
      .i_write_address(i_init.ctx),
      .i_write_data({
        i_init.start_sample, i_init.timing_fraction, i_init.frequency, i_init.phase, i_init.gain
      }),
      .i_read(state_read),
      .i_read_address(state_read_ctx),
      .o_read_data(start_read_data)
  );

  pbd_ram_1r1w #(
      .DEPTH(NUM_CONTEXTS),
      .WIDTH(PROGRESS_W)
  ) u_progress_ram (
      .i_clk          (i_clk),
      .i_write        (progress_write),
      .i_write_address(active_ctx_r),
      .i_write_data   (saved_r),
      .i_read         (state_read),
      .i_read_address (state_read_ctx),
      .o_read_data    (progress_read_data)
  );

  // Chunk scheduler
  pbd_symdp_sched u_sched (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .i_burst_valid         (i_burst_valid),
      .i_burst               (i_burst),
      .i_init                (init_take),
      .i_init_ctx            (i_init.ctx),
      .i_init_start_sample   (i_init.start_sample),
      .o_init_busy           (init_busy),
      .o_first_tail_valid    (first_tail_valid),
      .o_first_tail_ctx      (first_tail_ctx),
      .o_first_tail_need     (first_tail_need),
      .i_fill                (i_fill_valid && o_fill_ready),
      .i_fill_data           (i_fill),
      .i_aborted             (i_aborted),
      .o_llr_request_valid   (o_llr_request_valid),
      .i_llr_request_ready   (i_llr_request_ready),
      .o_llr_request         (o_llr_request),
      .i_llr_grant_valid     (i_llr_grant_valid),
      .i_llr_grant           (i_llr_grant),
      .i_chunk_done_valid    (i_chunk_done_valid),
      .i_chunk_done          (i_chunk_done),
      .i_track_saved_valid   (i_track_saved_valid),
      .i_track_saved         (i_track_saved),
      .i_demap_saved_valid   (i_demap_saved_valid),
      .i_demap_saved         (i_demap_saved),
      .o_pick_valid          (sched_pick_valid),
      .o_pick                (sched_pick),
      .o_pick_started        (sched_pick_started),
      .i_dispatch            (dispatch),
      .i_active_ctx          (active_ctx_r),
      .o_active_fill_count   (active_fill_count),
      .o_active_fill_complete(active_fill_complete),
      .o_active_abort        (active_abort),
      .i_save                (save),
      .i_save_ctx            (active_ctx_r),
      .i_save_need_count     (save_need_r),
      .i_save_burst_done     (saved_done_r),
      .i_relief_valid        (relief_valid),
      .i_relief_ctx          (relief_ctx_r),
      .i_relief_need         (relief_need_r),
      .o_abort_valid         (abort_valid),
      .o_abort_ctx           (abort_ctx),
      .o_abort_llr           (abort_llr),
      .i_abort_taken         (abort_taken),
      .o_any_owned           (any_owned)
  );

  // Sequence each chunk: load, set up, run, drain and save
  always_comb begin
    state_nxt      = state_r;
    state_read     = 1'b0;
    state_read_ctx = sched_pick;
    dispatch       = 1'b0;
    chunk_start    = 1'b0;
    phase_load     = 1'b0;
    flush          = 1'b0;
    save           = 1'b0;
    progress_write = 1'b0;
    release_push   = 1'b0;
    outcome_push   = 1'b0;
    abort_taken    = 1'b0;
    release_data   = '0;

    case (state_r)
      CHUNK_IDLE: begin
        if (abort_valid) begin
          state_read     = 1'b1;
          state_read_ctx = abort_ctx;
          state_nxt      = ABORT_WAIT;
        end else if (sched_pick_valid) begin
          state_read = 1'b1;
          dispatch   = 1'b1;
          state_nxt  = CHUNK_WAIT;
        end
      end
      CHUNK_WAIT:        state_nxt = CHUNK_LOAD;
      CHUNK_LOAD:        state_nxt = CHUNK_FIRST_AHEAD;
      CHUNK_FIRST_AHEAD: state_nxt = CHUNK_WORD;
      CHUNK_WORD:        state_nxt = CHUNK_OFFSET;
      CHUNK_OFFSET:      state_nxt = CHUNK_PRODUCT;

      // Start the reader and the generator while the phase is worked out, because the first
      // samples cannot arrive before the phase is loaded
      CHUNK_PRODUCT: begin
        chunk_start = 1'b1;
        state_nxt   = CHUNK_PRODUCT_WAIT;
      end
      CHUNK_PRODUCT_WAIT: state_nxt = CHUNK_PHASE;
      CHUNK_PHASE:        state_nxt = CHUNK_START;
      CHUNK_START: begin
        phase_load = 1'b1;
        state_nxt  = CHUNK_RUN;
      end
      CHUNK_RUN: begin
        if (generator_done) begin
          state_nxt = CHUNK_DRAIN;
        end
      end
      CHUNK_DRAIN: begin
        if (!reader_busy) begin
          flush     = 1'b1;
          state_nxt = CHUNK_NEXT;
        end
      end

      // Read the next closing block after a period that leaves the burst unfinished, then go on
      // with the last period or save
      CHUNK_NEXT: begin
        if (restart_follows) begin
          state_nxt = CHUNK_RESTART;
        end else if (!lookahead_r && !saved_done_r && !ahead_first_r && !through_r) begin
          state_nxt = CHUNK_AHEAD_SYMBOL;
        end else begin
          state_nxt = CHUNK_SAVE_COUNT;
        end
      end
      CHUNK_AHEAD_SYMBOL: state_nxt = CHUNK_WORD;

      // The restart after a look-ahead block was set up while the block was read
      CHUNK_RESTART: begin
        chunk_start = 1'b1;
        state_nxt   = CHUNK_START;
      end
      CHUNK_SAVE_COUNT: state_nxt = CHUNK_SAVE;
      CHUNK_SAVE: begin
        if (release_ready) begin
          save                     = 1'b1;
          progress_write           = 1'b1;
          release_push             = 1'b1;
          release_data.ctx         = active_ctx_r;
          release_data.word_limit  = saved_done_r ? '0 : (save_history_r >> 2);
          release_data.release_all = saved_done_r;
          state_nxt                = CHUNK_IDLE;
        end
      end
      ABORT_WAIT:       state_nxt = ABORT_LOAD;
      ABORT_LOAD:       state_nxt = ABORT_SEND;
      ABORT_SEND: begin
        if (release_ready && outcome_ready) begin
          release_push             = 1'b1;
          release_data.ctx         = abort_ctx_r;
          release_data.word_limit  = '0;
          release_data.release_all = 1'b1;
          outcome_push             = 1'b1;
          abort_taken              = 1'b1;
          state_nxt                = CHUNK_IDLE;
        end
      end
      default:          state_nxt = CHUNK_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r           <= CHUNK_IDLE;
      llr_abort_valid_r <= 1'b0;
    end else begin
      state_r           <= state_nxt;
      llr_abort_valid_r <= abort_taken && abort_llr_r;
    end
  end

  // A chunk that starts in the period before the last reads the closing block of the last period
  // first, then both periods in one pass, so that tracking can rotate them as they arrive
  assign ahead_first = (progress_r.next_segment != '0) && (progress_r.data_left > 14'(static_r.pilot_pitch))
      && (progress_r.data_left <= 14'({static_r.pilot_pitch, 1'b0}));

  // Set up the restart after a look-ahead block from the saved progress while the block is read
  assign restart_follows = lookahead_r && (ahead_first_r || resume_r);
  assign setup_symbol = prepare_r[0] ? saved_r.next_symbol : progress_r.next_symbol;
  assign setup_word = (state_r == CHUNK_WORD) || prepare_r[0];
  assign setup_offset = (state_r == CHUNK_OFFSET) || prepare_r[1];
  assign setup_phase = (state_r == CHUNK_PHASE) || prepare_r[PREPARE_STEPS-1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prepare_r  <= '0;
      prepared_r <= 1'b0;
    end else begin
      prepare_r <= {prepare_r[PREPARE_STEPS-2:0], (state_r == CHUNK_START) && restart_follows};
      if (prepare_r[PREPARE_STEPS-1]) begin
        prepared_r <= 1'b1;
      end else if (state_r == CHUNK_RESTART || state_r == CHUNK_IDLE) begin
        prepared_r <= 1'b0;
      end
    end
  end

  // Find the first sample of the filter history
  assign history_start = {1'b0, start_r.start_sample} + {setup_symbol, 1'b0} - 17'(HISTORY_MARGIN);

  // Capture the burst state and set up the chunk
  always_ff @(posedge i_clk) begin
    if (dispatch) begin
      active_ctx_r     <= sched_pick;
      active_started_r <= sched_pick_started;
      active_relief_r  <= tail_relief_r[sched_pick];
    end
    if (state_r == CHUNK_IDLE && abort_valid) begin
      abort_ctx_r <= abort_ctx;
      abort_llr_r <= abort_llr;
    end

    if (!i_rst_n) begin
      lookahead_r   <= 1'b0;
      ahead_first_r <= 1'b0;
    end else begin
      if (state_r == CHUNK_AHEAD_SYMBOL || (state_r == CHUNK_FIRST_AHEAD && ahead_first)) begin
        lookahead_r <= 1'b1;
      end else if (state_r == CHUNK_NEXT || state_r == CHUNK_IDLE) begin
        lookahead_r <= 1'b0;
      end
      if (state_r == CHUNK_FIRST_AHEAD) begin
        ahead_first_r <= ahead_first;
      end else if (state_r == CHUNK_IDLE) begin
        ahead_first_r <= 1'b0;
      end
    end
    if (state_r == CHUNK_FIRST_AHEAD && ahead_first) begin
      progress_r.next_symbol <= progress_r.next_symbol + 16'(progress_r.data_left)
          + 16'(static_r.pilot_length);
    end

    // The first chunk of a burst of two periods reads the UW alone and ends with the closing
    // block of the first period, so that the last chunk reads the second block first
    if (state_r == CHUNK_FIRST_AHEAD) begin
      uw_alone_r <= (progress_r.next_segment == '0)
          && (progress_r.data_left > 14'(static_r.pilot_pitch))
          && (progress_r.data_left <= 14'({static_r.pilot_pitch, 1'b0}));
    end

    // Set up the look-ahead pass at the block, and the last period after it, from the saved state
    if (state_r == CHUNK_AHEAD_SYMBOL) begin
      progress_r             <= saved_r;
      progress_r.next_symbol <= saved_r.next_symbol + 16'(save_data_r);
    end
    if (state_r == CHUNK_NEXT && lookahead_r && (resume_r || ahead_first_r)) begin
      progress_r <= saved_r;
    end

    if (state_r == CHUNK_LOAD) begin
      static_r <= burst_static_t'(static_read_data);
      start_r  <= burst_start_t'(start_read_data);
      if (active_started_r) begin
        progress_r <= burst_progress_t'(progress_read_data);
      end else begin
        progress_r.next_symbol  <= '0;
        progress_r.next_segment <= '0;
        progress_r.data_left    <= static_read.data_symbols;
        progress_r.offset       <= '0;
      end
    end

    // First word of the filter history and the nominal position. A burst found at the first lag
    // can start up to one sample before the window, so its history is cut at the first stored
    // sample, which still holds the 11 samples that the filter and interpolator need.
    if (setup_word) begin
      history_r <= history_start[16] ? '0 : history_start[15:0];
      position_r <= {start_r.start_sample, start_r.timing_fraction, 8'd0}
          + {setup_symbol[14:0], 17'd0};
    end

    // Phase of the first sample read
    if (setup_offset) begin
      first_word_r <= history_r >> 2;
      phase_offset_r <= $signed(
          {1'b0, history_r[15:2], 2'b00}
      ) - $signed(
          {1'b0, start_r.start_sample}
      );
      filter_first_r <= {history_r[15:2], 2'b00} - 16'(MF_UNIQUE_TAPS - 1);
    end

    if (setup_phase) begin
      phase_start_r <= {start_r.phase, 8'd0} + phase_product[PHASE_W-1:0];
    end
  end

  pbd_symdp_mult #(
      .A_W(24),
      .B_W(17)
  ) u_phase_mult (
      .i_clk    (i_clk),
      .i_a      (start_r.frequency),
      .i_b      (phase_offset_r),
      .o_product(phase_product)
  );

  // Work out the release point and the next period's words
  always_ff @(posedge i_clk) begin
    if (generator_done && !lookahead_r) begin
      saved_r      <= generator_progress;
      saved_done_r <= generator_burst_done;
      resume_r     <= reader_resume;
      through_r    <= reader_through;
    end else if (state_r == CHUNK_FIRST_AHEAD) begin
      saved_r <= progress_r;
    end

  end

  // Follow the saved progress with the release point and the words that the next chunk waits
  // for, the end of its second period or of its first when that is the last. The chunk is saved
  // no earlier than three cycles after the progress settles.
  always_ff @(posedge i_clk) begin
    save_data_r    <= (saved_r.data_left > 14'(static_r.pilot_pitch)) ? static_r.pilot_pitch : 9'(saved_r.data_left);
    save_rest_r    <= (saved_r.data_left > 14'(static_r.pilot_pitch)) ?
        saved_r.data_left - 14'(static_r.pilot_pitch) : '0;
    save_history_r <= start_r.start_sample - 16'(HISTORY_MARGIN) + (saved_r.next_symbol << 1);
    save_symbol_r <= saved_r.next_symbol;

    save_end_r <= save_symbol_r + 16'(save_data_r) + 16'(static_r.pilot_length) - 16'd1;
    if (save_rest_r == '0) begin
      save_second_r <= '0;
    end else if (save_rest_r > 14'(static_r.pilot_pitch)) begin
      save_second_r <= 16'(static_r.pilot_pitch) + 16'(static_r.pilot_length);
    end else begin
      save_second_r <= 16'(save_rest_r) + 16'(static_r.pilot_length);
    end
    save_base_r <= 17'(start_r.start_sample) + 17'(NEED_MARGIN);

    save_need_r <= 16'(save_base_r + {16'(save_end_r + save_second_r), 1'b0});

    // Mark a need that ends the burst's last segment, with the steps that its offset takes
    save_delay_r <= timing_delay(static_r.pilot_pitch, static_r.pilot_length);
    save_last_next_r <= !saved_done_r && (save_rest_r <= 14'(static_r.pilot_pitch));
    save_first_step_r <= saved_r.next_segment >= SEGMENT_W'(save_delay_r);
    save_second_step_r <= (save_rest_r != '0)
        && (saved_r.next_segment + 1'b1 >= SEGMENT_W'(save_delay_r));
  end

  // Keep what the exact need of a burst's last segment takes until its steps are stored. A first
  // chunk that ends its burst starts from offset 0 and takes no step.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tail_pending_r <= '0;
      for (int c = 0; c < NUM_CONTEXTS; c++) begin
        tail_relief_r[c]     <= '0;
        tail_generation_r[c] <= '0;
      end
    end else begin
      if (relief_valid && relief_final_r) begin
        tail_pending_r[relief_ctx_r] <= 1'b0;
      end
      if (relief_valid && !(dispatch && sched_pick == relief_ctx_r)) begin
        tail_relief_r[relief_ctx_r] <= relief_r;
      end
      if (dispatch) begin
        tail_pending_r[sched_pick] <= 1'b0;
      end
      if (save) begin
        tail_pending_r[active_ctx_r]    <= save_last_next_r;
        tail_relief_r[active_ctx_r]     <= '0;
        tail_generation_r[active_ctx_r] <= tail_generation_r[active_ctx_r] + 1'b1;
      end
      if (first_tail_valid) begin
        tail_pending_r[first_tail_ctx]    <= 1'b1;
        tail_relief_r[first_tail_ctx]     <= '0;
        tail_generation_r[first_tail_ctx] <= tail_generation_r[first_tail_ctx] + 1'b1;
      end
      if (i_burst_valid) begin
        tail_pending_r[i_burst.ctx] <= 1'b0;
        tail_relief_r[i_burst.ctx]  <= '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (init_take) begin
      tail_fraction_r[i_init.ctx] <= i_init.timing_fraction;
    end
    if (first_tail_valid) begin
      tail_first_step_r[first_tail_ctx]  <= 1'b0;
      tail_second_step_r[first_tail_ctx] <= 1'b0;
      tail_slot_r[first_tail_ctx]        <= TIMING_SLOT_W'(1);
      tail_offset_r[first_tail_ctx]      <= '0;
      tail_need_r[first_tail_ctx]        <= first_tail_need;
    end
    if (save) begin
      tail_first_step_r[active_ctx_r]  <= save_first_step_r;
      tail_second_step_r[active_ctx_r] <= save_second_step_r;
      tail_slot_r[active_ctx_r]        <= saved_r.next_segment[TIMING_SLOT_W-1:0];
      tail_offset_r[active_ctx_r]      <= saved_r.offset;
      tail_need_r[active_ctx_r]        <= save_need_r;
    end
  end

  // Visit one pending context a cycle. A step still on its way counts as the largest step, so
  // the need is lowered at once by what that bound allows, and exactly once the step is stored.
  assign tail_next_slot = tail_slot_r[tail_pointer_r] + 1'b1;
  assign tail_pick = tail_pending_r[tail_pointer_r];
  assign tail_stored =
      (!tail_first_step_r[tail_pointer_r] || step_valid_r[tail_pointer_r][tail_slot_r[tail_pointer_r]])
      && (!tail_second_step_r[tail_pointer_r] || step_valid_r[tail_pointer_r][tail_next_slot]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tail_pointer_r <= '0;
      tail_valid_r   <= '0;
      relief_valid_r <= 1'b0;
    end else begin
      tail_pointer_r <= tail_pointer_r + 1'b1;
      tail_valid_r   <= {tail_valid_r[TAIL_STAGES-2:0], tail_pick};
      relief_valid_r <= tail_valid_r[TAIL_STAGES-1];
    end
    tail_ctx_r[0] <= tail_pointer_r;
    tail_generation_stage_r[0] <= tail_generation_r[tail_pointer_r];
    tail_final_r <= {tail_final_r[TAIL_STAGES-2:0], tail_stored};
    for (int stage = 1; stage < TAIL_STAGES; stage++) begin
      tail_ctx_r[stage] <= tail_ctx_r[stage-1];
      tail_generation_stage_r[stage] <= tail_generation_stage_r[stage-1];
    end

    // Read the saved offset and the steps of the last two periods
    tail_offset_stage_r[0] <= tail_offset_r[tail_pointer_r];
    if (!tail_first_step_r[tail_pointer_r]) begin
      tail_step_r[0] <= '0;
    end else if (step_valid_r[tail_pointer_r][tail_slot_r[tail_pointer_r]]) begin
      tail_step_r[0] <= step_r[tail_pointer_r][tail_slot_r[tail_pointer_r]];
    end else begin
      tail_step_r[0] <= STEP_MAX;
    end
    if (!tail_second_step_r[tail_pointer_r]) begin
      tail_step_r[1] <= '0;
    end else if (step_valid_r[tail_pointer_r][tail_next_slot]) begin
      tail_step_r[1] <= step_r[tail_pointer_r][tail_next_slot];
    end else begin
      tail_step_r[1] <= STEP_MAX;
    end

    // Apply the steps as the generator does, one a stage
    tail_offset_stage_r[1] <= limit_offset(
        (OFFSET_W + 1)'(tail_offset_stage_r[0]) + (OFFSET_W + 1)'(tail_step_r[0])
    );
    tail_second_r <= tail_step_r[1];
    tail_offset_stage_r[2] <= limit_offset(
        (OFFSET_W + 1)'(tail_offset_stage_r[1]) + (OFFSET_W + 1)'(tail_second_r)
    );

    // Add the timing fraction and lower the need by the samples that the fixed bound leaves unused
    tail_sum_r <= (OFFSET_W + 1)'({tail_fraction_r[tail_ctx_r[2]], 8'd0})
        + (OFFSET_W + 1)'(tail_offset_stage_r[2]);
    tail_relief_stage_r <= 2'(TAIL_MARGIN - EXACT_MARGIN) - 2'(tail_sum_r[OFFSET_W:16]);
    relief_ctx_r <= tail_ctx_r[TAIL_STAGES-1];
    relief_generation_r <= tail_generation_stage_r[TAIL_STAGES-1];
    relief_final_r <= tail_final_r[TAIL_STAGES-1];
    relief_r <= tail_relief_stage_r;
    relief_need_r <= tail_need_r[tail_ctx_r[TAIL_STAGES-1]] - 16'(tail_relief_stage_r);
  end

  // Drop a result whose burst was dispatched, replaced or given a new need since its pick
  assign relief_valid = relief_valid_r && tail_pending_r[relief_ctx_r]
      && (tail_generation_r[relief_ctx_r] == relief_generation_r);

  // Keep timing steps until their segment starts
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < NUM_CONTEXTS; c++) begin
        step_valid_r[c] <= '0;
      end
    end else begin
      if (step_take) begin
        step_valid_r[active_ctx_r][step_slot] <= 1'b0;
      end
      if (init_take) begin
        step_valid_r[i_init.ctx] <= '0;
      end
      if (i_timing_valid && o_timing_ready) begin
        step_valid_r[i_timing.ctx][i_timing.period[TIMING_SLOT_W-1:0]] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_timing_valid && o_timing_ready) begin
      step_r[i_timing.ctx][i_timing.period[TIMING_SLOT_W-1:0]] <= i_timing.step;
    end
    for (int slot = 0; slot < TIMING_SLOTS; slot++) begin
      active_step_valid_r[slot] <= step_valid_r[active_ctx_r][slot]
          && !(step_take && step_slot == TIMING_SLOT_W'(slot));
      active_step_r[slot] <= step_r[active_ctx_r][slot];
    end
  end

  // Read the pages
  pbd_symdp_reader u_reader (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_flush        (flush),
      .i_start        (chunk_start),
      .i_lookahead    (lookahead_r),
      .i_straight     (ahead_first_r && !lookahead_r),
      .i_uw_alone     (uw_alone_r && !lookahead_r),
      .i_ctx          (active_ctx_r),
      .i_start_sample (start_r.start_sample),
      .i_first_word   (first_word_r),
      .i_first_symbol (progress_r.next_symbol),
      .i_first_segment(progress_r.next_segment),
      .i_data_left    (progress_r.data_left),
      .i_uw_length    (static_r.uw_length),
      .i_pilot_pitch  (static_r.pilot_pitch),
      .i_pilot_length (static_r.pilot_length),
      .i_phase_load   (phase_load),
      .i_phase        (phase_start_r),
      .i_frequency    (start_r.frequency),
      .i_fill_count   (active_fill_count),
      .i_fill_complete(active_fill_complete),
      .i_abort        (active_abort),
      .i_tail_relief  (active_relief_r),
      .o_read_valid   (o_read_valid),
      .i_read_ready   (i_read_ready),
      .o_read         (o_read),
      .i_data_valid   (i_data_valid),
      .i_data         (i_data),
      .o_head_segment (head_segment),
      .o_end_valid    (end_valid),
      .o_end_segment  (end_segment),
      .o_resume       (reader_resume),
      .o_through      (reader_through),
      .i_sample_limit (sample_limit),
      .o_pair_valid   (pair_valid),
      .o_pair         (pair),
      .o_pair_phase   (pair_phase),
      .o_busy         (reader_busy)
  );

  // Lane 0 carries valid and tag for both lanes of the pair and of the interpolators
  /* verilator lint_off PINCONNECTEMPTY */

  // Derotate both samples of the pair
  for (genvar lane = 0; lane < 2; lane++) begin : g_derotate
    pbd_symdp_rotate #(
        .IN_W (SAMPLE_W),
        .TAG_W(1)
    ) u_rotate (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_flush(flush),
        .i_valid(pair_valid),
        .i_real (pair[lane].i),
        .i_imag (pair[lane].q),
        .i_phase(pair_phase[lane]),
        .i_tag  (1'b0),
        .o_valid(rotated_valid[lane]),
        .o_real (rotated_real[lane]),
        .o_imag (rotated_imag[lane]),
        .o_tag  ()
    );
  end

  // Matched filter
  pbd_symdp_mf u_mf (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_mf_taps(i_mf_taps),
      .i_flush  (flush),
      .i_valid  (rotated_valid[0]),
      .i_real   (rotated_real),
      .i_imag   (rotated_imag),
      .o_valid  (filter_valid),
      .o_real   (filter_real),
      .o_imag   (filter_imag)
  );

  // Symbol positions
  assign issue_allowed = (32'(in_flight_r) + 32'(queue_count)) < OUTPUT_DEPTH - 2;

  pbd_symdp_symgen u_symgen (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_flush        (flush),
      .i_start        (chunk_start),
      .i_lookahead    (lookahead_r),
      .i_two_steps    (lookahead_r && ahead_first_r),
      .i_close        (!resume_r && !ahead_first_r),
      .i_ctx          (active_ctx_r),
      .i_position     (position_r),
      .i_offset       (progress_r.offset),
      .i_first_symbol (progress_r.next_symbol),
      .i_first_segment(progress_r.next_segment),
      .i_data_left    (progress_r.data_left),
      .i_uw_length    (static_r.uw_length),
      .i_pilot_pitch  (static_r.pilot_pitch),
      .i_pilot_length (static_r.pilot_length),
      .i_filter_first (filter_first_r),
      .i_step_valid   (active_step_valid_r),
      .i_step         (active_step_r),
      .o_step_take    (step_take),
      .o_step_slot    (step_slot),
      .i_head_segment (head_segment),
      .i_end_valid    (end_valid),
      .i_end_segment  (end_segment),
      .i_through      (reader_through),
      .i_filter_valid (filter_valid),
      .i_filter_real  (filter_real),
      .i_filter_imag  (filter_imag),
      .o_sample_limit (sample_limit),
      .i_issue_allowed(issue_allowed),
      .o_issue        (issue),
      .o_real         (window_real),
      .o_imag         (window_imag),
      .o_mu           (mu),
      .o_tag          (issue_tag),
      .o_done         (generator_done),
      .o_progress     (generator_progress),
      .o_burst_done   (generator_burst_done)
  );

  // Interpolate the symbol and the half-symbol sample
  pbd_symdp_farrow #(
      .TAG_W(TAG_W)
  ) u_symbol_real (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (issue),
      .i_before(window_real[1]),
      .i_base  (window_real[2]),
      .i_next  (window_real[3]),
      .i_after (window_real[4]),
      .i_mu    (mu),
      .i_gain  (start_r.gain),
      .i_tag   (issue_tag),
      .o_valid (interp_valid),
      .o_value (symbol_real),
      .o_tag   (interp_tag)
  );

  pbd_symdp_farrow #(
      .TAG_W(1)
  ) u_symbol_imag (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (issue),
      .i_before(window_imag[1]),
      .i_base  (window_imag[2]),
      .i_next  (window_imag[3]),
      .i_after (window_imag[4]),
      .i_mu    (mu),
      .i_gain  (start_r.gain),
      .i_tag   (1'b0),
      .o_valid (),
      .o_value (symbol_imag),
      .o_tag   ()
  );

  pbd_symdp_farrow #(
      .TAG_W(1)
  ) u_half_real (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (issue),
      .i_before(window_real[0]),
      .i_base  (window_real[1]),
      .i_next  (window_real[2]),
      .i_after (window_real[3]),
      .i_mu    (mu),
      .i_gain  (start_r.gain),
      .i_tag   (1'b0),
      .o_valid (),
      .o_value (half_real),
      .o_tag   ()
  );

  pbd_symdp_farrow #(
      .TAG_W(1)
  ) u_half_imag (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (issue),
      .i_before(window_imag[0]),
      .i_base  (window_imag[1]),
      .i_next  (window_imag[2]),
      .i_after (window_imag[3]),
      .i_mu    (mu),
      .i_gain  (start_r.gain),
      .i_tag   (1'b0),
      .o_valid (),
      .o_value (half_imag),
      .o_tag   ()
  );

  /* verilator lint_on PINCONNECTEMPTY */

  // Queue the symbols with credit for those still in the interpolators
  always_comb begin
    interp_beat.ctx        = interp_tag.ctx;
    interp_beat.kind       = interp_tag.kind;
    interp_beat.symbol.i   = symbol_real;
    interp_beat.symbol.q   = symbol_imag;
    interp_beat.half.i     = half_real;
    interp_beat.half.q     = half_imag;
    interp_beat.chunk_last = interp_tag.chunk_last;
    interp_beat.burst_last = interp_tag.burst_last;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_flight_r <= '0;
    end else begin
      in_flight_r <= in_flight_r + OUTPUT_COUNT_W'(issue) - OUTPUT_COUNT_W'(interp_valid);
    end
  end

  pbd_fifo #(
      .WIDTH(BEAT_W),
      .DEPTH(OUTPUT_DEPTH)
  ) u_symbol_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_valid(interp_valid),
      .o_ready(queue_ready),
      .i_data (interp_beat),
      .o_valid(queue_valid),
      .i_ready(out_ready),
      .o_data (queue_data),
      .o_count(queue_count)
  );

  pbd_symdp_outreg #(
      .WIDTH(BEAT_W)
  ) u_symbol_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(queue_valid),
      .o_ready(out_ready),
      .i_data (queue_data),
      .o_valid(o_symbol_valid),
      .i_ready(i_symbol_ready),
      .o_data (o_symbol)
  );

  // Releases and overrun outcomes
  pbd_symdp_outreg #(
      .WIDTH($bits(pool_release_t))
  ) u_release_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(release_push),
      .o_ready(release_ready),
      .i_data (release_data),
      .o_valid(o_release_valid),
      .i_ready(i_release_ready),
      .o_data (o_release)
  );

  always_comb begin
    outcome_data.ctx        = abort_ctx_r;
    outcome_data.has_ctx    = 1'b1;
    outcome_data.status     = STATUS_OVERRUN;
    outcome_data.desc_type  = DESC_BURST;
    outcome_data.carrier    = static_read.carrier;
    outcome_data.tag        = static_read.tag;
    outcome_data.desc_index = static_read.desc_index;
  end

  pbd_symdp_outreg #(
      .WIDTH($bits(outcome_t))
  ) u_outcome_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(outcome_push),
      .o_ready(outcome_ready),
      .i_data (outcome_data),
      .o_valid(o_outcome_valid),
      .i_ready(i_outcome_ready),
      .o_data (o_outcome)
  );

  assign o_llr_abort_valid = llr_abort_valid_r;
  assign o_llr_abort = abort_ctx_r;
  assign o_idle = (state_r == CHUNK_IDLE) && !any_owned && !queue_valid && !o_symbol_valid
      && (in_flight_r == '0) && !o_release_valid && !o_outcome_valid;
  assign o_debug_state = 8'(state_r);

`ifndef SYNTHESIS
  a_symbol_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_symbol_valid && !i_symbol_ready |=> o_symbol_valid && $stable(
      o_symbol
  ));

  a_no_queue_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) interp_valid |-> queue_ready);

  a_no_output_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_symbol_valid && !o_release_valid && !o_outcome_valid
      && !o_read_valid && !o_llr_request_valid);

  // A look-ahead pass follows only a period that leaves its burst unfinished
  a_lookahead_before_burst_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == CHUNK_AHEAD_SYMBOL |-> !saved_done_r);

  a_restart_prepared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == CHUNK_RESTART |-> prepared_r);

  a_lookahead_no_dispatch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lookahead_r |-> !dispatch && !save);

  // The release point and the next need follow the saved progress three cycles late
  a_save_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == CHUNK_SAVE |-> $past(
      saved_r, 3
  ) == saved_r);

  a_flush_only_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flush |-> !reader_busy);

  // A symbol uses samples up to m + 10, and every one of them must be stored already
  a_symbol_samples_stored :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    u_symgen.cand_issue |-> active_fill_complete
        || (32'(u_symgen.cand_sample) + 32'(EXACT_MARGIN) < 32'(active_fill_count)));
`endif

endmodule

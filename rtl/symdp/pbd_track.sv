// Symbol tracking

module pbd_track
  import pbd_pkg::*;
  import pbd_symdp_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Burst acceptance and configuration
    input logic                                           i_burst_valid,
    // Only the burst layout is used, and the 16APSK angle decisions need no ring tables
    /* verilator lint_off UNUSEDSIGNAL */
    input burst_t                                         i_burst,
    input logic   [ UW_ENTRIES-1:0][2*UW_MAX_SYMBOLS-1:0] i_uw_symbols,
    input logic   [            7:0]                       i_gardner_gain,
    input logic   [            7:0]                       i_dd_gain,
    input logic   [APSK_TABLES-1:0][                15:0] i_apsk_ratio,
    input logic   [APSK_TABLES-1:0][                63:0] i_apsk_labels,
    /* verilator lint_on UNUSEDSIGNAL */

    // Symbols from the datapath
    input  logic         i_symbol_valid,
    output logic         o_symbol_ready,
    input  symbol_beat_t i_symbol,

    // Timing corrections back to the datapath
    output logic           o_timing_valid,
    input  logic           i_timing_ready,
    output timing_update_t o_timing,

    // Phase-corrected symbols toward the demapper
    output logic         o_symbol_valid,
    input  logic         i_symbol_ready,
    output symbol_beat_t o_symbol,

    // Chunk saved, for the datapath
    output logic o_saved_valid,
    output ctx_t o_saved,

    output logic       o_idle,
    output logic [7:0] o_debug_state
);

  localparam int STATIC_W = $bits(track_static_t);
  localparam int PROGRESS_W = $bits(track_progress_t);
  localparam int LINE_STATE_W = $bits(line_t);

  typedef enum logic [2:0] {
    INPUT_IDLE,
    INPUT_WAIT,
    INPUT_LOAD,
    INPUT_RUN,
    INPUT_SAVE
  } input_state_e;

  input_state_e state_r, state_nxt;

  // Input buffer, so that the ready toward the datapath comes from a register
  logic beat_valid;
  symbol_beat_t beat;
  logic [1:0] input_count;
  logic [SYMBOL_INDEX_W-1:0] uw_last_r;

  // Per-burst memories
  track_static_t static_write_data;
  logic [STATIC_W-1:0] static_read_data;
  logic [PROGRESS_W-1:0] progress_read_data;
  logic [LINE_STATE_W-1:0] line_read_data;
  // Each field of the loaded state is used at its own time
  /* verilator lint_off UNUSEDSIGNAL */
  track_static_t static_read;
  track_progress_t progress_read;
  logic state_read;
  logic [NUM_CONTEXTS-1:0] started_r;
  logic progress_write;
  track_progress_t progress_write_data;
  logic line_save_valid;
  ctx_t line_save_ctx;
  line_t line_save;

  // Running chunk
  ctx_t ctx_r;
  track_static_t static_r;
  /* verilator lint_on UNUSEDSIGNAL */
  line_t loaded_line_r;
  logic started_now_r;
  logic [2*UW_MAX_SYMBOLS-1:0] uw_bits_r;
  logic [SEGMENT_W-1:0] segment_r;
  logic [SEGMENT_W-1:0] absorbed_r;
  logic [SEGMENT_W-1:0] block_index;
  logic [SYMBOL_INDEX_W-1:0] symbol_r;
  logic [SYMBOL_INDEX_W-1:0] segment_first_r;
  logic [HALF_INDEX_W:0] index_r;
  logic [RING_W:0] write_pointer_r;
  logic [RING_W:0] read_pointer;
  logic [RING_W-1:0] segment_start_r;
  logic ring_space;
  logic segment_first_flag_r;
  logic [3:0] pilot_count_r;
  logic segment_absorb_r;
  logic first_job_r;
  held_segment_t held_r;

  // Look-ahead blocks. One at the start of a chunk belongs to the period after the next and
  // releases the next two periods before their symbols arrive. One inside a chunk is followed by
  // the burst's last period, which it releases with the held period.
  logic ahead;
  logic ahead_first;
  logic ahead_resume;
  logic uw_resume;
  logic prereleased_r;
  logic uw_alone_r;
  logic one_period_r;
  logic [HALF_INDEX_W:0] first_count_r;
  logic [HALF_INDEX_W:0] release_count_r;
  logic mark_r;
  buffered_t last_entry_r;
  logic [RING_W-1:0] frontier_r;

  // Layout walk at the next block to take in
  logic [SYMBOL_INDEX_W:0] centre_before_r;
  gains_walk_t walk_r;
  gains_walk_t load_walk;
  logic commit;

  // Beat decode
  logic take;
  logic keep;
  logic is_last;
  logic segment_last;
  logic lookahead_last;
  logic chunk_end;
  logic uw_closes;
  logic first_pilot;
  logic can_take;

  // Block correlation
  logic term_valid_r;
  logic term_first_r;
  logic signed [CORR_W-1:0] term_real_r;
  logic signed [CORR_W-1:0] term_imag_r;
  logic signed [CORR_W-1:0] corr_real_r;
  logic signed [CORR_W-1:0] corr_imag_r;
  logic [1:0] last_d_r;
  logic lookahead_d_r[2];
  logic ahead_first_d_r[2];
  logic ahead_resume_d_r[2];
  logic uw_resume_d_r[2];
  logic own_last_d_r[2];
  logic job_chunk_last_d_r[2];
  logic is_uw_d_r[2];
  logic [HALF_INDEX_W:0] count_d_r[2];
  logic [RING_W-1:0] start_d_r[2];
  logic [SYMBOL_INDEX_W-1:0] first_d_r[2];
  ctx_t ctx_d_r[2];

  // Smoother gains
  logic gains_valid;
  gains_entry_t gains_entry;

  // Jobs toward the phase estimator, of which the gains and the centre of the newest block are
  // filled in at the hand-over
  typedef struct packed {
    close_job_t job;
    logic gains;
    logic distance_count;
  } built_job_t;

  localparam int JOBS = 8;

  logic segment_absorb;
  logic absorb_d_r[2];
  logic load_state_d_r[2];
  logic [RING_W-1:0] pointer_d_r[2];
  logic [SYMBOL_INDEX_W-1:0] symbol_d_r[2];
  built_job_t job_built;
  held_segment_t own_segment;
  logic job_valid;
  logic [$bits(built_job_t)-1:0] job_data;
  built_job_t job_head;
  logic [$clog2(JOBS+1)-1:0] job_count;
  logic job_room;
  close_job_t job_out;
  logic job_go;
  logic job_ready;
  logic estimate_valid;
  logic estimate_ready;
  readout_t estimate;
  logic refine_busy;
  logic readout_valid;
  logic readout_ready;
  readout_t readout;
  logic readout_busy;
  logic gardner_room;
  logic write_valid_r;
  logic [RING_W-1:0] write_address_r;
  buffered_t write_data;
  logic closer_idle;
  logic save_ready;

  assign static_read   = track_static_t'(static_read_data);
  assign progress_read = track_progress_t'(progress_read_data);

  // Per-burst static fields at acceptance
  always_comb begin
    static_write_data.uw_index     = i_burst.uw_index;
    static_write_data.uw_length    = i_burst.uw_length;
    static_write_data.pilot_length = i_burst.pilot_length;
    static_write_data.pilot_blocks = i_burst.pilot_blocks;
    static_write_data.pilot_pitch  = i_burst.pilot_pitch;
    static_write_data.data_symbols = i_burst.data_symbols;
    static_write_data.modulation   = i_burst.modulation;
  end

  pbd_ram_1r1w #(
      .DEPTH(NUM_CONTEXTS),
      .WIDTH(STATIC_W)
  ) u_static_ram (
      .i_clk          (i_clk),
      .i_write        (i_burst_valid),
      .i_write_address(i_burst.ctx),
      .i_write_data   (static_write_data),
      .i_read         (state_read),
      .i_read_address (beat.ctx),
      .o_read_data    (static_read_data)
  );

  pbd_ram_1r1w #(
      .DEPTH(NUM_CONTEXTS),
      .WIDTH(PROGRESS_W)
  ) u_progress_ram (
      .i_clk          (i_clk),
      .i_write        (progress_write),
      .i_write_address(ctx_r),
      .i_write_data   (progress_write_data),
      .i_read         (state_read),
      .i_read_address (beat.ctx),
      .o_read_data    (progress_read_data)
  );

  pbd_ram_1r1w #(
      .DEPTH(NUM_CONTEXTS),
      .WIDTH(LINE_STATE_W)
  ) u_line_ram (
      .i_clk          (i_clk),
      .i_write        (line_save_valid),
      .i_write_address(line_save_ctx),
      .i_write_data   (line_save),
      .i_read         (state_read),
      .i_read_address (beat.ctx),
      .o_read_data    (line_read_data)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r <= '0;
    end else begin
      if (progress_write) begin
        started_r[ctx_r] <= 1'b1;
      end
      if (i_burst_valid) begin
        started_r[i_burst.ctx] <= 1'b0;
      end
    end
  end

  // Load the burst state at the first symbol of each chunk and save it after the last job
  assign save_ready = (job_count == '0) && (last_d_r == '0);

  always_comb begin
    state_nxt      = state_r;
    state_read     = 1'b0;
    progress_write = 1'b0;
    case (state_r)
      INPUT_IDLE: begin
        if (beat_valid) begin
          state_read = 1'b1;
          state_nxt  = INPUT_WAIT;
        end
      end
      INPUT_WAIT: state_nxt = INPUT_LOAD;
      INPUT_LOAD: state_nxt = INPUT_RUN;
      INPUT_RUN: begin
        if (take && chunk_end) begin
          state_nxt = INPUT_SAVE;
        end
      end
      INPUT_SAVE: begin
        if (save_ready) begin
          progress_write = 1'b1;
          state_nxt      = INPUT_IDLE;
        end
      end
      default:    state_nxt = INPUT_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= INPUT_IDLE;
    end else begin
      state_r <= state_nxt;
    end
  end

  always_comb begin
    progress_write_data.segment     = segment_r;
    progress_write_data.next_symbol = symbol_r;
    progress_write_data.absorbed    = absorbed_r;
    progress_write_data.centre      = centre_before_r;
    progress_write_data.walk        = walk_r;
  end

  pbd_fifo #(
      .WIDTH($bits(symbol_beat_t)),
      .DEPTH(2)
  ) u_input (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_valid(i_symbol_valid),
      .o_ready(o_symbol_ready),
      .i_data (i_symbol),
      .o_valid(beat_valid),
      .i_ready(take),
      .o_data (beat),
      .o_count(input_count)
  );

  // Decide whether the beat can go in
  assign ahead = beat.kind == SYM_AHEAD;
  assign ahead_first = ahead && first_job_r;
  assign segment_last = !ahead && ((beat.kind == SYM_UW) ? (symbol_r == uw_last_r)
      : ((beat.kind == SYM_PILOT) && (pilot_count_r == static_r.pilot_length - 1'b1)));
  assign lookahead_last = ahead && (pilot_count_r == static_r.pilot_length - 1'b1);
  assign ahead_resume = lookahead_last && !first_job_r && !beat.chunk_last;
  assign uw_resume = ahead_resume && one_period_r;
  assign is_last = segment_last || lookahead_last;
  assign chunk_end = is_last && beat.chunk_last;

  // The UW releases itself, so a chunk that holds it alone is ended on its last symbol as it is
  // written. A moved chunk end could come after the readout had passed that entry.
  assign uw_closes = (beat.kind == SYM_UW) && segment_last && uw_alone_r;
  assign first_pilot = (beat.kind == SYM_PILOT || ahead) && (pilot_count_r == '0);
  assign ring_space = (write_pointer_r - read_pointer) < (RING_W + 1)'(1 << RING_W);
  assign job_room = (32'(job_count) + 32'(last_d_r[0]) + 32'(last_d_r[1])) < JOBS;
  assign can_take = (state_r == INPUT_RUN) && ring_space && gardner_room && !(is_last && !job_room);
  assign take = beat_valid && can_take;
  assign keep = take && !ahead;

  // Track position within the chunk
  always_ff @(posedge i_clk) begin
    if (state_r == INPUT_IDLE && beat_valid) begin
      ctx_r <= beat.ctx;
      started_now_r <= started_r[beat.ctx];
    end
    if (state_r == INPUT_LOAD) begin
      static_r      <= track_static_t'(static_read_data);
      uw_last_r     <= SYMBOL_INDEX_W'(static_read.uw_length) - 1'b1;
      uw_bits_r     <= i_uw_symbols[static_read.uw_index];
      loaded_line_r <= line_t'(line_read_data);
      if (started_now_r) begin
        segment_r <= progress_read.segment;
        symbol_r  <= progress_read.next_symbol;
      end else begin
        segment_r <= '0;
        symbol_r  <= '0;
      end
      segment_first_flag_r <= 1'b1;
      pilot_count_r <= '0;
      index_r <= '0;
      first_job_r <= 1'b1;

      // Find a first chunk that holds the UW alone, and the length of a burst's only period
      one_period_r <= static_read.data_symbols <= 14'(static_read.pilot_pitch);
      uw_alone_r <= !started_now_r && (static_read.data_symbols > 14'(static_read.pilot_pitch))
          && (static_read.data_symbols <= 14'({static_read.pilot_pitch, 1'b0}));
      first_count_r <= (HALF_INDEX_W + 1)'(static_read.data_symbols)
          + (HALF_INDEX_W + 1)'(static_read.pilot_length);
    end else if (take) begin
      if (keep) begin
        symbol_r <= symbol_r + 1'b1;
      end
      if (beat.kind == SYM_UW) begin
        uw_bits_r <= uw_bits_r >> 2;
      end
      if (segment_first_flag_r) begin
        segment_first_r <= symbol_r;
      end
      if (is_last) begin
        segment_first_flag_r <= 1'b1;
        pilot_count_r        <= '0;
        index_r              <= '0;
      end else begin
        segment_first_flag_r <= 1'b0;
        index_r              <= index_r + 1'b1;
        if (beat.kind == SYM_PILOT || ahead) begin
          pilot_count_r <= pilot_count_r + 1'b1;
        end
      end
      if (segment_last) begin
        segment_r <= segment_r + 1'b1;
      end
    end
    if (take && is_last) begin
      first_job_r <= 1'b0;
    end
  end

  // Write the ring in symbol order, without the look-ahead blocks
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_pointer_r <= '0;
    end else if (keep) begin
      write_pointer_r <= write_pointer_r + 1'b1;
    end
    if (keep && segment_first_flag_r) begin
      segment_start_r <= write_pointer_r[RING_W-1:0];
    end
  end

  // Buffer the symbol a cycle after it is taken. The register keeps the input mux off the write
  // pins of the two buffer copies, which tile into many macros.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_valid_r <= 1'b0;
      mark_r        <= 1'b0;
    end else begin
      write_valid_r <= keep || mark_r;
      mark_r        <= take && lookahead_last && beat.chunk_last;
    end
    if (write_valid_r) begin
      last_entry_r <= write_data;
    end
    frontier_r <= write_pointer_r[RING_W-1:0];

    // The chunk end of a look-ahead block moves onto the last buffered symbol, which the next
    // chunk cannot overwrite before this one is saved
    if (mark_r) begin
      write_address_r       <= write_pointer_r[RING_W-1:0] - 1'b1;
      write_data            <= last_entry_r;
      write_data.chunk_last <= 1'b1;
    end else begin
      write_address_r       <= write_pointer_r[RING_W-1:0];
      write_data.kind       <= beat.kind;
      write_data.chunk_last <= beat.chunk_last || uw_closes;
      write_data.burst_last <= beat.burst_last;
      write_data.symbol     <= beat.symbol;
    end
  end

  // Correlate the UW and pilot symbols with their references
  always_ff @(posedge i_clk) begin
    logic signed [CORR_W-1:0] symbol_real;
    logic signed [CORR_W-1:0] symbol_imag;
    logic flip_real;
    logic flip_imag;
    symbol_real = CORR_W'(beat.symbol.i);
    symbol_imag = CORR_W'(beat.symbol.q);
    flip_real   = (beat.kind == SYM_UW) && uw_bits_r[0];
    flip_imag   = (beat.kind == SYM_UW) && uw_bits_r[1];
    if (!i_rst_n) begin
      term_valid_r <= 1'b0;
    end else begin
      term_valid_r <= take;
    end
    term_first_r <= segment_first_flag_r || first_pilot;
    if (beat.kind == SYM_DATA) begin
      term_real_r <= '0;
      term_imag_r <= '0;
    end else begin
      term_real_r <= (flip_real ? -symbol_real : symbol_real) + (flip_imag ? -symbol_imag : symbol_imag);
      term_imag_r <= (flip_real ? -symbol_imag : symbol_imag) - (flip_imag ? -symbol_real : symbol_real);
    end
  end

  always_ff @(posedge i_clk) begin
    if (term_valid_r) begin
      corr_real_r <= term_first_r ? term_real_r : corr_real_r + term_real_r;
      corr_imag_r <= term_first_r ? term_imag_r : corr_imag_r + term_imag_r;
    end
  end

  // Decide at the first symbol of a segment whether its block is new to the fit
  assign block_index = ahead_first ? segment_r + 1'b1 : segment_r;

  assign segment_absorb = segment_first_flag_r ? (beat.kind != SYM_UW) && (block_index > absorbed_r)
      : segment_absorb_r;

  always_ff @(posedge i_clk) begin
    if (take && segment_first_flag_r) begin
      segment_absorb_r <= segment_absorb;
      release_count_r  <= (HALF_INDEX_W + 1)'(static_r.pilot_pitch) + (HALF_INDEX_W + 1)'(static_r.pilot_length);
    end
    if (state_r == INPUT_LOAD) begin
      absorbed_r <= started_now_r ? progress_read.absorbed : '0;
    end else if (take && segment_first_flag_r && (beat.kind != SYM_UW) && (block_index > absorbed_r)) begin
      absorbed_r <= block_index;
    end
  end

  // Start the walk at the first pilot block of a new burst, with the UW alone in the sums
  always_comb begin
    logic [8:0] first_data;
    logic [DISTANCE_W-1:0] first_distance;
    first_data = (static_read.data_symbols > 14'(static_read.pilot_pitch)) ? static_read.pilot_pitch
        : 9'(static_read.data_symbols);
    first_distance = DISTANCE_W'(static_read.uw_length) + DISTANCE_W'({first_data, 1'b0})
        + DISTANCE_W'(static_read.pilot_length);
    if (started_now_r) begin
      load_walk = progress_read.walk;
    end else begin
      load_walk          = '0;
      load_walk.more     = 1'b1;
      load_walk.centre   = CENTRE_W'(first_distance);
      load_walk.position = CENTRE_W'(static_read.uw_length) - 1'b1 + CENTRE_W'(first_distance);
      load_walk.distance = first_distance;
      load_walk.rest     = static_read.data_symbols - 14'(first_data);
      load_walk.weight   = WEIGHT_W'(static_read.uw_length);
    end
  end

  // Follow the walk as blocks are taken into the fit
  assign commit = job_go && job_ready && job_head.gains;

  always_ff @(posedge i_clk) begin
    if (state_r == INPUT_LOAD) begin
      walk_r <= load_walk;
      if (started_now_r) begin
        centre_before_r <= progress_read.centre;
      end else begin
        centre_before_r <= (SYMBOL_INDEX_W + 1)'(static_read.uw_length) - 1'b1;
      end
    end else if (commit) begin
      walk_r          <= gains_entry.after;
      centre_before_r <= gains_entry.position;
    end
  end

  // Form the gains of the coming blocks ahead of their measurements
  pbd_track_gains u_gains (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_load       (state_r == INPUT_LOAD),
      .i_load_walk  (load_walk),
      .i_pilot_pitch(static_r.pilot_pitch),
      .i_weight     (static_r.pilot_length),
      .o_valid      (gains_valid),
      .i_take       (commit),
      .o_entry      (gains_entry)
  );

  // Hand the block to the phase estimator two cycles after its last symbol
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_d_r <= '0;
    end else begin
      last_d_r <= {last_d_r[0], take && is_last};
    end
    lookahead_d_r[0]      <= ahead;
    lookahead_d_r[1]      <= lookahead_d_r[0];
    ahead_first_d_r[0]    <= ahead_first;
    ahead_first_d_r[1]    <= ahead_first_d_r[0];
    ahead_resume_d_r[0]   <= ahead_resume;
    ahead_resume_d_r[1]   <= ahead_resume_d_r[0];
    uw_resume_d_r[0]      <= uw_resume;
    uw_resume_d_r[1]      <= uw_resume_d_r[0];
    own_last_d_r[0]       <= beat.burst_last;
    own_last_d_r[1]       <= own_last_d_r[0];
    job_chunk_last_d_r[0] <= chunk_end;
    job_chunk_last_d_r[1] <= job_chunk_last_d_r[0];
    is_uw_d_r[0]          <= beat.kind == SYM_UW;
    is_uw_d_r[1]          <= is_uw_d_r[0];
    count_d_r[0]          <= index_r + 1'b1;
    count_d_r[1]          <= count_d_r[0];
    start_d_r[0]          <= segment_first_flag_r ? write_pointer_r[RING_W-1:0] : segment_start_r;
    start_d_r[1]          <= start_d_r[0];
    first_d_r[0]          <= segment_first_flag_r ? symbol_r : segment_first_r;
    first_d_r[1]          <= first_d_r[0];
    ctx_d_r[0]            <= ctx_r;
    ctx_d_r[1]            <= ctx_d_r[0];
    absorb_d_r[0]         <= segment_absorb;
    absorb_d_r[1]         <= absorb_d_r[0];
    load_state_d_r[0]     <= first_job_r;
    load_state_d_r[1]     <= load_state_d_r[0];
    pointer_d_r[0]        <= write_pointer_r[RING_W-1:0];
    pointer_d_r[1]        <= pointer_d_r[0];
    symbol_d_r[0]         <= symbol_r;
    symbol_d_r[1]         <= symbol_d_r[0];
  end

  // Build the job. The UW releases itself, a new block releases the held period, and the last
  // period releases itself with the line of the period before it. A look-ahead block at the
  // start of a chunk releases the last two periods of the burst, which follow it, and one that
  // the chunk's last period follows releases the held period and the last one.
  always_comb begin
    held_segment_t own;
    held_segment_t next_first;
    held_segment_t next_second;
    logic absorb;
    own.valid                = 1'b1;
    own.follow               = 1'b0;
    own.start                = start_d_r[1];
    own.count                = count_d_r[1];
    own.first_symbol         = first_d_r[1];
    next_first.valid         = 1'b1;
    next_first.follow        = 1'b1;
    next_first.start         = pointer_d_r[1];
    next_first.count         = release_count_r;
    next_first.first_symbol  = symbol_d_r[1];
    next_second.valid        = 1'b1;
    next_second.follow       = 1'b1;
    next_second.start        = pointer_d_r[1] + RING_W'(release_count_r);
    next_second.count        = '0;
    next_second.first_symbol = symbol_d_r[1] + SYMBOL_INDEX_W'(release_count_r);
    absorb                   = lookahead_d_r[1] || is_uw_d_r[1] || absorb_d_r[1];
    own_segment              = own;
    job_built                = '0;
    job_built.job.ctx        = ctx_d_r[1];
    job_built.job.is_uw      = is_uw_d_r[1];
    job_built.job.absorb     = absorb;
    job_built.job.corr_real  = corr_real_r;
    job_built.job.corr_imag  = corr_imag_r;
    job_built.job.chunk_last = job_chunk_last_d_r[1];
    job_built.job.refine     = static_r.modulation == MOD_16APSK;
    job_built.job.modulation = static_r.modulation;
    job_built.job.load_state = load_state_d_r[1];
    job_built.job.line       = loaded_line_r;
    job_built.gains          = absorb && !is_uw_d_r[1];
    job_built.distance_count = ahead_first_d_r[1] || (ahead_resume_d_r[1] && !uw_resume_d_r[1]);
    if (ahead_first_d_r[1]) begin
      job_built.job.previous = next_first;
      job_built.job.own      = next_second;
    end else if (ahead_resume_d_r[1]) begin
      // The block's distance from the UW is no period length, so a burst's only period takes
      // its length from the layout
      job_built.job.previous = held_r;
      job_built.job.own      = next_first;
      if (uw_resume_d_r[1]) job_built.job.own.count = first_count_r;
    end else begin
      job_built.job.previous = (absorb && !is_uw_d_r[1]) ? held_r : '0;
      job_built.job.own = (is_uw_d_r[1] || (own_last_d_r[1] && !lookahead_d_r[1] && !prereleased_r)) ? own
          : '0;
    end
  end

  // Mark the later periods released when the look-ahead job is built. Marking them when the
  // block is taken would also catch the job of the period before, which is still in the two
  // job stages when a one-symbol block follows it directly.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r        <= '0;
      prereleased_r <= 1'b0;
    end else if (state_r == INPUT_LOAD) begin
      held_r        <= '0;
      prereleased_r <= 1'b0;
    end else if (last_d_r[1]) begin
      if (lookahead_d_r[1] || is_uw_d_r[1] || own_last_d_r[1] || prereleased_r) begin
        held_r <= '0;
      end else begin
        held_r <= own_segment;
      end
      if (ahead_first_d_r[1] || ahead_resume_d_r[1]) begin
        prereleased_r <= 1'b1;
      end
    end
  end

  pbd_fifo #(
      .WIDTH($bits(built_job_t)),
      .DEPTH(JOBS)
  ) u_jobs (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_valid(last_d_r[1]),
      /* verilator lint_off PINCONNECTEMPTY */
      .o_ready(),
      /* verilator lint_on PINCONNECTEMPTY */
      .i_data (job_built),
      .o_valid(job_valid),
      .i_ready(job_go && job_ready),
      .o_data (job_data),
      .o_count(job_count)
  );

  assign job_head = built_job_t'(job_data);

  // Take the gains and the centre of the newest block once they are ready. The last period, which
  // a look-ahead block releases, is as long as the block's distance.
  always_comb begin
    job_out            = job_head.job;
    job_out.centre     = job_head.gains ? gains_entry.position : centre_before_r;
    job_out.distance   = gains_entry.distance;
    job_out.phase_gain = gains_entry.phase_gain;
    job_out.slope_gain = gains_entry.slope_gain;
    if (job_head.distance_count) begin
      job_out.own.count = (HALF_INDEX_W + 1)'(gains_entry.distance >> 1);
    end
  end

  assign job_go = job_valid && !(job_head.gains && !gains_valid);

  // Measure the block phase and set up the rotations
  pbd_track_closer u_closer (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_job_valid    (job_go),
      .o_job_ready    (job_ready),
      .i_job          (job_out),
      .o_readout_valid(estimate_valid),
      .i_readout_ready(estimate_ready),
      .o_readout      (estimate),
      .o_save_valid   (line_save_valid),
      .o_save_ctx     (line_save_ctx),
      .o_save         (line_save),
      .o_idle         (closer_idle)
  );

  // Correct the segment phase from its own decisions
  pbd_track_refine u_refine (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_write        (write_valid_r),
      .i_write_address(write_address_r),
      .i_write_data   (write_data),
      .i_job_valid    (estimate_valid),
      .o_job_ready    (estimate_ready),
      .i_job          (estimate),
      .i_frontier     (frontier_r),
      .o_job_valid    (readout_valid),
      .i_job_ready    (readout_ready),
      .o_job          (readout),
      .o_busy         (refine_busy)
  );

  // Rotate the buffered segment
  pbd_track_readout u_readout (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_write        (write_valid_r),
      .i_write_address(write_address_r),
      .i_write_data   (write_data),
      .i_readout_valid(readout_valid),
      .o_readout_ready(readout_ready),
      .i_readout      (readout),
      .i_dd_gain      (i_dd_gain),
      .o_read_pointer (read_pointer),
      .o_symbol_valid (o_symbol_valid),
      .i_symbol_ready (i_symbol_ready),
      .o_symbol       (o_symbol),
      .o_busy         (readout_busy)
  );

  // Gardner loop, which never sees the look-ahead blocks
  pbd_track_gardner u_gardner (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_valid       (keep),
      .i_symbol      (beat.symbol),
      .i_half        (beat.half),
      .i_first       (segment_first_flag_r),
      .i_last        (segment_last),
      .i_ctx         (beat.ctx),
      .i_segment     (segment_r),
      .i_pilot_blocks(static_r.pilot_blocks),
      .i_delay       (timing_delay(static_r.pilot_pitch, static_r.pilot_length)),
      .i_gain        (i_gardner_gain),
      .o_room        (gardner_room),
      .o_timing_valid(o_timing_valid),
      .i_timing_ready(i_timing_ready),
      .o_timing      (o_timing)
  );

  // Tell the datapath that a chunk's line is saved
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_saved_valid <= 1'b0;
    end else begin
      o_saved_valid <= line_save_valid;
    end
    o_saved <= line_save_ctx;
  end

  assign o_idle = (state_r == INPUT_IDLE) && (input_count == '0) && (job_count == '0) && (last_d_r == '0) && closer_idle
      && !held_r.valid && !refine_busy && !readout_busy && (write_pointer_r == read_pointer)
      && !o_timing_valid;
  assign o_debug_state = 8'(state_r);

`ifndef SYNTHESIS
  a_chunk_of_one_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> beat.ctx == ctx_r);

  a_segment_fits_half :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take |-> index_r < (HALF_INDEX_W + 1)'(1 << HALF_INDEX_W));

  // A look-ahead block never ends a burst, and one at the start of a chunk never ends the chunk
  a_lookahead_not_burst_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take && ahead |-> !beat.burst_last && !(ahead_first && beat.chunk_last));

  // No period waits across a chunk end
  a_nothing_held_at_save :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) progress_write |-> !held_r.valid);

  a_block_taken_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take && segment_first_flag_r && (beat.kind != SYM_UW) && (block_index > absorbed_r)
        |-> block_index == absorbed_r + 1'b1);

  // A look-ahead block inside a chunk releases a held period. A burst of one period has none,
  // because its block follows the UW, which releases itself.
  a_resume_releases_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    last_d_r[1] && ahead_resume_d_r[1] |-> held_r.valid || uw_resume_d_r[1]);

  // The input side of a chunk is saved before its line, which the datapath waits for
  a_saved_after_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    line_save_valid |-> !(state_r == INPUT_SAVE && ctx_r == line_save_ctx));

  // The block of a burst of one period follows its UW
  a_uw_resume_after_uw :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take && uw_resume |-> segment_r == SEGMENT_W'(1));

  a_lookahead_block_new :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    last_d_r[1] && lookahead_d_r[1] |-> absorb_d_r[1]);

  a_job_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) last_d_r[1] |-> job_count < ($clog2(
      JOBS + 1
  ))'(JOBS));

  // Every block taken into the fit has its gains formed from the layout walk
  a_gains_for_every_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) commit |-> gains_valid);

  // The moved chunk end never meets a symbol write
  a_mark_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mark_r |-> !keep);
`endif

endmodule

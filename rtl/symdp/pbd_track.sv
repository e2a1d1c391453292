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
    output logic               o_symbol_valid,
    input  logic               i_symbol_ready,
    output symbol_beat_t       o_symbol,
    output logic               o_idle,
    output logic         [7:0] o_debug_state
);

  localparam int STATIC_W = $bits(track_static_t);
  localparam int PROGRESS_W = $bits(track_progress_t);

  typedef enum logic [1:0] {
    INPUT_IDLE,
    INPUT_WAIT,
    INPUT_LOAD,
    INPUT_RUN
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
  // Each field of the loaded state is used at its own time, some only for the first job
  /* verilator lint_off UNUSEDSIGNAL */
  track_static_t static_read;
  track_progress_t progress_read;
  logic state_read;
  logic [NUM_CONTEXTS-1:0] started_r;
  logic save_valid;
  ctx_t save_ctx;
  track_progress_t save_data;

  // Running chunk
  ctx_t ctx_r;
  track_static_t static_r;
  track_progress_t loaded_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic started_now_r;
  logic [2*UW_MAX_SYMBOLS-1:0] uw_bits_r;
  logic [SEGMENT_W-1:0] segment_r;
  logic [SYMBOL_INDEX_W-1:0] symbol_r;
  logic [SYMBOL_INDEX_W-1:0] segment_first_r;
  logic [HALF_INDEX_W:0] index_r;
  logic [RING_W:0] write_pointer_r;
  logic [RING_W:0] read_pointer;
  logic [RING_W-1:0] segment_start_r;
  logic ring_space;
  logic segment_first_flag_r;
  logic [3:0] pilot_count_r;
  logic [13:0] data_left_r;
  logic [8:0] segment_data_r;
  logic [SYMBOL_INDEX_W:0] segment_sum_r;
  logic [2:0] centre_stage_r;
  logic [SYMBOL_INDEX_W:0] centre_before_r;
  logic [SYMBOL_INDEX_W:0] centre_r;
  logic first_job_r;

  // Beat decode
  logic take;
  logic is_last;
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
  logic chunk_last_d_r[2];
  logic is_uw_d_r[2];
  logic [HALF_INDEX_W:0] count_d_r[2];
  logic [RING_W-1:0] start_d_r[2];
  logic [SEGMENT_W-1:0] segment_d_r[2];
  logic [SYMBOL_INDEX_W-1:0] first_d_r[2];
  ctx_t ctx_d_r[2];

  // Pilot distance reciprocal
  logic divide_start;
  logic [SYMBOL_INDEX_W:0] job_centre;
  logic [DISTANCE_W-1:0] distance_r;
  logic divider_busy;
  logic [RECIPROCAL_BITS:0] reciprocal;

  // Job toward the phase estimator
  logic job_valid_r;
  close_job_t job_r;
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
  buffered_t write_data;
  logic closer_idle;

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
      .i_write        (save_valid),
      .i_write_address(save_ctx),
      .i_write_data   (save_data),
      .i_read         (state_read),
      .i_read_address (beat.ctx),
      .o_read_data    (progress_read_data)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r <= '0;
    end else begin
      if (save_valid) begin
        started_r[save_ctx] <= 1'b1;
      end
      if (i_burst_valid) begin
        started_r[i_burst.ctx] <= 1'b0;
      end
    end
  end

  // Load the burst state at the first symbol of each chunk
  always_comb begin
    state_nxt  = state_r;
    state_read = 1'b0;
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
        if (take && beat.chunk_last) begin
          state_nxt = INPUT_IDLE;
        end
      end
      default: state_nxt = INPUT_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= INPUT_IDLE;
    end else begin
      state_r <= state_nxt;
    end
  end

  pbd_fifo #(
      .WIDTH($bits(symbol_beat_t)),
      .DEPTH(2)
  ) u_input (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_symbol_valid),
      .o_ready(o_symbol_ready),
      .i_data (i_symbol),
      .o_valid(beat_valid),
      .i_ready(take),
      .o_data (beat),
      .o_count(input_count)
  );

  // Decide whether the beat can go in
  assign is_last = (beat.kind == SYM_UW) ? (symbol_r == uw_last_r)
      : ((beat.kind == SYM_PILOT) && (pilot_count_r == static_r.pilot_length - 1'b1));
  assign first_pilot = (beat.kind == SYM_PILOT) && (pilot_count_r == '0);
  assign ring_space = (write_pointer_r - read_pointer) < (RING_W + 1)'(1 << RING_W);
  assign can_take = (state_r == INPUT_RUN) && ring_space && gardner_room
      && !((is_last || segment_first_flag_r) && (job_valid_r || (last_d_r != '0)));
  assign take = beat_valid && can_take;

  // Track position within the chunk
  always_ff @(posedge i_clk) begin
    if (state_r == INPUT_IDLE && beat_valid) begin
      ctx_r <= beat.ctx;
      started_now_r <= started_r[beat.ctx];
    end
    if (state_r == INPUT_LOAD) begin
      static_r  <= track_static_t'(static_read_data);
      uw_last_r <= SYMBOL_INDEX_W'(static_read.uw_length) - 1'b1;
      uw_bits_r <= i_uw_symbols[static_read.uw_index];
      if (started_now_r) begin
        loaded_r        <= track_progress_t'(progress_read_data);
        segment_r       <= progress_read.segment;
        symbol_r        <= progress_read.next_symbol;
        centre_before_r <= progress_read.centre;
      end else begin
        loaded_r        <= '0;
        segment_r       <= '0;
        symbol_r        <= '0;
        centre_before_r <= '0;
      end
      segment_first_flag_r <= 1'b1;
      pilot_count_r        <= '0;
      index_r              <= '0;
      first_job_r          <= 1'b1;
    end else if (take) begin
      symbol_r <= symbol_r + 1'b1;
      if (beat.kind == SYM_UW) begin
        uw_bits_r <= uw_bits_r >> 2;
      end
      if (segment_first_flag_r) begin
        segment_first_r <= symbol_r;
      end
      if (is_last) begin
        segment_r            <= segment_r + 1'b1;
        segment_first_flag_r <= 1'b1;
        pilot_count_r        <= '0;
        index_r              <= '0;
      end else begin
        segment_first_flag_r <= 1'b0;
        index_r              <= index_r + 1'b1;
        if (beat.kind == SYM_PILOT) begin
          pilot_count_r <= pilot_count_r + 1'b1;
        end
      end
    end
    if (last_d_r[1]) begin
      first_job_r     <= 1'b0;
      centre_before_r <= job_centre;
    end
  end

  // Write the ring in symbol order
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_pointer_r <= '0;
    end else if (take) begin
      write_pointer_r <= write_pointer_r + 1'b1;
    end
    if (take && segment_first_flag_r) begin
      segment_start_r <= write_pointer_r[RING_W-1:0];
    end
  end

  // Buffer the symbol
  always_comb begin
    write_data.kind       = beat.kind;
    write_data.chunk_last = beat.chunk_last;
    write_data.burst_last = beat.burst_last;
    write_data.symbol     = beat.symbol;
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

  // Work out the centre of the closing block and start its reciprocal
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      centre_stage_r <= '0;
    end else begin
      centre_stage_r <= {
        centre_stage_r[1:0], take && segment_first_flag_r && (beat.kind == SYM_DATA)
      };
    end
    if (take && segment_first_flag_r) begin
      segment_data_r <= (data_left_r > 14'(static_r.pilot_pitch)) ? static_r.pilot_pitch : 9'(data_left_r);
    end
    if (state_r == INPUT_LOAD) begin
      data_left_r <= started_now_r ? progress_read.data_left : static_read.data_symbols;
    end else if (centre_stage_r[0]) begin
      data_left_r <= data_left_r - 14'(segment_data_r);
    end
    if (centre_stage_r[0]) begin
      segment_sum_r <= (SYMBOL_INDEX_W + 1)'(segment_first_r) + (SYMBOL_INDEX_W + 1)'(segment_data_r);
    end
    if (centre_stage_r[1]) begin
      centre_r <= (segment_sum_r << 1) + (SYMBOL_INDEX_W + 1)'(static_r.pilot_length) - 1'b1;
    end
    if (centre_stage_r[2]) begin
      distance_r <= DISTANCE_W'(centre_r - centre_before_r);
    end
  end

  assign divide_start = centre_stage_r[2];

  pbd_track_divider #(
      .DIVISOR_W(DISTANCE_W)
  ) u_divider (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_start   (divide_start),
      .i_divisor (DISTANCE_W'(centre_r - centre_before_r)),
      .o_busy    (divider_busy),
      .o_quotient(reciprocal)
  );

  // Hand the block to the phase estimator two cycles after its last symbol
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_d_r <= '0;
    end else begin
      last_d_r <= {last_d_r[0], take && is_last};
    end
    chunk_last_d_r[0] <= beat.chunk_last;
    chunk_last_d_r[1] <= chunk_last_d_r[0];
    is_uw_d_r[0]      <= beat.kind == SYM_UW;
    is_uw_d_r[1]      <= is_uw_d_r[0];
    count_d_r[0]      <= index_r + 1'b1;
    count_d_r[1]      <= count_d_r[0];
    start_d_r[0]      <= segment_first_flag_r ? write_pointer_r[RING_W-1:0] : segment_start_r;
    start_d_r[1]      <= start_d_r[0];
    segment_d_r[0]    <= segment_r;
    segment_d_r[1]    <= segment_d_r[0];
    first_d_r[0]      <= segment_first_flag_r ? symbol_r : segment_first_r;
    first_d_r[1]      <= first_d_r[0];
    ctx_d_r[0]        <= ctx_r;
    ctx_d_r[1]        <= ctx_d_r[0];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_valid_r <= 1'b0;
    end else if (last_d_r[1]) begin
      job_valid_r <= 1'b1;
    end else if (job_go && job_ready) begin
      job_valid_r <= 1'b0;
    end
    if (last_d_r[1]) begin
      job_r.ctx           <= ctx_d_r[1];
      job_r.start         <= start_d_r[1];
      job_r.count         <= count_d_r[1];
      job_r.is_uw         <= is_uw_d_r[1];
      job_r.corr_real     <= corr_real_r;
      job_r.corr_imag     <= corr_imag_r;
      job_r.centre        <= job_centre;
      job_r.data_left     <= data_left_r;
      job_r.first_symbol  <= first_d_r[1];
      job_r.segment       <= segment_d_r[1];
      job_r.chunk_last    <= chunk_last_d_r[1];
      job_r.refine        <= static_r.modulation == MOD_16APSK;
      job_r.modulation    <= static_r.modulation;
      job_r.load_state    <= first_job_r;
      job_r.phase         <= loaded_r.phase;
      job_r.centre_before <= loaded_r.centre;
      job_r.slope         <= loaded_r.slope;
    end
  end

  assign job_centre = is_uw_d_r[1] ? (SYMBOL_INDEX_W + 1)'(static_r.uw_length) - 1'b1 : centre_r;

  // Hand over once the reciprocal of a short period is ready
  assign job_go = job_valid_r && !divide_start && !divider_busy;

  // Measure the block phase and set up the rotation
  pbd_track_closer u_closer (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_job_valid    (job_go),
      .o_job_ready    (job_ready),
      .i_job          (job_r),
      .i_distance     (distance_r),
      .i_reciprocal   (reciprocal),
      .o_readout_valid(estimate_valid),
      .i_readout_ready(estimate_ready),
      .o_readout      (estimate),
      .o_save_valid   (save_valid),
      .o_save_ctx     (save_ctx),
      .o_save         (save_data)
  );

  // Correct the segment phase from its own decisions
  pbd_track_refine u_refine (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_write        (take),
      .i_write_address(write_pointer_r[RING_W-1:0]),
      .i_write_data   (write_data),
      .i_job_valid    (estimate_valid),
      .o_job_ready    (estimate_ready),
      .i_job          (estimate),
      .o_job_valid    (readout_valid),
      .i_job_ready    (readout_ready),
      .o_job          (readout),
      .o_busy         (refine_busy)
  );

  // Rotate the buffered segment
  pbd_track_readout u_readout (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_write        (take),
      .i_write_address(write_pointer_r[RING_W-1:0]),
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

  // Gardner loop
  pbd_track_gardner u_gardner (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_valid       (take),
      .i_symbol      (beat.symbol),
      .i_half        (beat.half),
      .i_first       (segment_first_flag_r),
      .i_last        (is_last),
      .i_ctx         (beat.ctx),
      .i_segment     (segment_r),
      .i_pilot_blocks(static_r.pilot_blocks),
      .i_gain        (i_gardner_gain),
      .o_room        (gardner_room),
      .o_timing_valid(o_timing_valid),
      .i_timing_ready(i_timing_ready),
      .o_timing      (o_timing)
  );

  assign closer_idle = job_ready;
  assign o_idle = (state_r == INPUT_IDLE) && (input_count == '0) && !job_valid_r && (last_d_r == '0) && closer_idle
      && !refine_busy && !readout_busy && (write_pointer_r == read_pointer) && !o_timing_valid;
  assign o_debug_state = 8'(state_r);

`ifndef SYNTHESIS
  a_chunk_of_one_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> beat.ctx == ctx_r);

  a_segment_fits_half :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take |-> index_r < (HALF_INDEX_W + 1)'(1 << HALF_INDEX_W));
`endif

endmodule

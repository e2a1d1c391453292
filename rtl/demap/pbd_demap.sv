// Es/N0 estimator and demapper

module pbd_demap
  import pbd_pkg::*;
  import pbd_demap_pkg::*;
#(
    parameter int CONTEXTS = NUM_CONTEXTS
) (
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    input  logic                                    i_burst_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the modulation, code rate, unique word and rate of a burst are used
    input  burst_t                                  i_burst,
    /* verilator lint_on UNUSEDSIGNAL */
    input  uw_table_t                               i_uw_symbols,
    input  logic            [APSK_TABLES-1:0][15:0] i_apsk_ratio,
    input  logic            [APSK_TABLES-1:0][63:0] i_apsk_labels,
    input  logic                                    i_symbol_valid,
    output logic                                    o_symbol_ready,
    input  symbol_beat_t                            i_symbol,
    output logic                                    o_llr_valid,
    input  logic                                    i_llr_ready,
    output llr_beat_t                               o_llr,
    input  logic                                    i_decoded_valid[NUM_ENGINES],
    output logic                                    o_decoded_ready[NUM_ENGINES],
    input  engine_result_t                          i_decoded      [NUM_ENGINES],
    input  logic                                    i_start_valid,
    input  raterec_start_t                          i_start,
    input  logic                                    i_column_valid [NUM_ENGINES],
    input  decoded_column_t                         i_column       [NUM_ENGINES],
    output logic                                    o_esn0_valid,
    input  logic                                    i_esn0_ready,
    output esn0_metrics_t                           o_esn0,
    output logic                                    o_saved_valid,
    output ctx_t                                    o_saved,
    output logic                                    o_idle,
    output logic            [            7:0]       o_debug_state
);

  localparam int FIFO_DEPTH = 32;
  localparam int FIFO_SLACK = 16;
  localparam int FIFO_COUNT_W = $clog2(FIFO_DEPTH + 1);

  typedef enum logic [3:0] {
    DEMAP_IDLE,
    DEMAP_LOAD,
    DEMAP_RUN,
    DEMAP_APSK,
    DEMAP_SCALE_WAIT,
    DEMAP_SCALE_RUN,
    DEMAP_DRAIN,
    DEMAP_SAVE
  } demap_state_e;

  demap_state_e state_r, state_nxt;
  ctx_t ctx_r, ctx_nxt;
  modulation_e modulation_r, modulation_nxt;
  demap_context_t context_r, context_nxt;
  logic burst_end_r, burst_end_nxt;
  logic chunk_ended_r, chunk_ended_nxt;
  logic pending_valid_r, pending_valid_nxt;
  llr_beat_t pending_r, pending_nxt;

  modulation_e burst_modulation_r[CONTEXTS];
  logic [RATE_INDEX_W-1:0] burst_rate_index_r[CONTEXTS];
  logic [15:0] ratio_r;
  logic [63:0] labels_r;
  logic [APSK_POINTS-1:0] apsk_zero_r[APSK_BITS], apsk_zero_nxt[APSK_BITS];
  logic [APSK_POINTS-1:0] apsk_one_r[APSK_BITS], apsk_one_nxt[APSK_BITS];
  logic apsk_start;
  logic apsk_done;
  apsk_shape_t apsk_shape;
  logic accumulate;
  logic [UW_COUNT_W-1:0] burst_uw_length_r[CONTEXTS];
  logic [UW_INDEX_W-1:0] burst_uw_index_r[CONTEXTS];
  logic [2*UW_MAX_SYMBOLS-1:0] uw_word_r;
  logic known_valid_r;
  logic signed [SYMBOL_W+1:0] known_term_r;
  logic [23:0] known_power_r;
  logic [RING_W-1:0] ring;
  logic labels_match_r;
  logic [UW_COUNT_W-1:0] uw_length_r, uw_length_nxt;
  logic [UW_COUNT_W-1:0] uw_accepted_r, uw_accepted_nxt;
  logic [CONTEXTS-1:0] fresh_r;

  demap_context_t context_read;
  logic symbol_accept;
  logic waiting_for_scale;

  logic pipe_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // The half-symbol field of the beat is not used here
  symbol_beat_t pipe_symbol;
  /* verilator lint_on UNUSEDSIGNAL */
  llr_t [QM_MAX-1:0] pipe_llr;
  logic [17:0] pipe_correlation;
  logic signed [QUADRATURE_W-1:0] pipe_quadrature;
  logic [23:0] pipe_power;
  logic [15:0] pipe_error;
  logic [RADIUS_W-1:0] pipe_energy;
  logic pipe_busy;

  logic scale_start;
  logic scale_done;
  logic [SCALE_W-1:0] scale_value;
  logic [SHIFT_W-1:0] shift_value;

  logic fifo_push;
  llr_beat_t fifo_in;
  logic fifo_ready;
  logic fifo_valid;
  logic fifo_pop;
  llr_beat_t fifo_out;
  logic [FIFO_COUNT_W-1:0] fifo_count;
  logic out_valid_r;
  llr_beat_t out_r;

  logic segment_close;
  logic signed [SEGMENT_W-1:0] segment_real;
  logic signed [SEGMENT_W-1:0] segment_imag;
  logic close_valid_r;
  logic signed [SEGMENT_W-1:0] close_real_r;
  logic signed [SEGMENT_W-1:0] close_imag_r;
  logic [2:0] square_valid_r;
  logic signed [2*SEGMENT_W-1:0] square_real;
  logic signed [2*SEGMENT_W-1:0] square_imag;
  logic [FIT_W-1:0] square_sum_r;
  logic fit_busy;

  logic esn0_push;
  logic esn0_ready;
  logic final_idle;
  esn0_sums_t esn0_sums;

  ctx_t lookup_ctx;
  logic store_read_valid;
  ctx_t store_read_ctx;
  logic [SEGMENT_INDEX_W-1:0] store_read_segment;
  logic store_valid;
  stored_segment_t store_symbols;
  logic walk_valid;
  logic walk_ready;
  walk_request_t walk_request;
  logic fit_valid;
  logic fit_ready;
  walk_result_t fit;
  logic walk_idle;
  logic [3:0] walk_reads_r;

  // Note each accepted burst's modulation
  always_ff @(posedge i_clk) begin
    if (i_burst_valid) begin
      burst_modulation_r[i_burst.ctx] <= i_burst.modulation;
      burst_uw_length_r[i_burst.ctx]  <= i_burst.uw_length;
      burst_uw_index_r[i_burst.ctx]   <= i_burst.uw_index;
      burst_rate_index_r[i_burst.ctx] <= i_burst.rate_index;
    end
  end

  // Fetch the 16APSK tables of the arriving burst's code rate
  always_ff @(posedge i_clk) begin
    if (state_r == DEMAP_IDLE) begin
      ratio_r  <= i_apsk_ratio[burst_rate_index_r[i_symbol.ctx]];
      labels_r <= i_apsk_labels[burst_rate_index_r[i_symbol.ctx]];
    end
  end

  // List the points of each bit value from the labels
  always_comb begin
    for (int bit_index = 0; bit_index < APSK_BITS; bit_index++) begin
      apsk_zero_nxt[bit_index] = '0;
      apsk_one_nxt[bit_index]  = '0;
      for (int value = 0; value < APSK_POINTS; value++) begin
        if (value[APSK_BITS-1-bit_index]) apsk_one_nxt[bit_index][labels_r[4*value+:4]] = 1'b1;
        else apsk_zero_nxt[bit_index][labels_r[4*value+:4]] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == DEMAP_LOAD) begin
      apsk_zero_r <= apsk_zero_nxt;
      apsk_one_r  <= apsk_one_nxt;
    end
  end

  // Check that the labels are a permutation with the bit distances of the reset labels
  function automatic logic [2:0] bit_count(input logic [APSK_BITS-1:0] value);
    logic [2:0] count;
    count = '0;
    for (int bit_index = 0; bit_index < APSK_BITS; bit_index++) count += 3'(value[bit_index]);
    return count;
  endfunction

  always_ff @(posedge i_clk) begin
    logic [APSK_BITS-1:0] value[APSK_POINTS];
    logic [APSK_BITS-1:0] reference[APSK_POINTS];
    logic [2:0] distance;
    logic [2:0] expected;
    logic match;
    match = 1'b1;
    for (int bit_index = 0; bit_index < APSK_BITS; bit_index++) begin
      if ((apsk_zero_r[bit_index] & apsk_one_r[bit_index]) != '0) match = 1'b0;
      if ((apsk_zero_r[bit_index] | apsk_one_r[bit_index]) != '1) match = 1'b0;
      for (int point = 0; point < APSK_POINTS; point++) begin
        value[point][bit_index] = apsk_one_r[bit_index][point];
      end
    end
    for (int label = 0; label < APSK_POINTS; label++) begin
      reference[APSK_RESET_LABELS[4*label+:4]] = 4'(label);
    end
    for (int first = 0; first < APSK_POINTS; first++) begin
      for (int second = first + 1; second < APSK_POINTS; second++) begin
        distance = bit_count(value[first] ^ value[second]);
        expected = bit_count(reference[first] ^ reference[second]);
        if (distance != expected) match = 1'b0;
      end
    end
    labels_match_r <= match;
  end

  pbd_demap_apsk u_apsk (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_start(apsk_start),
      .i_ratio(ratio_r),
      .o_done (apsk_done),
      .o_shape(apsk_shape)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fresh_r <= '0;
    end else begin
      if (state_r == DEMAP_LOAD) fresh_r[ctx_r] <= 1'b0;
      if (i_burst_valid) fresh_r[i_burst.ctx] <= 1'b1;
    end
  end

  pbd_ram_1r1w #(
      .DEPTH       (CONTEXTS),
      .WIDTH       ($bits(demap_context_t)),
      .READ_LATENCY(1)
  ) u_context_ram (
      .i_clk          (i_clk),
      .i_write        (state_r == DEMAP_SAVE),
      .i_write_address(ctx_r),
      .i_write_data   (context_r),
      .i_read         (state_r == DEMAP_IDLE && i_symbol_valid),
      .i_read_address (i_symbol.ctx),
      .o_read_data    (context_read)
  );

  // Estimate from the data symbols
  assign accumulate = pipe_valid && (pipe_symbol.kind == SYM_DATA);

  // Correlate the unique word and pilots with their known points
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      known_valid_r <= 1'b0;
    end else begin
      known_valid_r <= pipe_valid && (pipe_symbol.kind != SYM_DATA);
    end
  end

  always_ff @(posedge i_clk) begin
    logic signed [SYMBOL_W+1:0] in_phase;
    logic signed [SYMBOL_W+1:0] quadrature;
    logic flip_i;
    logic flip_q;
    flip_i = (pipe_symbol.kind == SYM_UW) && uw_word_r[0];
    flip_q = (pipe_symbol.kind == SYM_UW) && uw_word_r[1];
    in_phase = (SYMBOL_W + 2)'(pipe_symbol.symbol.i);
    quadrature = (SYMBOL_W + 2)'(pipe_symbol.symbol.q);
    known_term_r  <= (flip_i ? -in_phase : in_phase) + (flip_q ? -quadrature : quadrature);
    known_power_r <= pipe_power;
    if (state_r == DEMAP_LOAD) begin
      uw_word_r <= i_uw_symbols[burst_uw_index_r[ctx_r]]
          >> {(fresh_r[ctx_r] ? UW_COUNT_W'(0) : context_read.uw_count), 1'b0};
    end else if (pipe_valid && pipe_symbol.kind == SYM_UW) begin
      uw_word_r <= uw_word_r >> 2;
    end
  end

  // Stop after the unique word until its estimate has set the scale
  assign waiting_for_scale = !context_r.scale_valid && (uw_accepted_r == uw_length_r);
  assign o_symbol_ready = (state_r == DEMAP_RUN) && !waiting_for_scale
      && (fifo_count <= FIFO_COUNT_W'(FIFO_DEPTH - FIFO_SLACK));
  assign symbol_accept = i_symbol_valid && o_symbol_ready;

  pbd_demap_symbol u_symbol (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (symbol_accept),
      .i_symbol     (i_symbol),
      .i_modulation (modulation_r),
      .i_scale      (context_r.scale),
      .i_shift      (context_r.shift),
      .i_apsk       (context_r.apsk),
      .i_apsk_zero  (apsk_zero_r),
      .i_apsk_one   (apsk_one_r),
      .o_valid      (pipe_valid),
      .o_symbol     (pipe_symbol),
      .o_llr        (pipe_llr),
      .o_correlation(pipe_correlation),
      .o_quadrature (pipe_quadrature),
      .o_power      (pipe_power),
      .o_error      (pipe_error),
      .o_energy     (pipe_energy),
      .o_busy       (pipe_busy)
  );

  pbd_demap_scale u_scale (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_start(scale_start),
      .i_error(context_r.uw_error),
      .i_count(context_r.uw_count),
      .o_done (scale_done),
      .o_scale(scale_value),
      .o_shift(shift_value)
  );

  // Walk each chunk through load, run, drain and save
  always_comb begin
    state_nxt = state_r;
    ctx_nxt = ctx_r;
    modulation_nxt = modulation_r;
    uw_length_nxt = uw_length_r;
    uw_accepted_nxt = uw_accepted_r;
    context_nxt = context_r;
    burst_end_nxt = burst_end_r;
    chunk_ended_nxt = chunk_ended_r;
    pending_valid_nxt = pending_valid_r;
    pending_nxt = pending_r;
    scale_start = 1'b0;
    apsk_start = 1'b0;
    fifo_push = 1'b0;
    fifo_in = pending_r;
    esn0_push = 1'b0;

    // Accumulate the estimator sums
    segment_close = 1'b0;
    segment_real = context_r.segment.real_sum + SEGMENT_W'(pipe_correlation);
    segment_imag = context_r.segment.imag_sum + SEGMENT_W'(pipe_quadrature);
    if (accumulate) begin
      context_nxt.correlation = context_r.correlation + CORRELATION_W'(pipe_correlation);
      context_nxt.power = context_r.power + POWER_W'(pipe_power);
      context_nxt.energy = context_r.energy + ENERGY_SUM_W'(pipe_energy);
      if (context_r.data_count != '1) context_nxt.data_count = context_r.data_count + 1'b1;
      context_nxt.segment.count = context_r.segment.count + 1'b1;
      if (context_r.segment.count == '1) begin
        segment_close = 1'b1;
        context_nxt.segment.real_sum = '0;
        context_nxt.segment.imag_sum = '0;
      end else begin
        context_nxt.segment.real_sum = segment_real;
        context_nxt.segment.imag_sum = segment_imag;
      end
    end
    if (square_valid_r[2]) begin
      context_nxt.segment.fitted = context_r.segment.fitted + square_sum_r;
    end
    if (known_valid_r) begin
      context_nxt.known_correlation = context_r.known_correlation
          + KNOWN_CORRELATION_W'(known_term_r);
      context_nxt.known_power = context_r.known_power + KNOWN_POWER_W'(known_power_r);
      if (context_r.known_count != '1) context_nxt.known_count = context_r.known_count + 1'b1;
    end
    if (pipe_valid) begin
      if (pipe_symbol.kind == SYM_UW) begin
        context_nxt.uw_error = (context_r.uw_error > UW_ERROR_W'({UW_ERROR_W{1'b1}} - 24'(pipe_error)))
            ? '1 : context_r.uw_error + UW_ERROR_W'(pipe_error);
        if (context_r.uw_count != '1) context_nxt.uw_count = context_r.uw_count + 1'b1;
      end
    end

    // Hold back one data LLR so it can carry the chunk end
    if (pipe_valid && pipe_symbol.kind == SYM_DATA) begin
      fifo_push = pending_valid_r;
      pending_valid_nxt = 1'b1;
      pending_nxt.ctx = pipe_symbol.ctx;
      pending_nxt.llr = pipe_llr;
      pending_nxt.chunk_last = pipe_symbol.chunk_last;
      pending_nxt.burst_last = pipe_symbol.burst_last;
    end else if (pipe_valid && pipe_symbol.chunk_last) begin
      pending_nxt.chunk_last = 1'b1;
      pending_nxt.burst_last = pipe_symbol.burst_last;
    end

    case (state_r)
      DEMAP_IDLE: begin
        if (i_symbol_valid) begin
          ctx_nxt   = i_symbol.ctx;
          state_nxt = DEMAP_LOAD;
        end
      end

      DEMAP_LOAD: begin
        context_nxt = fresh_r[ctx_r] ? '0 : context_read;
        modulation_nxt = burst_modulation_r[ctx_r];
        uw_length_nxt = burst_uw_length_r[ctx_r];
        uw_accepted_nxt = fresh_r[ctx_r] ? '0 : context_read.uw_count;
        burst_end_nxt = 1'b0;
        chunk_ended_nxt = 1'b0;
        if (burst_modulation_r[ctx_r] == MOD_16APSK && (fresh_r[ctx_r] || !context_read.apsk_valid)) begin
          apsk_start = 1'b1;
          state_nxt  = DEMAP_APSK;
        end else begin
          state_nxt = DEMAP_RUN;
        end
      end

      DEMAP_APSK: begin
        if (apsk_done) begin
          context_nxt.apsk = apsk_shape;
          context_nxt.apsk_valid = 1'b1;
          state_nxt = DEMAP_RUN;
        end
      end

      DEMAP_RUN: begin
        if (symbol_accept && i_symbol.kind == SYM_UW && uw_accepted_r != '1) begin
          uw_accepted_nxt = uw_accepted_r + 1'b1;
        end
        if (symbol_accept && i_symbol.chunk_last) begin
          burst_end_nxt = i_symbol.burst_last;
          chunk_ended_nxt = 1'b1;
          state_nxt = DEMAP_DRAIN;
        end else if (waiting_for_scale) begin
          state_nxt = DEMAP_SCALE_WAIT;
        end
      end

      DEMAP_SCALE_WAIT: begin
        if (!pipe_busy) begin
          scale_start = 1'b1;
          state_nxt   = DEMAP_SCALE_RUN;
        end
      end

      DEMAP_SCALE_RUN: begin
        if (scale_done) begin
          context_nxt.scale = scale_value;
          context_nxt.shift = shift_value;
          context_nxt.scale_valid = 1'b1;
          state_nxt = chunk_ended_r ? DEMAP_DRAIN : DEMAP_RUN;
        end
      end

      // A chunk that ends with its UW forms the scale before the save, so that the next chunk of
      // the burst starts without it
      DEMAP_DRAIN: begin
        if (!pipe_busy && !fit_busy && waiting_for_scale) begin
          state_nxt = DEMAP_SCALE_WAIT;
        end else if (!pipe_busy && !fit_busy) begin
          fifo_push = pending_valid_r;
          pending_valid_nxt = 1'b0;
          state_nxt = DEMAP_SAVE;
        end
      end

      DEMAP_SAVE: begin
        esn0_push = burst_end_r;
        if (!burst_end_r || esn0_ready) state_nxt = DEMAP_IDLE;
      end

      default: state_nxt = DEMAP_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= DEMAP_IDLE;
      pending_valid_r <= 1'b0;
      chunk_ended_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      pending_valid_r <= pending_valid_nxt;
      chunk_ended_r <= chunk_ended_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    ctx_r <= ctx_nxt;
    modulation_r <= modulation_nxt;
    uw_length_r <= uw_length_nxt;
    uw_accepted_r <= uw_accepted_nxt;
    context_r <= context_nxt;
    burst_end_r <= burst_end_nxt;
    pending_r <= pending_nxt;
  end

  // Square each closed segment's correlation into the fitted energy
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      close_valid_r  <= 1'b0;
      square_valid_r <= '0;
    end else begin
      close_valid_r  <= segment_close;
      square_valid_r <= {square_valid_r[1:0], close_valid_r};
    end
  end

  always_ff @(posedge i_clk) begin
    if (segment_close) begin
      close_real_r <= segment_real;
      close_imag_r <= segment_imag;
    end
  end

  pbd_demap_multiply #(
      .A_W(SEGMENT_W),
      .B_W(SEGMENT_W)
  ) u_square_real (
      .i_clk    (i_clk),
      .i_a      (close_real_r),
      .i_b      (close_real_r),
      .o_product(square_real)
  );

  pbd_demap_multiply #(
      .A_W(SEGMENT_W),
      .B_W(SEGMENT_W)
  ) u_square_imag (
      .i_clk    (i_clk),
      .i_a      (close_imag_r),
      .i_b      (close_imag_r),
      .o_product(square_imag)
  );

  always_ff @(posedge i_clk) begin
    square_sum_r <= FIT_W'(unsigned'(square_real) >> FIT_SHIFT)
        + FIT_W'(unsigned'(square_imag) >> FIT_SHIFT);
  end

  assign fit_busy = close_valid_r || (square_valid_r != '0);

  // Queue LLR beats and register the output
  pbd_fifo #(
      .WIDTH($bits(llr_beat_t)),
      .DEPTH(FIFO_DEPTH)
  ) u_llr_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_valid(fifo_push),
      .o_ready(fifo_ready),
      .i_data (fifo_in),
      .o_valid(fifo_valid),
      .i_ready(fifo_pop),
      .o_data (fifo_out),
      .o_count(fifo_count)
  );

  assign fifo_pop = fifo_valid && (!out_valid_r || i_llr_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else if (fifo_pop) begin
      out_valid_r <= 1'b1;
    end else if (i_llr_ready) begin
      out_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fifo_pop) out_r <= fifo_out;
  end

  assign o_llr_valid = out_valid_r;

  // Tell the datapath that a chunk is saved
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_saved_valid <= 1'b0;
    end else begin
      o_saved_valid <= (state_r == DEMAP_SAVE) && (state_nxt == DEMAP_IDLE);
    end
    o_saved <= ctx_r;
  end
  assign o_llr = out_r;

  // Store the Es/N0 sums once the burst's last chunk has drained
  always_comb begin
    esn0_sums.ctx = ctx_r;
    esn0_sums.modulation = modulation_r;
    esn0_sums.aided = 1'b0;
    esn0_sums.scale = context_r.scale;
    esn0_sums.shift = context_r.shift;
    esn0_sums.correlation = context_r.correlation;
    esn0_sums.power = context_r.power;
    esn0_sums.energy = context_r.energy;
    esn0_sums.data_count = context_r.data_count;
    esn0_sums.known_correlation = context_r.known_correlation;
    esn0_sums.known_power = context_r.known_power;
    esn0_sums.known_count = context_r.known_count;
    esn0_sums.ring = ring;
    esn0_sums.labels_match = labels_match_r;
    esn0_sums.segment = context_r.segment;
  end

  // Round the ring ratio to the nearest table, 2.0 to 4.0 in steps of 0.25
  always_comb begin
    logic signed [17:0] step;
    step = (signed'({2'b00, ratio_r}) - 18'(RING_MIN) + 18'sd512) >>> 10;
    if (step < 0) ring = '0;
    else if (step > 18'(RING_STEPS - 1)) ring = RING_W'(RING_STEPS - 1);
    else ring = RING_W'(step);
  end

  // Store the data symbols of every burst by their index in the burst
  pbd_demap_store #(
      .CONTEXTS(CONTEXTS)
  ) u_store (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_write_valid (accumulate),
      .i_write_ctx   (pipe_symbol.ctx),
      .i_write_index (context_r.data_count),
      .i_write_symbol(pipe_symbol.symbol),
      .i_read_valid  (store_read_valid),
      .i_read_ctx    (store_read_ctx),
      .i_read_segment(store_read_segment),
      .o_read_valid  (store_valid),
      .o_read_symbols(store_symbols)
  );

  pbd_demap_walk #(
      .CONTEXTS(CONTEXTS)
  ) u_walk (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_start_valid       (i_start_valid),
      .i_start             (i_start),
      .i_column_valid      (i_column_valid),
      .i_column            (i_column),
      .i_request_valid     (walk_valid),
      .o_request_ready     (walk_ready),
      .i_request           (walk_request),
      .o_store_read_valid  (store_read_valid),
      .o_store_read_ctx    (store_read_ctx),
      .o_store_read_segment(store_read_segment),
      .i_store_valid       (store_valid),
      .i_store_symbols     (store_symbols),
      .o_result_valid      (fit_valid),
      .i_result_ready      (fit_ready),
      .o_result            (fit),
      .o_idle              (walk_idle)
  );

  pbd_demap_final #(
      .CONTEXTS(CONTEXTS)
  ) u_final (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_sums_valid   (esn0_push),
      .o_sums_ready   (esn0_ready),
      .i_sums         (esn0_sums),
      .i_decoded_valid(i_decoded_valid),
      .o_decoded_ready(o_decoded_ready),
      .i_decoded      (i_decoded),
      .o_lookup_ctx   (lookup_ctx),
      .i_lookup_labels(i_apsk_labels[burst_rate_index_r[lookup_ctx]]),
      .o_walk_valid   (walk_valid),
      .i_walk_ready   (walk_ready),
      .o_walk         (walk_request),
      .i_fit_valid    (fit_valid),
      .o_fit_ready    (fit_ready),
      .i_fit          (fit),
      .i_column_valid (i_column_valid),
      .i_column       (i_column),
      .o_esn0_valid   (o_esn0_valid),
      .i_esn0_ready   (i_esn0_ready),
      .o_esn0         (o_esn0),
      .o_idle         (final_idle)
  );

  assign o_idle = (state_r == DEMAP_IDLE) && !fifo_valid && !out_valid_r && final_idle && walk_idle;

  // Count the walk's store reads into the debug state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) walk_reads_r <= '0;
    else if (store_read_valid) walk_reads_r <= walk_reads_r + 1'b1;
  end

  assign o_debug_state = {walk_reads_r, 4'(state_r)};

`ifndef SYNTHESIS
  a_fifo_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fifo_push |-> fifo_ready);

  a_llr_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_llr_valid && !i_llr_ready |=> o_llr_valid && $stable(
      o_llr
  ));

  a_symbol_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_symbol_valid && !o_symbol_ready |=> i_symbol_valid && $stable(
      i_symbol
  ));

  a_chunk_ends_on_pilot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    symbol_accept && i_symbol.chunk_last |-> i_symbol.kind != SYM_DATA);

  a_known_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == DEMAP_SAVE |-> !known_valid_r);

  a_fit_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == DEMAP_SAVE |-> !fit_busy);

  a_fit_not_at_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) square_valid_r[2] |-> state_r != DEMAP_LOAD);

  // Only a chunk that ends with its UW forms the scale at its end
  a_scale_at_end_after_uw :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == DEMAP_DRAIN && state_nxt == DEMAP_SCALE_WAIT |-> uw_accepted_r == uw_length_r);

  a_one_burst_per_chunk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) symbol_accept |-> i_symbol.ctx == ctx_r);
`endif

endmodule

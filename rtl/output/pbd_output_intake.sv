// Hard-decision intake and CRC24A check

module pbd_output_intake
  import pbd_pkg::*;
  import pbd_output_pkg::*;
#(
    parameter int CONTEXTS = NUM_CONTEXTS
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic   i_burst_valid,
    // Only the code parameters of the broadcast are kept here
    /* verilator lint_off UNUSEDSIGNAL */
    input burst_t i_burst,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic       i_hard_valid[NUM_ENGINES],
    output logic       o_hard_ready[NUM_ENGINES],
    input  hard_beat_t i_hard      [NUM_ENGINES],

    input  logic           i_result_valid[NUM_ENGINES],
    output logic           o_result_ready[NUM_ENGINES],
    input  engine_result_t i_result      [NUM_ENGINES],

    output logic                      o_write_valid,
    output logic [PAYLOAD_ADDR_W-1:0] o_write_address,
    output logic [PAYLOAD_WORD_W-1:0] o_write_data,

    output logic     o_decoded_valid[NUM_ENGINES],
    input  logic     i_decoded_ready[NUM_ENGINES],
    output decoded_t o_decoded      [NUM_ENGINES],

    output logic o_idle,
    output logic [1:0] o_debug_state
);

  localparam int ENGINE_W = (NUM_ENGINES > 1) ? $clog2(NUM_ENGINES) : 1;
  localparam int CODE_W = ZC_W + KPRIME_W;
  localparam int WORD_INDEX_W = $clog2(PAYLOAD_WORD_W);
  localparam int CTX_INDEX_W = (CONTEXTS > 1) ? $clog2(CONTEXTS) : 1;

  typedef enum logic [1:0] {
    INTAKE_IDLE,
    INTAKE_LOOKUP,
    INTAKE_RUN,
    INTAKE_FLUSH
  } intake_state_e;

  // Per-engine beat buffers and handshake views
  logic beat_valid[NUM_ENGINES];
  logic beat_pop[NUM_ENGINES];
  hard_beat_t beat[NUM_ENGINES];
  // The beat buffers are only ever drained, so their fill level is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0] beat_count[NUM_ENGINES];
  /* verilator lint_on UNUSEDSIGNAL */

  // Job control
  intake_state_e state_r, state_nxt;
  logic [ENGINE_W-1:0] engine_r, engine_nxt;
  logic [ENGINE_W-1:0] preferred_r, preferred_nxt;
  ctx_t job_ctx_r, job_ctx_nxt;
  paybuf_t job_paybuf_r, job_paybuf_nxt;
  logic [ZC_W-1:0] zc_r, zc_nxt;
  logic [KPRIME_W-1:0] remaining_r, remaining_nxt;
  logic [CODE_W-1:0] code_read_data;
  logic code_read;
  logic [CTX_INDEX_W-1:0] code_read_ctx;
  logic start;
  logic [ENGINE_W-1:0] start_engine;
  // Columns arrive in order, so the column number is not decoded
  /* verilator lint_off UNUSEDSIGNAL */
  hard_beat_t active_beat;
  /* verilator lint_on UNUSEDSIGNAL */
  logic active_valid;
  logic take_beat;
  logic [ZC_W-1:0] take_count;
  logic [LANES-1:0] take_bits;

  // Column stage
  logic column_valid_r, column_valid_nxt;
  logic [LANES-1:0] column_bits_r;
  logic [ZC_W-1:0] column_count_r;
  logic column_last_r;

  // Gearbox and CRC
  logic [GEARBOX_W-1:0] gear_r, gear_nxt;
  logic [FILL_W-1:0] fill_r, fill_nxt;
  logic flush_r, flush_nxt;
  logic [PAYLOAD_WORD_INDEX_W-1:0] word_r, word_nxt;
  logic [CRC_W-1:0] crc_r, crc_nxt;
  logic crc_word_valid_r;
  logic [CRC_W-1:0] crc_step;
  logic [PAYLOAD_WORD_W-1:0] crc_word_r;
  logic emit;
  logic absorb;
  logic job_done;

  // Check and result join
  logic check_held_r[NUM_ENGINES];
  logic check_ok_r[NUM_ENGINES];
  ctx_t check_ctx_r[NUM_ENGINES];
  paybuf_t check_paybuf_r[NUM_ENGINES];
  logic result_held_r[NUM_ENGINES];
  logic result_ready_r[NUM_ENGINES];
  engine_result_t result_r[NUM_ENGINES];
  logic decoded_valid_r[NUM_ENGINES];
  decoded_t decoded_r[NUM_ENGINES];
  logic pair[NUM_ENGINES];
  logic any_busy;
  logic idle_r;

  // Buffer hard beats per engine
  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_beat
    pbd_fifo #(
        .WIDTH($bits(hard_beat_t)),
        .DEPTH(2)
    ) u_beat_fifo (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_flush(1'b0),
        .i_valid(i_hard_valid[engine]),
        .o_ready(o_hard_ready[engine]),
        .i_data (i_hard[engine]),
        .o_valid(beat_valid[engine]),
        .i_ready(beat_pop[engine]),
        .o_data (beat[engine]),
        .o_count(beat_count[engine])
    );

    assign beat_pop[engine] = take_beat && (32'(engine_r) == engine);
  end

  // Keep code parameters per context
  pbd_ram_1r1w #(
      .DEPTH(CONTEXTS),
      .WIDTH(CODE_W),
      .READ_LATENCY(1)
  ) u_code_ram (
      .i_clk          (i_clk),
      .i_write        (i_burst_valid),
      .i_write_address(CTX_INDEX_W'(i_burst.ctx)),
      .i_write_data   ({i_burst.code.zc, i_burst.code.kprime}),
      .i_read         (code_read),
      .i_read_address (code_read_ctx),
      .o_read_data    (code_read_data)
  );

  // Choose the next engine, alternating when both wait
  always_comb begin
    start = 1'b0;
    start_engine = preferred_r;
    for (int offset = NUM_ENGINES - 1; offset >= 0; offset--) begin
      int engine;
      engine = 32'(preferred_r) + offset;
      if (engine >= NUM_ENGINES) engine = engine - NUM_ENGINES;
      if (beat_valid[engine] && !check_held_r[engine]) begin
        start = 1'b1;
        start_engine = ENGINE_W'(engine);
      end
    end
    if (state_r != INTAKE_IDLE) start = 1'b0;
  end

  assign code_read = start;
  assign code_read_ctx = CTX_INDEX_W'(beat[start_engine].ctx);
  assign active_beat = beat[engine_r];
  assign active_valid = beat_valid[engine_r];

  // Mask lanes past Zc and bits past K'
  assign take_count = (KPRIME_W'(zc_r) < remaining_r) ? zc_r : ZC_W'(remaining_r);

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      take_bits[lane] = active_beat.bits[lane] && (lane < 32'(take_count));
    end
  end

  // Step the CRC one cycle after the word leaves, each bit a balanced XOR of its inputs
  for (genvar bit_index = 0; bit_index < CRC_W; bit_index++) begin : g_crc
    localparam logic [PAYLOAD_WORD_W+CRC_W-1:0] MASK = crc24a_mask($clog2(CRC_W)'(bit_index));

    assign crc_step[bit_index] = ^(MASK &{crc_word_r, crc_r});
  end

  // Gearbox moves one word out or one column in per cycle
  assign emit = (fill_r >= FILL_W'(PAYLOAD_WORD_W)) || (flush_r && (fill_r != '0));
  assign absorb = !emit && column_valid_r && !flush_r;
  assign job_done = (state_r == INTAKE_FLUSH) && flush_r && (fill_r == '0) && !crc_word_valid_r;
  assign take_beat = (state_r == INTAKE_RUN) && active_valid && (!column_valid_r || absorb);

  always_comb begin
    state_nxt = state_r;
    engine_nxt = engine_r;
    preferred_nxt = preferred_r;
    job_ctx_nxt = job_ctx_r;
    job_paybuf_nxt = job_paybuf_r;
    zc_nxt = zc_r;
    remaining_nxt = remaining_r;
    column_valid_nxt = column_valid_r;
    gear_nxt = gear_r;
    fill_nxt = fill_r;
    flush_nxt = flush_r;
    word_nxt = word_r;
    crc_nxt = crc_word_valid_r ? crc_step : crc_r;

    // Start a job on its first beat
    if (start) begin
      state_nxt = INTAKE_LOOKUP;
      engine_nxt = start_engine;
      preferred_nxt = (32'(start_engine) == NUM_ENGINES - 1) ? '0 : start_engine + 1'b1;
      job_ctx_nxt = beat[start_engine].ctx;
      job_paybuf_nxt = beat[start_engine].payload_buffer;
    end

    if (state_r == INTAKE_LOOKUP) begin
      state_nxt = INTAKE_RUN;
      zc_nxt = code_read_data[CODE_W-1-:ZC_W];
      remaining_nxt = code_read_data[KPRIME_W-1:0];
      word_nxt = '0;
      crc_nxt = '0;
    end

    // Emit a word, or absorb the staged column
    if (emit) begin
      gear_nxt = gear_r >> PAYLOAD_WORD_W;
      fill_nxt = (fill_r >= FILL_W'(PAYLOAD_WORD_W)) ? fill_r - FILL_W'(PAYLOAD_WORD_W) : '0;
      word_nxt = word_r + 1'b1;
    end else if (absorb) begin
      // Fill is below one word whenever a column is absorbed, so the shift needs six bits
      gear_nxt = gear_r | (GEARBOX_W'(column_bits_r) << fill_r[WORD_INDEX_W-1:0]);
      fill_nxt = fill_r + FILL_W'(column_count_r);
      flush_nxt = column_last_r;
      column_valid_nxt = 1'b0;
    end

    // Stage the next column
    if (take_beat) begin
      column_valid_nxt = 1'b1;
      remaining_nxt = remaining_r - KPRIME_W'(take_count);
      if (active_beat.last) state_nxt = INTAKE_FLUSH;
    end

    if (job_done) begin
      state_nxt = INTAKE_IDLE;
      flush_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= INTAKE_IDLE;
      engine_r <= '0;
      preferred_r <= '0;
      column_valid_r <= 1'b0;
      fill_r <= '0;
      flush_r <= 1'b0;
      gear_r <= '0;
      crc_word_valid_r <= 1'b0;
    end else begin
      crc_word_valid_r <= emit;
      state_r <= state_nxt;
      engine_r <= engine_nxt;
      preferred_r <= preferred_nxt;
      column_valid_r <= column_valid_nxt;
      fill_r <= fill_nxt;
      flush_r <= flush_nxt;
      gear_r <= gear_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    job_ctx_r <= job_ctx_nxt;
    job_paybuf_r <= job_paybuf_nxt;
    zc_r <= zc_nxt;
    remaining_r <= remaining_nxt;
    word_r <= word_nxt;
    crc_r <= crc_nxt;
    crc_word_r <= gear_r[PAYLOAD_WORD_W-1:0];
    if (take_beat) begin
      column_bits_r  <= take_bits;
      column_count_r <= take_count;
      column_last_r  <= active_beat.last;
    end
  end

  // Write payload words
  assign o_write_valid = emit;
  assign o_write_address = {job_paybuf_r, word_r};
  assign o_write_data = gear_r[PAYLOAD_WORD_W-1:0];

  // Join the CRC check with the engine result
  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_join
    assign pair[engine] = check_held_r[engine] && result_held_r[engine] &&
        (!decoded_valid_r[engine] || i_decoded_ready[engine]);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        check_held_r[engine] <= 1'b0;
        result_held_r[engine] <= 1'b0;
        result_ready_r[engine] <= 1'b0;
        decoded_valid_r[engine] <= 1'b0;
      end else begin
        if (job_done && (32'(engine_r) == engine)) begin
          check_held_r[engine] <= 1'b1;
        end else if (pair[engine]) begin
          check_held_r[engine] <= 1'b0;
        end

        if (i_result_valid[engine] && result_ready_r[engine]) begin
          result_held_r[engine]  <= 1'b1;
          result_ready_r[engine] <= 1'b0;
        end else if (pair[engine]) begin
          result_held_r[engine]  <= 1'b0;
          result_ready_r[engine] <= 1'b1;
        end else begin
          result_ready_r[engine] <= !result_held_r[engine];
        end

        if (pair[engine]) begin
          decoded_valid_r[engine] <= 1'b1;
        end else if (i_decoded_ready[engine]) begin
          decoded_valid_r[engine] <= 1'b0;
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (job_done && (32'(engine_r) == engine)) begin
        check_ok_r[engine] <= (crc_r == '0);
        check_ctx_r[engine] <= job_ctx_r;
        check_paybuf_r[engine] <= job_paybuf_r;
      end

      if (i_result_valid[engine] && result_ready_r[engine]) begin
        result_r[engine] <= i_result[engine];
      end

      if (pair[engine]) begin
        decoded_r[engine] <= '{
            ctx: check_ctx_r[engine],
            payload_buffer: check_paybuf_r[engine],
            iterations: result_r[engine].iterations,
            converged: result_r[engine].converged,
            crc_ok: check_ok_r[engine]
        };
      end
    end

    assign o_result_ready[engine]  = result_ready_r[engine];
    assign o_decoded_valid[engine] = decoded_valid_r[engine];
    assign o_decoded[engine]       = decoded_r[engine];
  end

  // Report idle when no beat, check or result is held
  always_comb begin
    any_busy = (state_r != INTAKE_IDLE) || column_valid_r;
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      any_busy = any_busy || beat_valid[engine] || check_held_r[engine] ||
          result_held_r[engine] || decoded_valid_r[engine];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      idle_r <= 1'b0;
    end else begin
      idle_r <= !any_busy;
    end
  end

  assign o_idle = idle_r;

  assign o_debug_state = state_r;

`ifndef SYNTHESIS
  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_check
    ctx_t result_ctx_view;
    paybuf_t result_paybuf_view;
    logic pair_view;
    logic check_view;

    assign result_ctx_view = result_r[engine].ctx;
    assign result_paybuf_view = result_r[engine].payload_buffer;
    assign pair_view = pair[engine];
    assign check_view = check_held_r[engine];

    a_result_matches_check :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pair_view |-> result_ctx_view == check_ctx_r[engine] &&
                    result_paybuf_view == check_paybuf_r[engine]);

    a_no_second_check :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      job_done && (32'(engine_r) == engine) |-> !check_view);
  end

  a_beat_of_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take_beat |-> active_beat.ctx == job_ctx_r && active_beat.payload_buffer == job_paybuf_r);

  a_absorb_below_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) absorb |-> 32'(fill_r) < PAYLOAD_WORD_W);

  a_gearbox_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(fill_r) <= GEARBOX_W);

  a_word_in_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    emit |-> 32'(word_r) < (KPRIME_MAX + PAYLOAD_WORD_W - 1) / PAYLOAD_WORD_W);
`endif

endmodule

// Walk of the Es/N0 fit over decoded symbols

module pbd_demap_walk
  import pbd_pkg::*;
  import pbd_demap_pkg::*;
#(
    parameter int CONTEXTS = NUM_CONTEXTS
) (
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  logic                                  i_start_valid,
    input  raterec_start_t                        i_start,
    input  logic                                  i_column_valid      [NUM_ENGINES],
    input  decoded_column_t                       i_column            [NUM_ENGINES],
    input  logic                                  i_request_valid,
    output logic                                  o_request_ready,
    input  walk_request_t                         i_request,
    output logic                                  o_store_read_valid,
    output ctx_t                                  o_store_read_ctx,
    output logic            [SEGMENT_INDEX_W-1:0] o_store_read_segment,
    input  logic                                  i_store_valid,
    input  stored_segment_t                       i_store_symbols,
    output logic                                  o_result_valid,
    input  logic                                  i_result_ready,
    output walk_result_t                          o_result,
    output logic                                  o_idle
);

  localparam int CONTEXT_W = (CONTEXTS > 1) ? $clog2(CONTEXTS) : 1;
  localparam int LENGTH_W = STORE_INDEX_W + 1;
  localparam int AHEAD = STORE_READ_LATENCY + 2;
  localparam int AHEAD_W = $clog2(AHEAD + 1);

  typedef enum logic [2:0] {
    WALK_IDLE,
    WALK_LOAD,
    WALK_RUN,
    WALK_DRAIN,
    WALK_RESULT
  } walk_state_e;

  walk_state_e state_r, state_nxt;
  logic ready_r;
  /* verilator lint_off UNUSEDSIGNAL */
  // The symbol count is turned into segments as the request is taken
  walk_request_t request_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SEGMENT_COUNT_W-1:0] segments_r;
  logic [FIT_SEGMENT_W:0] last_count_r;
  logic [SEGMENT_INDEX_W-1:0] segment_r, segment_nxt;
  logic [SEGMENT_COUNT_W-1:0] read_segment_r;
  logic [STORE_READ_LATENCY-1:0] reading_r;
  logic known_r[CONTEXTS];

  logic accept;
  logic [LENGTH_W-1:0] length;
  logic skip;
  /* verilator lint_off UNUSEDSIGNAL */
  // The walk reads the decoded bits, not the LLR buffer
  raterec_context_t rows;
  /* verilator lint_on UNUSEDSIGNAL */
  logic load;
  logic segment_valid;
  logic segment_ready;
  logic segment_take;
  logic last_segment;
  segment_bits_t segment_bits;
  logic decoded_idle;
  logic read;
  logic [AHEAD_W-1:0] ahead;
  logic ahead_ready;
  logic ahead_valid;
  stored_segment_t ahead_symbols;
  logic [AHEAD_W-1:0] ahead_count;
  logic fit_done;
  logic fit_enough;
  refit_t fit_ratio;

  assign accept = i_request_valid && ready_r;

  // Keep the first row positions of every burst
  pbd_ram_1r1w #(
      .DEPTH       (CONTEXTS),
      .WIDTH       ($bits(raterec_context_t)),
      .READ_LATENCY(1)
  ) u_rows (
      .i_clk          (i_clk),
      .i_write        (i_start_valid && i_rst_n),
      .i_write_address(CONTEXT_W'(i_start.ctx)),
      .i_write_data   (i_start.rows),
      .i_read         (accept),
      .i_read_address (CONTEXT_W'(i_request.ctx)),
      .o_read_data    (rows)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int ctx = 0; ctx < CONTEXTS; ctx++) known_r[ctx] <= 1'b0;
    end else if (i_start_valid) begin
      known_r[CONTEXT_W'(i_start.ctx)] <= 1'b1;
    end
  end

  // Count the segments of the stored symbols and the symbols of the last one
  assign length = (i_request.data_count > DATA_COUNT_W'(STORE_LIMIT)) ? LENGTH_W'(STORE_LIMIT)
      : LENGTH_W'(i_request.data_count);

  always_ff @(posedge i_clk) begin
    if (accept) begin
      request_r <= i_request;
      segments_r <= SEGMENT_COUNT_W'((length + LENGTH_W'(FIT_SEGMENT - 1)) >> FIT_SEGMENT_W);
      last_count_r <= {1'b0, FIT_SEGMENT_W'(length - 1'b1)} + 1'b1;
    end
  end

  pbd_demap_decoded u_decoded (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_column_valid (i_column_valid),
      .i_column       (i_column),
      .i_load         (load),
      .i_engine       (request_r.engine),
      .i_bank         (request_r.pass[0]),
      .i_qm           (rows.qm),
      .i_shape        (rows.shape),
      .i_positions    (rows.row),
      .i_segments     (segments_r),
      .o_segment_valid(segment_valid),
      .i_segment_ready(segment_ready),
      .o_segment_bits (segment_bits),
      .o_idle         (decoded_idle)
  );

  // Walk every burst whose row positions are known and that has symbols
  // A ctx whose positions were sent while the unit was in reset gives no fit.
  assign skip = !known_r[CONTEXT_W'(i_request.ctx)] || (i_request.data_count == '0);
  assign load = (state_r == WALK_LOAD);
  assign segment_ready = (state_r == WALK_RUN) && ahead_valid;
  assign segment_take = segment_valid && segment_ready;
  assign last_segment = (SEGMENT_COUNT_W'(segment_r) + 1'b1 == segments_r);

  // Sequence one walk
  always_comb begin
    state_nxt   = state_r;
    segment_nxt = segment_r;

    case (state_r)
      WALK_IDLE: begin
        segment_nxt = '0;
        if (accept) state_nxt = skip ? WALK_RESULT : WALK_LOAD;
      end

      WALK_LOAD: state_nxt = WALK_RUN;

      WALK_RUN: begin
        if (segment_take) begin
          segment_nxt = segment_r + 1'b1;
          if (last_segment) state_nxt = WALK_DRAIN;
        end
      end

      WALK_DRAIN: begin
        if (fit_done) state_nxt = i_result_ready ? WALK_IDLE : WALK_RESULT;
      end

      WALK_RESULT: begin
        if (i_result_ready) state_nxt = WALK_IDLE;
      end

      default: state_nxt = WALK_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r   <= WALK_IDLE;
      ready_r   <= 1'b0;
      segment_r <= '0;
    end else begin
      state_r   <= state_nxt;
      ready_r   <= (state_nxt == WALK_IDLE);
      segment_r <= segment_nxt;
    end
  end

  // Read the stored segments ahead of their bits
  // A read is made while the segments read and not yet taken, those on their way included, leave
  // a place in the queue. The queue then holds one read more than the store's latency, so a
  // segment can be taken every cycle, and the decoded bits find their symbols waiting.
  assign ahead = ahead_count + AHEAD_W'(reading_r[0]) + AHEAD_W'(reading_r[1]);
  assign read = (state_r == WALK_LOAD || state_r == WALK_RUN)
      && (read_segment_r < segments_r) && (ahead < AHEAD_W'(AHEAD));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) reading_r <= '0;
    else reading_r <= {reading_r[0], read};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || accept) read_segment_r <= '0;
    else if (read) read_segment_r <= read_segment_r + 1'b1;
  end

  assign o_store_read_valid = read;
  assign o_store_read_ctx = request_r.ctx;
  assign o_store_read_segment = SEGMENT_INDEX_W'(read_segment_r);

  pbd_fifo #(
      .WIDTH($bits(stored_segment_t)),
      .DEPTH(AHEAD)
  ) u_ahead (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_valid(i_store_valid),
      .o_ready(ahead_ready),
      .i_data (i_store_symbols),
      .o_valid(ahead_valid),
      .i_ready(segment_take),
      .o_data (ahead_symbols),
      .o_count(ahead_count)
  );

  pbd_demap_fit u_fit (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_clear          (accept),
      .i_modulation     (request_r.modulation),
      .i_labels         (request_r.labels),
      .i_segment_valid  (segment_take),
      .i_segment_bits   (segment_bits),
      .i_segment_symbols(ahead_symbols),
      .i_segment_count  (last_segment ? last_count_r : (FIT_SEGMENT_W + 1)'(FIT_SEGMENT)),
      .i_segment_last   (last_segment),
      .o_done           (fit_done),
      .o_enough         (fit_enough),
      .o_ratio          (fit_ratio)
  );

  assign o_request_ready = ready_r;
  assign o_result_valid = (state_r == WALK_RESULT) || (state_r == WALK_DRAIN && fit_done);
  assign o_result.ctx = request_r.ctx;
  assign o_result.fitted = fit_enough;
  assign o_result.ratio = fit_enough ? fit_ratio : '0;
  assign o_idle = (state_r == WALK_IDLE) && decoded_idle;

`ifndef SYNTHESIS
  logic outstanding_r;
  logic [STORE_READ_LATENCY-1:0] reads_r;

  // Follow the reads through the store's latency, cleared by the reset as the store's own stages
  // are, so that a reset during a walk leaves no read owed
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) reads_r <= '0;
    else reads_r <= STORE_READ_LATENCY'({reads_r, o_store_read_valid});
  end
  logic [PASS_W-1:0] bank_pass_r[NUM_ENGINES][2];
  logic bank_filled_r[NUM_ENGINES][2];

  // Note the pass that each bank holds
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int engine = 0; engine < NUM_ENGINES; engine++) begin
        bank_filled_r[engine][0] <= 1'b0;
        bank_filled_r[engine][1] <= 1'b0;
      end
    end else begin
      for (int engine = 0; engine < NUM_ENGINES; engine++) begin
        if (i_column_valid[engine]) begin
          bank_filled_r[engine][i_column[engine].pass[0]] <= 1'b1;
          bank_pass_r[engine][i_column[engine].pass[0]]   <= i_column[engine].pass;
        end
      end
    end
  end

  // Count the requests that still owe a result
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      outstanding_r <= 1'b0;
    end else if (accept) begin
      outstanding_r <= 1'b1;
    end else if (o_result_valid && i_result_ready) begin
      outstanding_r <= 1'b0;
    end
  end

  a_accept_when_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> !outstanding_r);

  a_result_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_result_valid |-> outstanding_r);

  a_result_ctx :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_result_valid |-> o_result.ctx == request_r.ctx);

  a_result_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_result_valid && !i_result_ready |=> o_result_valid && $stable(
      o_result
  ));

  a_ready_only_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_request_ready |-> state_r == WALK_IDLE);

  a_rows_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    load |-> known_r[CONTEXT_W'(request_r.ctx)]);

  a_rows_match_modulation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load |-> rows.qm == bits_per_symbol(
      request_r.modulation
  ));

  a_decoded_idle_at_accept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> decoded_idle);

  a_ahead_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_store_valid |-> ahead_ready);

  a_ahead_empty_at_accept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    accept |-> !ahead_valid && reading_r == '0);

  a_segments_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    load |-> segments_r != '0 && segments_r <= SEGMENT_COUNT_W'(FIT_SEGMENTS));

  a_store_answers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_store_valid == reads_r[STORE_READ_LATENCY-1]);

  // The demapper takes an engine's next result only after the walk, so the walked bank holds the
  // result's pass and stays untouched until the last read
  a_bank_holds_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    accept && !skip |-> bank_filled_r[i_request.engine][i_request.pass[0]]
      && bank_pass_r[i_request.engine][i_request.pass[0]] == i_request.pass);

  a_bank_untouched_at_accept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    accept && !skip |-> !(i_column_valid[i_request.engine]
      && i_column[i_request.engine].pass[0] == i_request.pass[0]));

  a_bank_untouched :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r inside {WALK_LOAD, WALK_RUN} |-> !(i_column_valid[request_r.engine]
      && i_column[request_r.engine].pass[0] == request_r.pass[0]));

  a_request_ctx_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_request_valid |-> 32'(i_request.ctx) < CONTEXTS);

  a_start_ctx_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_start_valid |-> 32'(i_start.ctx) < CONTEXTS);
`endif

endmodule

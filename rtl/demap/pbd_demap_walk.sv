// Walk of the Es/N0 fit over decoded symbols

module pbd_demap_walk
  import pbd_pkg::*;
  import pbd_demap_pkg::*;
#(
    parameter int CONTEXTS = NUM_CONTEXTS
) (
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  logic                                i_start_valid,
    input  raterec_start_t                      i_start,
    input  logic                                i_column_valid    [NUM_ENGINES],
    input  decoded_column_t                     i_column          [NUM_ENGINES],
    input  logic                                i_request_valid,
    output logic                                o_request_ready,
    input  walk_request_t                       i_request,
    output logic                                o_store_read_valid,
    output ctx_t                                o_store_read_ctx,
    output logic            [STORE_INDEX_W-2:0] o_store_read_pair,
    input  logic                                i_store_valid,
    input  stored_symbol_t                      i_store_even,
    input  stored_symbol_t                      i_store_odd,
    output logic                                o_result_valid,
    input  logic                                i_result_ready,
    output walk_result_t                        o_result,
    output logic                                o_idle
);

  localparam int CONTEXT_W = (CONTEXTS > 1) ? $clog2(CONTEXTS) : 1;
  localparam int LENGTH_W = STORE_INDEX_W + 1;
  localparam int PAIR_W = STORE_INDEX_W - 1;

  typedef enum logic [2:0] {
    WALK_IDLE,
    WALK_LOAD,
    WALK_RUN,
    WALK_GAP,
    WALK_FLUSH,
    WALK_DRAIN,
    WALK_RESULT
  } walk_state_e;

  walk_state_e state_r, state_nxt;
  logic ready_r;
  logic reading_r;
  walk_request_t request_r;
  logic [PAIR_W-1:0] pair_r, pair_nxt;
  walk_result_t result_r, result_nxt;
  logic known_r[CONTEXTS];

  logic accept;
  logic [LENGTH_W-1:0] length;
  logic [LENGTH_W-1:0] odd_index;
  logic last_pair;
  logic skip;
  /* verilator lint_off UNUSEDSIGNAL */
  // The walk reads the decoded bits, not the LLR buffer
  raterec_context_t rows;
  /* verilator lint_on UNUSEDSIGNAL */
  logic load;
  logic ready;
  logic [5:0] segments;
  logic segment_valid;
  logic segment_ready;
  logic [QM_MAX-1:0][31:0] segment_bits;
  logic decoded_idle;
  logic step;
  logic flush;
  logic [QM_MAX-1:0] even_bits;
  logic [QM_MAX-1:0] odd_bits;
  logic fit_done;
  logic fit_enough;
  refit_t fit_ratio;

  assign accept = i_request_valid && ready_r;
  assign length = (request_r.data_count > DATA_COUNT_W'(STORE_LIMIT)) ? LENGTH_W'(STORE_LIMIT)
      : LENGTH_W'(request_r.data_count);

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
      .i_segments     (segments),
      .o_segment_valid(segment_valid),
      .i_segment_ready(segment_ready),
      .o_segment_bits (segment_bits),
      .o_idle         (decoded_idle)
  );

  // Take the pairs of each segment in turn
  assign segments = 6'((length + LENGTH_W'(31)) >> 5);
  assign ready = segment_valid;
  assign segment_ready = step && (pair_r[3:0] == 4'hf || last_pair);

  always_comb begin
    for (int row = 0; row < QM_MAX; row++) begin
      even_bits[row] = segment_bits[row][{pair_r[3:0], 1'b0}];
      odd_bits[row]  = segment_bits[row][{pair_r[3:0], 1'b1}];
    end
  end

  // Walk every burst whose row positions are known and that has symbols
  // A ctx whose positions were sent while the unit was in reset gives no fit.
  assign skip = !known_r[CONTEXT_W'(i_request.ctx)] || (i_request.data_count == '0);
  assign load = (state_r == WALK_LOAD);
  assign step = (state_r == WALK_RUN) && ready;
  assign flush = (state_r == WALK_FLUSH);
  assign odd_index = LENGTH_W'({pair_r, 1'b1});
  assign last_pair = (LENGTH_W'({pair_r, 1'b0}) + LENGTH_W'(2) >= length);

  // Sequence one walk
  always_comb begin
    state_nxt  = state_r;
    pair_nxt   = pair_r;
    result_nxt = result_r;

    case (state_r)
      WALK_IDLE: begin
        pair_nxt = '0;
        if (accept) begin
          result_nxt = '0;
          result_nxt.ctx = i_request.ctx;
          state_nxt = skip ? WALK_RESULT : WALK_LOAD;
        end
      end

      WALK_LOAD: state_nxt = WALK_RUN;

      WALK_RUN: begin
        if (step) begin
          pair_nxt = pair_r + 1'b1;
          if (last_pair) state_nxt = WALK_GAP;
        end
      end

      // Leave a cycle before the flush, because the fit takes the two groups of a closed segment
      // in consecutive cycles
      WALK_GAP: state_nxt = WALK_FLUSH;

      WALK_FLUSH: state_nxt = WALK_DRAIN;

      WALK_DRAIN: begin
        if (fit_done) begin
          result_nxt.fitted = fit_enough;
          result_nxt.ratio = fit_enough ? fit_ratio : '0;
          state_nxt = WALK_RESULT;
        end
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
      reading_r <= 1'b0;
    end else begin
      state_r   <= state_nxt;
      ready_r   <= (state_nxt == WALK_IDLE);
      reading_r <= (state_nxt == WALK_RUN);
    end
  end

  always_ff @(posedge i_clk) begin
    pair_r   <= pair_nxt;
    result_r <= result_nxt;
    if (accept) request_r <= i_request;
  end

  // Read the pair at the walk's position in every cycle of the walk
  // The read does not wait for the step, because it enables 256 macros in the ASAP7 build. A
  // stalled cycle reads the same pair again.
  assign o_store_read_valid = reading_r;
  assign o_store_read_ctx   = request_r.ctx;
  assign o_store_read_pair  = pair_r;

  pbd_demap_fit u_fit (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_clear      (accept),
      .i_modulation (request_r.modulation),
      .i_labels     (request_r.labels),
      .i_pair_valid (step),
      .i_odd_valid  (odd_index < length),
      .i_flush      (flush),
      .i_even_bits  (even_bits),
      .i_odd_bits   (odd_bits),
      .i_pair_offset(pair_r[FIT_SEGMENT_W-2:0]),
      .i_store_valid(i_store_valid),
      .i_store_even (i_store_even),
      .i_store_odd  (i_store_odd),
      .o_done       (fit_done),
      .o_enough     (fit_enough),
      .o_ratio      (fit_ratio)
  );

  assign o_request_ready = ready_r;
  assign o_result_valid = (state_r == WALK_RESULT);
  assign o_result = result_r;
  assign o_idle = (state_r == WALK_IDLE);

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

  a_decoded_idle_at_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load |-> decoded_idle);

  a_rows_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    load |-> known_r[CONTEXT_W'(request_r.ctx)]);

  a_rows_match_modulation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load |-> rows.qm == bits_per_symbol(
      request_r.modulation
  ));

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
    state_r inside {WALK_LOAD, WALK_RUN, WALK_GAP} |-> !(i_column_valid[request_r.engine]
      && i_column[request_r.engine].pass[0] == request_r.pass[0]));

  a_request_ctx_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_request_valid |-> 32'(i_request.ctx) < CONTEXTS);

  a_start_ctx_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_start_valid |-> 32'(i_start.ctx) < CONTEXTS);
`endif

endmodule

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
    output logic            [STORE_INDEX_W-1:0] o_store_read_index,
    input  logic                                i_store_valid,
    input  logic                                i_store_fresh,
    input  stored_symbol_t                      i_store_symbol,
    output logic                                o_result_valid,
    input  logic                                i_result_ready,
    output walk_result_t                        o_result,
    output logic                                o_idle
);

  localparam int CONTEXT_W = (CONTEXTS > 1) ? $clog2(CONTEXTS) : 1;
  localparam int ENGINE_W = $clog2(NUM_ENGINES);
  localparam int LENGTH_W = STORE_INDEX_W + 1;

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
  walk_request_t request_r;
  logic [STORE_INDEX_W-1:0] index_r, index_nxt;
  logic spoiled_r, spoiled_nxt;
  walk_result_t result_r, result_nxt;
  logic known_r[CONTEXTS];

  logic accept;
  logic [LENGTH_W-1:0] length;
  logic skip;
  /* verilator lint_off UNUSEDSIGNAL */
  // The walk reads the decoded bits, not the LLR buffer
  raterec_context_t rows;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ENGINE_W-1:0] engine;
  logic [PASS_W-1:0] pass;
  logic holds;
  logic arrival;
  logic load;
  logic fetch;
  logic ready;
  logic step;
  logic flush;
  logic [QM_MAX-1:0] bits;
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

  // Check the bank at acceptance and watch it for columns until the result is formed
  assign engine = (state_r == WALK_IDLE) ? i_request.engine : request_r.engine;
  assign pass   = (state_r == WALK_IDLE) ? i_request.pass : request_r.pass;

  pbd_demap_decoded u_decoded (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_column_valid(i_column_valid),
      .i_column      (i_column),
      .i_engine      (engine),
      .i_pass        (pass),
      .o_holds       (holds),
      .o_arrival     (arrival),
      .i_load        (load),
      .i_qm          (rows.qm),
      .i_shape       (rows.shape),
      .i_positions   (rows.row),
      .i_fetch       (fetch),
      .o_ready       (ready),
      .i_step        (step),
      .o_bits        (bits)
  );

  // A burst whose bank or row positions are unknown, or that has no symbols, is not walked
  assign skip = !holds || arrival || !known_r[CONTEXT_W'(i_request.ctx)]
      || (i_request.data_count == '0);
  assign load = (state_r == WALK_LOAD);
  assign fetch = (state_r == WALK_RUN);
  assign step = (state_r == WALK_RUN) && ready;
  assign flush = (state_r == WALK_FLUSH);

  // Sequence one walk
  always_comb begin
    state_nxt   = state_r;
    index_nxt   = index_r;
    spoiled_nxt = spoiled_r || arrival;
    result_nxt  = result_r;

    case (state_r)
      WALK_IDLE: begin
        index_nxt   = '0;
        spoiled_nxt = 1'b0;
        if (accept) begin
          result_nxt = '0;
          result_nxt.ctx = i_request.ctx;
          state_nxt = skip ? WALK_RESULT : WALK_LOAD;
        end
      end

      WALK_LOAD: state_nxt = WALK_RUN;

      WALK_RUN: begin
        if (step) begin
          index_nxt = index_r + 1'b1;
          if (LENGTH_W'(index_r) == length - 1'b1) state_nxt = WALK_GAP;
        end
      end

      // Leave a cycle before the flush, because the fit takes the two groups of a closed segment
      // in consecutive cycles
      WALK_GAP: state_nxt = WALK_FLUSH;

      WALK_FLUSH: state_nxt = WALK_DRAIN;

      WALK_DRAIN: begin
        if (fit_done) begin
          result_nxt.fitted = !spoiled_nxt && fit_enough;
          result_nxt.ratio = (!spoiled_nxt && fit_enough) ? fit_ratio : '0;
          state_nxt = WALK_RESULT;
        end
      end

      WALK_RESULT: begin
        spoiled_nxt = spoiled_r;
        if (i_result_ready) state_nxt = WALK_IDLE;
      end

      default: state_nxt = WALK_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= WALK_IDLE;
      ready_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      ready_r <= (state_nxt == WALK_IDLE);
    end
  end

  always_ff @(posedge i_clk) begin
    index_r   <= index_nxt;
    spoiled_r <= spoiled_nxt;
    result_r  <= result_nxt;
    if (accept) request_r <= i_request;
  end

  // Read the stored symbol of every step
  assign o_store_read_valid = step;
  assign o_store_read_ctx   = request_r.ctx;
  assign o_store_read_index = index_r;

  pbd_demap_fit u_fit (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_clear       (accept),
      .i_modulation  (request_r.modulation),
      .i_labels      (request_r.labels),
      .i_symbol_valid(step),
      .i_flush       (flush),
      .i_bits        (bits),
      .i_offset      (index_r[STORE_PAGE_W-1:0]),
      .i_store_valid (i_store_valid),
      .i_store_fresh (i_store_fresh),
      .i_store_symbol(i_store_symbol),
      .o_done        (fit_done),
      .o_enough      (fit_enough),
      .o_ratio       (fit_ratio)
  );

  assign o_request_ready = ready_r;
  assign o_result_valid = (state_r == WALK_RESULT);
  assign o_result = result_r;
  assign o_idle = (state_r == WALK_IDLE);

`ifndef SYNTHESIS
  logic outstanding_r;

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

  a_store_answers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_store_valid == $past(
      o_store_read_valid, STORE_READ_LATENCY
  ));

  a_request_ctx_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_request_valid |-> 32'(i_request.ctx) < CONTEXTS);

  a_start_ctx_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_start_valid |-> 32'(i_start.ctx) < CONTEXTS);
`endif

endmodule

// LLR buffer owner tokens and burst setup

module pbd_raterec_owner
  import pbd_pkg::*;
  import pbd_demap_pkg::*;
#(
    parameter int BUFFERS  = NUM_LLR_BUFFERS,
    parameter int CONTEXTS = NUM_CONTEXTS
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_burst_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the code, carrier and end time of a burst are kept
    input  burst_t                 i_burst,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                   i_llr_request_valid,
    output logic                   o_llr_request_ready,
    input  ctx_t                   i_llr_request,
    output logic                   o_llr_grant_valid,
    output llr_grant_t             o_llr_grant,
    input  logic                   i_llr_abort_valid,
    input  ctx_t                   i_llr_abort,
    output logic                   o_chunk_done_valid,
    output ctx_t                   o_chunk_done,
    output logic                   o_job_valid,
    input  logic                   i_job_ready,
    output decode_job_t            o_job,
    input  logic                   i_release_valid    [NUM_ENGINES],
    input  llrbuf_t                i_release_buffer   [NUM_ENGINES],
    output logic                   o_context_valid,
    input  logic                   i_context_ready,
    output ctx_t                   o_context_ctx,
    output raterec_context_t       o_context,
    output logic                   o_shape_valid,
    output llrbuf_t                o_shape_buffer,
    output buffer_shape_t          o_shape,
    output logic                   o_start_valid,
    output raterec_start_t         o_start,
    input  logic                   i_active,
    input  ctx_t                   i_active_ctx,
    input  logic                   i_marker_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Every marker ends a chunk, so its chunk flag is redundant here
    input  marker_t                i_marker,
    /* verilator lint_on UNUSEDSIGNAL */
    output buffer_state_e          o_buffer_state     [    BUFFERS],
    output ctx_t                   o_buffer_owner     [    BUFFERS],
    output logic                   o_idle,
    output logic             [3:0] o_debug_state
);

  localparam int JOB_ENTRY_W = CTX_W + LLRBUF_W;

  // Index the buffer arrays with BUFFER_W bits, because a reduced build has fewer buffers than
  // llrbuf_t can name
  localparam int BUFFER_W = $clog2(BUFFERS);
  localparam int CONTEXT_W = $clog2(CONTEXTS);

  typedef enum logic [3:0] {
    SETUP_IDLE,
    SETUP_READ,
    SETUP_FILLER,
    SETUP_FILLER_WAIT,
    SETUP_ROW_MOD,
    SETUP_ROW_MOD_WAIT,
    SETUP_ROW_COLUMN,
    SETUP_ROW_COLUMN_WAIT,
    SETUP_WRITE,
    SETUP_GRANT
  } setup_state_e;

  buffer_state_e state_r[BUFFERS], state_nxt[BUFFERS];
  ctx_t owner_r[BUFFERS], owner_nxt[BUFFERS];
  logic [BUFFERS-1:0] aborted_r, aborted_nxt;

  setup_state_e setup_r, setup_nxt;
  ctx_t setup_ctx_r, setup_ctx_nxt;
  llrbuf_t setup_buffer_r, setup_buffer_nxt;
  logic setup_aborted_r, setup_aborted_nxt;
  logic setup_aborted;
  logic abort_deferred;
  code_shape_t code_r, code_nxt;
  logic [KPRIME_W-1:0] filler_start_r, filler_start_nxt;
  logic [NCB_W-1:0] kept_length_r, kept_length_nxt;
  logic [1:0] row_r, row_nxt;
  logic [DIVIDER_W-1:0] row_offset_r, row_offset_nxt;
  raterec_context_t context_r, context_nxt;

  logic grant_valid_r, grant_valid_nxt;
  llr_grant_t grant_r, grant_nxt;
  logic chunk_done_valid_r, chunk_done_valid_nxt;
  ctx_t chunk_done_r, chunk_done_nxt;
  logic job_read_r, job_read_nxt;
  logic job_valid_r, job_valid_nxt;
  decode_job_t job_r, job_nxt;
  logic [JOB_ENTRY_W-1:0] job_entry_r, job_entry_nxt;

  logic [BUFFERS-1:0] free;
  logic any_free;
  llrbuf_t free_index;
  logic request_accept;

  logic divider_start;
  logic [DIVIDER_W-1:0] divider_numerator;
  logic [DIVIDER_W-1:0] divider_divisor;
  logic divider_busy;
  logic divider_done;
  /* verilator lint_off UNUSEDSIGNAL */
  // Quotients are column numbers below 64
  logic [DIVIDER_W-1:0] divider_quotient;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [DIVIDER_W-1:0] divider_remainder;
  logic [DIVIDER_W-1:0] kept_position;

  code_shape_t shape_table_data;
  job_info_t job_table_data;
  code_shape_t burst_shape;
  job_info_t burst_job;

  logic job_push;
  logic job_pop;
  logic job_fifo_valid;
  logic job_fifo_ready;
  logic [JOB_ENTRY_W-1:0] job_fifo_data;
  /* verilator lint_off UNUSEDSIGNAL */
  // The queue holds one entry per buffer at most, so its count is not needed
  logic [$clog2(BUFFERS+1)-1:0] job_fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Store burst parameters at acceptance
  always_comb begin
    burst_shape.kprime = i_burst.code.kprime;
    burst_shape.zc = i_burst.code.zc;
    burst_shape.filler = i_burst.code.filler;
    burst_shape.ncb = i_burst.code.ncb;
    burst_shape.qm = i_burst.code.qm;
    burst_shape.data_symbols = i_burst.data_symbols;
    burst_job.end_time = i_burst.end_time;
    burst_job.carrier = i_burst.carrier;
    burst_job.code = i_burst.code;
  end

  pbd_ram_1r1w #(
      .DEPTH       (CONTEXTS),
      .WIDTH       ($bits(code_shape_t)),
      .READ_LATENCY(1)
  ) u_shape_table (
      .i_clk          (i_clk),
      .i_write        (i_burst_valid),
      .i_write_address(CONTEXT_W'(i_burst.ctx)),
      .i_write_data   (burst_shape),
      .i_read         (request_accept),
      .i_read_address (CONTEXT_W'(i_llr_request)),
      .o_read_data    (shape_table_data)
  );

  pbd_ram_1r1w #(
      .DEPTH       (CONTEXTS),
      .WIDTH       ($bits(job_info_t)),
      .READ_LATENCY(1)
  ) u_job_table (
      .i_clk          (i_clk),
      .i_write        (i_burst_valid),
      .i_write_address(CONTEXT_W'(i_burst.ctx)),
      .i_write_data   (burst_job),
      .i_read         (job_pop),
      .i_read_address (CONTEXT_W'(job_fifo_data[JOB_ENTRY_W-1-:CTX_W])),
      .o_read_data    (job_table_data)
  );

  // Find the lowest free buffer
  always_comb begin
    free_index = '0;
    for (int b = BUFFERS - 1; b >= 0; b--) begin
      free[b] = (state_r[b] == BUF_FREE);
      if (free[b]) free_index = LLRBUF_W'(b);
    end
    any_free = |free;
  end

  assign o_llr_request_ready = (setup_r == SETUP_IDLE) && any_free;
  assign request_accept = i_llr_request_valid && o_llr_request_ready;

  pbd_raterec_divider #(
      .WIDTH(DIVIDER_W)
  ) u_divider (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_start    (divider_start),
      .i_numerator(divider_numerator),
      .i_divisor  (divider_divisor),
      .o_busy     (divider_busy),
      .o_done     (divider_done),
      .o_quotient (divider_quotient),
      .o_remainder(divider_remainder)
  );

  // Map a kept position back past the filler bits
  assign kept_position = (code_r.filler != '0 && divider_remainder >= DIVIDER_W'(filler_start_r))
      ? divider_remainder + DIVIDER_W'(code_r.filler) : divider_remainder;

  // Defer an abort to the end of the burst's chunk in flight, unless that chunk ends now
  assign abort_deferred = i_active && i_active_ctx == i_llr_abort
      && !(i_marker_valid && i_marker.ctx == i_llr_abort);

  // Take an abort that arrives in the grant cycle too, so the buffer cannot leak
  assign setup_aborted = setup_aborted_r || (i_llr_abort_valid && i_llr_abort == setup_ctx_r);

  // Derive the filler split and the start of every interleaver row
  always_comb begin
    setup_nxt = setup_r;
    setup_ctx_nxt = setup_ctx_r;
    setup_buffer_nxt = setup_buffer_r;
    setup_aborted_nxt = setup_aborted_r;
    code_nxt = code_r;
    filler_start_nxt = filler_start_r;
    kept_length_nxt = kept_length_r;
    row_nxt = row_r;
    row_offset_nxt = row_offset_r;
    context_nxt = context_r;
    divider_start = 1'b0;
    divider_numerator = '0;
    divider_divisor = DIVIDER_W'(1);
    grant_valid_nxt = 1'b0;
    grant_nxt = grant_r;

    case (setup_r)
      SETUP_IDLE: begin
        if (request_accept) begin
          setup_nxt = SETUP_READ;
          setup_ctx_nxt = i_llr_request;
          setup_buffer_nxt = free_index;
          setup_aborted_nxt = 1'b0;
        end
      end

      SETUP_READ: begin
        code_nxt = shape_table_data;
        filler_start_nxt = shape_table_data.kprime - KPRIME_W'({shape_table_data.zc, 1'b0});
        kept_length_nxt = shape_table_data.ncb - NCB_W'(shape_table_data.filler);
        row_nxt = '0;
        row_offset_nxt = '0;
        context_nxt = '0;
        context_nxt.buffer = setup_buffer_r;
        context_nxt.qm = shape_table_data.qm;
        context_nxt.shape.zc = shape_table_data.zc;
        context_nxt.shape.has_filler = (shape_table_data.filler != '0);
        setup_nxt = SETUP_FILLER;
      end

      SETUP_FILLER: begin
        divider_start = 1'b1;
        divider_numerator = DIVIDER_W'(filler_start_r);
        divider_divisor = DIVIDER_W'(code_r.zc);
        setup_nxt = SETUP_FILLER_WAIT;
      end

      SETUP_FILLER_WAIT: begin
        if (divider_done) begin
          context_nxt.shape.filler_column = COLUMN_W'(divider_quotient);
          context_nxt.shape.filler_lane = ZC_W'(divider_remainder);
          setup_nxt = (code_r.qm == '0) ? SETUP_WRITE : SETUP_ROW_MOD;
        end
      end

      SETUP_ROW_MOD: begin
        divider_start = 1'b1;
        divider_numerator = row_offset_r;
        divider_divisor = DIVIDER_W'(kept_length_r);
        setup_nxt = SETUP_ROW_MOD_WAIT;
      end

      SETUP_ROW_MOD_WAIT: begin
        if (divider_done) begin
          setup_nxt = SETUP_ROW_COLUMN;
        end
      end

      SETUP_ROW_COLUMN: begin
        divider_start = 1'b1;
        divider_numerator = kept_position;
        divider_divisor = DIVIDER_W'(code_r.zc);
        setup_nxt = SETUP_ROW_COLUMN_WAIT;
      end

      SETUP_ROW_COLUMN_WAIT: begin
        if (divider_done) begin
          context_nxt.row[row_r].column = COLUMN_W'(divider_quotient);
          context_nxt.row[row_r].lane = ZC_W'(divider_remainder);
          row_nxt = row_r + 1'b1;
          row_offset_nxt = row_offset_r + DIVIDER_W'(code_r.data_symbols);
          setup_nxt = (3'(row_r) + 3'd1 >= code_r.qm) ? SETUP_WRITE : SETUP_ROW_MOD;
        end
      end

      SETUP_WRITE: begin
        if (i_context_ready) begin
          setup_nxt = SETUP_GRANT;
        end
      end

      SETUP_GRANT: begin
        grant_valid_nxt = !setup_aborted;
        grant_nxt.ctx = setup_ctx_r;
        grant_nxt.buffer = setup_buffer_r;
        setup_nxt = SETUP_IDLE;
      end

      default: setup_nxt = SETUP_IDLE;
    endcase

    if (i_llr_abort_valid && setup_r != SETUP_IDLE && i_llr_abort == setup_ctx_r) begin
      setup_aborted_nxt = 1'b1;
    end
  end

  assign o_context_valid = (setup_r == SETUP_WRITE);
  assign o_context_ctx = setup_ctx_r;
  assign o_context = context_r;
  assign o_shape_valid = (setup_r == SETUP_WRITE) && i_context_ready;
  assign o_shape_buffer = setup_buffer_r;
  assign o_shape = context_r.shape;

  // Announce the row starts once per set-up, aborted or not, a cycle ahead of the grant
  assign o_start_valid = (setup_r == SETUP_GRANT);
  assign o_start.ctx = setup_ctx_r;
  assign o_start.rows = context_r;

  // Queue finished bursts for the decoder scheduler
  assign job_push = i_marker_valid && i_marker.burst_end && !i_marker.discard
      && !aborted_r[BUFFER_W'(i_marker.buffer)] && state_r[BUFFER_W'(i_marker.buffer)] == BUF_WRITE
      && !(i_llr_abort_valid && i_llr_abort == i_marker.ctx);
  assign job_pop = job_fifo_valid && !job_valid_r && !job_read_r;

  // Drop a job whose burst was aborted after its last chunk, before it is offered
  logic job_dropped;

  assign job_dropped = aborted_r[job_entry_r[BUFFER_W-1:0]] || (i_llr_abort_valid &&
      i_llr_abort == job_entry_r[JOB_ENTRY_W-1-:CTX_W]);

  pbd_fifo #(
      .WIDTH(JOB_ENTRY_W),
      .DEPTH(BUFFERS)
  ) u_job_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_valid(job_push),
      .o_ready(job_fifo_ready),
      .i_data ({i_marker.ctx, i_marker.buffer}),
      .o_valid(job_fifo_valid),
      .i_ready(job_pop),
      .o_data (job_fifo_data),
      .o_count(job_fifo_count)
  );

  // Track every buffer's owner
  always_comb begin
    state_nxt = state_r;
    owner_nxt = owner_r;
    aborted_nxt = aborted_r;
    job_read_nxt = job_read_r;
    job_valid_nxt = job_valid_r;
    job_nxt = job_r;
    job_entry_nxt = job_entry_r;
    chunk_done_valid_nxt = 1'b0;
    chunk_done_nxt = chunk_done_r;

    if (request_accept) begin
      state_nxt[BUFFER_W'(free_index)]   = BUF_SETUP;
      owner_nxt[BUFFER_W'(free_index)]   = i_llr_request;
      aborted_nxt[BUFFER_W'(free_index)] = 1'b0;
    end

    if (setup_r == SETUP_GRANT) begin
      state_nxt[BUFFER_W'(setup_buffer_r)] = setup_aborted ? BUF_FREE : BUF_WRITE;
    end

    if (i_llr_abort_valid) begin
      for (int b = 0; b < BUFFERS; b++) begin
        if (state_r[b] == BUF_WRITE && owner_r[b] == i_llr_abort) begin
          if (abort_deferred) begin
            aborted_nxt[b] = 1'b1;
          end else begin
            state_nxt[b] = BUF_FREE;
          end
        end
        if (state_r[b] == BUF_QUEUED && owner_r[b] == i_llr_abort &&
            !(job_valid_r && job_r.buffer == LLRBUF_W'(b))) begin
          aborted_nxt[b] = 1'b1;
        end
      end
    end

    if (i_marker_valid) begin
      chunk_done_valid_nxt = 1'b1;
      chunk_done_nxt = i_marker.ctx;
      if (!i_marker.discard && aborted_r[BUFFER_W'(i_marker.buffer)]) begin
        state_nxt[BUFFER_W'(i_marker.buffer)]   = BUF_FREE;
        aborted_nxt[BUFFER_W'(i_marker.buffer)] = 1'b0;
      end else if (job_push) begin
        state_nxt[BUFFER_W'(i_marker.buffer)] = BUF_QUEUED;
      end
    end

    if (job_pop) begin
      job_read_nxt  = 1'b1;
      job_entry_nxt = job_fifo_data;
    end

    if (job_read_r && job_dropped) begin
      job_read_nxt = 1'b0;
      state_nxt[job_entry_r[BUFFER_W-1:0]] = BUF_FREE;
      aborted_nxt[job_entry_r[BUFFER_W-1:0]] = 1'b0;
    end else if (job_read_r) begin
      job_read_nxt = 1'b0;
      job_valid_nxt = 1'b1;
      job_nxt.ctx = job_entry_r[JOB_ENTRY_W-1-:CTX_W];
      job_nxt.buffer = job_entry_r[LLRBUF_W-1:0];
      job_nxt.end_time = job_table_data.end_time;
      job_nxt.carrier = job_table_data.carrier;
      job_nxt.code = job_table_data.code;
    end

    if (job_valid_r && i_job_ready) begin
      job_valid_nxt = 1'b0;
      state_nxt[BUFFER_W'(job_r.buffer)] = BUF_DECODE;
    end

    for (int e = 0; e < NUM_ENGINES; e++) begin
      if (i_release_valid[e]) begin
        state_nxt[BUFFER_W'(i_release_buffer[e])] = BUF_FREE;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int b = 0; b < BUFFERS; b++) begin
        state_r[b] <= BUF_FREE;
      end
      aborted_r <= '0;
      setup_r <= SETUP_IDLE;
      setup_aborted_r <= 1'b0;
      grant_valid_r <= 1'b0;
      chunk_done_valid_r <= 1'b0;
      job_read_r <= 1'b0;
      job_valid_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      aborted_r <= aborted_nxt;
      setup_r <= setup_nxt;
      setup_aborted_r <= setup_aborted_nxt;
      grant_valid_r <= grant_valid_nxt;
      chunk_done_valid_r <= chunk_done_valid_nxt;
      job_read_r <= job_read_nxt;
      job_valid_r <= job_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    owner_r <= owner_nxt;
    setup_ctx_r <= setup_ctx_nxt;
    setup_buffer_r <= setup_buffer_nxt;
    code_r <= code_nxt;
    filler_start_r <= filler_start_nxt;
    kept_length_r <= kept_length_nxt;
    row_r <= row_nxt;
    row_offset_r <= row_offset_nxt;
    context_r <= context_nxt;
    grant_r <= grant_nxt;
    chunk_done_r <= chunk_done_nxt;
    job_r <= job_nxt;
    job_entry_r <= job_entry_nxt;
  end

  assign o_llr_grant_valid = grant_valid_r;
  assign o_llr_grant = grant_r;
  assign o_chunk_done_valid = chunk_done_valid_r;
  assign o_chunk_done = chunk_done_r;
  assign o_job_valid = job_valid_r;
  assign o_job = job_r;
  assign o_buffer_state = state_r;
  assign o_buffer_owner = owner_r;
  assign o_idle = (setup_r == SETUP_IDLE) && !job_fifo_valid && !job_read_r && !job_valid_r;

  assign o_debug_state = 4'(setup_r);

`ifndef SYNTHESIS
  logic request_outstanding_r;
  ctx_t request_ctx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      request_outstanding_r <= 1'b0;
    end else if (request_accept) begin
      request_outstanding_r <= 1'b1;
      request_ctx_r <= i_llr_request;
    end else if (setup_r == SETUP_GRANT) begin
      request_outstanding_r <= 1'b0;
    end
  end

  // One owner per burst
  for (genvar b = 0; b < BUFFERS; b++) begin : g_owner_check
    for (genvar c = b + 1; c < BUFFERS; c++) begin : g_pair
      a_one_buffer_per_burst :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(state_r[b] inside {BUF_SETUP, BUF_WRITE, BUF_QUEUED}
          && state_r[c] inside {BUF_SETUP, BUF_WRITE, BUF_QUEUED}
          && owner_r[b] == owner_r[c]));
    end
  end

  a_grant_matches_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_llr_grant_valid |-> $past(
      request_outstanding_r
  ) && o_llr_grant.ctx == $past(
      request_ctx_r
  ));

  a_grant_buffer_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_llr_grant_valid |-> state_r[BUFFER_W'(o_llr_grant.buffer)] == BUF_WRITE
      && owner_r[BUFFER_W'(o_llr_grant.buffer)] == o_llr_grant.ctx);

  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_release_check
    a_release_decoding :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_release_valid[e] |-> state_r[BUFFER_W'(i_release_buffer[e])] == BUF_DECODE);
  end

  a_job_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_job_valid && !i_job_ready |=> o_job_valid && $stable(
      o_job
  ));

  // No job is offered for a burst aborted before the offer
  logic [NUM_CONTEXTS-1:0] aborted_burst_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aborted_burst_r <= '0;
    end else begin
      if (i_llr_abort_valid) aborted_burst_r[i_llr_abort] <= 1'b1;
      if (i_burst_valid) aborted_burst_r[i_burst.ctx] <= 1'b0;
    end
  end

  a_no_job_for_aborted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_job_valid && !$past(
      o_job_valid
  ) |-> !aborted_burst_r[o_job.ctx]);

  a_queued_abort_frees :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    job_read_r && job_dropped |=> state_r[$past(
      job_entry_r[BUFFER_W-1:0]
  )] == BUF_FREE);

  a_job_fifo_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) job_push |-> job_fifo_ready);

  a_divider_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) divider_start |-> !divider_busy);
`endif

endmodule

// De-interleaver and column gatherer

module pbd_raterec_stream
  import pbd_pkg::*;
  import pbd_demap_pkg::*;
#(
    parameter int BUFFERS = NUM_LLR_BUFFERS,
    parameter int CONTEXTS = NUM_CONTEXTS,
    parameter int COLUMN_LANES = LANES
) (
    input  logic                                           i_clk,
    input  logic                                           i_rst_n,
    input  logic                                           i_llr_valid,
    output logic                                           o_llr_ready,
    input  llr_beat_t                                      i_llr,
    input  logic                                           i_context_valid,
    output logic                                           o_context_ready,
    input  ctx_t                                           i_context_ctx,
    input  raterec_context_t                               i_context,
    input  buffer_state_e                                  i_buffer_state [BUFFERS],
    input  ctx_t                                           i_buffer_owner [BUFFERS],
    output logic                                           o_word_valid,
    input  logic                                           i_word_ready,
    output column_header_t                                 o_word,
    output logic             [COLUMN_LANES-1:0]            o_word_mask,
    output logic             [COLUMN_LANES-1:0][LLR_W-1:0] o_word_data,
    input  logic                                           i_marker_done,
    output logic                                           o_active,
    output ctx_t                                           o_active_ctx,
    output logic             [             3:0]            o_debug_state
);

  typedef enum logic [3:0] {
    STREAM_IDLE,
    STREAM_LOAD,
    STREAM_RUN,
    STREAM_FLUSH_WAIT,
    STREAM_FLUSH_MOVE,
    STREAM_FLUSH_DRAIN,
    STREAM_MARK,
    STREAM_SAVE,
    STREAM_WAIT_MARK
  } stream_state_e;

  // Index the buffer arrays with BUFFER_W bits, because a reduced build has fewer buffers than
  // llrbuf_t can name
  localparam int BUFFER_W = $clog2(BUFFERS);
  localparam int CONTEXT_W = $clog2(CONTEXTS);
  localparam int LANE_W = $clog2(COLUMN_LANES);

  stream_state_e state_r, state_nxt;
  ctx_t ctx_r, ctx_nxt;
  raterec_context_t context_r, context_nxt;
  logic discard_r, discard_nxt;
  logic chunk_end_r, chunk_end_nxt;
  logic burst_end_r, burst_end_nxt;

  logic [COLUMN_LANES-1:0][LLR_W-1:0] gather_data_r[QM_MAX];
  logic [COLUMN_LANES-1:0] gather_mask_r[QM_MAX], gather_mask_nxt[QM_MAX];
  logic [COLUMN_LANES-1:0][LLR_W-1:0] hold_data_r[QM_MAX], hold_data_nxt[QM_MAX];
  logic [COLUMN_LANES-1:0] hold_mask_r[QM_MAX], hold_mask_nxt[QM_MAX];
  logic [COLUMN_W-1:0] hold_column_r[QM_MAX], hold_column_nxt[QM_MAX];
  logic [QM_MAX-1:0] hold_valid_r, hold_valid_nxt;

  raterec_context_t context_read;
  logic context_read_enable;
  logic context_write;
  logic [CONTEXT_W-1:0] context_write_ctx;
  raterec_context_t context_write_data;

  logic [LANE_W-1:0] row_lane[QM_MAX];
  logic [QM_MAX-1:0] row_active;
  logic [QM_MAX-1:0] leaving;
  row_position_t next_position[QM_MAX];
  logic beat_accept;
  logic [QM_MAX-1:0] gather_any;
  logic [$clog2(QM_MAX)-1:0] word_row;
  logic word_from_hold;
  logic word_accept;

  pbd_ram_1r1w #(
      .DEPTH       (CONTEXTS),
      .WIDTH       ($bits(raterec_context_t)),
      .READ_LATENCY(1)
  ) u_context_ram (
      .i_clk          (i_clk),
      .i_write        (context_write),
      .i_write_address(context_write_ctx),
      .i_write_data   (context_write_data),
      .i_read         (context_read_enable),
      .i_read_address (CONTEXT_W'(i_llr.ctx)),
      .o_read_data    (context_read)
  );

  // Save the chunk's positions ahead of a new burst's setup
  assign o_context_ready = (state_r != STREAM_SAVE);
  assign context_write = (state_r == STREAM_SAVE) || i_context_valid;
  assign context_write_ctx = CONTEXT_W'((state_r == STREAM_SAVE) ? ctx_r : i_context_ctx);
  assign context_write_data = (state_r == STREAM_SAVE) ? context_r : i_context;
  assign context_read_enable = (state_r == STREAM_IDLE) && i_llr_valid;

  // Step every row through the circular buffer
  always_comb begin
    for (int row = 0; row < QM_MAX; row++) begin
      row_step_t step;
      step = row_step(context_r.row[row], context_r.shape);
      row_lane[row] = LANE_W'(context_r.row[row].lane);
      row_active[row] = (3'(row) < context_r.qm);
      leaving[row] = step.leaving;
      next_position[row] = step.position;
      gather_any[row] = |gather_mask_r[row];
    end
  end

  // Take a beat only when every row that closes a column has room
  always_comb begin
    o_llr_ready = (state_r == STREAM_RUN);
    for (int row = 0; row < QM_MAX; row++) begin
      if (row_active[row] && leaving[row] && hold_valid_r[row]) o_llr_ready = 1'b0;
    end
  end

  assign beat_accept = i_llr_valid && o_llr_ready;

  // Pick the next column word for the bank
  always_comb begin
    word_row = '0;
    word_from_hold = 1'b0;
    for (int row = QM_MAX - 1; row >= 0; row--) begin
      if (hold_valid_r[row]) begin
        word_row = row[$clog2(QM_MAX)-1:0];
        word_from_hold = 1'b1;
      end
    end

    o_word = '0;
    o_word_mask = '0;
    o_word_data = '0;
    o_word.tag.ctx = ctx_r;
    o_word.tag.buffer = context_r.buffer;
    o_word_valid = word_from_hold || (state_r == STREAM_MARK);
    if (word_from_hold) begin
      o_word.column = hold_column_r[word_row];
      o_word_mask   = hold_mask_r[word_row];
      o_word_data   = hold_data_r[word_row];
    end else begin
      o_word.marker = 1'b1;
      o_word.tag.chunk_end = chunk_end_r;
      o_word.tag.burst_end = burst_end_r;
      o_word.tag.discard = discard_r;
    end
  end

  assign word_accept = o_word_valid && i_word_ready;

  // Gather LLRs and move full columns to the hold registers
  always_comb begin
    state_nxt = state_r;
    ctx_nxt = ctx_r;
    context_nxt = context_r;
    discard_nxt = discard_r;
    chunk_end_nxt = chunk_end_r;
    burst_end_nxt = burst_end_r;
    gather_mask_nxt = gather_mask_r;
    hold_data_nxt = hold_data_r;
    hold_mask_nxt = hold_mask_r;
    hold_column_nxt = hold_column_r;
    hold_valid_nxt = hold_valid_r;

    if (word_accept && word_from_hold) begin
      hold_valid_nxt[word_row] = 1'b0;
    end

    case (state_r)
      STREAM_IDLE: begin
        if (i_llr_valid) begin
          ctx_nxt   = i_llr.ctx;
          state_nxt = STREAM_LOAD;
        end
      end

      STREAM_LOAD: begin
        context_nxt = context_read;
        discard_nxt = !(i_buffer_state[BUFFER_W'(context_read.buffer)] == BUF_WRITE
            && i_buffer_owner[BUFFER_W'(context_read.buffer)] == ctx_r);
        chunk_end_nxt = 1'b0;
        burst_end_nxt = 1'b0;
        state_nxt = STREAM_RUN;
      end

      STREAM_RUN: begin
        if (beat_accept) begin
          for (int row = 0; row < QM_MAX; row++) begin
            if (row_active[row]) begin
              context_nxt.row[row] = next_position[row];
              if (leaving[row]) begin
                hold_data_nxt[row] = gather_data_r[row];
                hold_data_nxt[row][row_lane[row]] = i_llr.llr[row];
                hold_mask_nxt[row] = gather_mask_r[row];
                hold_mask_nxt[row][row_lane[row]] = 1'b1;
                hold_column_nxt[row] = context_r.row[row].column;
                hold_valid_nxt[row] = !discard_r;
                gather_mask_nxt[row] = '0;
              end else begin
                gather_mask_nxt[row][row_lane[row]] = 1'b1;
              end
            end
          end
          if (i_llr.chunk_last) begin
            chunk_end_nxt = 1'b1;
            burst_end_nxt = i_llr.burst_last;
            state_nxt = STREAM_FLUSH_WAIT;
          end
        end
      end

      STREAM_FLUSH_WAIT: begin
        if (hold_valid_r == '0) state_nxt = STREAM_FLUSH_MOVE;
      end

      STREAM_FLUSH_MOVE: begin
        for (int row = 0; row < QM_MAX; row++) begin
          if (gather_any[row]) begin
            hold_data_nxt[row]   = gather_data_r[row];
            hold_mask_nxt[row]   = gather_mask_r[row];
            hold_column_nxt[row] = context_r.row[row].column;
            hold_valid_nxt[row]  = !discard_r;
            gather_mask_nxt[row] = '0;
          end
        end
        state_nxt = STREAM_FLUSH_DRAIN;
      end

      STREAM_FLUSH_DRAIN: begin
        if (hold_valid_r == '0) state_nxt = STREAM_MARK;
      end

      STREAM_MARK: begin
        if (word_accept) state_nxt = STREAM_SAVE;
      end

      STREAM_SAVE: begin
        state_nxt = i_marker_done ? STREAM_IDLE : STREAM_WAIT_MARK;
      end

      STREAM_WAIT_MARK: begin
        if (i_marker_done) state_nxt = STREAM_IDLE;
      end

      default: state_nxt = STREAM_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= STREAM_IDLE;
      hold_valid_r <= '0;
      for (int row = 0; row < QM_MAX; row++) begin
        gather_mask_r[row] <= '0;
      end
    end else begin
      state_r <= state_nxt;
      hold_valid_r <= hold_valid_nxt;
      gather_mask_r <= gather_mask_nxt;
    end
  end

  // Write the arriving LLR into its lane
  always_ff @(posedge i_clk) begin
    if (state_r == STREAM_RUN && beat_accept) begin
      for (int row = 0; row < QM_MAX; row++) begin
        gather_data_r[row][row_lane[row]] <= i_llr.llr[row];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    ctx_r <= ctx_nxt;
    context_r <= context_nxt;
    discard_r <= discard_nxt;
    chunk_end_r <= chunk_end_nxt;
    burst_end_r <= burst_end_nxt;
    hold_data_r <= hold_data_nxt;
    hold_mask_r <= hold_mask_nxt;
    hold_column_r <= hold_column_nxt;
  end

  assign o_active = (state_r != STREAM_IDLE);
  assign o_active_ctx = ctx_r;

  assign o_debug_state = 4'(state_r);

`ifndef SYNTHESIS
  a_word_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_word_valid && !i_word_ready && state_r == STREAM_MARK |=> o_word_valid && $stable(
      o_word
  ));

  a_beat_of_loaded_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat_accept |-> i_llr.ctx == ctx_r);

  a_row_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == STREAM_RUN && !discard_r |-> context_r.row[0].column < COLUMN_W'(LLR_COLUMNS)
      && context_r.row[0].lane < context_r.shape.zc);
`endif

endmodule

// LDPC engine

module pbd_ldpc
  import pbd_pkg::*;
  import pbd_ldpc_pkg::*;
#(
    parameter int LANES  = pbd_pkg::LANES,
    parameter int SLOTS  = STATE_SLOTS,
    parameter int CHUNKS = CHECK_CHUNKS,

    // Beats with one bit per lane, as hard_beat_t and decoded_column_t of pbd_pkg
    localparam type engine_hard_t = struct packed {
      ctx_t ctx;
      paybuf_t payload_buffer;
      logic [3:0] column;
      logic [LANES-1:0] bits;
      logic last;
    },
    localparam type engine_column_t = struct packed {
      logic [PASS_W-1:0] pass;
      logic [ZC_W-1:0] zc;
      logic [COLUMN_W-1:0] column;
      logic [LANES-1:0] bits;
    }
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_job_valid,
    output logic                             o_job_ready,
    input  engine_job_t                      i_job,
    output logic                             o_read_valid,
    output llrbuf_t                          o_read_buffer,
    output logic           [   COLUMN_W-1:0] o_read_column,
    input  logic           [LANES*LLR_W-1:0] i_read_data,
    output logic                             o_release_valid,
    output llrbuf_t                          o_release_buffer,
    output logic                             o_hard_valid,
    input  logic                             i_hard_ready,
    output engine_hard_t                     o_hard,
    output logic                             o_result_valid,
    input  logic                             i_result_ready,
    output engine_result_t                   o_result,
    output logic                             o_column_valid,
    output engine_column_t                   o_column,
    output logic                             o_idle,
    output logic           [            7:0] o_debug_state
);

  localparam int READ_LATENCY = 2;
  localparam int HARD_FIFO_DEPTH = 8;
  localparam int HARD_FIFO_COUNT_W = $clog2(HARD_FIFO_DEPTH + 1);

  typedef enum logic [2:0] {
    STATE_IDLE,
    STATE_LOAD,
    STATE_DECODE,
    STATE_OUTPUT,
    STATE_RESULT
  } state_e;

  typedef struct packed {
    logic [COLUMN_W-1:0] column;
    logic [LANES-1:0]    bits;
  } hard_entry_t;

  state_e state_r;
  state_e state_nxt;
  // The engine decodes all 10*Zc information bits, so kprime is not used here
  /* verilator lint_off UNUSEDSIGNAL */
  engine_job_t job_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [LANES-1:0] lane_mask_r;
  logic job_ready_r;
  logic idle_r;
  logic start;
  logic start_r;

  // Load
  logic read_valid_r;
  logic [COLUMN_W-1:0] read_column_r;
  logic [COLUMN_W-1:0] read_last_r;
  logic [READ_LATENCY-1:0] read_pending_r;
  logic [READ_LATENCY-1:0] read_pending_last_r;
  logic [COLUMN_W-1:0] read_pending_column_r[READ_LATENCY];
  logic data_valid_r;
  logic data_last_r;
  logic [COLUMN_W-1:0] data_column_r;
  logic [LANES*LLR_W-1:0] data_r;
  logic [1:0] zero_count_r;
  logic [1:0] zero_count_nxt;
  logic load_write_next;
  logic [COLUMN_W-1:0] load_column_next;
  app_t [LANES-1:0] load_word;
  logic release_valid_r;
  logic load_done_r;

  // Decode
  logic done;
  logic [ITER_W-1:0] iterations;
  logic converged;
  logic [ITER_W-1:0] iterations_r;
  logic converged_r;

  // Output
  logic hard_request;
  logic [COLUMN_W-1:0] hard_column_r;
  logic [2:0] hard_in_flight_r;
  logic decoder_hard_valid;
  logic [COLUMN_W-1:0] decoder_hard_column;
  logic [LANES-1:0] decoder_hard_bits;
  logic fifo_ready;
  logic fifo_valid;
  logic fifo_pop;
  hard_entry_t fifo_data;
  logic [HARD_FIFO_COUNT_W-1:0] fifo_count;
  logic hard_valid_r;
  engine_hard_t hard_r;
  logic hard_accept;
  logic result_valid_r;
  engine_result_t result_r;

  // Es/N0 support
  logic [COLUMN_W-1:0] hard_last_r;
  logic hard_sent_r;
  logic disagreement_done;
  logic disagreement_done_r;
  logic [DISAGREEMENT_W-1:0] disagreement;

  // Decoded columns
  logic [PASS_W-1:0] pass_r;
  logic decoded_beat;
  logic decoded_end;
  logic fill_r;
  logic [COLUMN_W-1:0] fill_column_r;
  logic last_column;
  logic columns_sent_r;
  logic column_valid_r;
  engine_column_t column_r;

  assign start = i_job_valid && o_job_ready;
  assign hard_accept = o_hard_valid && i_hard_ready;

  // Sequence the job
  always_comb begin
    state_nxt = state_r;
    case (state_r)
      STATE_IDLE: begin
        if (start) begin
          state_nxt = STATE_LOAD;
        end
      end
      STATE_LOAD: begin
        if (load_done_r) begin
          state_nxt = STATE_DECODE;
        end
      end
      STATE_DECODE: begin
        if (done) begin
          state_nxt = STATE_OUTPUT;
        end
      end
      STATE_OUTPUT: begin
        if ((hard_sent_r || (hard_accept && hard_r.last))
            && (disagreement_done_r || disagreement_done) && columns_sent_r) begin
          state_nxt = STATE_RESULT;
        end
      end
      STATE_RESULT: begin
        if (i_result_ready) begin
          state_nxt = STATE_IDLE;
        end
      end
      default: state_nxt = STATE_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= STATE_IDLE;
      job_ready_r <= 1'b0;
      idle_r <= 1'b1;
    end else begin
      state_r <= state_nxt;
      job_ready_r <= (state_nxt == STATE_IDLE);
      idle_r <= (state_nxt == STATE_IDLE);
    end
  end

  // Start the decoder once the job is held
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_r <= 1'b0;
    end else begin
      start_r <= start;
    end
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      job_r <= i_job;
      for (int lane = 0; lane < LANES; lane++) begin
        lane_mask_r[lane] <= (ZC_W'(lane) < i_job.zc);
      end
    end
  end

  // Read the needed buffer columns, one a cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_valid_r  <= 1'b0;
      read_column_r <= '0;
      read_last_r   <= '0;
    end else if (start) begin
      read_valid_r  <= 1'b1;
      read_column_r <= '0;
      read_last_r   <= COLUMN_W'(i_job.rows) + COLUMN_W'(BG2_INFO_COLUMNS - 3);
    end else if (read_valid_r) begin
      read_column_r <= read_column_r + 1'b1;
      if (read_column_r == read_last_r) begin
        read_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_pending_r <= '0;
      read_pending_last_r <= '0;
      data_valid_r <= 1'b0;
      data_last_r <= 1'b0;
      release_valid_r <= 1'b0;
      load_done_r <= 1'b0;
    end else begin
      read_pending_r <= {read_pending_r[READ_LATENCY-2:0], read_valid_r};
      read_pending_last_r <= {
        read_pending_last_r[READ_LATENCY-2:0], read_valid_r && (read_column_r == read_last_r)
      };
      data_valid_r <= read_pending_r[READ_LATENCY-1];
      data_last_r <= read_pending_last_r[READ_LATENCY-1];
      release_valid_r <= read_pending_last_r[READ_LATENCY-1];
      load_done_r <= data_valid_r && data_last_r;
    end
  end

  always_ff @(posedge i_clk) begin
    read_pending_column_r[0] <= read_column_r;
    for (int stage = 1; stage < READ_LATENCY; stage++) begin
      read_pending_column_r[stage] <= read_pending_column_r[stage-1];
    end
    data_column_r <= read_pending_column_r[READ_LATENCY-1] + COLUMN_W'(2);
    data_r <= i_read_data;
  end

  // Zero the two punctured columns while the first reads are in flight
  always_comb begin
    if (start) begin
      zero_count_nxt = 2'd2;
    end else if (zero_count_r != '0) begin
      zero_count_nxt = zero_count_r - 1'b1;
    end else begin
      zero_count_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      zero_count_r <= '0;
    end else begin
      zero_count_r <= zero_count_nxt;
    end
  end

  // Give the write enable and column a cycle ahead of the word, the decoder registers them
  always_comb begin
    load_write_next = read_pending_r[READ_LATENCY-1] || (zero_count_nxt != '0);
    if (read_pending_r[READ_LATENCY-1]) begin
      load_column_next = read_pending_column_r[READ_LATENCY-1] + COLUMN_W'(2);
    end else begin
      load_column_next = COLUMN_W'(zero_count_nxt - 1'b1);
    end
    for (int lane = 0; lane < LANES; lane++) begin
      load_word[lane] = data_valid_r ? APP_W'($signed(data_r[lane*LLR_W+:LLR_W])) : '0;
    end
  end

  pbd_ldpc_decoder #(
      .LANES (LANES),
      .SLOTS (SLOTS),
      .CHUNKS(CHUNKS)
  ) u_decoder (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_start           (start_r),
      .i_zc              (job_r.zc),
      .i_ils             (job_r.ils),
      .i_rows            (job_r.rows),
      .i_iteration_limit (job_r.iteration_limit),
      .i_early_stop      (job_r.early_stop),
      .i_lane_mask       (lane_mask_r),
      .i_go              (load_done_r),
      .i_load_write_next (load_write_next),
      .i_load_column_next(load_column_next),
      .i_load_word       (load_word),
      .i_hard_request    (hard_request),
      .i_hard_column     (hard_column_r),
      .o_done            (done),
      .o_iterations      (iterations),
      .o_converged       (converged),
      .o_hard_valid      (decoder_hard_valid),
      .o_hard_column     (decoder_hard_column),
      .o_hard_bits       (decoder_hard_bits)
  );

  always_ff @(posedge i_clk) begin
    if (done) begin
      iterations_r <= iterations;
      converged_r  <= converged;
    end
  end

  // Read every column back, the information columns only while the FIFO has room
  assign hard_request = (state_r == STATE_OUTPUT) && (hard_column_r <= hard_last_r)
                     && ((hard_column_r >= COLUMN_W'(BG2_INFO_COLUMNS))
                     || (32'(fifo_count) + 32'(hard_in_flight_r) < HARD_FIFO_DEPTH));

  always_ff @(posedge i_clk) begin
    if (start) hard_last_r <= COLUMN_W'(i_job.rows) + COLUMN_W'(BG2_INFO_COLUMNS - 1);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hard_sent_r <= 1'b0;
      disagreement_done_r <= 1'b0;
    end else if (start) begin
      hard_sent_r <= 1'b0;
      disagreement_done_r <= 1'b0;
    end else begin
      if (hard_accept && hard_r.last) hard_sent_r <= 1'b1;
      if (disagreement_done) disagreement_done_r <= 1'b1;
    end
  end

  pbd_ldpc_esn0 #(
      .LANES(LANES)
  ) u_esn0 (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_start       (start),
      .i_lane_mask   (lane_mask_r),
      .i_load_valid  (data_valid_r),
      .i_load_column (data_column_r - COLUMN_W'(2)),
      .i_load_data   (data_r),
      .i_hard_valid  (decoder_hard_valid),
      .i_hard_column (decoder_hard_column),
      .i_hard_bits   (decoder_hard_bits),
      .i_hard_last   (decoder_hard_column == hard_last_r),
      .o_done        (disagreement_done),
      .o_disagreement(disagreement)
  );

  // Send every buffer column of the pass. Columns past the decoded rows hold no transmitted
  // bit and go out as zeros after the last decoded one, so the result waits for them.
  assign decoded_beat = decoder_hard_valid && (decoder_hard_column >= COLUMN_W'(2));
  assign decoded_end = decoder_hard_valid && (decoder_hard_column == hard_last_r);
  assign last_column = (decoded_beat && decoder_hard_column == COLUMN_W'(BG2_COLUMNS - 1))
                    || (fill_r && fill_column_r == COLUMN_W'(LLR_COLUMNS - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_r <= 1'b0;
      column_valid_r <= 1'b0;
      columns_sent_r <= 1'b0;
    end else begin
      if (decoded_end && !last_column) begin
        fill_r <= 1'b1;
      end else if (last_column) begin
        fill_r <= 1'b0;
      end
      column_valid_r <= decoded_beat || fill_r;
      if (start) begin
        columns_sent_r <= 1'b0;
      end else if (last_column) begin
        columns_sent_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (decoded_end) begin
      fill_column_r <= hard_last_r - COLUMN_W'(1);
    end else if (fill_r) begin
      fill_column_r <= fill_column_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    column_r.pass <= pass_r;
    column_r.zc   <= job_r.zc;
    if (decoded_beat) begin
      column_r.column <= decoder_hard_column - COLUMN_W'(2);
      column_r.bits   <= decoder_hard_bits;
    end else if (fill_r) begin
      column_r.column <= fill_column_r;
      column_r.bits   <= '0;
    end
  end

  // Number the passes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pass_r <= '0;
    end else if (state_r == STATE_OUTPUT && state_nxt == STATE_RESULT) begin
      pass_r <= pass_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hard_column_r <= '0;
      hard_in_flight_r <= '0;
    end else begin
      if (start) begin
        hard_column_r <= '0;
      end else if (hard_request) begin
        hard_column_r <= hard_column_r + 1'b1;
      end
      hard_in_flight_r <= hard_in_flight_r + 3'(hard_request) - 3'(decoder_hard_valid);
    end
  end

  pbd_fifo #(
      .WIDTH($bits(hard_entry_t)),
      .DEPTH(HARD_FIFO_DEPTH)
  ) u_hard_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_valid(decoder_hard_valid && (decoder_hard_column < COLUMN_W'(BG2_INFO_COLUMNS))),
      .o_ready(fifo_ready),
      .i_data ({decoder_hard_column, decoder_hard_bits}),
      .o_valid(fifo_valid),
      .i_ready(fifo_pop),
      .o_data (fifo_data),
      .o_count(fifo_count)
  );

  // Register the hard beat and the result
  assign fifo_pop = fifo_valid && (!hard_valid_r || i_hard_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hard_valid_r <= 1'b0;
    end else if (fifo_pop) begin
      hard_valid_r <= 1'b1;
    end else if (i_hard_ready) begin
      hard_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fifo_pop) begin
      hard_r.ctx <= job_r.ctx;
      hard_r.payload_buffer <= job_r.payload_buffer;
      hard_r.column <= 4'(fifo_data.column);
      hard_r.bits <= fifo_data.bits;
      hard_r.last <= (fifo_data.column == COLUMN_W'(BG2_INFO_COLUMNS - 1));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      result_valid_r <= 1'b0;
    end else if (state_r == STATE_OUTPUT && state_nxt == STATE_RESULT) begin
      result_valid_r <= 1'b1;
    end else if (i_result_ready) begin
      result_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == STATE_OUTPUT) begin
      result_r.ctx <= job_r.ctx;
      result_r.payload_buffer <= job_r.payload_buffer;
      result_r.iterations <= iterations_r;
      result_r.converged <= converged_r;
      result_r.disagreement <= disagreement;
      result_r.pass <= pass_r;
    end
  end

  // Drive the outputs from registers
  assign o_job_ready = job_ready_r;
  assign o_read_valid = read_valid_r;
  assign o_read_buffer = job_r.buffer;
  assign o_read_column = read_column_r;
  assign o_release_valid = release_valid_r;
  assign o_release_buffer = job_r.buffer;
  assign o_hard_valid = hard_valid_r;
  assign o_hard = hard_r;
  assign o_result_valid = result_valid_r;
  assign o_result = result_r;
  assign o_column_valid = column_valid_r;
  assign o_column = column_r;
  assign o_idle = idle_r;
  assign o_debug_state = 8'(state_r);

`ifndef SYNTHESIS
  a_hard_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_hard_valid && !i_hard_ready) |=> o_hard_valid && $stable(
      o_hard
  ));

  a_result_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_result_valid && !i_result_ready) |=> o_result_valid && $stable(
      o_result
  ));

  a_fifo_never_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    decoder_hard_valid && (decoder_hard_column < COLUMN_W'(BG2_INFO_COLUMNS)) |-> fifo_ready);

  a_job_fields :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    start |-> (i_job.zc >= ZC_W'(2)) && (i_job.zc <= ZC_W'(LANES))
           && (i_job.rows >= ROWS_W'(BG2_CORE_ROWS)) && (i_job.rows <= ROWS_W'(BG2_ROWS)));

  a_release_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_release_valid |=> !o_release_valid);

  a_read_columns :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_read_valid |-> o_read_column < COLUMN_W'(LLR_COLUMNS));

  // Every pass sends the buffer columns in order, all of them before its result
  logic [COLUMN_W-1:0] next_column_r;
  logic [  COLUMN_W:0] column_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_column_r  <= '0;
      column_count_r <= '0;
    end else begin
      if (start) column_count_r <= '0;
      if (o_column_valid) begin
        next_column_r <= (o_column.column == COLUMN_W'(LLR_COLUMNS - 1)) ? '0
            : o_column.column + 1'b1;
        column_count_r <= column_count_r + 1'b1;
      end
    end
  end

  a_column_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_column_valid |-> o_column.column == next_column_r);

  a_columns_before_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      o_result_valid
  ) |-> column_count_r == (COLUMN_W + 1)'(LLR_COLUMNS) && !o_column_valid);

  a_column_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_column_valid |-> o_column.pass == pass_r);

  a_idle_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_idle |-> (state_r == STATE_IDLE) && !o_hard_valid && !o_result_valid);
`endif

endmodule

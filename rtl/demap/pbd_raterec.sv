// Rate recovery and LLR buffers

module pbd_raterec
  import pbd_pkg::*;
  import pbd_demap_pkg::*;
#(
    parameter int BUFFERS = NUM_LLR_BUFFERS,
    parameter int CONTEXTS = NUM_CONTEXTS,
    parameter int COLUMN_LANES = LANES
) (
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    input  logic                                    i_burst_valid,
    input  burst_t                                  i_burst,
    input  logic                                    i_llr_request_valid,
    output logic                                    o_llr_request_ready,
    input  ctx_t                                    i_llr_request,
    output logic                                    o_llr_grant_valid,
    output llr_grant_t                              o_llr_grant,
    input  logic                                    i_llr_abort_valid,
    input  ctx_t                                    i_llr_abort,
    output logic                                    o_chunk_done_valid,
    output ctx_t                                    o_chunk_done,
    input  logic                                    i_llr_valid,
    output logic                                    o_llr_ready,
    input  llr_beat_t                               i_llr,
    output logic                                    o_job_valid,
    input  logic                                    i_job_ready,
    output decode_job_t                             o_job,
    output logic                                    o_start_valid,
    output raterec_start_t                          o_start,
    input  logic                                    i_read_valid       [NUM_ENGINES],
    input  llrbuf_t                                 i_read_buffer      [NUM_ENGINES],
    input  logic           [          COLUMN_W-1:0] i_read_column      [NUM_ENGINES],
    output logic           [COLUMN_LANES*LLR_W-1:0] o_read_data        [NUM_ENGINES],
    input  logic                                    i_release_valid    [NUM_ENGINES],
    input  llrbuf_t                                 i_release_buffer   [NUM_ENGINES],
    output logic                                    o_idle,
    output logic           [                   7:0] o_debug_state
);

  logic context_valid;
  logic context_ready;
  ctx_t context_ctx;
  raterec_context_t context_data;
  logic shape_valid;
  llrbuf_t shape_buffer;
  buffer_shape_t shape;
  logic stream_active;
  ctx_t stream_ctx;
  logic marker_valid;
  marker_t marker;
  buffer_state_e buffer_state[BUFFERS];
  ctx_t buffer_owner[BUFFERS];
  logic word_valid;
  logic word_ready;
  column_header_t word;
  logic [COLUMN_LANES-1:0] word_mask;
  logic [COLUMN_LANES-1:0][LLR_W-1:0] word_data;
  logic owner_idle;
  logic [3:0] owner_state;
  logic [3:0] stream_state;
  logic bank_idle;

  pbd_raterec_owner #(
      .BUFFERS (BUFFERS),
      .CONTEXTS(CONTEXTS)
  ) u_owner (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_burst_valid      (i_burst_valid),
      .i_burst            (i_burst),
      .i_llr_request_valid(i_llr_request_valid),
      .o_llr_request_ready(o_llr_request_ready),
      .i_llr_request      (i_llr_request),
      .o_llr_grant_valid  (o_llr_grant_valid),
      .o_llr_grant        (o_llr_grant),
      .i_llr_abort_valid  (i_llr_abort_valid),
      .i_llr_abort        (i_llr_abort),
      .o_chunk_done_valid (o_chunk_done_valid),
      .o_chunk_done       (o_chunk_done),
      .o_job_valid        (o_job_valid),
      .i_job_ready        (i_job_ready),
      .o_job              (o_job),
      .i_release_valid    (i_release_valid),
      .i_release_buffer   (i_release_buffer),
      .o_context_valid    (context_valid),
      .i_context_ready    (context_ready),
      .o_context_ctx      (context_ctx),
      .o_context          (context_data),
      .o_shape_valid      (shape_valid),
      .o_shape_buffer     (shape_buffer),
      .o_shape            (shape),
      .o_start_valid      (o_start_valid),
      .o_start            (o_start),
      .i_active           (stream_active),
      .i_active_ctx       (stream_ctx),
      .i_marker_valid     (marker_valid),
      .i_marker           (marker),
      .o_buffer_state     (buffer_state),
      .o_buffer_owner     (buffer_owner),
      .o_idle             (owner_idle),
      .o_debug_state      (owner_state)
  );

  pbd_raterec_stream #(
      .BUFFERS     (BUFFERS),
      .CONTEXTS    (CONTEXTS),
      .COLUMN_LANES(COLUMN_LANES)
  ) u_stream (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_llr_valid    (i_llr_valid),
      .o_llr_ready    (o_llr_ready),
      .i_llr          (i_llr),
      .i_context_valid(context_valid),
      .o_context_ready(context_ready),
      .i_context_ctx  (context_ctx),
      .i_context      (context_data),
      .i_buffer_state (buffer_state),
      .i_buffer_owner (buffer_owner),
      .o_word_valid   (word_valid),
      .i_word_ready   (word_ready),
      .o_word         (word),
      .o_word_mask    (word_mask),
      .o_word_data    (word_data),
      .i_marker_done  (marker_valid),
      .o_active       (stream_active),
      .o_active_ctx   (stream_ctx),
      .o_debug_state  (stream_state)
  );

  pbd_raterec_bank #(
      .BUFFERS     (BUFFERS),
      .COLUMN_LANES(COLUMN_LANES)
  ) u_bank (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_word_valid  (word_valid),
      .o_word_ready  (word_ready),
      .i_word        (word),
      .i_word_mask   (word_mask),
      .i_word_data   (word_data),
      .o_marker_valid(marker_valid),
      .o_marker      (marker),
      .i_shape_valid (shape_valid),
      .i_shape_buffer(shape_buffer),
      .i_shape       (shape),
      .i_buffer_state(buffer_state),
      .i_read_valid  (i_read_valid),
      .i_read_buffer (i_read_buffer),
      .i_read_column (i_read_column),
      .o_read_data   (o_read_data),
      .o_idle        (bank_idle)
  );

  assign o_idle = owner_idle && bank_idle && !stream_active;
  assign o_debug_state = {stream_state, owner_state};

  // Reject sizes outside the reduced-layout rules
  // Buffer and context indexes are narrowed to their counts, and a lane position needs at least
  // one bit.
  if (BUFFERS < 2 || BUFFERS > NUM_LLR_BUFFERS || (BUFFERS & (BUFFERS - 1)) != 0)
  begin : g_buffers_not_allowed
    $error(
        "pbd_raterec: BUFFERS (%0d) must be a power of two from 2 to %0d", BUFFERS, NUM_LLR_BUFFERS
    );
  end
  if (CONTEXTS < 2 || CONTEXTS > NUM_CONTEXTS || (CONTEXTS & (CONTEXTS - 1)) != 0)
  begin : g_contexts_not_allowed
    $error(
        "pbd_raterec: CONTEXTS (%0d) must be a power of two from 2 to %0d", CONTEXTS, NUM_CONTEXTS
    );
  end
  if (COLUMN_LANES < 2 || COLUMN_LANES > LANES) begin : g_lanes_not_allowed
    $error("pbd_raterec: COLUMN_LANES (%0d) must be from 2 to %0d", COLUMN_LANES, LANES);
  end

`ifndef SYNTHESIS
  a_llr_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_llr_valid && !o_llr_ready |=> i_llr_valid && $stable(
      i_llr
  ));
`endif

endmodule

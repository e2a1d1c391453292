// LLR buffer ownership proof harness

module pbd_raterec_owner_formal
  import pbd_pkg::*;
  import pbd_demap_pkg::*;
(
    input logic    i_clk,
    input logic    i_rst_n,
    input logic    i_burst_valid,
    input burst_t  i_burst,
    input logic    i_llr_request_valid,
    input ctx_t    i_llr_request,
    input logic    i_llr_abort_valid,
    input ctx_t    i_llr_abort,
    input logic    i_job_ready,
    input logic    i_release_valid_0,
    input logic    i_release_valid_1,
    input llrbuf_t i_release_buffer_0,
    input llrbuf_t i_release_buffer_1,
    input logic    i_context_ready,
    input logic    i_active,
    input ctx_t    i_active_ctx,
    input logic    i_marker_valid,
    input marker_t i_marker
);

  localparam int BUFFERS = 4;
  localparam int CONTEXTS = 4;

  logic request_ready;
  logic grant_valid;
  llr_grant_t grant;
  logic chunk_done_valid;
  ctx_t chunk_done;
  logic job_valid;
  decode_job_t job;
  logic release_valid[NUM_ENGINES];
  llrbuf_t release_buffer[NUM_ENGINES];
  logic context_valid;
  ctx_t context_ctx;
  raterec_context_t context_data;
  logic shape_valid;
  llrbuf_t shape_buffer;
  buffer_shape_t shape;
  buffer_state_e state[BUFFERS];
  ctx_t owner[BUFFERS];
  logic idle;

  assign release_valid[0]  = i_release_valid_0;
  assign release_valid[1]  = i_release_valid_1;
  assign release_buffer[0] = i_release_buffer_0;
  assign release_buffer[1] = i_release_buffer_1;

  pbd_raterec_owner #(
      .BUFFERS (BUFFERS),
      .CONTEXTS(CONTEXTS)
  ) dut (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_burst_valid      (i_burst_valid),
      .i_burst            (i_burst),
      .i_llr_request_valid(i_llr_request_valid),
      .o_llr_request_ready(request_ready),
      .i_llr_request      (i_llr_request),
      .o_llr_grant_valid  (grant_valid),
      .o_llr_grant        (grant),
      .i_llr_abort_valid  (i_llr_abort_valid),
      .i_llr_abort        (i_llr_abort),
      .o_chunk_done_valid (chunk_done_valid),
      .o_chunk_done       (chunk_done),
      .o_job_valid        (job_valid),
      .i_job_ready        (i_job_ready),
      .o_job              (job),
      .i_release_valid    (release_valid),
      .i_release_buffer   (release_buffer),
      .o_context_valid    (context_valid),
      .i_context_ready    (i_context_ready),
      .o_context_ctx      (context_ctx),
      .o_context          (context_data),
      .o_shape_valid      (shape_valid),
      .o_shape_buffer     (shape_buffer),
      .o_shape            (shape),
      .i_active           (i_active),
      .i_active_ctx       (i_active_ctx),
      .i_marker_valid     (i_marker_valid),
      .i_marker           (i_marker),
      .o_buffer_state     (state),
      .o_buffer_owner     (owner),
      .o_idle             (idle)
  );

  logic started_r = 1'b0;
  logic [BUFFERS-1:0] active;
  logic request_holds;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  // Mark buffers held by a burst before the decoder takes them
  always_comb begin
    request_holds = 1'b0;
    for (int b = 0; b < BUFFERS; b++) begin
      active[b] = (state[b] == BUF_SETUP) || (state[b] == BUF_WRITE) || (state[b] == BUF_QUEUED);
      if (active[b] && owner[b] == i_llr_request) request_holds = 1'b1;
    end
  end

  // Environment: reset first, one request per burst, releases and markers of owned buffers
  always_comb begin
    if (!started_r)
      assume (!i_rst_n);
      else assume (i_rst_n);
    assume (i_burst.ctx < ctx_t'(CONTEXTS));
    assume (i_llr_request < ctx_t'(CONTEXTS));
    assume (i_llr_abort < ctx_t'(CONTEXTS));
    assume (i_burst.code.zc != '0);
    assume (i_burst.code.qm <= 3'd4);
    if (i_llr_request_valid) assume (!request_holds);
    assume (i_release_buffer_0 < llrbuf_t'(BUFFERS));
    assume (i_release_buffer_1 < llrbuf_t'(BUFFERS));
    assume (i_marker.buffer < llrbuf_t'(BUFFERS));
    assume (i_marker.ctx < ctx_t'(CONTEXTS));
    if (i_rst_n && i_release_valid_0) assume (state[i_release_buffer_0[1:0]] == BUF_DECODE);
    if (i_rst_n && i_release_valid_1) assume (state[i_release_buffer_1[1:0]] == BUF_DECODE);
    if (i_release_valid_0 && i_release_valid_1) assume (i_release_buffer_0 != i_release_buffer_1);
    if (i_rst_n && i_marker_valid && !i_marker.discard) begin
      assume (state[i_marker.buffer[1:0]] == BUF_WRITE);
      assume (owner[i_marker.buffer[1:0]] == i_marker.ctx);
    end
  end

  // Properties
  always_ff @(posedge i_clk) begin
    if (started_r && i_rst_n) begin
      for (int b = 0; b < BUFFERS; b++) begin
        for (int c = b + 1; c < BUFFERS; c++) begin
          assert (!(active[b] && active[c] && owner[b] == owner[c]));
        end
      end
      if (grant_valid) begin
        assert (grant.buffer < llrbuf_t'(BUFFERS));
        assert (state[grant.buffer[1:0]] == BUF_WRITE);
        assert (owner[grant.buffer[1:0]] == grant.ctx);
      end
      if (job_valid) begin
        assert (job.buffer < llrbuf_t'(BUFFERS));
        assert (state[job.buffer[1:0]] == BUF_QUEUED);
        assert (owner[job.buffer[1:0]] == job.ctx);
      end
    end
  end

  // Find where every queued buffer waits: in the job queue, being read, or offered
  localparam int ENTRY_W = CTX_W + LLRBUF_W;

  logic [ENTRY_W-1:0] entry;
  logic [2:0] places[BUFFERS];
  logic entries_owned;
  logic setup_busy;

  assign setup_busy = (dut.setup_r != '0);

  always_comb begin
    entries_owned = 1'b1;
    for (int b = 0; b < BUFFERS; b++) begin
      places[b] = '0;
    end
    for (int i = 0; i < BUFFERS; i++) begin
      entry = dut.u_job_fifo.entry_r[2'(dut.u_job_fifo.head_r+2'(i))];
      if (3'(i) < dut.u_job_fifo.count_r) begin
        places[entry[1:0]] = places[entry[1:0]] + 1'b1;
        if (entry[LLRBUF_W-1:0] >= llrbuf_t'(BUFFERS)) entries_owned = 1'b0;
        if (owner[entry[1:0]] != entry[ENTRY_W-1-:CTX_W]) entries_owned = 1'b0;
      end
    end
    if (dut.job_read_r) begin
      places[dut.job_entry_r[1:0]] = places[dut.job_entry_r[1:0]] + 1'b1;
      if (dut.job_entry_r[LLRBUF_W-1:0] >= llrbuf_t'(BUFFERS)) entries_owned = 1'b0;
      if (owner[dut.job_entry_r[1:0]] != dut.job_entry_r[ENTRY_W-1-:CTX_W]) entries_owned = 1'b0;
    end
    if (dut.job_valid_r) begin
      places[dut.job_r.buffer[1:0]] = places[dut.job_r.buffer[1:0]] + 1'b1;
    end
  end

  // Strengthening invariants, proved with the properties
  always_ff @(posedge i_clk) begin
    if (started_r && i_rst_n) begin
      assert (dut.u_job_fifo.count_r <= 3'(BUFFERS));
      assert (dut.u_job_fifo.tail_r == 2'(dut.u_job_fifo.head_r + 2'(dut.u_job_fifo.count_r)));
      assert (entries_owned);
      assert (!setup_busy || dut.setup_buffer_r < llrbuf_t'(BUFFERS));
      assert (!setup_busy || owner[dut.setup_buffer_r[1:0]] == dut.setup_ctx_r);
      for (int b = 0; b < BUFFERS; b++) begin
        assert (state[b] <= BUF_DECODE);
        assert (places[b] == 3'(state[b] == BUF_QUEUED));
        assert ((state[b] == BUF_SETUP) == (setup_busy && dut.setup_buffer_r == llrbuf_t'(b)));
      end
    end
  end

endmodule

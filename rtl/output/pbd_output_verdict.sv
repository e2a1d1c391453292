// Burst verdicts and descriptor rejections

module pbd_output_verdict
  import pbd_pkg::*;
  import pbd_output_pkg::*;
#(
    parameter int OUTCOME_SOURCES = 4,
    parameter int CONTEXTS = NUM_CONTEXTS
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic   i_burst_valid,
    // Only the context and the last stored sample are kept here
    /* verilator lint_off UNUSEDSIGNAL */
    input burst_t i_burst,
    input time_t  i_sample_count,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic     i_outcome_valid[OUTCOME_SOURCES],
    output logic     o_outcome_ready[OUTCOME_SOURCES],
    input  outcome_t i_outcome      [OUTCOME_SOURCES],

    input  logic     i_decoded_valid[NUM_ENGINES],
    output logic     o_decoded_ready[NUM_ENGINES],
    input  decoded_t i_decoded      [NUM_ENGINES],

    output logic     o_reject_valid,
    input  logic     i_reject_ready,
    output outcome_t o_reject,

    output logic     o_verdict_valid,
    output verdict_t o_verdict,

    output logic    o_paybuf_release_valid,
    output paybuf_t o_paybuf_release,

    output logic o_idle
);

  localparam int REQUESTERS = NUM_ENGINES + OUTCOME_SOURCES;
  localparam int REQUESTER_W = $clog2(REQUESTERS);
  localparam int CTX_INDEX_W = (CONTEXTS > 1) ? $clog2(CONTEXTS) : 1;

  // Outcome buffers
  logic outcome_head_valid[OUTCOME_SOURCES];
  logic outcome_pop[OUTCOME_SOURCES];
  outcome_t outcome_head[OUTCOME_SOURCES];
  // The outcome buffers are only drained, so their fill level is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0] outcome_count[OUTCOME_SOURCES];
  /* verilator lint_on UNUSEDSIGNAL */

  // Rejection path
  logic reject_valid_r;
  outcome_t reject_r;
  logic reject_load;
  logic reject_found;
  int reject_source;

  // Verdict arbitration
  logic [REQUESTERS-1:0] request;
  logic [REQUESTER_W-1:0] pointer_r;
  logic grant_found;
  logic [REQUESTER_W-1:0] grant;
  verdict_t candidate;

  // Latency stage
  logic stage_valid_r;
  verdict_t stage_r;
  logic stage_release_r;
  stime_t end_time;
  logic signed [STIME_W-1:0] latency;
  logic verdict_valid_r;
  verdict_t verdict_r;
  verdict_t settled;
  logic release_valid_r;
  paybuf_t release_r;
  logic idle_r;
  logic outcome_busy;

  for (genvar source = 0; source < OUTCOME_SOURCES; source++) begin : g_outcome
    pbd_fifo #(
        .WIDTH($bits(outcome_t)),
        .DEPTH(2)
    ) u_outcome_fifo (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_flush(1'b0),
        .i_valid(i_outcome_valid[source]),
        .o_ready(o_outcome_ready[source]),
        .i_data (i_outcome[source]),
        .o_valid(outcome_head_valid[source]),
        .i_ready(outcome_pop[source]),
        .o_data (outcome_head[source]),
        .o_count(outcome_count[source])
    );
  end

  // Collect verdict requests
  always_comb begin
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      request[engine] = i_decoded_valid[engine];
    end
    for (int source = 0; source < OUTCOME_SOURCES; source++) begin
      request[NUM_ENGINES+source] = outcome_head_valid[source] && outcome_head[source].has_ctx;
    end
  end

  // Grant in turn from the pointer
  always_comb begin
    grant_found = 1'b0;
    grant = '0;
    for (int offset = REQUESTERS - 1; offset >= 0; offset--) begin
      int index;
      index = 32'(pointer_r) + offset;
      if (index >= REQUESTERS) index = index - REQUESTERS;
      if (request[index]) begin
        grant_found = 1'b1;
        grant = REQUESTER_W'(index);
      end
    end
  end

  // Form the granted verdict
  always_comb begin
    candidate = '0;
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      if (32'(grant) == engine) begin
        candidate.ctx = i_decoded[engine].ctx;
        candidate.iterations = i_decoded[engine].iterations;
        candidate.payload_buffer = i_decoded[engine].payload_buffer;
        candidate.status = (i_decoded[engine].crc_ok && i_decoded[engine].converged) ?
            STATUS_CRC_PASS : STATUS_CRC_FAIL;
      end
    end
    for (int source = 0; source < OUTCOME_SOURCES; source++) begin
      if (32'(grant) == NUM_ENGINES + source) begin
        candidate.ctx = outcome_head[source].ctx;
        candidate.status = outcome_head[source].status;
      end
    end
  end

  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_decoded_ready
    assign o_decoded_ready[engine] = grant_found && (32'(grant) == engine);
  end

  // Take the first rejection, lowest source first
  always_comb begin
    reject_found  = 1'b0;
    reject_source = 0;
    for (int source = OUTCOME_SOURCES - 1; source >= 0; source--) begin
      if (outcome_head_valid[source] && !outcome_head[source].has_ctx) begin
        reject_found  = 1'b1;
        reject_source = source;
      end
    end
  end

  assign reject_load = reject_found && (!reject_valid_r || i_reject_ready);

  always_comb begin
    for (int source = 0; source < OUTCOME_SOURCES; source++) begin
      outcome_pop[source] = (grant_found && (32'(grant) == NUM_ENGINES + source)) ||
          (reject_load && (reject_source == source));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reject_valid_r <= 1'b0;
    end else if (reject_load) begin
      reject_valid_r <= 1'b1;
    end else if (i_reject_ready) begin
      reject_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (reject_load) begin
      reject_r <= outcome_head[reject_source];
    end
  end

  assign o_reject_valid = reject_valid_r;
  assign o_reject = reject_r;

  // Keep the last symbol's time per context
  pbd_ram_1r1w #(
      .DEPTH(CONTEXTS),
      .WIDTH(STIME_W),
      .READ_LATENCY(1)
  ) u_end_time_ram (
      .i_clk          (i_clk),
      .i_write        (i_burst_valid),
      .i_write_address(CTX_INDEX_W'(i_burst.ctx)),
      .i_write_data   (i_burst.end_time),
      .i_read         (grant_found),
      .i_read_address (CTX_INDEX_W'(candidate.ctx)),
      .o_read_data    (end_time)
  );

  // Measure latency from the last symbol, never below zero
  assign latency = $signed(i_sample_count[STIME_W-1:0] - end_time);

  always_comb begin
    settled = stage_r;
    settled.latency = (latency < 0) ? '0 : 32'(latency);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pointer_r <= '0;
      stage_valid_r <= 1'b0;
      verdict_valid_r <= 1'b0;
      release_valid_r <= 1'b0;
    end else begin
      if (grant_found) begin
        pointer_r <= (32'(grant) == REQUESTERS - 1) ? '0 : grant + 1'b1;
      end
      stage_valid_r   <= grant_found;
      verdict_valid_r <= stage_valid_r;
      release_valid_r <= stage_valid_r && stage_release_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (grant_found) begin
      stage_r <= candidate;
      stage_release_r <= (32'(grant) < NUM_ENGINES) && (candidate.status != STATUS_CRC_PASS);
    end
    if (stage_valid_r) begin
      verdict_r <= settled;
      release_r <= stage_r.payload_buffer;
    end
  end

  assign o_verdict_valid = verdict_valid_r;
  assign o_verdict = verdict_r;
  assign o_paybuf_release_valid = release_valid_r;
  assign o_paybuf_release = release_r;

  // Report idle when nothing is buffered
  always_comb begin
    outcome_busy = reject_valid_r || stage_valid_r || verdict_valid_r || release_valid_r;
    for (int source = 0; source < OUTCOME_SOURCES; source++) begin
      outcome_busy = outcome_busy || outcome_head_valid[source];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      idle_r <= 1'b0;
    end else begin
      idle_r <= !outcome_busy;
    end
  end

  assign o_idle = idle_r;

`ifndef SYNTHESIS
  a_reject_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_reject_valid && !i_reject_ready |=> o_reject_valid && $stable(
      o_reject
  ));

  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) grant_found |-> request[grant]);
`endif

endmodule

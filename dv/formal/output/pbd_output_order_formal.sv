// Output order proof harness

module pbd_output_order_formal
  import pbd_pkg::*;
  import pbd_output_pkg::*;
#(
    parameter int CONTEXTS = 3,
    parameter int CARRIERS = 2,
    parameter int PAYLOAD_BUFFERS = 2
) (
    input logic                           i_clk,
    input logic                           i_rst_n,
    input logic                           i_burst_valid,
    input burst_t                         i_burst,
    input logic            [CONTEXTS-1:0] i_cleared,
    input logic                           i_coarse_valid,
    input coarse_metrics_t                i_coarse,
    input logic                           i_esn0_valid,
    input esn0_metrics_t                  i_esn0,
    input logic                           i_verdict_valid,
    input verdict_t                       i_verdict,
    input logic                           i_reject_valid,
    input outcome_t                       i_reject,
    input logic                           i_report_ready,
    input logic                           i_stream_ready,
    input logic                           i_watch
);

  localparam int REPORT_DEPTH = 2;

  logic reject_ready;
  logic report_valid;
  report_entry_t report;
  logic stream_valid;
  stream_job_t stream;
  logic idle;
  logic started_r = 1'b0;

  pbd_output_order #(
      .REPORT_DEPTH(REPORT_DEPTH),
      .STREAM_DEPTH(PAYLOAD_BUFFERS),
      .CONTEXTS    (CONTEXTS),
      .CARRIERS    (CARRIERS)
  ) dut (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_burst_valid  (i_burst_valid),
      .i_burst        (i_burst),
      .i_cleared      (i_cleared),
      .i_coarse_valid (i_coarse_valid),
      .i_coarse       (i_coarse),
      .i_esn0_valid   (i_esn0_valid),
      .i_esn0         (i_esn0),
      .i_verdict_valid(i_verdict_valid),
      .i_verdict      (i_verdict),
      .i_reject_valid (i_reject_valid),
      .o_reject_ready (reject_ready),
      .i_reject       (i_reject),
      .o_report_valid (report_valid),
      .i_report_ready (i_report_ready),
      .o_report       (report),
      .o_stream_valid (stream_valid),
      .i_stream_ready (i_stream_ready),
      .o_stream       (stream),
      .o_idle         (idle)
  );

  pbd_output_order_props #(
      .CONTEXTS       (CONTEXTS),
      .PAYLOAD_BUFFERS(PAYLOAD_BUFFERS)
  ) props (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .checking       (started_r),
      .i_burst_valid  (i_burst_valid),
      .i_burst        (i_burst),
      .i_verdict_valid(i_verdict_valid),
      .i_verdict      (i_verdict),
      .i_reject_valid (i_reject_valid),
      .i_reject       (i_reject),
      .o_report_valid (report_valid),
      .i_report_ready (i_report_ready),
      .o_report       (report),
      .o_stream_valid (stream_valid),
      .i_stream_ready (i_stream_ready),
      .o_stream       (stream),
      .o_idle         (idle),
      .i_watch        (i_watch)
  );

  // Start in reset
  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
  end

  // Keep the inputs within the reduced sizes
  always_comb begin
    assume (i_burst.ctx < ctx_t'(CONTEXTS));
    assume (i_burst.carrier < carrier_t'(CARRIERS));
    assume (i_verdict.ctx < ctx_t'(CONTEXTS));
    assume (i_verdict.payload_buffer < paybuf_t'(PAYLOAD_BUFFERS));
    assume (i_coarse.ctx < ctx_t'(CONTEXTS));
    assume (i_esn0.ctx < ctx_t'(CONTEXTS));
  end

  // Ranks in report order: report queue, assembly, then the carrier lists
  localparam int STAGE_RANK = REPORT_DEPTH;
  localparam int LIST_RANK = REPORT_DEPTH + 1;
  localparam int NOWHERE = 7;

  // Watch states of the property module
  localparam logic [1:0] WATCH_IDLE = 2'd0;
  localparam logic [1:0] WATCH_BOTH = 2'd2;

  // Verdict fields as the unit stores them
  typedef struct packed {
    status_e status;
    logic [ITER_W-1:0] iterations;
    paybuf_t payload_buffer;
    logic [31:0] latency;
  } verdict_word_t;

  ctx_t [CARRIERS-1:0][CONTEXTS-1:0] walk;
  logic [CARRIERS-1:0][CONTEXTS-1:0] walk_valid;
  report_entry_t [REPORT_DEPTH-1:0] report_entries;
  logic [REPORT_DEPTH-1:0] report_valid_entries;
  stream_job_t [PAYLOAD_BUFFERS-1:0] stream_entries;
  logic [PAYLOAD_BUFFERS-1:0] stream_valid_entries;
  verdict_word_t [CONTEXTS-1:0] verdict_word;
  logic [CONTEXTS-1:0] listed;
  logic [CONTEXTS-1:0] staged;
  logic [CONTEXTS-1:0] queued;
  logic [CONTEXTS-1:0] waiting_payload;
  logic [CONTEXTS-1:0][3:0] places;
  logic [CONTEXTS-1:0][2:0] rank;
  carrier_t [CONTEXTS-1:0] list_of;
  logic [PAYLOAD_BUFFERS-1:0][2:0] holders;
  logic [PAYLOAD_BUFFERS-1:0][2:0] stream_rank;
  logic structure_ok;

  // Walk each carrier list from its head
  for (genvar k = 0; k < CARRIERS; k++) begin : g_walk
    assign walk[k][0] = dut.head_r[k];
    for (genvar j = 1; j < CONTEXTS; j++) begin : g_step
      assign walk[k][j] = dut.next_r[walk[k][j-1]];
    end
    for (genvar j = 0; j < CONTEXTS; j++) begin : g_valid
      assign walk_valid[k][j] = 32'(j) < 32'(dut.count_r[k]);
    end
  end

  // Read the queues in order from their heads
  for (genvar i = 0; i < REPORT_DEPTH; i++) begin : g_report
    assign report_entries[i] = dut.u_report_fifo.entry_r[1'(dut.u_report_fifo.head_r+1'(i))];
    assign report_valid_entries[i] = 32'(i) < 32'(dut.u_report_fifo.count_r);
  end

  for (genvar i = 0; i < PAYLOAD_BUFFERS; i++) begin : g_stream
    assign stream_entries[i] = dut.u_stream_fifo.entry_r[1'(dut.u_stream_fifo.head_r+1'(i))];
    assign stream_valid_entries[i] = 32'(i) < 32'(dut.u_stream_fifo.count_r);
  end

  for (genvar c = 0; c < CONTEXTS; c++) begin : g_verdict
    assign verdict_word[c] = dut.u_verdict_ram.g_array.memory_r[c];
  end

  always_comb begin
    structure_ok = 1'b1;
    for (int k = 0; k < CARRIERS; k++) begin
      if (32'(dut.count_r[k]) > CONTEXTS) structure_ok = 1'b0;
      for (int j = 0; j < CONTEXTS; j++) begin
        if (walk_valid[k][j] && walk[k][j] >= ctx_t'(CONTEXTS)) structure_ok = 1'b0;
        if (32'(j) + 1 == 32'(dut.count_r[k]) && dut.tail_r[k] != walk[k][j]) structure_ok = 1'b0;
      end
    end
    if (dut.stage_valid_r && dut.stage_is_burst_r && dut.stage_ctx_r >= ctx_t'(CONTEXTS)) begin
      structure_ok = 1'b0;
    end
    for (int i = 0; i < REPORT_DEPTH; i++) begin
      if (report_valid_entries[i] && report_entries[i].has_ctx &&
          report_entries[i].ctx >= ctx_t'(CONTEXTS)) begin
        structure_ok = 1'b0;
      end
    end

    // Count the places of every context and rank them in report order
    for (int c = 0; c < CONTEXTS; c++) begin
      places[c] = '0;
      rank[c] = 3'(NOWHERE);
      list_of[c] = '0;
      listed[c] = 1'b0;
      for (int k = 0; k < CARRIERS; k++) begin
        for (int j = CONTEXTS - 1; j >= 0; j--) begin
          if (walk_valid[k][j] && walk[k][j] == ctx_t'(c)) begin
            places[c] = places[c] + 1'b1;
            rank[c] = 3'(LIST_RANK + j);
            list_of[c] = carrier_t'(k);
            listed[c] = 1'b1;
          end
        end
      end
      staged[c] = dut.stage_valid_r && dut.stage_is_burst_r && dut.stage_ctx_r == ctx_t'(c);
      if (staged[c]) begin
        places[c] = places[c] + 1'b1;
        rank[c]   = 3'(STAGE_RANK);
      end
      queued[c] = 1'b0;
      for (int i = REPORT_DEPTH - 1; i >= 0; i--) begin
        if (report_valid_entries[i] && report_entries[i].has_ctx &&
            report_entries[i].ctx == ctx_t'(c)) begin
          places[c] = places[c] + 1'b1;
          rank[c]   = 3'(i);
          queued[c] = 1'b1;
        end
      end
      waiting_payload[c] = (listed[c] || staged[c]) && props.verdict_seen_r[c] &&
          verdict_word[c].status == STATUS_CRC_PASS;
      if (waiting_payload[c] && verdict_word[c].payload_buffer >= paybuf_t'(PAYLOAD_BUFFERS)) begin
        structure_ok = 1'b0;
      end
    end

    // Find who holds each payload buffer: a passed burst not yet retired, or the payload queue
    for (int b = 0; b < PAYLOAD_BUFFERS; b++) begin
      holders[b] = '0;
      stream_rank[b] = 3'(NOWHERE);
      for (int c = 0; c < CONTEXTS; c++) begin
        if (waiting_payload[c] && verdict_word[c].payload_buffer == paybuf_t'(b)) begin
          holders[b] = holders[b] + 1'b1;
        end
      end
      for (int i = PAYLOAD_BUFFERS - 1; i >= 0; i--) begin
        if (stream_valid_entries[i] && stream_entries[i].payload_buffer == paybuf_t'(b)) begin
          holders[b] = holders[b] + 1'b1;
          stream_rank[b] = 3'(i);
        end
      end
    end
    for (int i = 0; i < PAYLOAD_BUFFERS; i++) begin
      if (stream_valid_entries[i] && stream_entries[i].payload_buffer >= paybuf_t'(PAYLOAD_BUFFERS)) begin
        structure_ok = 1'b0;
      end
    end
  end

  // Strengthening invariants, proved with the properties
  logic inv_queues;
  logic inv_structure;
  logic [CONTEXTS-1:0] inv_places;
  logic [CONTEXTS-1:0] inv_done;
  logic [CONTEXTS-1:0] inv_retired_after_verdict;
  logic [CARRIERS-1:0] inv_ready;
  logic [PAYLOAD_BUFFERS-1:0] inv_holders;
  logic inv_watch_state;
  logic inv_first;
  logic inv_second;
  logic inv_report_rank;
  logic inv_first_payload;
  logic inv_second_payload;
  logic inv_payload_rank;

  always_comb begin
    inv_queues = (32'(dut.u_report_fifo.count_r) <= REPORT_DEPTH) &&
        (dut.u_report_fifo.tail_r == 1'(dut.u_report_fifo.head_r + dut.u_report_fifo.count_r)) &&
        (32'(dut.u_report_fifo.count_r) + 32'(dut.stage_valid_r) <= REPORT_DEPTH) &&
        (32'(dut.u_stream_fifo.count_r) <= PAYLOAD_BUFFERS) &&
        (dut.u_stream_fifo.tail_r == 1'(dut.u_stream_fifo.head_r + dut.u_stream_fifo.count_r)) &&
        (32'(dut.u_stream_fifo.count_r) + 32'(dut.stage_valid_r && dut.stage_is_burst_r) <=
         PAYLOAD_BUFFERS) &&
        (32'(dut.pointer_r) < CARRIERS) &&
        (!dut.stage_valid_r || !dut.stage_is_burst_r ||
         dut.u_verdict_ram.read_data_r == verdict_word[dut.stage_ctx_r]);
    inv_structure = structure_ok;
    for (int c = 0; c < CONTEXTS; c++) begin
      inv_places[c] = (places[c] == 4'(props.pending_r[c]));
      inv_done[c] = !props.pending_r[c] || dut.done_r[c] == props.verdict_seen_r[c];
      inv_retired_after_verdict[c] = !(staged[c] || queued[c]) || props.verdict_seen_r[c];
    end
    for (int k = 0; k < CARRIERS; k++) begin
      inv_ready[k] = !dut.ready_r[k] || dut.popped_r[k] ||
          (dut.count_r[k] != '0 && dut.head_r[k] < ctx_t'(CONTEXTS) && dut.done_r[dut.head_r[k]]);
    end
    for (int b = 0; b < PAYLOAD_BUFFERS; b++) begin
      inv_holders[b] = (holders[b] == 3'(props.payload_owed_r[b]));
    end

    inv_watch_state = (props.watch_r <= WATCH_BOTH) &&
        (props.watch_r != WATCH_IDLE || (!props.first_report_r && !props.first_payload_r)) &&
        (props.watch_r == WATCH_BOTH || (!props.second_report_r && !props.second_payload_r)) &&
        (props.watch_r != WATCH_BOTH || props.second_report_r || !props.first_report_r);
    inv_first = !props.first_report_r ||
        (props.first_ctx_r < ctx_t'(CONTEXTS) && props.pending_r[props.first_ctx_r] &&
         (!listed[props.first_ctx_r] || list_of[props.first_ctx_r] == props.watch_carrier_r));
    inv_second = !props.second_report_r ||
        (props.second_ctx_r < ctx_t'(CONTEXTS) && props.pending_r[props.second_ctx_r] &&
         (!listed[props.second_ctx_r] || list_of[props.second_ctx_r] == props.watch_carrier_r));
    inv_report_rank = !(props.first_report_r && props.second_report_r) ||
        (rank[props.first_ctx_r] < rank[props.second_ctx_r]);

    inv_first_payload = !props.first_payload_r ||
        ((props.first_buffer_r < paybuf_t'(PAYLOAD_BUFFERS)) &&
         ((props.first_report_r && (listed[props.first_ctx_r] || staged[props.first_ctx_r])) ?
          (waiting_payload[props.first_ctx_r] &&
           verdict_word[props.first_ctx_r].payload_buffer == props.first_buffer_r) :
          (stream_rank[props.first_buffer_r] != 3'(NOWHERE))));
    inv_second_payload = !props.second_payload_r ||
        ((props.second_buffer_r < paybuf_t'(PAYLOAD_BUFFERS)) &&
         ((props.second_report_r && (listed[props.second_ctx_r] || staged[props.second_ctx_r])) ?
          (waiting_payload[props.second_ctx_r] &&
           verdict_word[props.second_ctx_r].payload_buffer == props.second_buffer_r) :
          (stream_rank[props.second_buffer_r] != 3'(NOWHERE))));
    inv_payload_rank = !(props.first_payload_r && props.second_payload_r) ||
        (stream_rank[props.second_buffer_r] == 3'(NOWHERE)) ||
        (stream_rank[props.first_buffer_r] < stream_rank[props.second_buffer_r]);
  end

  always_ff @(posedge i_clk) begin
    if (started_r && i_rst_n) begin
      assert (inv_queues);
      assert (inv_structure);
      assert (&inv_places);
      assert (&inv_done);
      assert (&inv_retired_after_verdict);
      assert (&inv_ready);
      assert (&inv_holders);
      assert (inv_watch_state);
      assert (inv_first);
      assert (inv_second);
      assert (inv_report_rank);
      assert (inv_first_payload);
      assert (inv_second_payload);
      assert (inv_payload_rank);
    end
  end

endmodule

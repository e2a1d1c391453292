// Per-carrier report order and report assembly

module pbd_output_order
  import pbd_pkg::*;
  import pbd_output_pkg::*;
#(
    parameter int REPORT_DEPTH = 4,
    parameter int STREAM_DEPTH = NUM_PAYLOAD_BUFFERS,
    parameter int CONTEXTS = NUM_CONTEXTS,
    parameter int CARRIERS = NUM_CARRIERS
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic i_burst_valid,
    // Acquisition and code fields of the broadcast are used by other units
    /* verilator lint_off UNUSEDSIGNAL */
    input burst_t i_burst,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [CONTEXTS-1:0] i_cleared,

    input logic            i_coarse_valid,
    input coarse_metrics_t i_coarse,
    input logic            i_esn0_valid,
    input esn0_metrics_t   i_esn0,

    input logic     i_verdict_valid,
    input verdict_t i_verdict,

    input  logic     i_reject_valid,
    output logic     o_reject_ready,
    input  outcome_t i_reject,

    output logic          o_report_valid,
    input  logic          i_report_ready,
    output report_entry_t o_report,

    output logic        o_stream_valid,
    input  logic        i_stream_ready,
    output stream_job_t o_stream,

    output logic o_idle
);

  localparam int COUNT_W = CTX_W + 1;
  localparam int CTX_INDEX_W = (CONTEXTS > 1) ? $clog2(CONTEXTS) : 1;
  localparam int CARRIER_INDEX_W = (CARRIERS > 1) ? $clog2(CARRIERS) : 1;

  typedef struct packed {
    carrier_t carrier;
    logic [15:0] seq_number;
    logic [15:0] tag;
    logic [31:0] desc_index;
    logic [KPRIME_W-1:0] payload_bits;
  } burst_fields_t;

  typedef struct packed {
    logic [31:0] frequency_offset;
    logic [31:0] timing_offset;
    logic [15:0] uw_metric;
  } coarse_fields_t;

  typedef struct packed {
    status_e status;
    logic [ITER_W-1:0] iterations;
    paybuf_t payload_buffer;
    logic [31:0] latency;
  } verdict_fields_t;

  // Context state
  logic [CONTEXTS-1:0] done_r;
  logic [CONTEXTS-1:0] coarse_seen_r;
  logic [CONTEXTS-1:0] esn0_seen_r;
  logic [CONTEXTS-1:0] esn0_awaited_r;
  burst_fields_t burst_read;
  coarse_fields_t coarse_read;
  logic [15:0] esn0_read;
  verdict_fields_t verdict_read;

  // Context indexes, narrower than the context field in a reduced build
  logic [CTX_INDEX_W-1:0] burst_index;
  logic [CTX_INDEX_W-1:0] verdict_index;
  logic [CTX_INDEX_W-1:0] coarse_index;
  logic [CTX_INDEX_W-1:0] esn0_index;
  logic [CTX_INDEX_W-1:0] retire_index;
  logic [CTX_INDEX_W-1:0] head_index[CARRIERS];
  logic [CTX_INDEX_W-1:0] tail_index[CARRIERS];
  logic [CARRIER_INDEX_W-1:0] retire_list;

  // Carrier lists
  ctx_t head_r[CARRIERS];
  ctx_t tail_r[CARRIERS];
  logic [COUNT_W-1:0] count_r[CARRIERS];
  ctx_t next_r[CONTEXTS];
  logic [CARRIERS-1:0] ready_r;
  logic [CARRIERS-1:0] popped_r;
  logic [CARRIERS-1:0] eligible;
  logic [CARRIERS-1:0] list_pop;
  logic [CARRIERS-1:0] list_append;
  logic [CARRIER_W-1:0] pointer_r;
  logic retire_found;
  carrier_t retire_carrier;
  ctx_t retire_ctx;

  // Selection and assembly
  logic prefer_reject_r;
  logic report_space;
  logic stream_space;
  logic take_reject;
  logic take_retire;
  logic stage_valid_r;
  logic stage_is_burst_r;
  ctx_t stage_ctx_r;
  // A rejection has no context, so its context field is not read
  /* verilator lint_off UNUSEDSIGNAL */
  outcome_t stage_reject_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic stage_coarse_seen_r;
  logic stage_esn0_seen_r;
  logic stage_cleared_r;
  report_t report;
  logic decoded;
  status_e burst_status;
  logic detected;
  report_entry_t entry;
  stream_job_t stream_job;
  logic push_stream;
  logic report_ready;
  logic stream_ready;
  logic [$clog2(REPORT_DEPTH+1)-1:0] report_count;
  logic [$clog2(STREAM_DEPTH+1)-1:0] stream_count;
  logic lists_empty;
  logic idle_r;

  assign burst_index = CTX_INDEX_W'(i_burst.ctx);
  assign verdict_index = CTX_INDEX_W'(i_verdict.ctx);
  assign coarse_index = CTX_INDEX_W'(i_coarse.ctx);
  assign esn0_index = CTX_INDEX_W'(i_esn0.ctx);
  assign retire_index = CTX_INDEX_W'(retire_ctx);
  assign retire_list = CARRIER_INDEX_W'(retire_carrier);

  always_comb begin
    for (int carrier = 0; carrier < CARRIERS; carrier++) begin
      head_index[carrier] = CTX_INDEX_W'(head_r[carrier]);
      tail_index[carrier] = CTX_INDEX_W'(tail_r[carrier]);
    end
  end

  // Context fields, one writer each
  pbd_ram_1r1w #(
      .DEPTH(CONTEXTS),
      .WIDTH($bits(burst_fields_t)),
      .READ_LATENCY(1)
  ) u_burst_ram (
      .i_clk(i_clk),
      .i_write(i_burst_valid),
      .i_write_address(burst_index),
      .i_write_data({
        i_burst.carrier,
        i_burst.seq_number,
        i_burst.tag,
        i_burst.desc_index,
        i_burst.code.payload_bits
      }),
      .i_read(take_retire),
      .i_read_address(retire_index),
      .o_read_data(burst_read)
  );

  pbd_ram_1r1w #(
      .DEPTH(CONTEXTS),
      .WIDTH($bits(coarse_fields_t)),
      .READ_LATENCY(1)
  ) u_coarse_ram (
      .i_clk          (i_clk),
      .i_write        (i_coarse_valid),
      .i_write_address(coarse_index),
      .i_write_data   ({i_coarse.frequency_offset, i_coarse.timing_offset, i_coarse.uw_metric}),
      .i_read         (take_retire),
      .i_read_address (retire_index),
      .o_read_data    (coarse_read)
  );

  pbd_ram_1r1w #(
      .DEPTH(CONTEXTS),
      .WIDTH(16),
      .READ_LATENCY(1)
  ) u_esn0_ram (
      .i_clk          (i_clk),
      .i_write        (i_esn0_valid),
      .i_write_address(esn0_index),
      .i_write_data   (i_esn0.esn0_db),
      .i_read         (take_retire),
      .i_read_address (retire_index),
      .o_read_data    (esn0_read)
  );

  pbd_ram_1r1w #(
      .DEPTH(CONTEXTS),
      .WIDTH($bits(verdict_fields_t)),
      .READ_LATENCY(1)
  ) u_verdict_ram (
      .i_clk(i_clk),
      .i_write(i_verdict_valid),
      .i_write_address(verdict_index),
      .i_write_data({
        i_verdict.status, i_verdict.iterations, i_verdict.payload_buffer, i_verdict.latency
      }),
      .i_read(take_retire),
      .i_read_address(retire_index),
      .o_read_data(verdict_read)
  );

  // Track which contexts have results
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r <= '0;
      coarse_seen_r <= '0;
      esn0_seen_r <= '0;
      esn0_awaited_r <= '0;
    end else begin
      if (i_burst_valid) begin
        done_r[burst_index] <= 1'b0;
        coarse_seen_r[burst_index] <= 1'b0;
        esn0_seen_r[burst_index] <= 1'b0;
        esn0_awaited_r[burst_index] <= 1'b0;
      end
      if (i_verdict_valid) done_r[verdict_index] <= 1'b1;
      // A decoded burst's Es/N0 follows its engine result, so its report waits for it
      if (i_verdict_valid && ((i_verdict.status == STATUS_CRC_PASS)
          || (i_verdict.status == STATUS_CRC_FAIL))) begin
        esn0_awaited_r[verdict_index] <= 1'b1;
      end
      if (i_coarse_valid) coarse_seen_r[coarse_index] <= 1'b1;
      if (i_esn0_valid) esn0_seen_r[esn0_index] <= 1'b1;
    end
  end

  // Skip a carrier for one cycle after its head moved, because its ready bit is stale
  assign eligible = ready_r & ~popped_r;

  always_comb begin
    retire_found   = 1'b0;
    retire_carrier = pointer_r;
    for (int offset = CARRIERS - 1; offset >= 0; offset--) begin
      int carrier;
      carrier = 32'(pointer_r) + offset;
      if (carrier >= CARRIERS) carrier = carrier - CARRIERS;
      if (eligible[carrier]) begin
        retire_found   = 1'b1;
        retire_carrier = CARRIER_W'(carrier);
      end
    end
  end

  assign retire_ctx = head_r[retire_list];

  // Leave room in both queues for the entry in assembly
  assign report_space = 32'(report_count) + 32'(stage_valid_r) < REPORT_DEPTH;
  assign stream_space = 32'(stream_count) + 32'(stage_valid_r) < STREAM_DEPTH;
  assign take_reject = report_space && i_reject_valid && (prefer_reject_r || !retire_found);
  assign take_retire = report_space && stream_space && retire_found && !take_reject;
  assign o_reject_ready = take_reject;

  // Decode the carrier of each list change
  always_comb begin
    for (int carrier = 0; carrier < CARRIERS; carrier++) begin
      list_pop[carrier] = take_retire && (32'(retire_carrier) == carrier);
      list_append[carrier] = i_burst_valid && (32'(i_burst.carrier) == carrier);
    end
  end

  // Maintain the carrier lists
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int carrier = 0; carrier < CARRIERS; carrier++) begin
        count_r[carrier] <= '0;
      end
      ready_r <= '0;
      popped_r <= '0;
      pointer_r <= '0;
      prefer_reject_r <= 1'b0;
    end else begin
      for (int carrier = 0; carrier < CARRIERS; carrier++) begin
        if (list_append[carrier] && !list_pop[carrier]) begin
          count_r[carrier] <= count_r[carrier] + 1'b1;
        end else if (list_pop[carrier] && !list_append[carrier]) begin
          count_r[carrier] <= count_r[carrier] - 1'b1;
        end
        ready_r[carrier] <= (count_r[carrier] != '0) && done_r[head_index[carrier]]
            && (!esn0_awaited_r[head_index[carrier]] || esn0_seen_r[head_index[carrier]]);
      end
      popped_r <= list_pop;
      if (take_retire) begin
        pointer_r <= (32'(retire_carrier) == CARRIERS - 1) ? '0 : retire_carrier + 1'b1;
      end
      if (take_reject) begin
        prefer_reject_r <= 1'b0;
      end else if (take_retire) begin
        prefer_reject_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int carrier = 0; carrier < CARRIERS; carrier++) begin
      logic [COUNT_W-1:0] left;
      left = count_r[carrier] - COUNT_W'(list_pop[carrier]);
      if (list_pop[carrier]) head_r[carrier] <= next_r[head_index[carrier]];
      if (list_append[carrier]) begin
        if (left == '0) begin
          head_r[carrier] <= i_burst.ctx;
        end else begin
          next_r[tail_index[carrier]] <= i_burst.ctx;
        end
        tail_r[carrier] <= i_burst.ctx;
      end
    end
  end

  // Hold the selected entry while the context fields are read
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_valid_r <= 1'b0;
    end else begin
      stage_valid_r <= take_reject || take_retire;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take_reject || take_retire) begin
      stage_is_burst_r <= take_retire;
      stage_ctx_r <= retire_ctx;
      stage_reject_r <= i_reject;
      stage_coarse_seen_r <= coarse_seen_r[retire_index];
      stage_esn0_seen_r <= esn0_seen_r[retire_index];
      stage_cleared_r <= i_cleared[retire_index];
    end
  end

  // Report a burst that a clear of the enable ended as overrun, with no metrics
  // The pool marks it when it sweeps it after the window notice, so the detector may still have
  // reported no detect. A burst that was decoded after all keeps its verdict.
  assign decoded = (verdict_read.status == STATUS_CRC_PASS) ||
      (verdict_read.status == STATUS_CRC_FAIL);
  assign burst_status = (stage_cleared_r && !decoded) ? STATUS_OVERRUN : verdict_read.status;

  // Only bursts that were detected carry metrics and a latency
  assign detected = decoded ||
      ((verdict_read.status == STATUS_OVERRUN) && stage_coarse_seen_r && !stage_cleared_r);

  // Assemble the report
  always_comb begin
    report = '0;
    entry = '0;
    stream_job = '0;
    if (stage_is_burst_r) begin
      report.desc_type = DESC_BURST;
      report.status = 8'(burst_status);
      report.carrier = 8'(burst_read.carrier);
      report.iterations = 8'(verdict_read.iterations);
      report.tag = burst_read.tag;
      report.seq_number = burst_read.seq_number;
      report.desc_index = burst_read.desc_index;
      if (detected && stage_esn0_seen_r) report.esn0_db = esn0_read;
      if (detected && stage_coarse_seen_r) begin
        report.uw_metric = coarse_read.uw_metric;
        report.frequency_offset = coarse_read.frequency_offset;
        report.timing_offset = coarse_read.timing_offset;
      end
      report.latency = detected ? verdict_read.latency : '0;
      if (verdict_read.status == STATUS_CRC_PASS) begin
        report.payload_bytes = (16'(burst_read.payload_bits) + 16'd7) >> 3;
      end
      entry.has_ctx = 1'b1;
      entry.ctx = stage_ctx_r;
      entry.status = burst_status;
      entry.latency = report.latency;
    end else begin
      report.desc_type = stage_reject_r.desc_type;
      report.status = 8'(stage_reject_r.status);
      report.carrier = 8'(stage_reject_r.carrier);
      report.tag = stage_reject_r.tag;
      report.desc_index = stage_reject_r.desc_index;
      entry.status = stage_reject_r.status;
    end
    entry.data = report;

    stream_job.payload_buffer = verdict_read.payload_buffer;
    stream_job.carrier = burst_read.carrier;
    stream_job.tag = burst_read.tag;
    stream_job.seq_number = burst_read.seq_number;
    stream_job.payload_bits = burst_read.payload_bits;
  end

  assign push_stream = stage_valid_r && stage_is_burst_r && (verdict_read.status == STATUS_CRC_PASS);

  pbd_fifo #(
      .WIDTH($bits(report_entry_t)),
      .DEPTH(REPORT_DEPTH)
  ) u_report_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_valid(stage_valid_r),
      .o_ready(report_ready),
      .i_data (entry),
      .o_valid(o_report_valid),
      .i_ready(i_report_ready),
      .o_data (o_report),
      .o_count(report_count)
  );

  pbd_fifo #(
      .WIDTH($bits(stream_job_t)),
      .DEPTH(STREAM_DEPTH)
  ) u_stream_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_valid(push_stream),
      .o_ready(stream_ready),
      .i_data (stream_job),
      .o_valid(o_stream_valid),
      .i_ready(i_stream_ready),
      .o_data (o_stream),
      .o_count(stream_count)
  );

  // Report idle when no context waits and both queues are empty
  always_comb begin
    lists_empty = 1'b1;
    for (int carrier = 0; carrier < CARRIERS; carrier++) begin
      lists_empty = lists_empty && (count_r[carrier] == '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      idle_r <= 1'b0;
    end else begin
      idle_r <= lists_empty && !stage_valid_r && !o_report_valid && !o_stream_valid;
    end
  end

  assign o_idle = idle_r;

`ifndef SYNTHESIS
  logic [15:0] last_seq_r[CARRIERS];
  logic [CARRIERS-1:0] seen_carrier_r;
  logic [15:0] expected_seq;
  logic order_check;
  logic [CARRIER_INDEX_W-1:0] report_carrier;

  assign report_carrier = CARRIER_INDEX_W'(burst_read.carrier);

  // Follow the sequence number of every carrier's last report
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seen_carrier_r <= '0;
    end else if (stage_valid_r && stage_is_burst_r) begin
      seen_carrier_r[report_carrier] <= 1'b1;
      last_seq_r[report_carrier] <= burst_read.seq_number;
    end
  end

  assign expected_seq = last_seq_r[report_carrier] + 16'd1;
  assign order_check  = stage_valid_r && stage_is_burst_r && seen_carrier_r[report_carrier];

  a_sequence_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    order_check |-> burst_read.seq_number == expected_seq);

  a_report_space :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stage_valid_r |-> report_ready);

  a_stream_space :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push_stream |-> stream_ready);

  a_single_verdict :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_verdict_valid |-> !done_r[verdict_index]);

  a_retire_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_retire |-> done_r[retire_index]);

  a_reject_without_ctx :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_reject_valid |-> !i_reject.has_ctx);
`endif

endmodule

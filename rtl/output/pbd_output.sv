// Output unit

module pbd_output
  import pbd_pkg::*;
  import pbd_output_pkg::*;
#(
    parameter int OUTCOME_SOURCES = 4,
    parameter int CONTEXTS = NUM_CONTEXTS,
    parameter int CARRIERS = NUM_CARRIERS,
    parameter int REPORT_DEPTH = 4,
    parameter int OUTSTANDING = 4,
    parameter int BEAT_DEPTH = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic                   i_enable,
    input  logic  [AXI_ADDR_W-1:0] i_report_base,
    input  logic  [           4:0] i_report_size_log2,
    output logic  [          31:0] o_report_producer,
    input  time_t                  i_sample_count,

    input logic                  i_burst_valid,
    input burst_t                i_burst,
    input logic   [CONTEXTS-1:0] i_cleared,

    input  logic     i_outcome_valid[OUTCOME_SOURCES],
    output logic     o_outcome_ready[OUTCOME_SOURCES],
    input  outcome_t i_outcome      [OUTCOME_SOURCES],

    input  logic            i_coarse_valid,
    output logic            o_coarse_ready,
    input  coarse_metrics_t i_coarse,
    input  logic            i_esn0_valid,
    output logic            o_esn0_ready,
    input  esn0_metrics_t   i_esn0,

    input  logic       i_hard_valid[NUM_ENGINES],
    output logic       o_hard_ready[NUM_ENGINES],
    input  hard_beat_t i_hard      [NUM_ENGINES],

    input  logic           i_result_valid[NUM_ENGINES],
    output logic           o_result_ready[NUM_ENGINES],
    input  engine_result_t i_result      [NUM_ENGINES],

    output logic    o_paybuf_release_valid,
    output paybuf_t o_paybuf_release,
    output logic    o_ctx_release_valid,
    output ctx_t    o_ctx_release,

    output logic                    m_axi_awvalid,
    input  logic                    m_axi_awready,
    output logic [    AXI_ID_W-1:0] m_axi_awid,
    output logic [  AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [             7:0] m_axi_awlen,
    output logic [             2:0] m_axi_awsize,
    output logic [             1:0] m_axi_awburst,
    output logic                    m_axi_awlock,
    output logic [             3:0] m_axi_awcache,
    output logic [             2:0] m_axi_awprot,
    output logic [             3:0] m_axi_awqos,
    output logic                    m_axi_wvalid,
    input  logic                    m_axi_wready,
    output logic [  AXI_DATA_W-1:0] m_axi_wdata,
    output logic [AXI_DATA_W/8-1:0] m_axi_wstrb,
    output logic                    m_axi_wlast,
    input  logic                    m_axi_bvalid,
    output logic                    m_axi_bready,
    input  logic [    AXI_ID_W-1:0] m_axi_bid,
    input  logic [             1:0] m_axi_bresp,

    output logic                       m_axis_payload_tvalid,
    input  logic                       m_axis_payload_tready,
    output logic [               63:0] m_axis_payload_tdata,
    output logic [                7:0] m_axis_payload_tkeep,
    output logic                       m_axis_payload_tlast,
    output logic [      CARRIER_W-1:0] m_axis_payload_tid,
    output logic [PAYLOAD_TUSER_W-1:0] m_axis_payload_tuser,

    output logic           o_write_error,
    output logic           o_report_valid,
    output status_e        o_report_status,
    output logic    [31:0] o_report_latency,
    output logic           o_report_discarded,
    output logic           o_idle,
    output logic    [ 7:0] o_debug_state
);

  // Intake to verdicts
  logic decoded_valid[NUM_ENGINES];
  logic decoded_ready[NUM_ENGINES];
  decoded_t decoded[NUM_ENGINES];

  // Payload buffer memory
  logic paybuf_write;
  logic [PAYLOAD_ADDR_W-1:0] paybuf_write_address;
  logic [PAYLOAD_WORD_W-1:0] paybuf_write_data;
  logic paybuf_read;
  logic [PAYLOAD_ADDR_W-1:0] paybuf_read_address;
  logic [PAYLOAD_WORD_W-1:0] paybuf_read_data;

  // Verdicts to the report order
  logic reject_valid;
  logic reject_ready;
  outcome_t reject;
  logic verdict_valid;
  verdict_t verdict;
  logic fail_release_valid;
  paybuf_t fail_release;

  // Reports and payload packets
  logic report_valid;
  logic report_ready;
  report_entry_t report;
  logic stream_valid;
  logic stream_ready;
  stream_job_t stream_job;
  logic sent_release_valid;
  paybuf_t sent_release;

  // Buffer releases and status
  logic [NUM_PAYLOAD_BUFFERS-1:0] release_pending_r, release_pending_nxt;
  logic release_valid_r;
  paybuf_t release_r;
  logic metrics_ready_r;
  logic intake_idle;
  logic [1:0] intake_state;
  logic verdict_idle;
  logic order_idle;
  logic writer_idle;
  logic stream_idle;
  logic idle_r;

  // Take hard decisions and check the CRC
  pbd_output_intake #(
      .CONTEXTS(CONTEXTS)
  ) u_intake (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_burst_valid  (i_burst_valid),
      .i_burst        (i_burst),
      .i_hard_valid   (i_hard_valid),
      .o_hard_ready   (o_hard_ready),
      .i_hard         (i_hard),
      .i_result_valid (i_result_valid),
      .o_result_ready (o_result_ready),
      .i_result       (i_result),
      .o_write_valid  (paybuf_write),
      .o_write_address(paybuf_write_address),
      .o_write_data   (paybuf_write_data),
      .o_decoded_valid(decoded_valid),
      .i_decoded_ready(decoded_ready),
      .o_decoded      (decoded),
      .o_idle         (intake_idle),
      .o_debug_state  (intake_state)
  );

  pbd_ram_1r1w #(
      .DEPTH(NUM_PAYLOAD_BUFFERS * PAYLOAD_WORDS),
      .WIDTH(PAYLOAD_WORD_W),
      .READ_LATENCY(1)
  ) u_paybuf_ram (
      .i_clk          (i_clk),
      .i_write        (paybuf_write),
      .i_write_address(paybuf_write_address),
      .i_write_data   (paybuf_write_data),
      .i_read         (paybuf_read),
      .i_read_address (paybuf_read_address),
      .o_read_data    (paybuf_read_data)
  );

  // Settle verdicts and pass rejections on
  pbd_output_verdict #(
      .OUTCOME_SOURCES(OUTCOME_SOURCES),
      .CONTEXTS       (CONTEXTS)
  ) u_verdict (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .i_burst_valid         (i_burst_valid),
      .i_burst               (i_burst),
      .i_sample_count        (i_sample_count),
      .i_outcome_valid       (i_outcome_valid),
      .o_outcome_ready       (o_outcome_ready),
      .i_outcome             (i_outcome),
      .i_decoded_valid       (decoded_valid),
      .o_decoded_ready       (decoded_ready),
      .i_decoded             (decoded),
      .o_reject_valid        (reject_valid),
      .i_reject_ready        (reject_ready),
      .o_reject              (reject),
      .o_verdict_valid       (verdict_valid),
      .o_verdict             (verdict),
      .o_paybuf_release_valid(fail_release_valid),
      .o_paybuf_release      (fail_release),
      .o_idle                (verdict_idle)
  );

  // Release bursts in sequence order per carrier
  pbd_output_order #(
      .REPORT_DEPTH(REPORT_DEPTH),
      .CONTEXTS    (CONTEXTS),
      .CARRIERS    (CARRIERS)
  ) u_order (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_burst_valid  (i_burst_valid),
      .i_burst        (i_burst),
      .i_cleared      (i_cleared),
      .i_coarse_valid (i_coarse_valid && metrics_ready_r),
      .i_coarse       (i_coarse),
      .i_esn0_valid   (i_esn0_valid && metrics_ready_r),
      .i_esn0         (i_esn0),
      .i_verdict_valid(verdict_valid),
      .i_verdict      (verdict),
      .i_reject_valid (reject_valid),
      .o_reject_ready (reject_ready),
      .i_reject       (reject),
      .o_report_valid (report_valid),
      .i_report_ready (report_ready),
      .o_report       (report),
      .o_stream_valid (stream_valid),
      .i_stream_ready (stream_ready),
      .o_stream       (stream_job),
      .o_idle         (order_idle)
  );

  // Write reports to the ring
  pbd_output_writer #(
      .OUTSTANDING(OUTSTANDING)
  ) u_writer (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_enable           (i_enable),
      .i_report_base      (i_report_base),
      .i_report_size_log2 (i_report_size_log2),
      .i_report_valid     (report_valid),
      .o_report_ready     (report_ready),
      .i_report           (report),
      .m_axi_awvalid      (m_axi_awvalid),
      .m_axi_awready      (m_axi_awready),
      .m_axi_awid         (m_axi_awid),
      .m_axi_awaddr       (m_axi_awaddr),
      .m_axi_awlen        (m_axi_awlen),
      .m_axi_awsize       (m_axi_awsize),
      .m_axi_awburst      (m_axi_awburst),
      .m_axi_awlock       (m_axi_awlock),
      .m_axi_awcache      (m_axi_awcache),
      .m_axi_awprot       (m_axi_awprot),
      .m_axi_awqos        (m_axi_awqos),
      .m_axi_wvalid       (m_axi_wvalid),
      .m_axi_wready       (m_axi_wready),
      .m_axi_wdata        (m_axi_wdata),
      .m_axi_wstrb        (m_axi_wstrb),
      .m_axi_wlast        (m_axi_wlast),
      .m_axi_bvalid       (m_axi_bvalid),
      .m_axi_bready       (m_axi_bready),
      .m_axi_bid          (m_axi_bid),
      .m_axi_bresp        (m_axi_bresp),
      .o_report_producer  (o_report_producer),
      .o_ctx_release_valid(o_ctx_release_valid),
      .o_ctx_release      (o_ctx_release),
      .o_write_error      (o_write_error),
      .o_written_valid    (o_report_valid),
      .o_written_status   (o_report_status),
      .o_written_latency  (o_report_latency),
      .o_discarded        (o_report_discarded),
      .o_idle             (writer_idle)
  );

  // Stream payloads of passing bursts
  pbd_output_stream #(
      .BEAT_DEPTH(BEAT_DEPTH)
  ) u_stream (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_job_valid          (stream_valid),
      .o_job_ready          (stream_ready),
      .i_job                (stream_job),
      .o_read               (paybuf_read),
      .o_read_address       (paybuf_read_address),
      .i_read_data          (paybuf_read_data),
      .m_axis_payload_tvalid(m_axis_payload_tvalid),
      .m_axis_payload_tready(m_axis_payload_tready),
      .m_axis_payload_tdata (m_axis_payload_tdata),
      .m_axis_payload_tkeep (m_axis_payload_tkeep),
      .m_axis_payload_tlast (m_axis_payload_tlast),
      .m_axis_payload_tid   (m_axis_payload_tid),
      .m_axis_payload_tuser (m_axis_payload_tuser),
      .o_release_valid      (sent_release_valid),
      .o_release            (sent_release),
      .o_idle               (stream_idle)
  );

  // Merge buffer releases, one a cycle
  always_comb begin
    release_pending_nxt = release_pending_r;
    if (fail_release_valid) release_pending_nxt[fail_release] = 1'b1;
    if (sent_release_valid) release_pending_nxt[sent_release] = 1'b1;
    if (release_valid_r) release_pending_nxt[release_r] = 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      release_pending_r <= '0;
      release_valid_r <= 1'b0;
      metrics_ready_r <= 1'b0;
      idle_r <= 1'b0;
    end else begin
      release_pending_r <= release_pending_nxt;
      release_valid_r   <= 1'b0;
      for (int buffer = NUM_PAYLOAD_BUFFERS - 1; buffer >= 0; buffer--) begin
        if (release_pending_nxt[buffer]) release_valid_r <= 1'b1;
      end
      metrics_ready_r <= 1'b1;
      idle_r <= intake_idle && verdict_idle && order_idle && writer_idle && stream_idle &&
          (release_pending_r == '0) && !release_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int buffer = NUM_PAYLOAD_BUFFERS - 1; buffer >= 0; buffer--) begin
      if (release_pending_nxt[buffer]) release_r <= PAYBUF_W'(buffer);
    end
  end

  assign o_paybuf_release_valid = release_valid_r;
  assign o_paybuf_release = release_r;
  assign o_coarse_ready = metrics_ready_r;
  assign o_esn0_ready = metrics_ready_r;
  assign o_idle = idle_r;
  assign o_debug_state = 8'(intake_state);

  // Reject sizes outside the reduced-layout rules
  // Context and carrier indexes are narrowed to their counts.
  if (CONTEXTS < 2 || CONTEXTS > NUM_CONTEXTS || (CONTEXTS & (CONTEXTS - 1)) != 0)
  begin : g_contexts_not_allowed
    $error(
        "pbd_output: CONTEXTS (%0d) must be a power of two from 2 to %0d", CONTEXTS, NUM_CONTEXTS
    );
  end
  if (CARRIERS < 2 || CARRIERS > NUM_CARRIERS || (CARRIERS & (CARRIERS - 1)) != 0)
  begin : g_carriers_not_allowed
    $error(
        "pbd_output: CARRIERS (%0d) must be a power of two from 2 to %0d", CARRIERS, NUM_CARRIERS
    );
  end
  if (OUTCOME_SOURCES < 1 || OUTCOME_SOURCES > 4) begin : g_sources_not_allowed
    $error("pbd_output: OUTCOME_SOURCES (%0d) must be from 1 to 4", OUTCOME_SOURCES);
  end
  if (REPORT_DEPTH < 1 || REPORT_DEPTH > 4) begin : g_report_depth_not_allowed
    $error("pbd_output: REPORT_DEPTH (%0d) must be from 1 to 4", REPORT_DEPTH);
  end
  if (OUTSTANDING < 1 || OUTSTANDING > 4) begin : g_outstanding_not_allowed
    $error("pbd_output: OUTSTANDING (%0d) must be from 1 to 4", OUTSTANDING);
  end
  if (BEAT_DEPTH < 1 || BEAT_DEPTH > 4) begin : g_beat_depth_not_allowed
    $error("pbd_output: BEAT_DEPTH (%0d) must be from 1 to 4", BEAT_DEPTH);
  end

`ifndef SYNTHESIS
  a_release_sources_differ :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fail_release_valid && sent_release_valid |-> fail_release != sent_release);

  a_release_not_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fail_release_valid |-> !release_pending_r[fail_release]);
`endif

endmodule

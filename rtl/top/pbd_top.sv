// Petropolis-BDM top level

module pbd_top
  import pbd_pkg::*;
  import pbd_debug_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Channelizer samples
    input  logic                      s_axis_sample_tvalid,
    output logic                      s_axis_sample_tready,
    input  logic [    2*SAMPLE_W-1:0] s_axis_sample_tdata,
    input  logic [     CARRIER_W-1:0] s_axis_sample_tid,
    input  logic [SAMPLE_TUSER_W-1:0] s_axis_sample_tuser,

    // System time
    input logic [TIME_W-1:0] i_sample_count,
    input logic              i_frame_pulse,

    // Memory master write channels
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

    // Memory master read channels
    output logic                  m_axi_arvalid,
    input  logic                  m_axi_arready,
    output logic [  AXI_ID_W-1:0] m_axi_arid,
    output logic [AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [           7:0] m_axi_arlen,
    output logic [           2:0] m_axi_arsize,
    output logic [           1:0] m_axi_arburst,
    output logic                  m_axi_arlock,
    output logic [           3:0] m_axi_arcache,
    output logic [           2:0] m_axi_arprot,
    output logic [           3:0] m_axi_arqos,
    input  logic                  m_axi_rvalid,
    output logic                  m_axi_rready,
    input  logic [  AXI_ID_W-1:0] m_axi_rid,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [           1:0] m_axi_rresp,
    input  logic                  m_axi_rlast,

    // Decoded payloads
    output logic                       m_axis_payload_tvalid,
    input  logic                       m_axis_payload_tready,
    output logic [               63:0] m_axis_payload_tdata,
    output logic [                7:0] m_axis_payload_tkeep,
    output logic                       m_axis_payload_tlast,
    output logic [      CARRIER_W-1:0] m_axis_payload_tid,
    output logic [PAYLOAD_TUSER_W-1:0] m_axis_payload_tuser,

    // Register file
    input  logic        s_apb_psel,
    input  logic        s_apb_penable,
    input  logic        s_apb_pwrite,
    input  logic [15:0] s_apb_paddr,
    input  logic [31:0] s_apb_pwdata,
    input  logic [ 3:0] s_apb_pstrb,
    input  logic [ 2:0] s_apb_pprot,
    output logic        s_apb_pready,
    output logic [31:0] s_apb_prdata,
    output logic        s_apb_pslverr,
    output logic        o_irq,

    // Chip-level debug events
    input  logic i_debug_event,
    output logic o_debug_event
);

  localparam int OUTCOME_SOURCES = 4;
  localparam int UNGATED_STREAMS = 19;

  // Unit resets, one pipeline register each
  logic ingest_rst_n;
  logic pool_rst_n;
  logic timeplan_rst_n;
  logic detect_rst_n;
  logic coarse_rst_n;
  logic symdp_rst_n;
  logic track_rst_n;
  logic demap_rst_n;
  logic raterec_rst_n;
  logic decsched_rst_n;
  logic output_rst_n;
  logic csr_rst_n;
  logic debug_rst_n;
  logic ldpc_rst_n[NUM_ENGINES];

  // Register file outputs
  config_t config_r;
  status_t status;

  // Burst contexts and rate schedule
  logic tp_burst_valid;
  burst_t tp_burst;
  logic tp_rate_valid;
  logic ingest_rate_ready;
  rate_change_t tp_rate;
  time_t ingest_stream_time[NUM_CARRIERS];
  logic ingest_time_valid;
  logic out_ctx_release_valid;
  ctx_t out_ctx_release;

  // Sample path into the pool
  logic ingest_sample_valid;
  logic pool_sample_ready;
  stamped_sample_t ingest_sample;

  // Pool read ports
  logic det_read_valid;
  logic pool_det_read_ready;
  pool_read_t det_read;
  logic pool_det_data_valid;
  logic [POOL_DATA_W-1:0] pool_det_data;
  logic coarse_read_valid;
  logic pool_coarse_read_ready;
  pool_read_t coarse_read;
  logic pool_coarse_data_valid;
  logic [POOL_DATA_W-1:0] pool_coarse_data;
  logic dp_read_valid;
  logic pool_dp_read_ready;
  pool_read_t dp_read;
  logic pool_dp_data_valid;
  logic [POOL_DATA_W-1:0] pool_dp_data;

  // Pool notices and releases
  logic pool_window_valid;
  logic det_window_ready;
  ctx_t pool_window;
  logic pool_fill_valid;
  logic dp_fill_ready;
  pool_fill_t pool_fill;
  logic det_release_valid;
  logic pool_det_release_ready;
  pool_release_t det_release;
  logic dp_release_valid;
  logic pool_dp_release_ready;
  pool_release_t dp_release;
  logic [NUM_CONTEXTS-1:0] pool_aborted;
  logic [NUM_CONTEXTS-1:0] pool_open;
  logic [NUM_CONTEXTS-1:0] pool_cleared;

  // Acquisition
  logic det_result_valid;
  logic coarse_result_ready;
  detect_t det_result;
  logic coarse_init_valid;
  logic dp_init_ready;
  burst_init_t coarse_init;
  logic coarse_metrics_valid;
  logic out_coarse_ready;
  coarse_metrics_t coarse_metrics;

  // Demodulation
  logic dp_symbol_valid;
  logic track_symbol_ready;
  symbol_beat_t dp_symbol;
  logic track_timing_valid;
  logic track_saved_valid;
  ctx_t track_saved;
  logic demap_saved_valid;
  ctx_t demap_saved;
  logic dp_timing_ready;
  timing_update_t track_timing;
  logic track_symbol_valid;
  logic demap_symbol_ready;
  symbol_beat_t track_symbol;
  logic demap_llr_valid;
  logic rr_llr_ready;
  llr_beat_t demap_llr;
  logic demap_esn0_valid;
  logic out_esn0_ready;
  esn0_metrics_t demap_esn0;

  // LLR buffer ownership
  logic dp_llr_request_valid;
  logic rr_llr_request_ready;
  ctx_t dp_llr_request;
  logic rr_llr_grant_valid;
  llr_grant_t rr_llr_grant;
  logic dp_llr_abort_valid;
  ctx_t dp_llr_abort;
  logic rr_chunk_done_valid;
  ctx_t rr_chunk_done;
  logic rr_start_valid;
  pbd_demap_pkg::raterec_start_t rr_start;

  // Decoding
  logic rr_job_valid;
  logic ds_job_ready;
  decode_job_t rr_job;
  logic ds_engine_job_valid[NUM_ENGINES];
  logic ldpc_job_ready[NUM_ENGINES];
  engine_job_t ds_engine_job[NUM_ENGINES];
  logic ldpc_read_valid[NUM_ENGINES];
  llrbuf_t ldpc_read_buffer[NUM_ENGINES];
  logic [COLUMN_W-1:0] ldpc_read_column[NUM_ENGINES];
  logic [LLR_WORD_W-1:0] rr_read_data[NUM_ENGINES];
  logic ldpc_release_valid[NUM_ENGINES];
  llrbuf_t ldpc_release_buffer[NUM_ENGINES];
  logic ldpc_hard_valid[NUM_ENGINES];
  logic out_hard_ready[NUM_ENGINES];
  hard_beat_t ldpc_hard[NUM_ENGINES];
  logic ldpc_result_valid[NUM_ENGINES];
  logic out_result_ready[NUM_ENGINES];
  engine_result_t ldpc_result[NUM_ENGINES];
  logic ldpc_result_taken[NUM_ENGINES];
  logic ldpc_column_valid[NUM_ENGINES];
  decoded_column_t ldpc_column[NUM_ENGINES];
  logic demap_result_ready[NUM_ENGINES];
  logic result_ready[NUM_ENGINES];
  logic out_result_valid[NUM_ENGINES];
  logic out_paybuf_release_valid;
  paybuf_t out_paybuf_release;

  // Outcomes toward the report writer
  logic outcome_valid[OUTCOME_SOURCES];
  logic outcome_ready[OUTCOME_SOURCES];
  outcome_t outcome[OUTCOME_SOURCES];

  // Events and statistics
  logic tp_read_error;
  logic out_write_error;
  logic ingest_frame_mismatch;
  logic ingest_sample_dropped;
  logic out_report_valid;
  logic out_report_discarded;
  status_e out_report_status;
  logic [31:0] out_report_latency;
  logic [10+NUM_ENGINES:0] unit_idle;

  // Instance side of the port registers
  time_t sample_count_r;
  logic frame_pulse_r;
  logic sample_valid;
  logic sample_ready;
  logic [2*SAMPLE_W-1:0] sample_data;
  logic [CARRIER_W-1:0] sample_carrier;
  logic [SAMPLE_TUSER_W-1:0] sample_user;
  logic axi_rvalid;
  logic axi_rready;
  logic [AXI_ID_W-1:0] axi_rid;
  logic [AXI_DATA_W-1:0] axi_rdata;
  logic [1:0] axi_rresp;
  logic axi_rlast;
  logic axi_bvalid;
  logic axi_bready;
  logic [AXI_ID_W-1:0] axi_bid;
  logic [1:0] axi_bresp;
  logic axi_arvalid;
  logic axi_arready;
  logic [AXI_ID_W-1:0] tp_arid;
  logic [AXI_ADDR_W-1:0] tp_araddr;
  logic [7:0] tp_arlen;
  logic [2:0] tp_arsize;
  logic [1:0] tp_arburst;
  logic tp_arlock;
  logic [3:0] tp_arcache;
  logic [2:0] tp_arprot;
  logic [3:0] tp_arqos;
  logic axi_awvalid;
  logic axi_awready;
  logic [AXI_ID_W-1:0] out_awid;
  logic [AXI_ADDR_W-1:0] out_awaddr;
  logic [7:0] out_awlen;
  logic [2:0] out_awsize;
  logic [1:0] out_awburst;
  logic out_awlock;
  logic [3:0] out_awcache;
  logic [2:0] out_awprot;
  logic [3:0] out_awqos;
  logic axi_wvalid;
  logic axi_wready;
  logic [AXI_DATA_W-1:0] out_wdata;
  logic [AXI_DATA_W/8-1:0] out_wstrb;
  logic out_wlast;
  logic payload_valid;
  logic payload_ready;
  logic [63:0] out_payload_data;
  logic [7:0] out_payload_keep;
  logic out_payload_last;
  logic [CARRIER_W-1:0] out_payload_carrier;
  logic [PAYLOAD_TUSER_W-1:0] out_payload_user;
  logic output_idle;

  // Consumer sides of the stop gates
  logic sample_in_valid;
  logic sample_in_ready;
  logic sample_gate_valid;
  logic sample_gate_ready;
  logic sample_bypass;
  logic sample_bypass_hold_r;
  logic sample_port_idle_r;
  logic ingest_anchored;
  logic tp_arvalid;
  logic tp_arready;
  logic out_awvalid;
  logic out_awready;
  logic out_wvalid;
  logic out_wready;
  logic out_payload_valid;
  logic out_payload_ready;
  logic tp_rate_valid_gated;
  logic ingest_rate_ready_gated;
  logic ingest_sample_valid_gated;
  logic pool_sample_ready_gated;
  logic pool_window_valid_gated;
  logic det_window_ready_gated;
  logic pool_fill_valid_gated;
  logic dp_fill_ready_gated;
  logic det_read_valid_gated;
  logic pool_det_read_ready_gated;
  logic coarse_read_valid_gated;
  logic pool_coarse_read_ready_gated;
  logic dp_read_valid_gated;
  logic pool_dp_read_ready_gated;
  logic det_release_valid_gated;
  logic pool_det_release_ready_gated;
  logic dp_release_valid_gated;
  logic pool_dp_release_ready_gated;
  logic det_result_valid_gated;
  logic coarse_result_ready_gated;
  logic coarse_init_valid_gated;
  logic dp_init_ready_gated;
  logic coarse_metrics_valid_gated;
  logic out_coarse_ready_gated;
  logic dp_symbol_valid_gated;
  logic track_symbol_ready_gated;
  logic track_timing_valid_gated;
  logic dp_timing_ready_gated;
  logic track_symbol_valid_gated;
  logic demap_symbol_ready_gated;
  logic demap_llr_valid_gated;
  logic rr_llr_ready_gated;
  logic demap_esn0_valid_gated;
  logic out_esn0_ready_gated;
  logic dp_llr_request_valid_gated;
  logic rr_llr_request_ready_gated;
  logic rr_job_valid_gated;
  logic ds_job_ready_gated;
  logic ds_engine_job_valid_gated[NUM_ENGINES];
  logic ldpc_job_ready_gated[NUM_ENGINES];
  logic ldpc_hard_valid_gated[NUM_ENGINES];
  logic out_hard_ready_gated[NUM_ENGINES];
  logic ldpc_result_valid_gated[NUM_ENGINES];
  logic out_result_ready_gated[NUM_ENGINES];
  logic outcome_valid_gated[OUTCOME_SOURCES];
  logic outcome_ready_gated[OUTCOME_SOURCES];

  // Debug run control
  logic [NUM_GATES-1:0] gate_stop;
  logic [NUM_GATES-1:0] gate_continue;
  logic [NUM_GATES-1:0] gate_step;
  granularity_e granularity[NUM_GATES];
  logic [NUM_GATES-1:0] gate_closed;
  logic [NUM_GATES-1:0] gate_held;
  logic [NUM_GATES-1:0] gate_waiting;
  logic [NUM_GATES-1:0] gate_passed;
  logic [NUM_GATES-1:0] gate_unit_passed;
  logic [NUM_GATES-1:0] gate_step_event;
  logic [NUM_GATES-1:0] gate_wait;
  logic [NUM_GATES-1:0] gate_hold;
  logic symbol_wait;
  granularity_e datapath_symbol_granularity;
  granularity_e track_symbol_granularity;
  logic desc_read_quiet;
  logic report_write_quiet;
  logic report_data_passed;
  logic report_response_passed;
  logic [15:0] debug_address;
  logic [31:0] debug_write_data;
  logic [3:0] debug_strobe;
  logic debug_write;
  logic [31:0] debug_read_value;
  logic debug_read_defined;
  logic debug_stopped;
  logic [7:0] unit_state[NUM_UNITS];
  logic [5:0] tp_debug_carrier;
  logic [3:0] ingest_debug_carrier[NUM_CARRIERS];
  ctx_t debug_read_index;
  logic [7:0] pool_debug_pages;
  logic [NUM_LLR_BUFFERS-1:0] ds_debug_queue_valid;
  ctx_t ds_debug_queue_ctx[NUM_LLR_BUFFERS];
  logic [UNGATED_STREAMS-1:0] ungated_valid;

  // Start every unit's reset tree at its own register. The port registers take i_rst_n
  // directly, so the ports are quiet from the first reset edge.
  pbd_reset_pipe u_reset_ingest (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_rst_n(ingest_rst_n)
  );

  pbd_reset_pipe u_reset_pool (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_rst_n(pool_rst_n)
  );

  pbd_reset_pipe u_reset_timeplan (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_rst_n(timeplan_rst_n)
  );

  pbd_reset_pipe u_reset_detect (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_rst_n(detect_rst_n)
  );

  pbd_reset_pipe u_reset_coarse (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_rst_n(coarse_rst_n)
  );

  pbd_reset_pipe u_reset_symdp (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_rst_n(symdp_rst_n)
  );

  pbd_reset_pipe u_reset_track (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_rst_n(track_rst_n)
  );

  pbd_reset_pipe u_reset_demap (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_rst_n(demap_rst_n)
  );

  pbd_reset_pipe u_reset_raterec (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_rst_n(raterec_rst_n)
  );

  pbd_reset_pipe u_reset_decsched (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_rst_n(decsched_rst_n)
  );

  pbd_reset_pipe u_reset_output (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_rst_n(output_rst_n)
  );

  pbd_reset_pipe u_reset_csr (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_rst_n(csr_rst_n)
  );

  pbd_reset_pipe u_reset_debug (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_rst_n(debug_rst_n)
  );

  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_engine_reset
    pbd_reset_pipe u_reset_ldpc (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .o_rst_n(ldpc_rst_n[engine])
    );
  end

  // Sample ingest
  pbd_ingest u_ingest (
      .i_clk               (i_clk),
      .i_rst_n             (ingest_rst_n),
      .i_enable            (config_r.enable),
      .i_frame_period      (config_r.frame_period),
      .s_axis_sample_tvalid(sample_valid),
      .s_axis_sample_tready(sample_ready),
      .s_axis_sample_tdata (sample_data),
      .s_axis_sample_tid   (sample_carrier),
      .s_axis_sample_tuser (sample_user),
      .i_port_idle         (sample_port_idle_r),
      .i_sample_count      (sample_count_r),
      .i_frame_pulse       (frame_pulse_r),
      .i_rate_valid        (tp_rate_valid_gated),
      .o_rate_ready        (ingest_rate_ready),
      .i_rate              (tp_rate),
      .o_sample_valid      (ingest_sample_valid),
      .i_sample_ready      (pool_sample_ready_gated),
      .o_sample            (ingest_sample),
      .o_stream_time       (ingest_stream_time),
      .o_time_valid        (ingest_time_valid),
      .o_frame_reference   (status.frame_reference),
      .o_frame_mismatch    (ingest_frame_mismatch),
      .o_sample_dropped    (ingest_sample_dropped),
      .o_idle              (unit_idle[0]),
      .o_anchored          (ingest_anchored),
      .o_debug_carrier     (ingest_debug_carrier),
      .o_debug_state       (unit_state[0])
  );

  // Sample pool and buffer manager
  pbd_pool u_pool (
      .i_clk              (i_clk),
      .i_rst_n            (pool_rst_n),
      .i_enable           (config_r.enable),
      .i_burst_valid      (tp_burst_valid),
      .i_burst            (tp_burst),
      .i_sample_valid     (ingest_sample_valid_gated),
      .o_sample_ready     (pool_sample_ready),
      .i_sample           (ingest_sample),
      .o_window_valid     (pool_window_valid),
      .i_window_ready     (det_window_ready_gated),
      .o_window           (pool_window),
      .o_fill_valid       (pool_fill_valid),
      .i_fill_ready       (dp_fill_ready_gated),
      .o_fill             (pool_fill),
      .i_det_read_valid   (det_read_valid_gated),
      .o_det_read_ready   (pool_det_read_ready),
      .i_det_read         (det_read),
      .o_det_data_valid   (pool_det_data_valid),
      .o_det_data         (pool_det_data),
      .i_coarse_read_valid(coarse_read_valid_gated),
      .o_coarse_read_ready(pool_coarse_read_ready),
      .i_coarse_read      (coarse_read),
      .o_coarse_data_valid(pool_coarse_data_valid),
      .o_coarse_data      (pool_coarse_data),
      .i_dp_read_valid    (dp_read_valid_gated),
      .o_dp_read_ready    (pool_dp_read_ready),
      .i_dp_read          (dp_read),
      .o_dp_data_valid    (pool_dp_data_valid),
      .o_dp_data          (pool_dp_data),
      .i_det_release_valid(det_release_valid_gated),
      .o_det_release_ready(pool_det_release_ready),
      .i_det_release      (det_release),
      .i_dp_release_valid (dp_release_valid_gated),
      .o_dp_release_ready (pool_dp_release_ready),
      .i_dp_release       (dp_release),
      .o_aborted          (pool_aborted),
      .o_open             (pool_open),
      .o_cleared          (pool_cleared),
      .o_outcome_valid    (outcome_valid[1]),
      .i_outcome_ready    (outcome_ready_gated[1]),
      .o_outcome          (outcome[1]),
      .o_pages_in_use     (status.pages_in_use),
      .o_idle             (unit_idle[1]),
      .o_debug_state      (unit_state[1]),
      .i_debug_context    (debug_read_index),
      .o_debug_pages      (pool_debug_pages)
  );

  // Time plan engine
  pbd_timeplan u_timeplan (
      .i_clk              (i_clk),
      .i_rst_n            (timeplan_rst_n),
      .i_enable           (config_r.enable),
      .i_desc_base        (config_r.desc_base),
      .i_desc_size_log2   (config_r.desc_size_log2),
      .i_desc_producer    (config_r.desc_producer),
      .o_desc_consumer    (status.desc_consumer),
      .i_report_size_log2 (config_r.report_size_log2),
      .i_report_consumer  (config_r.report_consumer),
      .i_setup_margin     (config_r.setup_margin),
      .i_frame_period     (config_r.frame_period),
      .i_frame_reference  (status.frame_reference),
      .i_uw_length        (config_r.uw_length),
      .m_axi_arvalid      (tp_arvalid),
      .m_axi_arready      (tp_arready),
      .m_axi_arid         (tp_arid),
      .m_axi_araddr       (tp_araddr),
      .m_axi_arlen        (tp_arlen),
      .m_axi_arsize       (tp_arsize),
      .m_axi_arburst      (tp_arburst),
      .m_axi_arlock       (tp_arlock),
      .m_axi_arcache      (tp_arcache),
      .m_axi_arprot       (tp_arprot),
      .m_axi_arqos        (tp_arqos),
      .m_axi_rvalid       (axi_rvalid),
      .m_axi_rready       (axi_rready),
      .m_axi_rid          (axi_rid),
      .m_axi_rdata        (axi_rdata),
      .m_axi_rresp        (axi_rresp),
      .m_axi_rlast        (axi_rlast),
      .i_stream_time      (ingest_stream_time),
      .i_time_valid       (ingest_time_valid),
      .o_burst_valid      (tp_burst_valid),
      .o_burst            (tp_burst),
      .o_rate_valid       (tp_rate_valid),
      .i_rate_ready       (ingest_rate_ready_gated),
      .o_rate             (tp_rate),
      .o_outcome_valid    (outcome_valid[0]),
      .i_outcome_ready    (outcome_ready_gated[0]),
      .o_outcome          (outcome[0]),
      .i_ctx_release_valid(out_ctx_release_valid),
      .i_ctx_release      (out_ctx_release),
      .i_pool_open        (pool_open),
      .o_read_error       (tp_read_error),
      .o_idle             (unit_idle[2]),
      .i_debug_carrier    (debug_read_index[CARRIER_W-1:0]),
      .o_debug_carrier    (tp_debug_carrier),
      .o_debug_state      (unit_state[2])
  );

  // Preamble detector
  pbd_detect u_detect (
      .i_clk          (i_clk),
      .i_rst_n        (detect_rst_n),
      .i_burst_valid  (tp_burst_valid),
      .i_burst        (tp_burst),
      .i_uw_length    (config_r.uw_length),
      .i_uw_symbols   (config_r.uw_symbols),
      .i_threshold    (config_r.detect_threshold),
      .i_noise_shift  (config_r.noise_shift),
      .i_window_valid (pool_window_valid_gated),
      .o_window_ready (det_window_ready),
      .i_window       (pool_window),
      .o_read_valid   (det_read_valid),
      .i_read_ready   (pool_det_read_ready_gated),
      .o_read         (det_read),
      .i_data_valid   (pool_det_data_valid),
      .i_data         (pool_det_data),
      .o_result_valid (det_result_valid),
      .i_result_ready (coarse_result_ready_gated),
      .o_result       (det_result),
      .o_release_valid(det_release_valid),
      .i_release_ready(pool_det_release_ready_gated),
      .o_release      (det_release),
      .o_outcome_valid(outcome_valid[2]),
      .i_outcome_ready(outcome_ready_gated[2]),
      .o_outcome      (outcome[2]),
      .o_idle         (unit_idle[3]),
      .o_debug_state  (unit_state[3])
  );

  // Coarse estimator
  pbd_coarse u_coarse (
      .i_clk          (i_clk),
      .i_rst_n        (coarse_rst_n),
      .i_burst_valid  (tp_burst_valid),
      .i_burst        (tp_burst),
      .i_uw_length    (config_r.uw_length),
      .i_uw_symbols   (config_r.uw_symbols),
      .i_mf_taps      (config_r.mf_taps),
      .i_result_valid (det_result_valid_gated),
      .o_result_ready (coarse_result_ready),
      .i_result       (det_result),
      .o_read_valid   (coarse_read_valid),
      .i_read_ready   (pool_coarse_read_ready_gated),
      .o_read         (coarse_read),
      .i_data_valid   (pool_coarse_data_valid),
      .i_data         (pool_coarse_data),
      .o_init_valid   (coarse_init_valid),
      .i_init_ready   (dp_init_ready_gated),
      .o_init         (coarse_init),
      .o_metrics_valid(coarse_metrics_valid),
      .i_metrics_ready(out_coarse_ready_gated),
      .o_metrics      (coarse_metrics),
      .o_idle         (unit_idle[4]),
      .o_debug_state  (unit_state[4])
  );

  // Symbol datapath and chunk scheduler
  pbd_symdp u_symdp (
      .i_clk              (i_clk),
      .i_rst_n            (symdp_rst_n),
      .i_burst_valid      (tp_burst_valid),
      .i_burst            (tp_burst),
      .i_mf_taps          (config_r.mf_taps),
      .i_init_valid       (coarse_init_valid_gated),
      .o_init_ready       (dp_init_ready),
      .i_init             (coarse_init),
      .i_fill_valid       (pool_fill_valid_gated),
      .o_fill_ready       (dp_fill_ready),
      .i_fill             (pool_fill),
      .i_aborted          (pool_aborted),
      .o_read_valid       (dp_read_valid),
      .i_read_ready       (pool_dp_read_ready_gated),
      .o_read             (dp_read),
      .i_data_valid       (pool_dp_data_valid),
      .i_data             (pool_dp_data),
      .o_release_valid    (dp_release_valid),
      .i_release_ready    (pool_dp_release_ready_gated),
      .o_release          (dp_release),
      .o_llr_request_valid(dp_llr_request_valid),
      .i_llr_request_ready(rr_llr_request_ready_gated),
      .o_llr_request      (dp_llr_request),
      .i_llr_grant_valid  (rr_llr_grant_valid),
      .i_llr_grant        (rr_llr_grant),
      .o_llr_abort_valid  (dp_llr_abort_valid),
      .o_llr_abort        (dp_llr_abort),
      .i_chunk_done_valid (rr_chunk_done_valid),
      .i_chunk_done       (rr_chunk_done),
      .i_track_saved_valid(track_saved_valid),
      .i_track_saved      (track_saved),
      .i_demap_saved_valid(demap_saved_valid),
      .i_demap_saved      (demap_saved),
      .i_timing_valid     (track_timing_valid_gated),
      .o_timing_ready     (dp_timing_ready),
      .i_timing           (track_timing),
      .o_symbol_valid     (dp_symbol_valid),
      .i_symbol_ready     (track_symbol_ready_gated),
      .o_symbol           (dp_symbol),
      .o_outcome_valid    (outcome_valid[3]),
      .i_outcome_ready    (outcome_ready_gated[3]),
      .o_outcome          (outcome[3]),
      .o_idle             (unit_idle[5]),
      .o_debug_state      (unit_state[5])
  );

  // Tracking
  pbd_track u_track (
      .i_clk         (i_clk),
      .i_rst_n       (track_rst_n),
      .i_burst_valid (tp_burst_valid),
      .i_burst       (tp_burst),
      .i_uw_symbols  (config_r.uw_symbols),
      .i_gardner_gain(config_r.gardner_gain),
      .i_dd_gain     (config_r.dd_gain),
      .i_apsk_ratio  (config_r.apsk_ratio),
      .i_apsk_labels (config_r.apsk_labels),
      .i_symbol_valid(dp_symbol_valid_gated),
      .o_symbol_ready(track_symbol_ready),
      .i_symbol      (dp_symbol),
      .o_timing_valid(track_timing_valid),
      .i_timing_ready(dp_timing_ready_gated),
      .o_timing      (track_timing),
      .o_symbol_valid(track_symbol_valid),
      .i_symbol_ready(demap_symbol_ready_gated),
      .o_symbol      (track_symbol),
      .o_saved_valid (track_saved_valid),
      .o_saved       (track_saved),
      .o_idle        (unit_idle[6]),
      .o_debug_state (unit_state[6])
  );

  // Es/N0 estimator and demapper, which takes every engine result together with the output unit
  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_result_taken
    assign result_ready[engine] = out_result_ready[engine] && demap_result_ready[engine];
    assign out_result_valid[engine] = ldpc_result_valid_gated[engine] && demap_result_ready[engine];
    assign ldpc_result_taken[engine] = ldpc_result_valid_gated[engine] && out_result_ready[engine];
  end

  pbd_demap u_demap (
      .i_clk          (i_clk),
      .i_rst_n        (demap_rst_n),
      .i_burst_valid  (tp_burst_valid),
      .i_burst        (tp_burst),
      .i_uw_symbols   (config_r.uw_symbols),
      .i_apsk_ratio   (config_r.apsk_ratio),
      .i_apsk_labels  (config_r.apsk_labels),
      .i_symbol_valid (track_symbol_valid_gated),
      .o_symbol_ready (demap_symbol_ready),
      .i_symbol       (track_symbol),
      .o_llr_valid    (demap_llr_valid),
      .i_llr_ready    (rr_llr_ready_gated),
      .o_llr          (demap_llr),
      .i_decoded_valid(ldpc_result_taken),
      .o_decoded_ready(demap_result_ready),
      .i_decoded      (ldpc_result),
      .i_start_valid  (rr_start_valid),
      .i_start        (rr_start),
      .i_column_valid (ldpc_column_valid),
      .i_column       (ldpc_column),
      .o_esn0_valid   (demap_esn0_valid),
      .i_esn0_ready   (out_esn0_ready_gated),
      .o_esn0         (demap_esn0),
      .o_saved_valid  (demap_saved_valid),
      .o_saved        (demap_saved),
      .o_idle         (unit_idle[7]),
      .o_debug_state  (unit_state[7])
  );

  // Rate recovery and LLR buffers
  pbd_raterec u_raterec (
      .i_clk              (i_clk),
      .i_rst_n            (raterec_rst_n),
      .i_burst_valid      (tp_burst_valid),
      .i_burst            (tp_burst),
      .i_llr_request_valid(dp_llr_request_valid_gated),
      .o_llr_request_ready(rr_llr_request_ready),
      .i_llr_request      (dp_llr_request),
      .o_llr_grant_valid  (rr_llr_grant_valid),
      .o_llr_grant        (rr_llr_grant),
      .i_llr_abort_valid  (dp_llr_abort_valid),
      .i_llr_abort        (dp_llr_abort),
      .o_chunk_done_valid (rr_chunk_done_valid),
      .o_chunk_done       (rr_chunk_done),
      .i_llr_valid        (demap_llr_valid_gated),
      .o_llr_ready        (rr_llr_ready),
      .i_llr              (demap_llr),
      .o_job_valid        (rr_job_valid),
      .i_job_ready        (ds_job_ready_gated),
      .o_job              (rr_job),
      .o_start_valid      (rr_start_valid),
      .o_start            (rr_start),
      .i_read_valid       (ldpc_read_valid),
      .i_read_buffer      (ldpc_read_buffer),
      .i_read_column      (ldpc_read_column),
      .o_read_data        (rr_read_data),
      .i_release_valid    (ldpc_release_valid),
      .i_release_buffer   (ldpc_release_buffer),
      .o_idle             (unit_idle[8]),
      .o_debug_state      (unit_state[8])
  );

  // Decoder scheduler
  pbd_decsched u_decsched (
      .i_clk                 (i_clk),
      .i_rst_n               (decsched_rst_n),
      .i_iteration_limit     (config_r.iteration_limit),
      .i_early_stop_disable  (config_r.early_stop_disable),
      .i_job_valid           (rr_job_valid_gated),
      .o_job_ready           (ds_job_ready),
      .i_job                 (rr_job),
      .o_engine_job_valid    (ds_engine_job_valid),
      .i_engine_job_ready    (ldpc_job_ready_gated),
      .o_engine_job          (ds_engine_job),
      .i_paybuf_release_valid(out_paybuf_release_valid),
      .i_paybuf_release      (out_paybuf_release),
      .o_idle                (unit_idle[9]),
      .o_debug_queue_valid   (ds_debug_queue_valid),
      .o_debug_queue_ctx     (ds_debug_queue_ctx),
      .o_debug_state         (unit_state[9])
  );

  // LDPC engines
  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_engine
    pbd_ldpc u_ldpc (
        .i_clk           (i_clk),
        .i_rst_n         (ldpc_rst_n[engine]),
        .i_job_valid     (ds_engine_job_valid_gated[engine]),
        .o_job_ready     (ldpc_job_ready[engine]),
        .i_job           (ds_engine_job[engine]),
        .o_read_valid    (ldpc_read_valid[engine]),
        .o_read_buffer   (ldpc_read_buffer[engine]),
        .o_read_column   (ldpc_read_column[engine]),
        .i_read_data     (rr_read_data[engine]),
        .o_release_valid (ldpc_release_valid[engine]),
        .o_release_buffer(ldpc_release_buffer[engine]),
        .o_hard_valid    (ldpc_hard_valid[engine]),
        .i_hard_ready    (out_hard_ready_gated[engine]),
        .o_hard          (ldpc_hard[engine]),
        .o_result_valid  (ldpc_result_valid[engine]),
        .i_result_ready  (out_result_ready_gated[engine]),
        .o_result        (ldpc_result[engine]),
        .o_column_valid  (ldpc_column_valid[engine]),
        .o_column        (ldpc_column[engine]),
        .o_idle          (unit_idle[11+engine]),
        .o_debug_state   (unit_state[11+engine])
    );
  end

  // Output, reports and payloads
  pbd_output u_output (
      .i_clk                 (i_clk),
      .i_rst_n               (output_rst_n),
      .i_enable              (config_r.enable),
      .i_report_base         (config_r.report_base),
      .i_report_size_log2    (config_r.report_size_log2),
      .o_report_producer     (status.report_producer),
      .i_sample_count        (sample_count_r),
      .i_burst_valid         (tp_burst_valid),
      .i_burst               (tp_burst),
      .i_cleared             (pool_cleared),
      .i_outcome_valid       (outcome_valid_gated),
      .o_outcome_ready       (outcome_ready),
      .i_outcome             (outcome),
      .i_coarse_valid        (coarse_metrics_valid_gated),
      .o_coarse_ready        (out_coarse_ready),
      .i_coarse              (coarse_metrics),
      .i_esn0_valid          (demap_esn0_valid_gated),
      .o_esn0_ready          (out_esn0_ready),
      .i_esn0                (demap_esn0),
      .i_hard_valid          (ldpc_hard_valid_gated),
      .o_hard_ready          (out_hard_ready),
      .i_hard                (ldpc_hard),
      .i_result_valid        (out_result_valid),
      .o_result_ready        (out_result_ready),
      .i_result              (ldpc_result),
      .o_paybuf_release_valid(out_paybuf_release_valid),
      .o_paybuf_release      (out_paybuf_release),
      .o_ctx_release_valid   (out_ctx_release_valid),
      .o_ctx_release         (out_ctx_release),
      .m_axi_awvalid         (out_awvalid),
      .m_axi_awready         (out_awready),
      .m_axi_awid            (out_awid),
      .m_axi_awaddr          (out_awaddr),
      .m_axi_awlen           (out_awlen),
      .m_axi_awsize          (out_awsize),
      .m_axi_awburst         (out_awburst),
      .m_axi_awlock          (out_awlock),
      .m_axi_awcache         (out_awcache),
      .m_axi_awprot          (out_awprot),
      .m_axi_awqos           (out_awqos),
      .m_axi_wvalid          (out_wvalid),
      .m_axi_wready          (out_wready),
      .m_axi_wdata           (out_wdata),
      .m_axi_wstrb           (out_wstrb),
      .m_axi_wlast           (out_wlast),
      .m_axi_bvalid          (axi_bvalid),
      .m_axi_bready          (axi_bready),
      .m_axi_bid             (axi_bid),
      .m_axi_bresp           (axi_bresp),
      .m_axis_payload_tvalid (out_payload_valid),
      .m_axis_payload_tready (out_payload_ready),
      .m_axis_payload_tdata  (out_payload_data),
      .m_axis_payload_tkeep  (out_payload_keep),
      .m_axis_payload_tlast  (out_payload_last),
      .m_axis_payload_tid    (out_payload_carrier),
      .m_axis_payload_tuser  (out_payload_user),
      .o_write_error         (out_write_error),
      .o_report_valid        (out_report_valid),
      .o_report_status       (out_report_status),
      .o_report_latency      (out_report_latency),
      .o_report_discarded    (out_report_discarded),
      .o_idle                (output_idle),
      .o_debug_state         (unit_state[10])
  );

  // Register file
  pbd_csr u_csr (
      .i_clk               (i_clk),
      .i_rst_n             (csr_rst_n),
      .i_port_rst_n        (i_rst_n),
      .s_apb_psel          (s_apb_psel),
      .s_apb_penable       (s_apb_penable),
      .s_apb_pwrite        (s_apb_pwrite),
      .s_apb_paddr         (s_apb_paddr),
      .s_apb_pwdata        (s_apb_pwdata),
      .s_apb_pstrb         (s_apb_pstrb),
      .s_apb_pprot         (s_apb_pprot),
      .s_apb_pready        (s_apb_pready),
      .s_apb_prdata        (s_apb_prdata),
      .s_apb_pslverr       (s_apb_pslverr),
      .o_config            (config_r),
      .i_status            (status),
      .i_unit_idle         (unit_idle),
      .i_read_error        (tp_read_error),
      .i_write_error       (out_write_error),
      .i_frame_mismatch    (ingest_frame_mismatch),
      .i_sample_dropped    (ingest_sample_dropped),
      .i_report_valid      (out_report_valid),
      .i_report_status     (out_report_status),
      .i_report_latency    (out_report_latency),
      .i_report_discarded  (out_report_discarded),
      .o_irq               (o_irq),
      .o_debug_address     (debug_address),
      .o_debug_write_data  (debug_write_data),
      .o_debug_strobe      (debug_strobe),
      .o_debug_write       (debug_write),
      .i_debug_read_value  (debug_read_value),
      .i_debug_read_defined(debug_read_defined),
      .i_debug_stopped     (debug_stopped)
  );

  // Channelizer samples
  pbd_debug_gate #(
      .DATA_W   (2 * SAMPLE_W + CARRIER_W + SAMPLE_TUSER_W),
      .HAS_BURST(1'b0),
      .HAS_CHUNK(1'b0)
  ) u_gate_sample_in (
      .i_clk        (i_clk),
      .i_rst_n      (ingest_rst_n),
      .i_stop       (gate_stop[GATE_SAMPLE_IN]),
      .i_continue   (gate_continue[GATE_SAMPLE_IN]),
      .i_step       (gate_step[GATE_SAMPLE_IN]),
      .i_granularity(granularity[GATE_SAMPLE_IN]),
      .i_hold       (gate_hold[GATE_SAMPLE_IN]),
      .i_valid      (s_axis_sample_tvalid),
      .o_ready      (sample_gate_ready),
      .i_data       ({s_axis_sample_tuser, s_axis_sample_tid, s_axis_sample_tdata}),
      .i_burst_last (1'b0),
      .i_chunk_last (1'b0),
      .o_valid      (sample_gate_valid),
      .i_ready      (sample_in_ready),
      .o_closed     (gate_closed[GATE_SAMPLE_IN]),
      .o_held       (gate_held[GATE_SAMPLE_IN]),
      .o_waiting    (gate_waiting[GATE_SAMPLE_IN]),
      .o_passed     (gate_passed[GATE_SAMPLE_IN]),
      .o_unit_passed(gate_unit_passed[GATE_SAMPLE_IN]),
      .o_step_event (gate_step_event[GATE_SAMPLE_IN]),
      .o_wait       (gate_wait[GATE_SAMPLE_IN])
  );

  // Take samples past a closed SAMPLE_IN until the ingest has its first marker after the
  // reference. A held channelizer queues that marker, and no held count can tell which frame it
  // came from. The ingest drops every sample before the marker. The gate sees the beats as
  // held, so it stays closed and counts nothing.
  assign sample_bypass = !ingest_anchored || sample_bypass_hold_r;
  assign s_axis_sample_tready = sample_gate_ready || (sample_bypass && sample_in_ready);
  assign sample_in_valid = sample_gate_valid || (sample_bypass && s_axis_sample_tvalid);

  // Keep a bypassed beat offered until the slice takes it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sample_bypass_hold_r <= 1'b0;
    end else begin
      sample_bypass_hold_r <= sample_bypass && sample_in_valid && !sample_in_ready;
    end
  end

  // Payload packets
  pbd_debug_gate #(
      .DATA_W   (64 + 8 + CARRIER_W + PAYLOAD_TUSER_W),
      .HAS_BURST(1'b1),
      .HAS_CHUNK(1'b1)
  ) u_gate_payload_out (
      .i_clk(i_clk),
      .i_rst_n(output_rst_n),
      .i_stop(gate_stop[GATE_PAYLOAD_OUT]),
      .i_continue(gate_continue[GATE_PAYLOAD_OUT]),
      .i_step(gate_step[GATE_PAYLOAD_OUT]),
      .i_granularity(granularity[GATE_PAYLOAD_OUT]),
      .i_hold(gate_hold[GATE_PAYLOAD_OUT]),
      .i_valid(payload_valid),
      .o_ready(payload_ready),
      .i_data({
        m_axis_payload_tuser, m_axis_payload_tid, m_axis_payload_tkeep, m_axis_payload_tdata
      }),
      .i_burst_last(m_axis_payload_tlast),
      .i_chunk_last(m_axis_payload_tlast),
      .o_valid(m_axis_payload_tvalid),
      .i_ready(m_axis_payload_tready),
      .o_closed(gate_closed[GATE_PAYLOAD_OUT]),
      .o_held(gate_held[GATE_PAYLOAD_OUT]),
      .o_waiting(gate_waiting[GATE_PAYLOAD_OUT]),
      .o_passed(gate_passed[GATE_PAYLOAD_OUT]),
      .o_unit_passed(gate_unit_passed[GATE_PAYLOAD_OUT]),
      .o_step_event(gate_step_event[GATE_PAYLOAD_OUT]),
      .o_wait(gate_wait[GATE_PAYLOAD_OUT])
  );

  // Descriptor reads, closed by holding the read address
  pbd_debug_read_gate #(
      .DATA_W(AXI_ID_W + AXI_ADDR_W + 8)
  ) u_gate_desc_read (
      .i_clk          (i_clk),
      .i_rst_n        (timeplan_rst_n),
      .i_stop         (gate_stop[GATE_DESC_READ]),
      .i_continue     (gate_continue[GATE_DESC_READ]),
      .i_step         (gate_step[GATE_DESC_READ]),
      .i_granularity  (granularity[GATE_DESC_READ]),
      .i_address_valid(tp_arvalid),
      .o_address_ready(tp_arready),
      .i_address      ({tp_arid, tp_araddr, tp_arlen}),
      .o_address_valid(axi_arvalid),
      .i_address_ready(axi_arready),
      .i_data_valid   (axi_rvalid),
      .i_data_ready   (axi_rready),
      .i_data_last    (axi_rlast),
      .o_closed       (gate_closed[GATE_DESC_READ]),
      .o_quiet        (desc_read_quiet),
      .o_held         (gate_held[GATE_DESC_READ]),
      .o_waiting      (gate_waiting[GATE_DESC_READ]),
      .o_passed       (gate_passed[GATE_DESC_READ]),
      .o_unit_passed  (gate_unit_passed[GATE_DESC_READ]),
      .o_step_event   (gate_step_event[GATE_DESC_READ])
  );

  // Report writes, closed by holding the write address
  pbd_debug_write_gate #(
      .DATA_W(AXI_ID_W + AXI_ADDR_W + 8)
  ) u_gate_report_write (
      .i_clk            (i_clk),
      .i_rst_n          (output_rst_n),
      .i_stop           (gate_stop[GATE_REPORT_WRITE]),
      .i_continue       (gate_continue[GATE_REPORT_WRITE]),
      .i_step           (gate_step[GATE_REPORT_WRITE]),
      .i_granularity    (granularity[GATE_REPORT_WRITE]),
      .i_address_valid  (out_awvalid),
      .o_address_ready  (out_awready),
      .i_address        ({out_awid, out_awaddr, out_awlen}),
      .o_address_valid  (axi_awvalid),
      .i_address_ready  (axi_awready),
      .i_data_valid     (out_wvalid),
      .o_data_ready     (out_wready),
      .i_data_last      (out_wlast),
      .o_data_valid     (axi_wvalid),
      .i_data_ready     (axi_wready),
      .i_response_valid (axi_bvalid),
      .i_response_ready (axi_bready),
      .o_closed         (gate_closed[GATE_REPORT_WRITE]),
      .o_quiet          (report_write_quiet),
      .o_held           (gate_held[GATE_REPORT_WRITE]),
      .o_waiting        (gate_waiting[GATE_REPORT_WRITE]),
      .o_passed         (gate_passed[GATE_REPORT_WRITE]),
      .o_unit_passed    (gate_unit_passed[GATE_REPORT_WRITE]),
      .o_step_event     (gate_step_event[GATE_REPORT_WRITE]),
      .o_data_passed    (report_data_passed),
      .o_response_passed(report_response_passed)
  );

  // Rate changes into the ingest
  pbd_debug_gate #(
      .DATA_W   ($bits(rate_change_t)),
      .HAS_BURST(1'b0),
      .HAS_CHUNK(1'b0)
  ) u_gate_rate (
      .i_clk        (i_clk),
      .i_rst_n      (ingest_rst_n),
      .i_stop       (gate_stop[GATE_RATE]),
      .i_continue   (gate_continue[GATE_RATE]),
      .i_step       (gate_step[GATE_RATE]),
      .i_granularity(granularity[GATE_RATE]),
      .i_hold       (gate_hold[GATE_RATE]),
      .i_valid      (tp_rate_valid),
      .o_ready      (ingest_rate_ready_gated),
      .i_data       (tp_rate),
      .i_burst_last (1'b0),
      .i_chunk_last (1'b0),
      .o_valid      (tp_rate_valid_gated),
      .i_ready      (ingest_rate_ready),
      .o_closed     (gate_closed[GATE_RATE]),
      .o_held       (gate_held[GATE_RATE]),
      .o_waiting    (gate_waiting[GATE_RATE]),
      .o_passed     (gate_passed[GATE_RATE]),
      .o_unit_passed(gate_unit_passed[GATE_RATE]),
      .o_step_event (gate_step_event[GATE_RATE]),
      .o_wait       (gate_wait[GATE_RATE])
  );

  // Stamped samples into the pool
  pbd_debug_gate #(
      .DATA_W   ($bits(stamped_sample_t)),
      .HAS_BURST(1'b0),
      .HAS_CHUNK(1'b0)
  ) u_gate_pool_sample (
      .i_clk        (i_clk),
      .i_rst_n      (pool_rst_n),
      .i_stop       (gate_stop[GATE_POOL_SAMPLE]),
      .i_continue   (gate_continue[GATE_POOL_SAMPLE]),
      .i_step       (gate_step[GATE_POOL_SAMPLE]),
      .i_granularity(granularity[GATE_POOL_SAMPLE]),
      .i_hold       (gate_hold[GATE_POOL_SAMPLE]),
      .i_valid      (ingest_sample_valid),
      .o_ready      (pool_sample_ready_gated),
      .i_data       (ingest_sample),
      .i_burst_last (1'b0),
      .i_chunk_last (1'b0),
      .o_valid      (ingest_sample_valid_gated),
      .i_ready      (pool_sample_ready),
      .o_closed     (gate_closed[GATE_POOL_SAMPLE]),
      .o_held       (gate_held[GATE_POOL_SAMPLE]),
      .o_waiting    (gate_waiting[GATE_POOL_SAMPLE]),
      .o_passed     (gate_passed[GATE_POOL_SAMPLE]),
      .o_unit_passed(gate_unit_passed[GATE_POOL_SAMPLE]),
      .o_step_event (gate_step_event[GATE_POOL_SAMPLE]),
      .o_wait       (gate_wait[GATE_POOL_SAMPLE])
  );

  // Window notices
  pbd_debug_gate #(
      .DATA_W   ($bits(ctx_t)),
      .HAS_BURST(1'b0),
      .HAS_CHUNK(1'b0)
  ) u_gate_window (
      .i_clk        (i_clk),
      .i_rst_n      (detect_rst_n),
      .i_stop       (gate_stop[GATE_WINDOW]),
      .i_continue   (gate_continue[GATE_WINDOW]),
      .i_step       (gate_step[GATE_WINDOW]),
      .i_granularity(granularity[GATE_WINDOW]),
      .i_hold       (gate_hold[GATE_WINDOW]),
      .i_valid      (pool_window_valid),
      .o_ready      (det_window_ready_gated),
      .i_data       (pool_window),
      .i_burst_last (1'b0),
      .i_chunk_last (1'b0),
      .o_valid      (pool_window_valid_gated),
      .i_ready      (det_window_ready),
      .o_closed     (gate_closed[GATE_WINDOW]),
      .o_held       (gate_held[GATE_WINDOW]),
      .o_waiting    (gate_waiting[GATE_WINDOW]),
      .o_passed     (gate_passed[GATE_WINDOW]),
      .o_unit_passed(gate_unit_passed[GATE_WINDOW]),
      .o_step_event (gate_step_event[GATE_WINDOW]),
      .o_wait       (gate_wait[GATE_WINDOW])
  );

  // Fill notices
  pbd_debug_gate #(
      .DATA_W   ($bits(pool_fill_t)),
      .HAS_BURST(1'b0),
      .HAS_CHUNK(1'b0)
  ) u_gate_fill (
      .i_clk        (i_clk),
      .i_rst_n      (symdp_rst_n),
      .i_stop       (gate_stop[GATE_FILL]),
      .i_continue   (gate_continue[GATE_FILL]),
      .i_step       (gate_step[GATE_FILL]),
      .i_granularity(granularity[GATE_FILL]),
      .i_hold       (gate_hold[GATE_FILL]),
      .i_valid      (pool_fill_valid),
      .o_ready      (dp_fill_ready_gated),
      .i_data       (pool_fill),
      .i_burst_last (1'b0),
      .i_chunk_last (1'b0),
      .o_valid      (pool_fill_valid_gated),
      .i_ready      (dp_fill_ready),
      .o_closed     (gate_closed[GATE_FILL]),
      .o_held       (gate_held[GATE_FILL]),
      .o_waiting    (gate_waiting[GATE_FILL]),
      .o_passed     (gate_passed[GATE_FILL]),
      .o_unit_passed(gate_unit_passed[GATE_FILL]),
      .o_step_event (gate_step_event[GATE_FILL]),
      .o_wait       (gate_wait[GATE_FILL])
  );

  // Detector pool reads
  pbd_debug_gate #(
      .DATA_W   ($bits(pool_read_t)),
      .HAS_BURST(1'b0),
      .HAS_CHUNK(1'b0)
  ) u_gate_detect_read (
      .i_clk        (i_clk),
      .i_rst_n      (pool_rst_n),
      .i_stop       (gate_stop[GATE_DETECT_READ]),
      .i_continue   (gate_continue[GATE_DETECT_READ]),
      .i_step       (gate_step[GATE_DETECT_READ]),
      .i_granularity(granularity[GATE_DETECT_READ]),
      .i_hold       (gate_hold[GATE_DETECT_READ]),
      .i_valid      (det_read_valid),
      .o_ready      (pool_det_read_ready_gated),
      .i_data       (det_read),
      .i_burst_last (1'b0),
      .i_chunk_last (1'b0),
      .o_valid      (det_read_valid_gated),
      .i_ready      (pool_det_read_ready),
      .o_closed     (gate_closed[GATE_DETECT_READ]),
      .o_held       (gate_held[GATE_DETECT_READ]),
      .o_waiting    (gate_waiting[GATE_DETECT_READ]),
      .o_passed     (gate_passed[GATE_DETECT_READ]),
      .o_unit_passed(gate_unit_passed[GATE_DETECT_READ]),
      .o_step_event (gate_step_event[GATE_DETECT_READ]),
      .o_wait       (gate_wait[GATE_DETECT_READ])
  );

  // Coarse estimator pool reads
  pbd_debug_gate #(
      .DATA_W   ($bits(pool_read_t)),
      .HAS_BURST(1'b0),
      .HAS_CHUNK(1'b0)
  ) u_gate_coarse_read (
      .i_clk        (i_clk),
      .i_rst_n      (pool_rst_n),
      .i_stop       (gate_stop[GATE_COARSE_READ]),
      .i_continue   (gate_continue[GATE_COARSE_READ]),
      .i_step       (gate_step[GATE_COARSE_READ]),
      .i_granularity(granularity[GATE_COARSE_READ]),
      .i_hold       (gate_hold[GATE_COARSE_READ]),
      .i_valid      (coarse_read_valid),
      .o_ready      (pool_coarse_read_ready_gated),
      .i_data       (coarse_read),
      .i_burst_last (1'b0),
      .i_chunk_last (1'b0),
      .o_valid      (coarse_read_valid_gated),
      .i_ready      (pool_coarse_read_ready),
      .o_closed     (gate_closed[GATE_COARSE_READ]),
      .o_held       (gate_held[GATE_COARSE_READ]),
      .o_waiting    (gate_waiting[GATE_COARSE_READ]),
      .o_passed     (gate_passed[GATE_COARSE_READ]),
      .o_unit_passed(gate_unit_passed[GATE_COARSE_READ]),
      .o_step_event (gate_step_event[GATE_COARSE_READ]),
      .o_wait       (gate_wait[GATE_COARSE_READ])
  );

  // Datapath pool reads
  pbd_debug_gate #(
      .DATA_W   ($bits(pool_read_t)),
      .HAS_BURST(1'b0),
      .HAS_CHUNK(1'b0)
  ) u_gate_datapath_read (
      .i_clk        (i_clk),
      .i_rst_n      (pool_rst_n),
      .i_stop       (gate_stop[GATE_DATAPATH_READ]),
      .i_continue   (gate_continue[GATE_DATAPATH_READ]),
      .i_step       (gate_step[GATE_DATAPATH_READ]),
      .i_granularity(granularity[GATE_DATAPATH_READ]),
      .i_hold       (gate_hold[GATE_DATAPATH_READ]),
      .i_valid      (dp_read_valid),
      .o_ready      (pool_dp_read_ready_gated),
      .i_data       (dp_read),
      .i_burst_last (1'b0),
      .i_chunk_last (1'b0),
      .o_valid      (dp_read_valid_gated),
      .i_ready      (pool_dp_read_ready),
      .o_closed     (gate_closed[GATE_DATAPATH_READ]),
      .o_held       (gate_held[GATE_DATAPATH_READ]),
      .o_waiting    (gate_waiting[GATE_DATAPATH_READ]),
      .o_passed     (gate_passed[GATE_DATAPATH_READ]),
      .o_unit_passed(gate_unit_passed[GATE_DATAPATH_READ]),
      .o_step_event (gate_step_event[GATE_DATAPATH_READ]),
      .o_wait       (gate_wait[GATE_DATAPATH_READ])
  );

  // Detector page releases
  pbd_debug_gate #(
      .DATA_W   ($bits(pool_release_t)),
      .HAS_BURST(1'b0),
      .HAS_CHUNK(1'b0)
  ) u_gate_detect_release (
      .i_clk        (i_clk),
      .i_rst_n      (pool_rst_n),
      .i_stop       (gate_stop[GATE_DETECT_RELEASE]),
      .i_continue   (gate_continue[GATE_DETECT_RELEASE]),
      .i_step       (gate_step[GATE_DETECT_RELEASE]),
      .i_granularity(granularity[GATE_DETECT_RELEASE]),
      .i_hold       (gate_hold[GATE_DETECT_RELEASE]),
      .i_valid      (det_release_valid),
      .o_ready      (pool_det_release_ready_gated),
      .i_data       (det_release),
      .i_burst_last (1'b0),
      .i_chunk_last (1'b0),
      .o_valid      (det_release_valid_gated),
      .i_ready      (pool_det_release_ready),
      .o_closed     (gate_closed[GATE_DETECT_RELEASE]),
      .o_held       (gate_held[GATE_DETECT_RELEASE]),
      .o_waiting    (gate_waiting[GATE_DETECT_RELEASE]),
      .o_passed     (gate_passed[GATE_DETECT_RELEASE]),
      .o_unit_passed(gate_unit_passed[GATE_DETECT_RELEASE]),
      .o_step_event (gate_step_event[GATE_DETECT_RELEASE]),
      .o_wait       (gate_wait[GATE_DETECT_RELEASE])
  );

  // Datapath page releases
  pbd_debug_gate #(
      .DATA_W   ($bits(pool_release_t)),
      .HAS_BURST(1'b0),
      .HAS_CHUNK(1'b0)
  ) u_gate_datapath_release (
      .i_clk        (i_clk),
      .i_rst_n      (pool_rst_n),
      .i_stop       (gate_stop[GATE_DATAPATH_RELEASE]),
      .i_continue   (gate_continue[GATE_DATAPATH_RELEASE]),
      .i_step       (gate_step[GATE_DATAPATH_RELEASE]),
      .i_granularity(granularity[GATE_DATAPATH_RELEASE]),
      .i_hold       (gate_hold[GATE_DATAPATH_RELEASE]),
      .i_valid      (dp_release_valid),
      .o_ready      (pool_dp_release_ready_gated),
      .i_data       (dp_release),
      .i_burst_last (1'b0),
      .i_chunk_last (1'b0),
      .o_valid      (dp_release_valid_gated),
      .i_ready      (pool_dp_release_ready),
      .o_closed     (gate_closed[GATE_DATAPATH_RELEASE]),
      .o_held       (gate_held[GATE_DATAPATH_RELEASE]),
      .o_waiting    (gate_waiting[GATE_DATAPATH_RELEASE]),
      .o_passed     (gate_passed[GATE_DATAPATH_RELEASE]),
      .o_unit_passed(gate_unit_passed[GATE_DATAPATH_RELEASE]),
      .o_step_event (gate_step_event[GATE_DATAPATH_RELEASE]),
      .o_wait       (gate_wait[GATE_DATAPATH_RELEASE])
  );

  // Detector results
  pbd_debug_gate #(
      .DATA_W   ($bits(detect_t)),
      .HAS_BURST(1'b0),
      .HAS_CHUNK(1'b0)
  ) u_gate_detect_result (
      .i_clk        (i_clk),
      .i_rst_n      (coarse_rst_n),
      .i_stop       (gate_stop[GATE_DETECT_RESULT]),
      .i_continue   (gate_continue[GATE_DETECT_RESULT]),
      .i_step       (gate_step[GATE_DETECT_RESULT]),
      .i_granularity(granularity[GATE_DETECT_RESULT]),
      .i_hold       (gate_hold[GATE_DETECT_RESULT]),
      .i_valid      (det_result_valid),
      .o_ready      (coarse_result_ready_gated),
      .i_data       (det_result),
      .i_burst_last (1'b0),
      .i_chunk_last (1'b0),
      .o_valid      (det_result_valid_gated),
      .i_ready      (coarse_result_ready),
      .o_closed     (gate_closed[GATE_DETECT_RESULT]),
      .o_held       (gate_held[GATE_DETECT_RESULT]),
      .o_waiting    (gate_waiting[GATE_DETECT_RESULT]),
      .o_passed     (gate_passed[GATE_DETECT_RESULT]),
      .o_unit_passed(gate_unit_passed[GATE_DETECT_RESULT]),
      .o_step_event (gate_step_event[GATE_DETECT_RESULT]),
      .o_wait       (gate_wait[GATE_DETECT_RESULT])
  );

  // Initial burst state
  pbd_debug_gate #(
      .DATA_W   ($bits(burst_init_t)),
      .HAS_BURST(1'b0),
      .HAS_CHUNK(1'b0)
  ) u_gate_coarse_init (
      .i_clk        (i_clk),
      .i_rst_n      (symdp_rst_n),
      .i_stop       (gate_stop[GATE_COARSE_INIT]),
      .i_continue   (gate_continue[GATE_COARSE_INIT]),
      .i_step       (gate_step[GATE_COARSE_INIT]),
      .i_granularity(granularity[GATE_COARSE_INIT]),
      .i_hold       (gate_hold[GATE_COARSE_INIT]),
      .i_valid      (coarse_init_valid),
      .o_ready      (dp_init_ready_gated),
      .i_data       (coarse_init),
      .i_burst_last (1'b0),
      .i_chunk_last (1'b0),
      .o_valid      (coarse_init_valid_gated),
      .i_ready      (dp_init_ready),
      .o_closed     (gate_closed[GATE_COARSE_INIT]),
      .o_held       (gate_held[GATE_COARSE_INIT]),
      .o_waiting    (gate_waiting[GATE_COARSE_INIT]),
      .o_passed     (gate_passed[GATE_COARSE_INIT]),
      .o_unit_passed(gate_unit_passed[GATE_COARSE_INIT]),
      .o_step_event (gate_step_event[GATE_COARSE_INIT]),
      .o_wait       (gate_wait[GATE_COARSE_INIT])
  );

  // Coarse report metrics
  pbd_debug_gate #(
      .DATA_W   ($bits(coarse_metrics_t)),
      .HAS_BURST(1'b0),
      .HAS_CHUNK(1'b0)
  ) u_gate_coarse_metrics (
      .i_clk        (i_clk),
      .i_rst_n      (output_rst_n),
      .i_stop       (gate_stop[GATE_COARSE_METRICS]),
      .i_continue   (gate_continue[GATE_COARSE_METRICS]),
      .i_step       (gate_step[GATE_COARSE_METRICS]),
      .i_granularity(granularity[GATE_COARSE_METRICS]),
      .i_hold       (gate_hold[GATE_COARSE_METRICS]),
      .i_valid      (coarse_metrics_valid),
      .o_ready      (out_coarse_ready_gated),
      .i_data       (coarse_metrics),
      .i_burst_last (1'b0),
      .i_chunk_last (1'b0),
      .o_valid      (coarse_metrics_valid_gated),
      .i_ready      (out_coarse_ready),
      .o_closed     (gate_closed[GATE_COARSE_METRICS]),
      .o_held       (gate_held[GATE_COARSE_METRICS]),
      .o_waiting    (gate_waiting[GATE_COARSE_METRICS]),
      .o_passed     (gate_passed[GATE_COARSE_METRICS]),
      .o_unit_passed(gate_unit_passed[GATE_COARSE_METRICS]),
      .o_step_event (gate_step_event[GATE_COARSE_METRICS]),
      .o_wait       (gate_wait[GATE_COARSE_METRICS])
  );

  // Datapath symbols
  pbd_debug_gate #(
      .DATA_W   ($bits(symbol_beat_t)),
      .HAS_BURST(1'b1),
      .HAS_CHUNK(1'b1)
  ) u_gate_datapath_symbol (
      .i_clk        (i_clk),
      .i_rst_n      (track_rst_n),
      .i_stop       (gate_stop[GATE_DATAPATH_SYMBOL]),
      .i_continue   (gate_continue[GATE_DATAPATH_SYMBOL]),
      .i_step       (gate_step[GATE_DATAPATH_SYMBOL]),
      .i_granularity(datapath_symbol_granularity),
      .i_hold       (gate_hold[GATE_DATAPATH_SYMBOL]),
      .i_valid      (dp_symbol_valid),
      .o_ready      (track_symbol_ready_gated),
      .i_data       (dp_symbol),
      .i_burst_last (dp_symbol.burst_last),
      .i_chunk_last (dp_symbol.chunk_last),
      .o_valid      (dp_symbol_valid_gated),
      .i_ready      (track_symbol_ready),
      .o_closed     (gate_closed[GATE_DATAPATH_SYMBOL]),
      .o_held       (gate_held[GATE_DATAPATH_SYMBOL]),
      .o_waiting    (gate_waiting[GATE_DATAPATH_SYMBOL]),
      .o_passed     (gate_passed[GATE_DATAPATH_SYMBOL]),
      .o_unit_passed(gate_unit_passed[GATE_DATAPATH_SYMBOL]),
      .o_step_event (gate_step_event[GATE_DATAPATH_SYMBOL]),
      .o_wait       (gate_wait[GATE_DATAPATH_SYMBOL])
  );

  // Timing updates
  pbd_debug_gate #(
      .DATA_W   ($bits(timing_update_t)),
      .HAS_BURST(1'b0),
      .HAS_CHUNK(1'b0)
  ) u_gate_track_timing (
      .i_clk        (i_clk),
      .i_rst_n      (symdp_rst_n),
      .i_stop       (gate_stop[GATE_TRACK_TIMING]),
      .i_continue   (gate_continue[GATE_TRACK_TIMING]),
      .i_step       (gate_step[GATE_TRACK_TIMING]),
      .i_granularity(granularity[GATE_TRACK_TIMING]),
      .i_hold       (gate_hold[GATE_TRACK_TIMING]),
      .i_valid      (track_timing_valid),
      .o_ready      (dp_timing_ready_gated),
      .i_data       (track_timing),
      .i_burst_last (1'b0),
      .i_chunk_last (1'b0),
      .o_valid      (track_timing_valid_gated),
      .i_ready      (dp_timing_ready),
      .o_closed     (gate_closed[GATE_TRACK_TIMING]),
      .o_held       (gate_held[GATE_TRACK_TIMING]),
      .o_waiting    (gate_waiting[GATE_TRACK_TIMING]),
      .o_passed     (gate_passed[GATE_TRACK_TIMING]),
      .o_unit_passed(gate_unit_passed[GATE_TRACK_TIMING]),
      .o_step_event (gate_step_event[GATE_TRACK_TIMING]),
      .o_wait       (gate_wait[GATE_TRACK_TIMING])
  );

  // Tracked symbols
  pbd_debug_gate #(
      .DATA_W   ($bits(symbol_beat_t)),
      .HAS_BURST(1'b1),
      .HAS_CHUNK(1'b1)
  ) u_gate_track_symbol (
      .i_clk        (i_clk),
      .i_rst_n      (demap_rst_n),
      .i_stop       (gate_stop[GATE_TRACK_SYMBOL]),
      .i_continue   (gate_continue[GATE_TRACK_SYMBOL]),
      .i_step       (gate_step[GATE_TRACK_SYMBOL]),
      .i_granularity(track_symbol_granularity),
      .i_hold       (gate_hold[GATE_TRACK_SYMBOL]),
      .i_valid      (track_symbol_valid),
      .o_ready      (demap_symbol_ready_gated),
      .i_data       (track_symbol),
      .i_burst_last (track_symbol.burst_last),
      .i_chunk_last (track_symbol.chunk_last),
      .o_valid      (track_symbol_valid_gated),
      .i_ready      (demap_symbol_ready),
      .o_closed     (gate_closed[GATE_TRACK_SYMBOL]),
      .o_held       (gate_held[GATE_TRACK_SYMBOL]),
      .o_waiting    (gate_waiting[GATE_TRACK_SYMBOL]),
      .o_passed     (gate_passed[GATE_TRACK_SYMBOL]),
      .o_unit_passed(gate_unit_passed[GATE_TRACK_SYMBOL]),
      .o_step_event (gate_step_event[GATE_TRACK_SYMBOL]),
      .o_wait       (gate_wait[GATE_TRACK_SYMBOL])
  );

  // LLRs
  pbd_debug_gate #(
      .DATA_W   ($bits(llr_beat_t)),
      .HAS_BURST(1'b1),
      .HAS_CHUNK(1'b1)
  ) u_gate_demap_llr (
      .i_clk        (i_clk),
      .i_rst_n      (raterec_rst_n),
      .i_stop       (gate_stop[GATE_DEMAP_LLR]),
      .i_continue   (gate_continue[GATE_DEMAP_LLR]),
      .i_step       (gate_step[GATE_DEMAP_LLR]),
      .i_granularity(granularity[GATE_DEMAP_LLR]),
      .i_hold       (gate_hold[GATE_DEMAP_LLR]),
      .i_valid      (demap_llr_valid),
      .o_ready      (rr_llr_ready_gated),
      .i_data       (demap_llr),
      .i_burst_last (demap_llr.burst_last),
      .i_chunk_last (demap_llr.chunk_last),
      .o_valid      (demap_llr_valid_gated),
      .i_ready      (rr_llr_ready),
      .o_closed     (gate_closed[GATE_DEMAP_LLR]),
      .o_held       (gate_held[GATE_DEMAP_LLR]),
      .o_waiting    (gate_waiting[GATE_DEMAP_LLR]),
      .o_passed     (gate_passed[GATE_DEMAP_LLR]),
      .o_unit_passed(gate_unit_passed[GATE_DEMAP_LLR]),
      .o_step_event (gate_step_event[GATE_DEMAP_LLR]),
      .o_wait       (gate_wait[GATE_DEMAP_LLR])
  );

  // Es/N0 metrics
  pbd_debug_gate #(
      .DATA_W   ($bits(esn0_metrics_t)),
      .HAS_BURST(1'b0),
      .HAS_CHUNK(1'b0)
  ) u_gate_demap_esn0 (
      .i_clk        (i_clk),
      .i_rst_n      (output_rst_n),
      .i_stop       (gate_stop[GATE_DEMAP_ESN0]),
      .i_continue   (gate_continue[GATE_DEMAP_ESN0]),
      .i_step       (gate_step[GATE_DEMAP_ESN0]),
      .i_granularity(granularity[GATE_DEMAP_ESN0]),
      .i_hold       (gate_hold[GATE_DEMAP_ESN0]),
      .i_valid      (demap_esn0_valid),
      .o_ready      (out_esn0_ready_gated),
      .i_data       (demap_esn0),
      .i_burst_last (1'b0),
      .i_chunk_last (1'b0),
      .o_valid      (demap_esn0_valid_gated),
      .i_ready      (out_esn0_ready),
      .o_closed     (gate_closed[GATE_DEMAP_ESN0]),
      .o_held       (gate_held[GATE_DEMAP_ESN0]),
      .o_waiting    (gate_waiting[GATE_DEMAP_ESN0]),
      .o_passed     (gate_passed[GATE_DEMAP_ESN0]),
      .o_unit_passed(gate_unit_passed[GATE_DEMAP_ESN0]),
      .o_step_event (gate_step_event[GATE_DEMAP_ESN0]),
      .o_wait       (gate_wait[GATE_DEMAP_ESN0])
  );

  // LLR buffer requests
  pbd_debug_gate #(
      .DATA_W   ($bits(ctx_t)),
      .HAS_BURST(1'b0),
      .HAS_CHUNK(1'b0)
  ) u_gate_llr_request (
      .i_clk        (i_clk),
      .i_rst_n      (raterec_rst_n),
      .i_stop       (gate_stop[GATE_LLR_REQUEST]),
      .i_continue   (gate_continue[GATE_LLR_REQUEST]),
      .i_step       (gate_step[GATE_LLR_REQUEST]),
      .i_granularity(granularity[GATE_LLR_REQUEST]),
      .i_hold       (gate_hold[GATE_LLR_REQUEST]),
      .i_valid      (dp_llr_request_valid),
      .o_ready      (rr_llr_request_ready_gated),
      .i_data       (dp_llr_request),
      .i_burst_last (1'b0),
      .i_chunk_last (1'b0),
      .o_valid      (dp_llr_request_valid_gated),
      .i_ready      (rr_llr_request_ready),
      .o_closed     (gate_closed[GATE_LLR_REQUEST]),
      .o_held       (gate_held[GATE_LLR_REQUEST]),
      .o_waiting    (gate_waiting[GATE_LLR_REQUEST]),
      .o_passed     (gate_passed[GATE_LLR_REQUEST]),
      .o_unit_passed(gate_unit_passed[GATE_LLR_REQUEST]),
      .o_step_event (gate_step_event[GATE_LLR_REQUEST]),
      .o_wait       (gate_wait[GATE_LLR_REQUEST])
  );

  // Decode jobs
  pbd_debug_gate #(
      .DATA_W   ($bits(decode_job_t)),
      .HAS_BURST(1'b0),
      .HAS_CHUNK(1'b0)
  ) u_gate_decode_job (
      .i_clk        (i_clk),
      .i_rst_n      (decsched_rst_n),
      .i_stop       (gate_stop[GATE_DECODE_JOB]),
      .i_continue   (gate_continue[GATE_DECODE_JOB]),
      .i_step       (gate_step[GATE_DECODE_JOB]),
      .i_granularity(granularity[GATE_DECODE_JOB]),
      .i_hold       (gate_hold[GATE_DECODE_JOB]),
      .i_valid      (rr_job_valid),
      .o_ready      (ds_job_ready_gated),
      .i_data       (rr_job),
      .i_burst_last (1'b0),
      .i_chunk_last (1'b0),
      .o_valid      (rr_job_valid_gated),
      .i_ready      (ds_job_ready),
      .o_closed     (gate_closed[GATE_DECODE_JOB]),
      .o_held       (gate_held[GATE_DECODE_JOB]),
      .o_waiting    (gate_waiting[GATE_DECODE_JOB]),
      .o_passed     (gate_passed[GATE_DECODE_JOB]),
      .o_unit_passed(gate_unit_passed[GATE_DECODE_JOB]),
      .o_step_event (gate_step_event[GATE_DECODE_JOB]),
      .o_wait       (gate_wait[GATE_DECODE_JOB])
  );

  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_engine_gates
    // Jobs into the engine
    pbd_debug_gate #(
        .DATA_W   ($bits(engine_job_t)),
        .HAS_BURST(1'b0),
        .HAS_CHUNK(1'b0)
    ) u_gate_engine_job (
        .i_clk        (i_clk),
        .i_rst_n      (ldpc_rst_n[engine]),
        .i_stop       (gate_stop[GATE_ENGINE_JOB+engine]),
        .i_continue   (gate_continue[GATE_ENGINE_JOB+engine]),
        .i_step       (gate_step[GATE_ENGINE_JOB+engine]),
        .i_granularity(granularity[GATE_ENGINE_JOB+engine]),
        .i_hold       (gate_hold[GATE_ENGINE_JOB+engine]),
        .i_valid      (ds_engine_job_valid[engine]),
        .o_ready      (ldpc_job_ready_gated[engine]),
        .i_data       (ds_engine_job[engine]),
        .i_burst_last (1'b0),
        .i_chunk_last (1'b0),
        .o_valid      (ds_engine_job_valid_gated[engine]),
        .i_ready      (ldpc_job_ready[engine]),
        .o_closed     (gate_closed[GATE_ENGINE_JOB+engine]),
        .o_held       (gate_held[GATE_ENGINE_JOB+engine]),
        .o_waiting    (gate_waiting[GATE_ENGINE_JOB+engine]),
        .o_passed     (gate_passed[GATE_ENGINE_JOB+engine]),
        .o_unit_passed(gate_unit_passed[GATE_ENGINE_JOB+engine]),
        .o_step_event (gate_step_event[GATE_ENGINE_JOB+engine]),
        .o_wait       (gate_wait[GATE_ENGINE_JOB+engine])
    );

    // Hard decisions of the engine
    pbd_debug_gate #(
        .DATA_W   ($bits(hard_beat_t)),
        .HAS_BURST(1'b1),
        .HAS_CHUNK(1'b1)
    ) u_gate_hard (
        .i_clk        (i_clk),
        .i_rst_n      (output_rst_n),
        .i_stop       (gate_stop[GATE_HARD+engine]),
        .i_continue   (gate_continue[GATE_HARD+engine]),
        .i_step       (gate_step[GATE_HARD+engine]),
        .i_granularity(granularity[GATE_HARD+engine]),
        .i_hold       (gate_hold[GATE_HARD+engine]),
        .i_valid      (ldpc_hard_valid[engine]),
        .o_ready      (out_hard_ready_gated[engine]),
        .i_data       (ldpc_hard[engine]),
        .i_burst_last (ldpc_hard[engine].last),
        .i_chunk_last (ldpc_hard[engine].last),
        .o_valid      (ldpc_hard_valid_gated[engine]),
        .i_ready      (out_hard_ready[engine]),
        .o_closed     (gate_closed[GATE_HARD+engine]),
        .o_held       (gate_held[GATE_HARD+engine]),
        .o_waiting    (gate_waiting[GATE_HARD+engine]),
        .o_passed     (gate_passed[GATE_HARD+engine]),
        .o_unit_passed(gate_unit_passed[GATE_HARD+engine]),
        .o_step_event (gate_step_event[GATE_HARD+engine]),
        .o_wait       (gate_wait[GATE_HARD+engine])
    );

    // Decode results of the engine
    pbd_debug_gate #(
        .DATA_W   ($bits(engine_result_t)),
        .HAS_BURST(1'b0),
        .HAS_CHUNK(1'b0)
    ) u_gate_result (
        .i_clk        (i_clk),
        .i_rst_n      (output_rst_n),
        .i_stop       (gate_stop[GATE_RESULT+engine]),
        .i_continue   (gate_continue[GATE_RESULT+engine]),
        .i_step       (gate_step[GATE_RESULT+engine]),
        .i_granularity(granularity[GATE_RESULT+engine]),
        .i_hold       (gate_hold[GATE_RESULT+engine]),
        .i_valid      (ldpc_result_valid[engine]),
        .o_ready      (out_result_ready_gated[engine]),
        .i_data       (ldpc_result[engine]),
        .i_burst_last (1'b0),
        .i_chunk_last (1'b0),
        .o_valid      (ldpc_result_valid_gated[engine]),
        .i_ready      (result_ready[engine]),
        .o_closed     (gate_closed[GATE_RESULT+engine]),
        .o_held       (gate_held[GATE_RESULT+engine]),
        .o_waiting    (gate_waiting[GATE_RESULT+engine]),
        .o_passed     (gate_passed[GATE_RESULT+engine]),
        .o_unit_passed(gate_unit_passed[GATE_RESULT+engine]),
        .o_step_event (gate_step_event[GATE_RESULT+engine]),
        .o_wait       (gate_wait[GATE_RESULT+engine])
    );
  end

  for (genvar source = 0; source < OUTCOME_SOURCES; source++) begin : g_outcome_gates
    // Outcomes toward the report writer
    pbd_debug_gate #(
        .DATA_W   ($bits(outcome_t)),
        .HAS_BURST(1'b0),
        .HAS_CHUNK(1'b0)
    ) u_gate_outcome (
        .i_clk        (i_clk),
        .i_rst_n      (output_rst_n),
        .i_stop       (gate_stop[GATE_OUTCOME+source]),
        .i_continue   (gate_continue[GATE_OUTCOME+source]),
        .i_step       (gate_step[GATE_OUTCOME+source]),
        .i_granularity(granularity[GATE_OUTCOME+source]),
        .i_hold       (gate_hold[GATE_OUTCOME+source]),
        .i_valid      (outcome_valid[source]),
        .o_ready      (outcome_ready_gated[source]),
        .i_data       (outcome[source]),
        .i_burst_last (1'b0),
        .i_chunk_last (1'b0),
        .o_valid      (outcome_valid_gated[source]),
        .i_ready      (outcome_ready[source]),
        .o_closed     (gate_closed[GATE_OUTCOME+source]),
        .o_held       (gate_held[GATE_OUTCOME+source]),
        .o_waiting    (gate_waiting[GATE_OUTCOME+source]),
        .o_passed     (gate_passed[GATE_OUTCOME+source]),
        .o_unit_passed(gate_unit_passed[GATE_OUTCOME+source]),
        .o_step_event (gate_step_event[GATE_OUTCOME+source]),
        .o_wait       (gate_wait[GATE_OUTCOME+source])
    );
  end

  // Delay the time inputs by the sample register, so that a frame pulse keeps its place
  // among the frame markers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_pulse_r <= 1'b0;
    end else begin
      frame_pulse_r <= i_frame_pulse;
    end
  end

  always_ff @(posedge i_clk) begin
    sample_count_r <= i_sample_count;
  end

  // Flag a port cycle without a beat for the ingest's kept frame numbering. It must come from
  // the port itself, because a closed SAMPLE_IN also empties the slice.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sample_port_idle_r <= 1'b1;
    end else begin
      sample_port_idle_r <= !s_axis_sample_tvalid;
    end
  end

  // Register the channelizer samples behind their gate, so that a stop leaves no accepted
  // sample outside the ingest. The port's ready is the slice's register gated by the
  // SAMPLE_IN state and the bypass.
  pbd_skid #(
      .DATA_W(2 * SAMPLE_W + CARRIER_W + SAMPLE_TUSER_W)
  ) u_sample_slice (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(sample_in_valid),
      .o_ready(sample_in_ready),
      .i_data ({s_axis_sample_tuser, s_axis_sample_tid, s_axis_sample_tdata}),
      .o_valid(sample_valid),
      .i_ready(sample_ready),
      .o_data ({sample_user, sample_carrier, sample_data})
  );

  // Register the descriptor read data
  pbd_skid #(
      .DATA_W(AXI_ID_W + AXI_DATA_W + 3)
  ) u_read_data_slice (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(m_axi_rvalid),
      .o_ready(m_axi_rready),
      .i_data ({m_axi_rid, m_axi_rdata, m_axi_rresp, m_axi_rlast}),
      .o_valid(axi_rvalid),
      .i_ready(axi_rready),
      .o_data ({axi_rid, axi_rdata, axi_rresp, axi_rlast})
  );

  // Register the report write responses
  pbd_skid #(
      .DATA_W(AXI_ID_W + 2)
  ) u_write_response_slice (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(m_axi_bvalid),
      .o_ready(m_axi_bready),
      .i_data ({m_axi_bid, m_axi_bresp}),
      .o_valid(axi_bvalid),
      .i_ready(axi_bready),
      .o_data ({axi_bid, axi_bresp})
  );

  // Register the descriptor read addresses
  pbd_skid #(
      .DATA_W(AXI_ID_W + AXI_ADDR_W + 25)
  ) u_read_address_slice (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(axi_arvalid),
      .o_ready(axi_arready),
      .i_data({
        tp_arid,
        tp_araddr,
        tp_arlen,
        tp_arsize,
        tp_arburst,
        tp_arlock,
        tp_arcache,
        tp_arprot,
        tp_arqos
      }),
      .o_valid(m_axi_arvalid),
      .i_ready(m_axi_arready),
      .o_data({
        m_axi_arid,
        m_axi_araddr,
        m_axi_arlen,
        m_axi_arsize,
        m_axi_arburst,
        m_axi_arlock,
        m_axi_arcache,
        m_axi_arprot,
        m_axi_arqos
      })
  );

  // Register the report write addresses
  pbd_skid #(
      .DATA_W(AXI_ID_W + AXI_ADDR_W + 25)
  ) u_write_address_slice (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(axi_awvalid),
      .o_ready(axi_awready),
      .i_data({
        out_awid,
        out_awaddr,
        out_awlen,
        out_awsize,
        out_awburst,
        out_awlock,
        out_awcache,
        out_awprot,
        out_awqos
      }),
      .o_valid(m_axi_awvalid),
      .i_ready(m_axi_awready),
      .o_data({
        m_axi_awid,
        m_axi_awaddr,
        m_axi_awlen,
        m_axi_awsize,
        m_axi_awburst,
        m_axi_awlock,
        m_axi_awcache,
        m_axi_awprot,
        m_axi_awqos
      })
  );

  // Register the report write data
  pbd_skid #(
      .DATA_W(AXI_DATA_W + AXI_DATA_W / 8 + 1)
  ) u_write_data_slice (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(axi_wvalid),
      .o_ready(axi_wready),
      .i_data ({out_wdata, out_wstrb, out_wlast}),
      .o_valid(m_axi_wvalid),
      .i_ready(m_axi_wready),
      .o_data ({m_axi_wdata, m_axi_wstrb, m_axi_wlast})
  );

  // Register the payload packets ahead of their gate, so that a payload monitor sees the
  // handshake at the port. The port's valid and ready are the slice's registers gated by the
  // PAYLOAD_OUT state.
  pbd_skid #(
      .DATA_W(64 + 8 + 1 + CARRIER_W + PAYLOAD_TUSER_W)
  ) u_payload_slice (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(out_payload_valid),
      .o_ready(out_payload_ready),
      .i_data({
        out_payload_user, out_payload_carrier, out_payload_last, out_payload_keep, out_payload_data
      }),
      .o_valid(payload_valid),
      .i_ready(payload_ready),
      .o_data({
        m_axis_payload_tuser,
        m_axis_payload_tid,
        m_axis_payload_tlast,
        m_axis_payload_tkeep,
        m_axis_payload_tdata
      })
  );

  // Keep the output unit busy while payload beats wait in the port register
  assign unit_idle[10] = output_idle && !payload_valid;

  // Answers to accepted transfers, never gated
  assign ungated_valid = {
    pool_det_data_valid,
    pool_coarse_data_valid,
    pool_dp_data_valid,
    rr_llr_grant_valid,
    dp_llr_abort_valid,
    rr_chunk_done_valid,
    rr_start_valid,
    ldpc_read_valid[0],
    ldpc_read_valid[1],
    ldpc_release_valid[0],
    ldpc_release_valid[1],
    ldpc_column_valid[0],
    ldpc_column_valid[1],
    out_paybuf_release_valid,
    out_ctx_release_valid,
    tp_burst_valid,
    axi_rvalid,
    axi_bvalid,
    axi_wvalid
  };

  // Stop the symbol gates no finer than the symbol gates after them
  assign track_symbol_granularity = coarser_granularity(
      granularity[GATE_TRACK_SYMBOL], granularity[GATE_DEMAP_LLR]
  );
  assign datapath_symbol_granularity = coarser_granularity(
      granularity[GATE_DATAPATH_SYMBOL], track_symbol_granularity
  );

  // Keep gates open past a stop while a symbol gate waits for its marker
  assign gate_wait[GATE_DESC_READ] = 1'b0;
  assign gate_wait[GATE_REPORT_WRITE] = 1'b0;
  assign symbol_wait = gate_wait[GATE_DATAPATH_SYMBOL] || gate_wait[GATE_TRACK_SYMBOL] ||
      gate_wait[GATE_DEMAP_LLR];

  always_comb begin
    gate_hold = {NUM_GATES{symbol_wait}};
    gate_hold[GATE_DESC_READ] = 1'b0;
    gate_hold[GATE_REPORT_WRITE] = 1'b0;
    gate_hold[GATE_PAYLOAD_OUT] = 1'b0;
    gate_hold[GATE_DATAPATH_SYMBOL] = 1'b0;
    gate_hold[GATE_TRACK_SYMBOL] = gate_wait[GATE_DATAPATH_SYMBOL];
    gate_hold[GATE_DEMAP_LLR] = gate_wait[GATE_DATAPATH_SYMBOL] || gate_wait[GATE_TRACK_SYMBOL];
    for (int engine = 0; engine < NUM_ENGINES; engine++) gate_hold[GATE_HARD+engine] = 1'b0;
  end

  // Debug run control, monitors and readout
  pbd_debug #(
      .UNGATED(UNGATED_STREAMS)
  ) u_debug (
      .i_clk(i_clk),
      .i_rst_n(debug_rst_n),
      .i_port_rst_n(i_rst_n),
      .i_address(debug_address),
      .i_write_data(debug_write_data),
      .i_strobe(debug_strobe),
      .i_write(debug_write),
      .o_read_value(debug_read_value),
      .o_read_defined(debug_read_defined),
      .o_stopped_event(debug_stopped),
      .i_debug_event(i_debug_event),
      .o_debug_event(o_debug_event),
      .o_gate_stop(gate_stop),
      .o_gate_continue(gate_continue),
      .o_gate_step(gate_step),
      .o_granularity(granularity),
      .i_gate_closed(gate_closed),
      .i_gate_held(gate_held),
      .i_gate_waiting(gate_waiting),
      .i_gate_passed(gate_passed),
      .i_gate_unit_passed(gate_unit_passed),
      .i_gate_step_event(gate_step_event),
      .i_links_quiet({desc_read_quiet, report_write_quiet}),
      .i_ungated_valid(ungated_valid),
      .i_unit_idle(unit_idle),
      .i_unit_state(unit_state),
      .i_burst_valid(tp_burst_valid),
      .i_burst(tp_burst),
      .i_detect(det_result),
      .i_detect_outcome(outcome[2]),
      .i_coarse(coarse_metrics),
      .i_esn0(demap_esn0),
      .i_job(rr_job),
      .i_result(ldpc_result),
      .i_report_data_valid(report_data_passed),
      .i_report_data_last(out_wlast),
      .i_report_data(out_wdata),
      .i_report_response_valid(report_response_passed),
      .i_report_response(axi_bresp),
      .i_payload_last(m_axis_payload_tlast),
      .i_payload_keep(m_axis_payload_tkeep),
      .i_payload_carrier(m_axis_payload_tid),
      .i_payload_user(m_axis_payload_tuser),
      .i_context_release_valid(out_ctx_release_valid),
      .i_context_release(out_ctx_release),
      .i_stream_time(ingest_stream_time),
      .i_pages_in_use(status.pages_in_use),
      .i_llr_grant_valid(rr_llr_grant_valid),
      .i_llr_grant(rr_llr_grant),
      .i_llr_abort_valid(dp_llr_abort_valid),
      .i_llr_abort(dp_llr_abort),
      .i_llr_release_valid(ldpc_release_valid),
      .i_llr_release_buffer(ldpc_release_buffer),
      .i_engine_job(ds_engine_job),
      .i_paybuf_release_valid(out_paybuf_release_valid),
      .i_paybuf_release(out_paybuf_release),
      .i_timeplan_carrier(tp_debug_carrier),
      .i_ingest_carrier(ingest_debug_carrier),
      .o_read_index(debug_read_index),
      .i_context_pages(pool_debug_pages),
      .i_queue_valid(ds_debug_queue_valid),
      .i_queue_ctx(ds_debug_queue_ctx)
  );

`ifndef SYNTHESIS
  a_sample_bypass_offer_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sample_in_valid && !sample_in_ready |=> sample_in_valid || !s_axis_sample_tvalid);

  // The ingest counts idle port cycles for its kept frame numbering from the completing cycle
  // of the write that clears CTRL.ENABLE. That holds only while the enable and the idle flag
  // each reach it one cycle after the port.
  logic ctrl_write_done;
  logic enable_before_r;
  logic clear_source_r;
  logic port_valid_r;

  assign ctrl_write_done = s_apb_psel && s_apb_penable && s_apb_pready && s_apb_pwrite &&
      s_apb_paddr == pbd_csr_pkg::ADDR_CTRL;

  always_ff @(posedge i_clk) begin
    enable_before_r <= config_r.enable;
    clear_source_r  <= ctrl_write_done || !csr_rst_n;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      port_valid_r <= 1'b0;
    end else begin
      port_valid_r <= s_axis_sample_tvalid;
    end
  end

  a_enable_clear_after_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    enable_before_r && !config_r.enable |-> clear_source_r);

  a_port_idle_after_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sample_port_idle_r == !port_valid_r);

  // The count ends with the first marker after the reference, which must reach the ingest's
  // input register two cycles after the port takes it, as the frame pulse does
  a_unanchored_sample_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    config_r.enable && !ingest_anchored && s_axis_sample_tvalid && s_axis_sample_tready |=>
      sample_valid && sample_ready);
`endif

endmodule

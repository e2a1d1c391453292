// Petropolis-BDM top level

module pbd_top
  import pbd_pkg::*;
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

  // Sample ingest
  pbd_ingest u_ingest (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_enable            (config_r.enable),
      .i_frame_period      (config_r.frame_period),
      .s_axis_sample_tvalid(s_axis_sample_tvalid),
      .s_axis_sample_tready(s_axis_sample_tready),
      .s_axis_sample_tdata (s_axis_sample_tdata),
      .s_axis_sample_tid   (s_axis_sample_tid),
      .s_axis_sample_tuser (s_axis_sample_tuser),
      .i_sample_count      (i_sample_count),
      .i_frame_pulse       (i_frame_pulse),
      .i_rate_valid        (tp_rate_valid),
      .o_rate_ready        (ingest_rate_ready),
      .i_rate              (tp_rate),
      .o_sample_valid      (ingest_sample_valid),
      .i_sample_ready      (pool_sample_ready),
      .o_sample            (ingest_sample),
      .o_stream_time       (ingest_stream_time),
      .o_time_valid        (ingest_time_valid),
      .o_frame_reference   (status.frame_reference),
      .o_frame_mismatch    (ingest_frame_mismatch),
      .o_sample_dropped    (ingest_sample_dropped),
      .o_idle              (unit_idle[0])
  );

  // Sample pool and buffer manager
  pbd_pool u_pool (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_burst_valid      (tp_burst_valid),
      .i_burst            (tp_burst),
      .i_sample_valid     (ingest_sample_valid),
      .o_sample_ready     (pool_sample_ready),
      .i_sample           (ingest_sample),
      .o_window_valid     (pool_window_valid),
      .i_window_ready     (det_window_ready),
      .o_window           (pool_window),
      .o_fill_valid       (pool_fill_valid),
      .i_fill_ready       (dp_fill_ready),
      .o_fill             (pool_fill),
      .i_det_read_valid   (det_read_valid),
      .o_det_read_ready   (pool_det_read_ready),
      .i_det_read         (det_read),
      .o_det_data_valid   (pool_det_data_valid),
      .o_det_data         (pool_det_data),
      .i_coarse_read_valid(coarse_read_valid),
      .o_coarse_read_ready(pool_coarse_read_ready),
      .i_coarse_read      (coarse_read),
      .o_coarse_data_valid(pool_coarse_data_valid),
      .o_coarse_data      (pool_coarse_data),
      .i_dp_read_valid    (dp_read_valid),
      .o_dp_read_ready    (pool_dp_read_ready),
      .i_dp_read          (dp_read),
      .o_dp_data_valid    (pool_dp_data_valid),
      .o_dp_data          (pool_dp_data),
      .i_det_release_valid(det_release_valid),
      .o_det_release_ready(pool_det_release_ready),
      .i_det_release      (det_release),
      .i_dp_release_valid (dp_release_valid),
      .o_dp_release_ready (pool_dp_release_ready),
      .i_dp_release       (dp_release),
      .o_aborted          (pool_aborted),
      .o_outcome_valid    (outcome_valid[1]),
      .i_outcome_ready    (outcome_ready[1]),
      .o_outcome          (outcome[1]),
      .o_pages_in_use     (status.pages_in_use),
      .o_idle             (unit_idle[1])
  );

  // Time plan engine
  pbd_timeplan u_timeplan (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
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
      .m_axi_arvalid      (m_axi_arvalid),
      .m_axi_arready      (m_axi_arready),
      .m_axi_arid         (m_axi_arid),
      .m_axi_araddr       (m_axi_araddr),
      .m_axi_arlen        (m_axi_arlen),
      .m_axi_arsize       (m_axi_arsize),
      .m_axi_arburst      (m_axi_arburst),
      .m_axi_arlock       (m_axi_arlock),
      .m_axi_arcache      (m_axi_arcache),
      .m_axi_arprot       (m_axi_arprot),
      .m_axi_arqos        (m_axi_arqos),
      .m_axi_rvalid       (m_axi_rvalid),
      .m_axi_rready       (m_axi_rready),
      .m_axi_rid          (m_axi_rid),
      .m_axi_rdata        (m_axi_rdata),
      .m_axi_rresp        (m_axi_rresp),
      .m_axi_rlast        (m_axi_rlast),
      .i_stream_time      (ingest_stream_time),
      .i_time_valid       (ingest_time_valid),
      .o_burst_valid      (tp_burst_valid),
      .o_burst            (tp_burst),
      .o_rate_valid       (tp_rate_valid),
      .i_rate_ready       (ingest_rate_ready),
      .o_rate             (tp_rate),
      .o_outcome_valid    (outcome_valid[0]),
      .i_outcome_ready    (outcome_ready[0]),
      .o_outcome          (outcome[0]),
      .i_ctx_release_valid(out_ctx_release_valid),
      .i_ctx_release      (out_ctx_release),
      .o_read_error       (tp_read_error),
      .o_idle             (unit_idle[2])
  );

  // Preamble detector
  pbd_detect u_detect (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_burst_valid  (tp_burst_valid),
      .i_burst        (tp_burst),
      .i_uw_length    (config_r.uw_length),
      .i_uw_symbols   (config_r.uw_symbols),
      .i_threshold    (config_r.detect_threshold),
      .i_noise_shift  (config_r.noise_shift),
      .i_window_valid (pool_window_valid),
      .o_window_ready (det_window_ready),
      .i_window       (pool_window),
      .o_read_valid   (det_read_valid),
      .i_read_ready   (pool_det_read_ready),
      .o_read         (det_read),
      .i_data_valid   (pool_det_data_valid),
      .i_data         (pool_det_data),
      .o_result_valid (det_result_valid),
      .i_result_ready (coarse_result_ready),
      .o_result       (det_result),
      .o_release_valid(det_release_valid),
      .i_release_ready(pool_det_release_ready),
      .o_release      (det_release),
      .o_outcome_valid(outcome_valid[2]),
      .i_outcome_ready(outcome_ready[2]),
      .o_outcome      (outcome[2]),
      .o_idle         (unit_idle[3])
  );

  // Coarse estimator
  pbd_coarse u_coarse (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_burst_valid  (tp_burst_valid),
      .i_burst        (tp_burst),
      .i_uw_length    (config_r.uw_length),
      .i_uw_symbols   (config_r.uw_symbols),
      .i_mf_taps      (config_r.mf_taps),
      .i_result_valid (det_result_valid),
      .o_result_ready (coarse_result_ready),
      .i_result       (det_result),
      .o_read_valid   (coarse_read_valid),
      .i_read_ready   (pool_coarse_read_ready),
      .o_read         (coarse_read),
      .i_data_valid   (pool_coarse_data_valid),
      .i_data         (pool_coarse_data),
      .o_init_valid   (coarse_init_valid),
      .i_init_ready   (dp_init_ready),
      .o_init         (coarse_init),
      .o_metrics_valid(coarse_metrics_valid),
      .i_metrics_ready(out_coarse_ready),
      .o_metrics      (coarse_metrics),
      .o_idle         (unit_idle[4])
  );

  // Symbol datapath and chunk scheduler
  pbd_symdp u_symdp (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_burst_valid      (tp_burst_valid),
      .i_burst            (tp_burst),
      .i_mf_taps          (config_r.mf_taps),
      .i_init_valid       (coarse_init_valid),
      .o_init_ready       (dp_init_ready),
      .i_init             (coarse_init),
      .i_fill_valid       (pool_fill_valid),
      .o_fill_ready       (dp_fill_ready),
      .i_fill             (pool_fill),
      .i_aborted          (pool_aborted),
      .o_read_valid       (dp_read_valid),
      .i_read_ready       (pool_dp_read_ready),
      .o_read             (dp_read),
      .i_data_valid       (pool_dp_data_valid),
      .i_data             (pool_dp_data),
      .o_release_valid    (dp_release_valid),
      .i_release_ready    (pool_dp_release_ready),
      .o_release          (dp_release),
      .o_llr_request_valid(dp_llr_request_valid),
      .i_llr_request_ready(rr_llr_request_ready),
      .o_llr_request      (dp_llr_request),
      .i_llr_grant_valid  (rr_llr_grant_valid),
      .i_llr_grant        (rr_llr_grant),
      .o_llr_abort_valid  (dp_llr_abort_valid),
      .o_llr_abort        (dp_llr_abort),
      .i_chunk_done_valid (rr_chunk_done_valid),
      .i_chunk_done       (rr_chunk_done),
      .i_timing_valid     (track_timing_valid),
      .o_timing_ready     (dp_timing_ready),
      .i_timing           (track_timing),
      .o_symbol_valid     (dp_symbol_valid),
      .i_symbol_ready     (track_symbol_ready),
      .o_symbol           (dp_symbol),
      .o_outcome_valid    (outcome_valid[3]),
      .i_outcome_ready    (outcome_ready[3]),
      .o_outcome          (outcome[3]),
      .o_idle             (unit_idle[5])
  );

  // Tracking
  pbd_track u_track (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_burst_valid (tp_burst_valid),
      .i_burst       (tp_burst),
      .i_uw_symbols  (config_r.uw_symbols),
      .i_gardner_gain(config_r.gardner_gain),
      .i_dd_gain     (config_r.dd_gain),
      .i_apsk_ratio  (config_r.apsk_ratio),
      .i_apsk_labels (config_r.apsk_labels),
      .i_symbol_valid(dp_symbol_valid),
      .o_symbol_ready(track_symbol_ready),
      .i_symbol      (dp_symbol),
      .o_timing_valid(track_timing_valid),
      .i_timing_ready(dp_timing_ready),
      .o_timing      (track_timing),
      .o_symbol_valid(track_symbol_valid),
      .i_symbol_ready(demap_symbol_ready),
      .o_symbol      (track_symbol),
      .o_idle        (unit_idle[6])
  );

  // Es/N0 estimator and demapper, which sees every engine result the output unit takes
  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_result_taken
    assign ldpc_result_taken[engine] = ldpc_result_valid[engine] && out_result_ready[engine];
  end

  pbd_demap u_demap (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_burst_valid  (tp_burst_valid),
      .i_burst        (tp_burst),
      .i_apsk_ratio   (config_r.apsk_ratio),
      .i_apsk_labels  (config_r.apsk_labels),
      .i_symbol_valid (track_symbol_valid),
      .o_symbol_ready (demap_symbol_ready),
      .i_symbol       (track_symbol),
      .o_llr_valid    (demap_llr_valid),
      .i_llr_ready    (rr_llr_ready),
      .o_llr          (demap_llr),
      .i_decoded_valid(ldpc_result_taken),
      .i_decoded      (ldpc_result),
      .o_esn0_valid   (demap_esn0_valid),
      .i_esn0_ready   (out_esn0_ready),
      .o_esn0         (demap_esn0),
      .o_idle         (unit_idle[7])
  );

  // Rate recovery and LLR buffers
  pbd_raterec u_raterec (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_burst_valid      (tp_burst_valid),
      .i_burst            (tp_burst),
      .i_llr_request_valid(dp_llr_request_valid),
      .o_llr_request_ready(rr_llr_request_ready),
      .i_llr_request      (dp_llr_request),
      .o_llr_grant_valid  (rr_llr_grant_valid),
      .o_llr_grant        (rr_llr_grant),
      .i_llr_abort_valid  (dp_llr_abort_valid),
      .i_llr_abort        (dp_llr_abort),
      .o_chunk_done_valid (rr_chunk_done_valid),
      .o_chunk_done       (rr_chunk_done),
      .i_llr_valid        (demap_llr_valid),
      .o_llr_ready        (rr_llr_ready),
      .i_llr              (demap_llr),
      .o_job_valid        (rr_job_valid),
      .i_job_ready        (ds_job_ready),
      .o_job              (rr_job),
      .i_read_valid       (ldpc_read_valid),
      .i_read_buffer      (ldpc_read_buffer),
      .i_read_column      (ldpc_read_column),
      .o_read_data        (rr_read_data),
      .i_release_valid    (ldpc_release_valid),
      .i_release_buffer   (ldpc_release_buffer),
      .o_idle             (unit_idle[8])
  );

  // Decoder scheduler
  pbd_decsched u_decsched (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .i_iteration_limit     (config_r.iteration_limit),
      .i_early_stop_disable  (config_r.early_stop_disable),
      .i_job_valid           (rr_job_valid),
      .o_job_ready           (ds_job_ready),
      .i_job                 (rr_job),
      .o_engine_job_valid    (ds_engine_job_valid),
      .i_engine_job_ready    (ldpc_job_ready),
      .o_engine_job          (ds_engine_job),
      .i_paybuf_release_valid(out_paybuf_release_valid),
      .i_paybuf_release      (out_paybuf_release),
      .o_idle                (unit_idle[9])
  );

  // LDPC engines
  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_engine
    pbd_ldpc u_ldpc (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_job_valid     (ds_engine_job_valid[engine]),
        .o_job_ready     (ldpc_job_ready[engine]),
        .i_job           (ds_engine_job[engine]),
        .o_read_valid    (ldpc_read_valid[engine]),
        .o_read_buffer   (ldpc_read_buffer[engine]),
        .o_read_column   (ldpc_read_column[engine]),
        .i_read_data     (rr_read_data[engine]),
        .o_release_valid (ldpc_release_valid[engine]),
        .o_release_buffer(ldpc_release_buffer[engine]),
        .o_hard_valid    (ldpc_hard_valid[engine]),
        .i_hard_ready    (out_hard_ready[engine]),
        .o_hard          (ldpc_hard[engine]),
        .o_result_valid  (ldpc_result_valid[engine]),
        .i_result_ready  (out_result_ready[engine]),
        .o_result        (ldpc_result[engine]),
        .o_idle          (unit_idle[11+engine])
    );
  end

  // Output, reports and payloads
  pbd_output u_output (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .i_enable              (config_r.enable),
      .i_report_base         (config_r.report_base),
      .i_report_size_log2    (config_r.report_size_log2),
      .o_report_producer     (status.report_producer),
      .i_sample_count        (i_sample_count),
      .i_burst_valid         (tp_burst_valid),
      .i_burst               (tp_burst),
      .i_outcome_valid       (outcome_valid),
      .o_outcome_ready       (outcome_ready),
      .i_outcome             (outcome),
      .i_coarse_valid        (coarse_metrics_valid),
      .o_coarse_ready        (out_coarse_ready),
      .i_coarse              (coarse_metrics),
      .i_esn0_valid          (demap_esn0_valid),
      .o_esn0_ready          (out_esn0_ready),
      .i_esn0                (demap_esn0),
      .i_hard_valid          (ldpc_hard_valid),
      .o_hard_ready          (out_hard_ready),
      .i_hard                (ldpc_hard),
      .i_result_valid        (ldpc_result_valid),
      .o_result_ready        (out_result_ready),
      .i_result              (ldpc_result),
      .o_paybuf_release_valid(out_paybuf_release_valid),
      .o_paybuf_release      (out_paybuf_release),
      .o_ctx_release_valid   (out_ctx_release_valid),
      .o_ctx_release         (out_ctx_release),
      .m_axi_awvalid         (m_axi_awvalid),
      .m_axi_awready         (m_axi_awready),
      .m_axi_awid            (m_axi_awid),
      .m_axi_awaddr          (m_axi_awaddr),
      .m_axi_awlen           (m_axi_awlen),
      .m_axi_awsize          (m_axi_awsize),
      .m_axi_awburst         (m_axi_awburst),
      .m_axi_awlock          (m_axi_awlock),
      .m_axi_awcache         (m_axi_awcache),
      .m_axi_awprot          (m_axi_awprot),
      .m_axi_awqos           (m_axi_awqos),
      .m_axi_wvalid          (m_axi_wvalid),
      .m_axi_wready          (m_axi_wready),
      .m_axi_wdata           (m_axi_wdata),
      .m_axi_wstrb           (m_axi_wstrb),
      .m_axi_wlast           (m_axi_wlast),
      .m_axi_bvalid          (m_axi_bvalid),
      .m_axi_bready          (m_axi_bready),
      .m_axi_bid             (m_axi_bid),
      .m_axi_bresp           (m_axi_bresp),
      .m_axis_payload_tvalid (m_axis_payload_tvalid),
      .m_axis_payload_tready (m_axis_payload_tready),
      .m_axis_payload_tdata  (m_axis_payload_tdata),
      .m_axis_payload_tkeep  (m_axis_payload_tkeep),
      .m_axis_payload_tlast  (m_axis_payload_tlast),
      .m_axis_payload_tid    (m_axis_payload_tid),
      .m_axis_payload_tuser  (m_axis_payload_tuser),
      .o_write_error         (out_write_error),
      .o_report_valid        (out_report_valid),
      .o_report_status       (out_report_status),
      .o_report_latency      (out_report_latency),
      .o_report_discarded    (out_report_discarded),
      .o_idle                (unit_idle[10])
  );

  // Register file
  pbd_csr u_csr (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .s_apb_psel      (s_apb_psel),
      .s_apb_penable   (s_apb_penable),
      .s_apb_pwrite    (s_apb_pwrite),
      .s_apb_paddr     (s_apb_paddr),
      .s_apb_pwdata    (s_apb_pwdata),
      .s_apb_pstrb     (s_apb_pstrb),
      .s_apb_pprot     (s_apb_pprot),
      .s_apb_pready    (s_apb_pready),
      .s_apb_prdata    (s_apb_prdata),
      .s_apb_pslverr   (s_apb_pslverr),
      .o_config        (config_r),
      .i_status        (status),
      .i_unit_idle     (unit_idle),
      .i_read_error    (tp_read_error),
      .i_write_error   (out_write_error),
      .i_frame_mismatch(ingest_frame_mismatch),
      .i_sample_dropped(ingest_sample_dropped),
      .i_report_valid  (out_report_valid),
      .i_report_status (out_report_status),
      .i_report_latency(out_report_latency),
      .i_report_discarded(out_report_discarded),
      .o_irq           (o_irq)
  );

  // The debug event network is not built yet, so no event leaves the instance
  assign o_debug_event = 1'b0;

endmodule

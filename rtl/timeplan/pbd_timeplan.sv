// Time plan engine

module pbd_timeplan
  import pbd_pkg::*;
  import pbd_timeplan_pkg::*;
#(
    parameter int CONTEXTS = NUM_CONTEXTS,
    parameter int CARRIERS = NUM_CARRIERS,
    parameter int DESC_FIFO_DEPTH = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic                        i_enable,
    input  logic  [AXI_ADDR_W-1:0]      i_desc_base,
    input  logic  [           4:0]      i_desc_size_log2,
    input  logic  [          31:0]      i_desc_producer,
    output logic  [          31:0]      o_desc_consumer,
    input  logic  [           4:0]      i_report_size_log2,
    input  logic  [          31:0]      i_report_consumer,
    input  logic  [          31:0]      i_setup_margin,
    input  logic  [          31:0]      i_frame_period,
    input  time_t                       i_frame_reference,
    input  logic  [UW_ENTRIES-1:0][7:0] i_uw_length,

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

    input time_t i_stream_time[CARRIERS],
    input logic  i_time_valid,

    output logic   o_burst_valid,
    output burst_t o_burst,

    output logic         o_rate_valid,
    input  logic         i_rate_ready,
    output rate_change_t o_rate,

    output logic     o_outcome_valid,
    input  logic     i_outcome_ready,
    output outcome_t o_outcome,

    input logic                i_ctx_release_valid,
    input ctx_t                i_ctx_release,
    input logic [CONTEXTS-1:0] i_pool_open,

    output logic o_read_error,
    output logic o_idle,

    input carrier_t i_debug_carrier,
    output logic [5:0] o_debug_carrier,
    output logic [7:0] o_debug_state
);

  logic desc_valid;
  logic desc_ready;
  desc_raw_t desc;
  logic checked_valid;
  logic checked_ready;
  checked_t checked;
  logic allocate;
  ctx_t next_context;
  gen_t next_gen;
  logic [CTX_W:0] free_contexts;
  logic all_free;
  logic retire;
  logic query_valid;
  stime_t query_end;
  logic [COST_W-1:0] query_cost;
  logic query_done;
  logic query_fits;
  logic [LOAD_W-1:0] query_load_unused;
  logic [COST_W-1:0] burst_cost;
  logic fetch_idle;
  logic check_idle;
  logic decide_idle;
  logic idle_r;

  pbd_timeplan_fetch #(
      .FIFO_DEPTH(DESC_FIFO_DEPTH)
  ) u_fetch (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_enable          (i_enable),
      .i_time_valid      (i_time_valid),
      .i_desc_base       (i_desc_base),
      .i_desc_size_log2  (i_desc_size_log2),
      .i_desc_producer   (i_desc_producer),
      .o_desc_consumer   (o_desc_consumer),
      .i_report_size_log2(i_report_size_log2),
      .i_report_consumer (i_report_consumer),
      .i_free_contexts   (free_contexts),
      .i_retire          (retire),
      .m_axi_arvalid     (m_axi_arvalid),
      .m_axi_arready     (m_axi_arready),
      .m_axi_arid        (m_axi_arid),
      .m_axi_araddr      (m_axi_araddr),
      .m_axi_arlen       (m_axi_arlen),
      .m_axi_arsize      (m_axi_arsize),
      .m_axi_arburst     (m_axi_arburst),
      .m_axi_arlock      (m_axi_arlock),
      .m_axi_arcache     (m_axi_arcache),
      .m_axi_arprot      (m_axi_arprot),
      .m_axi_arqos       (m_axi_arqos),
      .m_axi_rvalid      (m_axi_rvalid),
      .m_axi_rready      (m_axi_rready),
      .m_axi_rid         (m_axi_rid),
      .m_axi_rdata       (m_axi_rdata),
      .m_axi_rresp       (m_axi_rresp),
      .m_axi_rlast       (m_axi_rlast),
      .o_desc_valid      (desc_valid),
      .i_desc_ready      (desc_ready),
      .o_desc            (desc),
      .o_read_error      (o_read_error),
      .o_idle            (fetch_idle)
  );

  pbd_timeplan_check #(
      .CARRIERS(CARRIERS)
  ) u_check (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_frame_period   (i_frame_period),
      .i_frame_reference(i_frame_reference),
      .i_uw_length      (i_uw_length),
      .i_desc_valid     (desc_valid),
      .o_desc_ready     (desc_ready),
      .i_desc           (desc),
      .o_checked_valid  (checked_valid),
      .i_checked_ready  (checked_ready),
      .o_checked        (checked),
      .o_idle           (check_idle)
  );

  pbd_timeplan_decide #(
      .CARRIERS(CARRIERS)
  ) u_decide (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_enable       (i_enable),
      .i_setup_margin (i_setup_margin),
      .i_reference_low(i_frame_reference[6:0]),
      .i_stream_time  (i_stream_time),
      .i_checked_valid(checked_valid),
      .o_checked_ready(checked_ready),
      .i_checked      (checked),
      .o_allocate     (allocate),
      .i_next_context (next_context),
      .i_next_gen     (next_gen),
      .o_query_valid  (query_valid),
      .o_query_end    (query_end),
      .o_query_cost   (query_cost),
      .i_query_done   (query_done),
      .i_query_fits   (query_fits),
      .o_burst_valid  (o_burst_valid),
      .o_burst        (o_burst),
      .o_burst_cost   (burst_cost),
      .o_rate_valid   (o_rate_valid),
      .i_rate_ready   (i_rate_ready),
      .o_rate         (o_rate),
      .o_outcome_valid(o_outcome_valid),
      .i_outcome_ready(i_outcome_ready),
      .o_outcome      (o_outcome),
      .o_retire       (retire),
      .o_idle         (decide_idle),
      .i_debug_carrier(i_debug_carrier),
      .o_debug_carrier(o_debug_carrier),
      .o_debug_state  (o_debug_state)
  );

  pbd_timeplan_contexts #(
      .CONTEXTS(CONTEXTS)
  ) u_contexts (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_allocate     (allocate),
      .o_next_context (next_context),
      .o_next_gen     (next_gen),
      .o_free_count   (free_contexts),
      .o_all_free     (all_free),
      .i_release_valid(i_ctx_release_valid),
      .i_release      (i_ctx_release),
      .i_pool_open    (i_pool_open)
  );

  pbd_timeplan_capacity #(
      .CONTEXTS(CONTEXTS)
  ) u_capacity (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_query_valid (query_valid),
      .i_query_end   (query_end),
      .i_query_cost  (query_cost),
      .o_done        (query_done),
      .o_fits        (query_fits),
      .o_load        (query_load_unused),
      .i_insert_valid(o_burst_valid),
      .i_insert_ctx  (o_burst.ctx),
      .i_insert_end  (o_burst.end_time),
      .i_insert_cost (burst_cost),
      .i_remove_valid(i_ctx_release_valid),
      .i_remove_ctx  (i_ctx_release)
  );

  // Report idle one cycle late
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      idle_r <= 1'b0;
    end else begin
      idle_r <= fetch_idle && check_idle && decide_idle && all_free;
    end
  end

  assign o_idle = idle_r;

  // Reject sizes outside the reduced-layout rules
  // Context and carrier indexes are narrowed to their counts, and the capacity sums take the
  // contexts in groups of four.
  if (CONTEXTS < 4 || CONTEXTS > NUM_CONTEXTS || (CONTEXTS & (CONTEXTS - 1)) != 0)
  begin : g_contexts_not_allowed
    $error(
        "pbd_timeplan: CONTEXTS (%0d) must be a power of two from 4 to %0d", CONTEXTS, NUM_CONTEXTS
    );
  end
  if (CARRIERS < 2 || CARRIERS > NUM_CARRIERS || (CARRIERS & (CARRIERS - 1)) != 0)
  begin : g_carriers_not_allowed
    $error(
        "pbd_timeplan: CARRIERS (%0d) must be a power of two from 2 to %0d", CARRIERS, NUM_CARRIERS
    );
  end
  if (DESC_FIFO_DEPTH < 1 || DESC_FIFO_DEPTH > 4) begin : g_desc_fifo_not_allowed
    $error("pbd_timeplan: DESC_FIFO_DEPTH (%0d) must be from 1 to 4", DESC_FIFO_DEPTH);
  end

`ifndef SYNTHESIS
  // Count descriptors taken and decided
  logic [31:0] taken_count_r;
  logic [31:0] decided_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      taken_count_r   <= '0;
      decided_count_r <= '0;
    end else begin
      taken_count_r   <= taken_count_r + 32'(desc_valid && desc_ready);
      decided_count_r <= decided_count_r + 32'(retire);
    end
  end

  a_decided_after_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    decided_count_r <= taken_count_r && taken_count_r - decided_count_r <= 32'd20);

  a_one_result_per_decision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) retire |=> o_burst_valid ^ $rose(
      o_outcome_valid
  ));

  a_result_from_decision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_burst_valid || $rose(
      o_outcome_valid
  ) |-> $past(
      retire
  ));

  a_rate_from_decision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      o_rate_valid
  ) |-> $past(
      retire
  ) && $rose(
      o_outcome_valid
  ));
`endif

endmodule

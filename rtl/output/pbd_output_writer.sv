// Report ring writer

module pbd_output_writer
  import pbd_pkg::*;
  import pbd_output_pkg::*;
#(
    parameter int OUTSTANDING = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                  i_enable,
    input logic [AXI_ADDR_W-1:0] i_report_base,
    input logic [           4:0] i_report_size_log2,

    input  logic          i_report_valid,
    output logic          o_report_ready,
    input  report_entry_t i_report,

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
    // Every write uses one ID, so the response ID is not checked
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [    AXI_ID_W-1:0] m_axi_bid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [             1:0] m_axi_bresp,

    output logic    [31:0] o_report_producer,
    output logic           o_ctx_release_valid,
    output ctx_t           o_ctx_release,
    output logic           o_write_error,
    output logic           o_written_valid,
    output status_e        o_written_status,
    output logic    [31:0] o_written_latency,
    output logic           o_discarded,
    output logic           o_idle
);

  localparam int SLOT_SHIFT = $clog2(DESC_BYTES);
  localparam int OUTSTANDING_W = $clog2(OUTSTANDING + 1);
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam int OFFSET_W = 32 + SLOT_SHIFT;

  typedef struct packed {
    logic has_ctx;
    ctx_t ctx;
    status_e status;
    logic [31:0] latency;
  } inflight_t;

  // Ring address
  logic [OFFSET_W-1:0] mask_r;
  logic [31:0] issue_index_r;
  logic [OFFSET_W-1:0] slot_offset;
  logic [32:0] address_low_r;
  logic [OFFSET_W-33:0] offset_high_r;
  logic [AXI_ADDR_W-1:0] address_r;
  logic [1:0] address_wait_r;

  // Address and data channels
  logic aw_valid_r;
  logic [AXI_ADDR_W-1:0] aw_addr_r;
  logic w_valid_r;
  logic w_last_r;
  logic [AXI_DATA_W-1:0] w_data_r;
  logic [AXI_DATA_W-1:0] w_high_r;
  logic busy;
  logic load;

  // Responses
  logic b_ready_r;
  logic b_valid_r;
  logic [1:0] b_resp_r;
  logic b_fire;
  logic b_ok;
  logic b_error;
  logic [OUTSTANDING_W-1:0] outstanding_r;
  logic halted_r;
  logic draining;
  logic drain_inflight;
  logic drain_report;
  logic inflight_push_ready;
  logic inflight_valid;
  logic inflight_pop;
  inflight_t inflight_head;
  inflight_t inflight_entry;
  // The in-flight count is bounded by the load rule, so only the flags are read
  /* verilator lint_off UNUSEDSIGNAL */
  logic [OUTSTANDING_W-1:0] inflight_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Registered notices
  logic [31:0] producer_r;
  logic release_valid_r;
  ctx_t release_r;
  logic error_r;
  logic written_valid_r;
  status_e written_status_r;
  logic [31:0] written_latency_r;
  logic discarded_r;
  logic idle_r;

  // Keep the ring mask, slot bits below 2^(size+5) bytes
  always_ff @(posedge i_clk) begin
    for (int index = 0; index < OFFSET_W; index++) begin
      mask_r[index] <= index < 32'(i_report_size_log2) + SLOT_SHIFT;
    end
  end

  // Add the slot offset to the base in two stages, one 32-bit add each
  assign slot_offset = {issue_index_r, SLOT_SHIFT'(0)} & mask_r;

  always_ff @(posedge i_clk) begin
    address_low_r <= {1'b0, i_report_base[31:0]} + {1'b0, slot_offset[31:0]};
    offset_high_r <= slot_offset[OFFSET_W-1:32];
    address_r <= {
      i_report_base[AXI_ADDR_W-1:32] + 32'(offset_high_r) + 32'(address_low_r[32]),
      address_low_r[31:0]
    };
  end

  // Wait for the next address after each slot, and after reset for the settings
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      address_wait_r <= 2'd3;
    end else if (load) begin
      address_wait_r <= 2'd2;
    end else if (address_wait_r != '0) begin
      address_wait_r <= address_wait_r - 1'b1;
    end
  end

  assign busy = aw_valid_r || w_valid_r;
  assign load = i_report_valid && !halted_r && !busy && inflight_push_ready &&
      (address_wait_r == '0);

  // Discard what is left once software clears enable after an error
  assign draining = halted_r && !i_enable && !busy && (outstanding_r == '0);
  assign drain_inflight = draining && inflight_valid;
  assign drain_report = draining && !inflight_valid && i_report_valid;
  assign o_report_ready = load || drain_report;

  // Register each accepted response before it is used. The response arrives late in the cycle
  // from the interconnect and would otherwise reach the 32-bit producer increment.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_valid_r <= 1'b0;
    end else begin
      b_valid_r <= m_axi_bvalid && b_ready_r;
    end
  end

  always_ff @(posedge i_clk) begin
    b_resp_r <= m_axi_bresp;
  end

  assign b_fire = b_valid_r;
  assign b_ok = b_fire && !halted_r && (b_resp_r == RESP_OKAY);
  assign b_error = b_fire && !halted_r && (b_resp_r != RESP_OKAY);
  assign inflight_pop = b_ok || drain_inflight;

  assign inflight_entry = '{
          has_ctx: i_report.has_ctx,
          ctx: i_report.ctx,
          status: i_report.status,
          latency: i_report.latency
      };

  pbd_fifo #(
      .WIDTH($bits(inflight_t)),
      .DEPTH(OUTSTANDING)
  ) u_inflight_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_valid(load),
      .o_ready(inflight_push_ready),
      .i_data (inflight_entry),
      .o_valid(inflight_valid),
      .i_ready(inflight_pop),
      .o_data (inflight_head),
      .o_count(inflight_count)
  );

  // Issue address and data of one report
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_valid_r <= 1'b0;
      w_valid_r <= 1'b0;
      w_last_r <= 1'b0;
      issue_index_r <= '0;
    end else begin
      if (load) begin
        aw_valid_r <= 1'b1;
        w_valid_r <= 1'b1;
        w_last_r <= 1'b0;
        issue_index_r <= issue_index_r + 1'b1;
      end else begin
        if (m_axi_awready) aw_valid_r <= 1'b0;
        if (w_valid_r && m_axi_wready) begin
          w_last_r  <= 1'b1;
          w_valid_r <= !w_last_r;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      aw_addr_r <= address_r;
      w_data_r  <= i_report.data[AXI_DATA_W-1:0];
      w_high_r  <= i_report.data[2*AXI_DATA_W-1:AXI_DATA_W];
    end else if (w_valid_r && m_axi_wready && !w_last_r) begin
      w_data_r <= w_high_r;
    end
  end

  // Drive the channels from their registers
  assign m_axi_awvalid = aw_valid_r;
  assign m_axi_awid = '0;
  assign m_axi_awaddr = aw_addr_r;
  assign m_axi_awlen = 8'd1;
  assign m_axi_awsize = 3'($clog2(AXI_DATA_W / 8));
  assign m_axi_awburst = 2'b01;
  assign m_axi_awlock = 1'b0;
  assign m_axi_awcache = 4'b0010;
  assign m_axi_awprot = 3'b000;
  assign m_axi_awqos = 4'd0;
  assign m_axi_wvalid = w_valid_r;
  assign m_axi_wdata = w_data_r;
  assign m_axi_wstrb = '1;
  assign m_axi_wlast = w_last_r;
  assign m_axi_bready = b_ready_r;

  // Publish in order, halt on the first error
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_ready_r <= 1'b0;
      outstanding_r <= '0;
      halted_r <= 1'b0;
      producer_r <= '0;
      release_valid_r <= 1'b0;
      error_r <= 1'b0;
      written_valid_r <= 1'b0;
      discarded_r <= 1'b0;
      idle_r <= 1'b0;
    end else begin
      b_ready_r <= 1'b1;
      outstanding_r <= outstanding_r + OUTSTANDING_W'(load) - OUTSTANDING_W'(b_fire);
      if (b_error) halted_r <= 1'b1;
      if (b_ok) producer_r <= producer_r + 1'b1;
      release_valid_r <= (inflight_pop && inflight_head.has_ctx) ||
          (drain_report && i_report.has_ctx);
      error_r <= b_error;
      written_valid_r <= b_ok;
      discarded_r <= drain_inflight || drain_report;
      idle_r <= !busy && (outstanding_r == '0) && !inflight_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (inflight_pop) begin
      release_r <= inflight_head.ctx;
      written_status_r <= inflight_head.status;
      written_latency_r <= inflight_head.latency;
    end else if (drain_report) begin
      release_r <= i_report.ctx;
    end
  end

  assign o_report_producer = producer_r;
  assign o_ctx_release_valid = release_valid_r;
  assign o_ctx_release = release_r;
  assign o_write_error = error_r;
  assign o_written_valid = written_valid_r;
  assign o_written_status = written_status_r;
  assign o_written_latency = written_latency_r;
  assign o_discarded = discarded_r;
  assign o_idle = idle_r;

`ifndef SYNTHESIS
  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      m_axi_awaddr
  ));

  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wlast
  ));

  a_response_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_fire |-> outstanding_r != '0);

  a_outstanding_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(outstanding_r) <= OUTSTANDING);

  a_response_has_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_ok |-> inflight_valid);

  a_no_write_after_halt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) halted_r |-> !load);
`endif

endmodule

// Descriptor ring fetch

module pbd_timeplan_fetch
  import pbd_pkg::*;
  import pbd_timeplan_pkg::*;
#(
    parameter int MAX_BURST_DESCRIPTORS = 8,
    parameter int FIFO_DEPTH = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic                  i_enable,
    input  logic                  i_time_valid,
    input  logic [AXI_ADDR_W-1:0] i_desc_base,
    input  logic [           4:0] i_desc_size_log2,
    input  logic [          31:0] i_desc_producer,
    output logic [          31:0] o_desc_consumer,
    input  logic [           4:0] i_report_size_log2,
    input  logic [          31:0] i_report_consumer,

    input logic [CTX_W:0] i_free_contexts,
    input logic           i_retire,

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

    output logic      o_desc_valid,
    input  logic      i_desc_ready,
    output desc_raw_t o_desc,

    output logic o_read_error,
    output logic o_idle
);

  localparam int COUNT_W = $clog2(MAX_BURST_DESCRIPTORS + 1);
  localparam int BEATS_W = CTX_W + 3;
  localparam int REFRESH_CYCLES = 4;
  localparam int FIFO_COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam logic [AXI_ADDR_W-1:0] DESC_ADDR_MASK = AXI_ADDR_W'(DESC_BYTES - 1);

  // Fetch state
  logic [31:0] fetch_index_r;
  logic [CTX_W:0] in_flight_r;
  logic [BEATS_W-1:0] beats_due_r;
  logic halted_r;
  logic [2:0] refresh_r;
  logic arvalid_r;
  logic [AXI_ADDR_W-1:0] araddr_r;
  logic [7:0] arlen_r;
  logic [COUNT_W-1:0] request_count_r;

  // Request size pipeline
  logic [31:0] ring_mask_r;
  logic [32:0] ring_size_r;
  logic [31:0] available_s1_r;
  logic [32:0] ring_left_s1_r;
  logic [36:0] offset_s1_r;
  logic [31:0] reports_used_s1_r;
  logic signed [CTX_W+1:0] context_credit_s1_r;
  logic [31:0] address_low_s2_r;
  logic address_carry_s2_r;
  logic [4:0] offset_high_s2_r;
  logic signed [33:0] report_credit_s2_r;
  logic [COUNT_W-1:0] available_s2_r;
  logic [COUNT_W-1:0] ring_left_s2_r;
  logic [COUNT_W-1:0] context_credit_s2_r;
  logic [AXI_ADDR_W-1:0] address_s3_r;
  logic [COUNT_W-1:0] report_credit_s3_r;
  logic [COUNT_W-1:0] page_left_s3_r;
  logic [COUNT_W-1:0] available_s3_r;
  logic [COUNT_W-1:0] ring_left_s3_r;
  logic [COUNT_W-1:0] context_credit_s3_r;
  logic [AXI_ADDR_W-1:0] address_s4_r;
  logic [COUNT_W-1:0] count_s4_r;

  // Read data
  logic beat_phase_r;
  logic [AXI_DATA_W-1:0] first_beat_r;
  logic [31:0] receive_index_r;
  logic rready_r;
  logic read_error_r;
  logic beat_taken;
  logic beat_error;
  logic push;
  logic fifo_ready;
  logic [FIFO_COUNT_W-1:0] fifo_count;
  logic [FIFO_COUNT_W-1:0] fifo_count_next;
  logic pop;
  logic ar_taken;
  logic issue;

  function automatic logic [COUNT_W-1:0] clamp(input logic [36:0] value);
    return (value >= 37'(MAX_BURST_DESCRIPTORS)) ? COUNT_W'(MAX_BURST_DESCRIPTORS) : COUNT_W'(value);
  endfunction

  function automatic logic [COUNT_W-1:0] smaller(input logic [COUNT_W-1:0] a,
                                                 input logic [COUNT_W-1:0] b);
    return (a < b) ? a : b;
  endfunction

  // Decode the ring geometry
  always_ff @(posedge i_clk) begin
    ring_mask_r <= (32'd1 << i_desc_size_log2) - 32'd1;
    ring_size_r <= 33'd1 << i_desc_size_log2;
  end

  // Size the next request from the ring, the contexts and the report slots
  always_ff @(posedge i_clk) begin
    logic [31:0] slot;
    slot = fetch_index_r & ring_mask_r;
    available_s1_r <= i_desc_producer - fetch_index_r;
    ring_left_s1_r <= ring_size_r - 33'(slot);
    offset_s1_r <= {slot, 5'b0};
    reports_used_s1_r <= fetch_index_r - i_report_consumer;
    context_credit_s1_r <= $signed({1'b0, i_free_contexts}) - $signed({1'b0, in_flight_r});
  end

  always_ff @(posedge i_clk) begin
    {address_carry_s2_r, address_low_s2_r} <= {1'b0, i_desc_base[31:0] & ~DESC_ADDR_MASK[31:0]}
        + {1'b0, offset_s1_r[31:0]};
    offset_high_s2_r <= offset_s1_r[36:32];
    report_credit_s2_r <= $signed(34'd1 << i_report_size_log2) - $signed({2'b0, reports_used_s1_r});
    available_s2_r <= clamp(37'(available_s1_r));
    ring_left_s2_r <= clamp(37'(ring_left_s1_r));
    context_credit_s2_r <= context_credit_s1_r[CTX_W+1] ? '0 : clamp(37'(context_credit_s1_r));
  end

  always_ff @(posedge i_clk) begin
    address_s3_r <= {
      i_desc_base[63:32] + 32'(offset_high_s2_r) + 32'(address_carry_s2_r), address_low_s2_r
    };
    report_credit_s3_r <= report_credit_s2_r[33] ? '0 : clamp(37'(report_credit_s2_r));
    page_left_s3_r <= clamp(37'(8'd128 - {1'b0, address_low_s2_r[11:5]}));
    available_s3_r <= available_s2_r;
    ring_left_s3_r <= ring_left_s2_r;
    context_credit_s3_r <= context_credit_s2_r;
  end

  always_ff @(posedge i_clk) begin
    address_s4_r <= address_s3_r;
    count_s4_r <= smaller(
        smaller(
            smaller(
                available_s3_r, ring_left_s3_r
            ),
            smaller(
                context_credit_s3_r, report_credit_s3_r)
        ),
        page_left_s3_r
    );
  end

  // Issue one read burst at a time on AR
  assign issue = !arvalid_r && refresh_r == '0 && i_enable && i_time_valid && !halted_r
      && count_s4_r != '0;
  assign ar_taken = arvalid_r && m_axi_arready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      // Hold requests until the sizing pipeline has refilled with post-reset values
      arvalid_r <= 1'b0;
      refresh_r <= 3'(REFRESH_CYCLES);
      fetch_index_r <= '0;
    end else begin
      if (issue) begin
        arvalid_r <= 1'b1;
      end else if (ar_taken) begin
        arvalid_r <= 1'b0;
      end
      if (ar_taken) begin
        refresh_r <= 3'(REFRESH_CYCLES);
        fetch_index_r <= fetch_index_r + 32'(request_count_r);
      end else if (refresh_r != '0) begin
        refresh_r <= refresh_r - 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      araddr_r <= address_s4_r;
      arlen_r <= 8'({count_s4_r, 1'b0} - 1'b1);
      request_count_r <= count_s4_r;
    end
  end

  assign m_axi_arvalid = arvalid_r;
  assign m_axi_arid = '0;
  assign m_axi_araddr = araddr_r;
  assign m_axi_arlen = arlen_r;
  assign m_axi_arsize = 3'd4;
  assign m_axi_arburst = 2'b01;
  assign m_axi_arlock = 1'b0;
  assign m_axi_arcache = 4'b0011;
  assign m_axi_arprot = 3'b000;
  assign m_axi_arqos = 4'd0;

  // Count descriptors in flight and beats still due
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_flight_r <= '0;
      beats_due_r <= '0;
    end else begin
      in_flight_r <= in_flight_r + (ar_taken ? (CTX_W + 1)'(request_count_r) : '0)
          - (CTX_W + 1)'(i_retire);
      beats_due_r <= beats_due_r + (ar_taken ? BEATS_W'({request_count_r, 1'b0}) : '0)
          - BEATS_W'(beat_taken);
    end
  end

  // Collect beat pairs, drop everything from the first error on
  assign beat_taken = m_axi_rvalid && rready_r;
  assign beat_error = (m_axi_rresp == 2'b10) || (m_axi_rresp == 2'b11);
  assign push = beat_taken && !halted_r && !beat_error && beat_phase_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_phase_r <= 1'b0;
      halted_r <= 1'b0;
      read_error_r <= 1'b0;
      receive_index_r <= '0;
    end else begin
      read_error_r <= beat_taken && !halted_r && beat_error;
      if (beat_taken && !halted_r) begin
        if (beat_error) begin
          halted_r <= 1'b1;
          beat_phase_r <= 1'b0;
        end else begin
          beat_phase_r <= !beat_phase_r;
          if (beat_phase_r) receive_index_r <= receive_index_r + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat_taken && !beat_phase_r) begin
      first_beat_r <= m_axi_rdata;
    end
  end

  pbd_fifo #(
      .WIDTH($bits(desc_raw_t)),
      .DEPTH(FIFO_DEPTH)
  ) u_desc_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_valid(push),
      .o_ready(fifo_ready),
      .i_data ({receive_index_r, m_axi_rdata, first_beat_r}),
      .o_valid(o_desc_valid),
      .i_ready(i_desc_ready),
      .o_data (o_desc),
      .o_count(fifo_count)
  );

  // Lower rready one cycle ahead of a full FIFO
  assign pop = o_desc_valid && i_desc_ready;
  assign fifo_count_next = fifo_count + FIFO_COUNT_W'(push) - FIFO_COUNT_W'(pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rready_r <= 1'b0;
    end else begin
      rready_r <= halted_r || (beat_taken && beat_error) || (32'(fifo_count_next) < FIFO_DEPTH);
    end
  end

  assign m_axi_rready = rready_r;
  assign o_desc_consumer = receive_index_r;
  assign o_read_error = read_error_r;
  assign o_idle = !arvalid_r && beats_due_r == '0 && !o_desc_valid && !beat_phase_r;

`ifndef SYNTHESIS
  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      m_axi_araddr
  ) && $stable(
      m_axi_arlen
  ));

  a_push_accepted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> fifo_ready);

  a_no_unexpected_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat_taken |-> beats_due_r != '0);

  a_contexts_cover_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !halted_r |-> in_flight_r <= i_free_contexts);

  a_single_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat_taken |-> m_axi_rid == '0);

  a_last_on_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    beat_taken && m_axi_rlast |-> beat_phase_r || halted_r || beat_error);
`endif

endmodule

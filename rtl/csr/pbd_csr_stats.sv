// Report and sample statistics

module pbd_csr_stats
  import pbd_pkg::*;
  import pbd_csr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic           i_report_valid,
    input status_e        i_report_status,
    input logic    [31:0] i_report_latency,
    input logic           i_report_discarded,
    input logic           i_sample_dropped,

    output logic [31:0] o_report_count[REPORT_COUNTERS],
    output logic [31:0] o_discarded,
    output logic [31:0] o_dropped,
    output logic [31:0] o_max_latency
);

  logic [31:0] report_count_r[REPORT_COUNTERS];
  logic [31:0] discarded_r;
  logic [31:0] dropped_r;
  logic [31:0] max_latency_r;

  // Count reports by status
  for (genvar status = 0; status < REPORT_COUNTERS; status++) begin : g_count
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        report_count_r[status] <= '0;
      end else if (i_report_valid && (32'(i_report_status) == status)) begin
        report_count_r[status] <= report_count_r[status] + 1'b1;
      end
    end

    assign o_report_count[status] = report_count_r[status];
  end

  // Count discards and drops, keep the largest latency
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      discarded_r <= '0;
      dropped_r <= '0;
      max_latency_r <= '0;
    end else begin
      if (i_report_discarded) discarded_r <= discarded_r + 1'b1;
      if (i_sample_dropped) dropped_r <= dropped_r + 1'b1;
      if (i_report_valid && (i_report_latency > max_latency_r)) begin
        max_latency_r <= i_report_latency;
      end
    end
  end

  assign o_discarded = discarded_r;
  assign o_dropped = dropped_r;
  assign o_max_latency = max_latency_r;

endmodule

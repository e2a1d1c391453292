// Test plan cover points seen at the output order unit

module pbd_burst_cover
  import pbd_pkg::*;
  import pbd_output_pkg::*;
(
    input logic          i_clk,
    input logic          i_rst_n,
    input logic          i_burst_valid,
    input burst_t        i_burst,
    input logic          o_report_valid,
    input logic          i_report_ready,
    input report_entry_t o_report
);

  logic report_out;
  logic [CTX_W:0] in_flight_r;

  assign report_out = o_report_valid && i_report_ready;

  // Count accepted bursts whose report has not left
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_flight_r <= '0;
    end else begin
      in_flight_r <= in_flight_r + (CTX_W + 1)'(i_burst_valid) -
          (CTX_W + 1)'(report_out && o_report.has_ctx);
    end
  end

  // Code parameters
  c_zc_8 :
  cover property (@(posedge i_clk) i_burst_valid && i_burst.code.zc == 8'd8);
  c_zc_192 :
  cover property (@(posedge i_clk) i_burst_valid && i_burst.code.zc == 8'd192);
  c_repetition :
  cover property (@(posedge i_clk) i_burst_valid && 32'(i_burst.code.e_bits) > 32'(i_burst.code.ncb));

  // Unique word lengths and modulations
  c_uw_32 :
  cover property (@(posedge i_clk) i_burst_valid && i_burst.uw_length == 8'd32);
  c_uw_128 :
  cover property (@(posedge i_clk) i_burst_valid && i_burst.uw_length == 8'd128);
  c_qpsk :
  cover property (@(posedge i_clk) i_burst_valid && i_burst.modulation == MOD_QPSK);
  c_8psk :
  cover property (@(posedge i_clk) i_burst_valid && i_burst.modulation == MOD_8PSK);
  c_16apsk :
  cover property (@(posedge i_clk) i_burst_valid && i_burst.modulation == MOD_16APSK);

  // Every carrier
  c_carrier_0 :
  cover property (@(posedge i_clk) i_burst_valid && i_burst.carrier == 3'd0);
  c_carrier_1 :
  cover property (@(posedge i_clk) i_burst_valid && i_burst.carrier == 3'd1);
  c_carrier_2 :
  cover property (@(posedge i_clk) i_burst_valid && i_burst.carrier == 3'd2);
  c_carrier_3 :
  cover property (@(posedge i_clk) i_burst_valid && i_burst.carrier == 3'd3);
  c_carrier_4 :
  cover property (@(posedge i_clk) i_burst_valid && i_burst.carrier == 3'd4);
  c_carrier_5 :
  cover property (@(posedge i_clk) i_burst_valid && i_burst.carrier == 3'd5);
  c_carrier_6 :
  cover property (@(posedge i_clk) i_burst_valid && i_burst.carrier == 3'd6);
  c_carrier_7 :
  cover property (@(posedge i_clk) i_burst_valid && i_burst.carrier == 3'd7);

  // Bursts in flight at once
  c_16_in_flight :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) in_flight_r >= 6'd16);

  // Every report status
  c_status_crc_pass :
  cover property (@(posedge i_clk) report_out && o_report.status == STATUS_CRC_PASS);
  c_status_crc_fail :
  cover property (@(posedge i_clk) report_out && o_report.status == STATUS_CRC_FAIL);
  c_status_no_detect :
  cover property (@(posedge i_clk) report_out && o_report.status == STATUS_NO_DETECT);
  c_status_over_capacity :
  cover property (@(posedge i_clk) report_out && o_report.status == STATUS_OVER_CAPACITY);
  c_status_overrun :
  cover property (@(posedge i_clk) report_out && o_report.status == STATUS_OVERRUN);
  c_status_invalid :
  cover property (@(posedge i_clk) report_out && o_report.status == STATUS_INVALID);
  c_status_late :
  cover property (@(posedge i_clk) report_out && o_report.status == STATUS_LATE);
  c_status_overlap :
  cover property (@(posedge i_clk) report_out && o_report.status == STATUS_OVERLAP);
  c_status_rate_ack :
  cover property (@(posedge i_clk) report_out && o_report.status == STATUS_RATE_ACK);

endmodule

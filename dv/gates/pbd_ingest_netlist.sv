// Ingest netlist with the RTL ports

module pbd_ingest
  import pbd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_enable,
    input logic [31:0] i_frame_period,

    input  logic                      s_axis_sample_tvalid,
    output logic                      s_axis_sample_tready,
    input  logic [    2*SAMPLE_W-1:0] s_axis_sample_tdata,
    input  logic [     CARRIER_W-1:0] s_axis_sample_tid,
    input  logic [SAMPLE_TUSER_W-1:0] s_axis_sample_tuser,
    input  logic                      i_port_idle,

    input logic [TIME_W-1:0] i_sample_count,
    input logic              i_frame_pulse,

    input  logic         i_rate_valid,
    output logic         o_rate_ready,
    input  rate_change_t i_rate,

    output logic            o_sample_valid,
    input  logic            i_sample_ready,
    output stamped_sample_t o_sample,

    output time_t o_stream_time    [NUM_CARRIERS],
    output logic  o_time_valid,
    output time_t o_frame_reference,
    output logic  o_frame_mismatch,
    output logic  o_sample_dropped,
    output logic  o_idle,
    output logic  o_anchored,

    output logic [3:0] o_debug_carrier[NUM_CARRIERS],
    output logic [7:0] o_debug_state
);

  // The netlist packs each unpacked array with element 0 in the top bits
  logic [NUM_CARRIERS*$bits(time_t)-1:0] stream_time;
  logic [NUM_CARRIERS*4-1:0] debug_carrier;

  for (genvar carrier = 0; carrier < NUM_CARRIERS; carrier++) begin : g_carrier
    localparam int BIT = NUM_CARRIERS - 1 - carrier;
    assign o_stream_time[carrier]   = stream_time[BIT*$bits(time_t)+:$bits(time_t)];
    assign o_debug_carrier[carrier] = debug_carrier[BIT*4+:4];
  end

  pbd_ingest_netlist netlist (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_enable            (i_enable),
      .i_frame_period      (i_frame_period),
      .s_axis_sample_tvalid(s_axis_sample_tvalid),
      .s_axis_sample_tready(s_axis_sample_tready),
      .s_axis_sample_tdata (s_axis_sample_tdata),
      .s_axis_sample_tid   (s_axis_sample_tid),
      .s_axis_sample_tuser (s_axis_sample_tuser),
      .i_port_idle         (i_port_idle),
      .i_sample_count      (i_sample_count),
      .i_frame_pulse       (i_frame_pulse),
      .i_rate_valid        (i_rate_valid),
      .o_rate_ready        (o_rate_ready),
      .i_rate              (i_rate),
      .o_sample_valid      (o_sample_valid),
      .i_sample_ready      (i_sample_ready),
      .o_sample            (o_sample),
      .o_stream_time       (stream_time),
      .o_time_valid        (o_time_valid),
      .o_frame_reference   (o_frame_reference),
      .o_frame_mismatch    (o_frame_mismatch),
      .o_sample_dropped    (o_sample_dropped),
      .o_idle              (o_idle),
      .o_anchored          (o_anchored),
      .o_debug_carrier     (debug_carrier),
      .o_debug_state       (o_debug_state)
  );

endmodule

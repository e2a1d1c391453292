// Payload streamer

module pbd_output_stream
  import pbd_pkg::*;
  import pbd_output_pkg::*;
#(
    parameter int BEAT_DEPTH = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic        i_job_valid,
    output logic        o_job_ready,
    input  stream_job_t i_job,

    output logic                      o_read,
    output logic [PAYLOAD_ADDR_W-1:0] o_read_address,
    input  logic [PAYLOAD_WORD_W-1:0] i_read_data,

    output logic                       m_axis_payload_tvalid,
    input  logic                       m_axis_payload_tready,
    output logic [               63:0] m_axis_payload_tdata,
    output logic [                7:0] m_axis_payload_tkeep,
    output logic                       m_axis_payload_tlast,
    output logic [      CARRIER_W-1:0] m_axis_payload_tid,
    output logic [PAYLOAD_TUSER_W-1:0] m_axis_payload_tuser,

    output logic    o_release_valid,
    output paybuf_t o_release,

    output logic o_idle
);

  localparam int BYTES_W = KPRIME_W - 2;
  localparam int BIT_INDEX_W = $clog2(PAYLOAD_WORD_W);

  typedef struct packed {
    logic [63:0] data;
    logic [7:0] keep;
    logic last;
    carrier_t carrier;
    logic [PAYLOAD_TUSER_W-1:0] user;
  } beat_t;

  // Packet in progress
  logic active_r;
  // The length is decoded into word and byte counts at the start
  /* verilator lint_off UNUSEDSIGNAL */
  stream_job_t job_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [PAYLOAD_WORD_INDEX_W-1:0] word_r;
  logic [PAYLOAD_WORD_INDEX_W-1:0] last_word_r;
  logic [BIT_INDEX_W:0] last_bits_r;
  logic [3:0] last_keep_r;
  logic [BYTES_W-1:0] bytes;
  logic issue;
  logic issue_last;

  // Read return and beat queue
  logic read_valid_r;
  logic read_last_r;
  logic [BIT_INDEX_W:0] read_bits_r;
  logic [3:0] read_keep_r;
  carrier_t read_carrier_r;
  logic [PAYLOAD_TUSER_W-1:0] read_user_r;
  beat_t beat;
  logic beat_valid;
  logic beat_pop;
  beat_t beat_head;
  logic [$clog2(BEAT_DEPTH+1)-1:0] beat_count;
  // The queue is never full when a read returns, so its ready is only checked by assertion
  /* verilator lint_off UNUSEDSIGNAL */
  logic beat_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // Output register
  logic out_valid_r;
  beat_t out_r;
  logic release_valid_r;
  paybuf_t release_r;
  logic idle_r;

  assign bytes = BYTES_W'((32'(i_job.payload_bits) + 7) >> 3);
  assign o_job_ready = !active_r;

  // Issue one read a cycle while the beat queue has room
  assign issue = active_r && (32'(beat_count) + 32'(read_valid_r) < BEAT_DEPTH);
  assign issue_last = issue && (word_r == last_word_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      release_valid_r <= 1'b0;
    end else begin
      if (i_job_valid && o_job_ready) begin
        active_r <= 1'b1;
      end else if (issue_last) begin
        active_r <= 1'b0;
      end
      release_valid_r <= issue_last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_job_valid && o_job_ready) begin
      job_r <= i_job;
      word_r <= '0;
      last_word_r <= PAYLOAD_WORD_INDEX_W'((32'(i_job.payload_bits) - 1) >> BIT_INDEX_W);
      last_bits_r <= (BIT_INDEX_W + 1)'(((32'(i_job.payload_bits) - 1) & (PAYLOAD_WORD_W - 1)) + 1);
      last_keep_r <= 4'(((32'(bytes) - 1) & 7) + 1);
    end else if (issue) begin
      word_r <= word_r + 1'b1;
    end
    if (issue_last) begin
      release_r <= job_r.payload_buffer;
    end
  end

  assign o_read = issue;
  assign o_read_address = {job_r.payload_buffer, word_r};
  assign o_release_valid = release_valid_r;
  assign o_release = release_r;

  // Carry the beat attributes beside the read
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_valid_r <= 1'b0;
    end else begin
      read_valid_r <= issue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      read_last_r <= issue_last;
      read_bits_r <= issue_last ? last_bits_r : (BIT_INDEX_W + 1)'(PAYLOAD_WORD_W);
      read_keep_r <= issue_last ? last_keep_r : 4'd8;
      read_carrier_r <= job_r.carrier;
      read_user_r <= {job_r.seq_number, job_r.tag};
    end
  end

  // Put a_0 in bit 7 of byte 0 and clear bits past the payload
  always_comb begin
    beat = '0;
    for (int index = 0; index < PAYLOAD_WORD_W; index++) begin
      int byte_index;
      int bit_index;
      byte_index = index >> 3;
      bit_index = index & 7;
      beat.data[8*byte_index+7-bit_index] = i_read_data[index] && (index < 32'(read_bits_r));
    end
    for (int index = 0; index < 8; index++) begin
      beat.keep[index] = index < 32'(read_keep_r);
    end
    beat.last = read_last_r;
    beat.carrier = read_carrier_r;
    beat.user = read_user_r;
  end

  pbd_fifo #(
      .WIDTH($bits(beat_t)),
      .DEPTH(BEAT_DEPTH)
  ) u_beat_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_valid(read_valid_r),
      .o_ready(beat_ready),
      .i_data (beat),
      .o_valid(beat_valid),
      .i_ready(beat_pop),
      .o_data (beat_head),
      .o_count(beat_count)
  );

  // Drive the stream from a register
  assign beat_pop = beat_valid && (!out_valid_r || m_axis_payload_tready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else if (beat_pop) begin
      out_valid_r <= 1'b1;
    end else if (m_axis_payload_tready) begin
      out_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat_pop) out_r <= beat_head;
  end

  assign m_axis_payload_tvalid = out_valid_r;
  assign m_axis_payload_tdata = out_r.data;
  assign m_axis_payload_tkeep = out_r.keep;
  assign m_axis_payload_tlast = out_r.last;
  assign m_axis_payload_tid = out_r.carrier;
  assign m_axis_payload_tuser = out_r.user;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      idle_r <= 1'b0;
    end else begin
      idle_r <= !active_r && !read_valid_r && !beat_valid && !out_valid_r;
    end
  end

  assign o_idle = idle_r;

`ifndef SYNTHESIS
  a_beat_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_valid_r |-> beat_ready);

  a_stream_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    m_axis_payload_tvalid && !m_axis_payload_tready |=>
      m_axis_payload_tvalid && $stable(
      m_axis_payload_tdata
  ) && $stable(
      m_axis_payload_tkeep
  ) && $stable(
      m_axis_payload_tlast
  ) && $stable(
      m_axis_payload_tuser
  ));

  a_keep_contiguous :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    m_axis_payload_tvalid |-> ((m_axis_payload_tkeep + 8'd1) & m_axis_payload_tkeep) == 8'd0);
`endif

endmodule

// Ping-pong symbol buffer readout and rotation

module pbd_track_readout
  import pbd_pkg::*;
  import pbd_symdp_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Buffer writes from the input stage
    input logic                   i_write,
    input logic      [RING_W-1:0] i_write_address,
    input buffered_t              i_write_data,

    // Segments ready to rotate
    input  logic                i_readout_valid,
    output logic                o_readout_ready,
    input  readout_t            i_readout,
    input  logic     [     7:0] i_dd_gain,
    output logic     [RING_W:0] o_read_pointer,

    // Symbols toward the demapper
    output logic         o_symbol_valid,
    input  logic         i_symbol_ready,
    output symbol_beat_t o_symbol,
    output logic         o_busy
);

  localparam int DEPTH = 1 << RING_W;
  localparam int OUTPUT_DEPTH = 32;
  localparam int COUNT_W = $clog2(OUTPUT_DEPTH + 1);
  localparam int BEAT_W = $bits(symbol_beat_t);

  // Tag carried with each read
  typedef struct packed {
    ctx_t ctx;
    symbol_kind_e kind;
    logic chunk_last;
    logic burst_last;
    logic first;
    logic refine;
  } rotate_tag_t;

  logic active_r;
  // The start address is only checked by an assertion
  /* verilator lint_off UNUSEDSIGNAL */
  readout_t job_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [HALF_INDEX_W:0] index_r;
  logic [RING_W:0] pointer_r;
  logic [PHASE_W-1:0] phase_r;
  logic read;
  logic [1:0] read_d_r;
  logic [PHASE_W-1:0] phase_d_r[2];
  ctx_t ctx_d_r[2];
  logic first_d_r[2];
  logic refine_d_r[2];
  logic beat_first_r;
  logic beat_refine_r;
  logic refined_valid;
  symbol_beat_t refined_beat;
  logic [$bits(buffered_t)-1:0] read_data;
  buffered_t read_entry;
  rotate_tag_t rotate_tag;
  logic rotated_valid;
  logic signed [SYMBOL_W+1:0] rotated_real;
  logic signed [SYMBOL_W+1:0] rotated_imag;
  rotate_tag_t rotated_tag;
  logic beat_valid_r;
  symbol_beat_t beat_r;
  logic [COUNT_W-1:0] in_flight_r;
  logic [COUNT_W-1:0] queue_count;
  logic queue_ready;
  logic queue_valid;
  logic [BEAT_W-1:0] queue_data;
  logic out_ready;
  logic last_read;

  pbd_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH($bits(buffered_t))
  ) u_buffer (
      .i_clk          (i_clk),
      .i_write        (i_write),
      .i_write_address(i_write_address),
      .i_write_data   (i_write_data),
      .i_read         (read),
      .i_read_address (pointer_r[RING_W-1:0]),
      .o_read_data    (read_data)
  );

  // Step through the segment with credit for the output queue
  assign read = active_r && ((32'(in_flight_r) + 32'(queue_count)) < OUTPUT_DEPTH - 1);
  assign last_read = read && (index_r + 1'b1 == job_r.count);
  assign o_readout_ready = !active_r || last_read;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pointer_r <= '0;
    end else if (read) begin
      pointer_r <= pointer_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
    end else if (i_readout_valid && o_readout_ready) begin
      active_r <= 1'b1;
    end else if (last_read) begin
      active_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_readout_valid && o_readout_ready) begin
      job_r   <= i_readout;
      index_r <= '0;
      phase_r <= i_readout.phase_first;
    end else if (read) begin
      index_r <= index_r + 1'b1;
      phase_r <= phase_r + job_r.phase_step;
    end
  end

  // Align the phase with the buffer output
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_d_r <= '0;
    end else begin
      read_d_r <= {read_d_r[0], read};
    end
    phase_d_r[0] <= phase_r;
    phase_d_r[1] <= phase_d_r[0];
    ctx_d_r[0] <= job_r.ctx;
    ctx_d_r[1] <= ctx_d_r[0];
    first_d_r[0] <= index_r == '0;
    first_d_r[1] <= first_d_r[0];
    refine_d_r[0] <= job_r.refine;
    refine_d_r[1] <= refine_d_r[0];
  end

  assign read_entry = buffered_t'(read_data);

  always_comb begin
    rotate_tag.ctx        = ctx_d_r[1];
    rotate_tag.kind       = read_entry.kind;
    rotate_tag.chunk_last = read_entry.chunk_last;
    rotate_tag.first      = first_d_r[1];
    rotate_tag.refine     = refine_d_r[1];
    rotate_tag.burst_last = read_entry.burst_last;
  end

  pbd_symdp_rotate #(
      .IN_W (SYMBOL_W),
      .TAG_W($bits(rotate_tag_t))
  ) u_rotate (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_valid(read_d_r[1]),
      .i_real (read_entry.symbol.i),
      .i_imag (read_entry.symbol.q),
      .i_phase(phase_d_r[1]),
      .i_tag  (rotate_tag),
      .o_valid(rotated_valid),
      .o_real (rotated_real),
      .o_imag (rotated_imag),
      .o_tag  (rotated_tag)
  );

  // Saturate and queue
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_valid_r <= 1'b0;
    end else begin
      beat_valid_r <= rotated_valid;
    end
    beat_r.ctx        <= rotated_tag.ctx;
    beat_r.kind       <= rotated_tag.kind;
    beat_r.symbol.i   <= saturate_symbol(40'(rotated_real));
    beat_r.symbol.q   <= saturate_symbol(40'(rotated_imag));
    beat_r.half       <= '0;
    beat_r.chunk_last <= rotated_tag.chunk_last;
    beat_r.burst_last <= rotated_tag.burst_last;
    beat_first_r      <= rotated_tag.first;
    beat_refine_r     <= rotated_tag.refine;
  end

  // Refine the phase of 16APSK data
  pbd_track_dd u_dd (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (beat_valid_r),
      .i_beat  (beat_r),
      .i_first (beat_first_r),
      .i_refine(beat_refine_r),
      .i_gain  (i_dd_gain),
      .o_valid (refined_valid),
      .o_beat  (refined_beat)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_flight_r <= '0;
    end else begin
      in_flight_r <= in_flight_r + COUNT_W'(read) - COUNT_W'(refined_valid);
    end
  end

  pbd_fifo #(
      .WIDTH(BEAT_W),
      .DEPTH(OUTPUT_DEPTH)
  ) u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_valid(refined_valid),
      .o_ready(queue_ready),
      .i_data (refined_beat),
      .o_valid(queue_valid),
      .i_ready(out_ready),
      .o_data (queue_data),
      .o_count(queue_count)
  );

  pbd_symdp_outreg #(
      .WIDTH(BEAT_W)
  ) u_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(queue_valid),
      .o_ready(out_ready),
      .i_data (queue_data),
      .o_valid(o_symbol_valid),
      .i_ready(i_symbol_ready),
      .o_data (o_symbol)
  );

  assign o_read_pointer = pointer_r;
  assign o_busy         = active_r || (in_flight_r != '0) || queue_valid || o_symbol_valid;

`ifndef SYNTHESIS
  a_segments_in_ring_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_readout_valid && o_readout_ready |-> i_readout.start == pointer_r[RING_W-1:0] + RING_W'(read));

  a_no_queue_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) refined_valid |-> queue_ready);

  a_symbol_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_symbol_valid && !i_symbol_ready |=> o_symbol_valid && $stable(
      o_symbol
  ));
`endif

endmodule

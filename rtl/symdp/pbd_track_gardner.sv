// Gardner timing detector and loop filter

module pbd_track_gardner
  import pbd_pkg::*;
  import pbd_symdp_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Accepted symbols
    input  logic                         i_valid,
    input  symbol_t                      i_symbol,
    input  symbol_t                      i_half,
    input  logic                         i_first,
    input  logic                         i_last,
    input  ctx_t                         i_ctx,
    input  logic    [     SEGMENT_W-1:0] i_segment,
    input  logic    [               7:0] i_pilot_blocks,
    input  logic    [TIMING_DELAY_W-1:0] i_delay,
    input  logic    [               7:0] i_gain,
    output logic                         o_room,

    // Corrections toward the datapath
    output logic           o_timing_valid,
    input  logic           i_timing_ready,
    output timing_update_t o_timing
);

  localparam int DIFF_W = SYMBOL_W + 1;
  localparam int PRODUCT_W = DIFF_W + SYMBOL_W;
  localparam int ACC_W = 32;
  localparam int LOOP_W = ACC_W + 9;
  localparam int FIFO_DEPTH = 4;
  localparam int LATENCY = 8;

  // Side data through the pipeline
  typedef struct packed {
    logic first;
    logic last;
    ctx_t ctx;
    logic [SEGMENT_W-1:0] segment;
    logic [7:0] pilot_blocks;
    logic [TIMING_DELAY_W-1:0] delay;
  } side_t;

  logic [LATENCY-1:0] valid_r;
  side_t side_r[LATENCY];
  symbol_t previous_r;
  logic signed [DIFF_W-1:0] diff_real_r, diff_imag_r;
  logic signed [SYMBOL_W-1:0] half_real_r, half_imag_r;
  logic signed [PRODUCT_W-1:0] product_real, product_imag;
  logic signed [ACC_W-1:0] error_r;
  logic signed [ACC_W-1:0] total_r;
  logic signed [LOOP_W-1:0] loop_product;
  logic push_r;
  timing_update_t update_r;
  logic [2:0] pending_r;
  logic fifo_ready;
  logic fifo_valid;
  logic [$bits(timing_update_t)-1:0] fifo_data;
  logic [$clog2(FIFO_DEPTH+1)-1:0] fifo_count;
  logic out_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[LATENCY-2:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    side_r[0] <= '{
        first: i_first,
        last: i_last,
        ctx: i_ctx,
        segment: i_segment,
        pilot_blocks: i_pilot_blocks,
        delay: i_delay
    };
    for (int stage = 1; stage < LATENCY; stage++) begin
      side_r[stage] <= side_r[stage-1];
    end
  end

  // Difference of consecutive symbols
  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      previous_r <= i_symbol;
    end
    diff_real_r <= DIFF_W'(i_symbol.i) - DIFF_W'(previous_r.i);
    diff_imag_r <= DIFF_W'(i_symbol.q) - DIFF_W'(previous_r.q);
    half_real_r <= i_half.i;
    half_imag_r <= i_half.q;
  end

  pbd_symdp_mult #(
      .A_W(DIFF_W),
      .B_W(SYMBOL_W)
  ) u_real (
      .i_clk    (i_clk),
      .i_a      (diff_real_r),
      .i_b      (half_real_r),
      .o_product(product_real)
  );

  pbd_symdp_mult #(
      .A_W(DIFF_W),
      .B_W(SYMBOL_W)
  ) u_imag (
      .i_clk    (i_clk),
      .i_a      (diff_imag_r),
      .i_b      (half_imag_r),
      .o_product(product_imag)
  );

  // Sum the errors of the pairs inside the segment
  always_ff @(posedge i_clk) begin
    logic signed [PRODUCT_W:0] sum;
    sum = (PRODUCT_W + 1)'(product_real) + (PRODUCT_W + 1)'(product_imag);
    error_r <= ACC_W'(sum >>> 12);
  end

  always_ff @(posedge i_clk) begin
    if (valid_r[3]) begin
      if (side_r[3].first) begin
        total_r <= '0;
      end else begin
        total_r <= total_r + error_r;
      end
    end
  end

  // Scale the segment error into a step
  pbd_symdp_mult #(
      .A_W(ACC_W),
      .B_W(9)
  ) u_loop (
      .i_clk    (i_clk),
      .i_a      (total_r),
      .i_b      ($signed({1'b0, i_gain})),
      .o_product(loop_product)
  );

  always_ff @(posedge i_clk) begin
    logic signed [LOOP_W-1:0] scaled;
    logic [SEGMENT_W:0] target;
    scaled = -(loop_product >>> GARDNER_SHIFT);
    target = (SEGMENT_W + 1)'(side_r[6].segment) + (SEGMENT_W + 1)'(side_r[6].delay);
    update_r.ctx    <= side_r[6].ctx;
    update_r.period <= target[7:0];
    if (scaled > LOOP_W'(32767)) begin
      update_r.step <= 16'sd32767;
    end else if (scaled < -LOOP_W'(32768)) begin
      update_r.step <= -16'sd32768;
    end else begin
      update_r.step <= scaled[STEP_W-1:0];
    end
    if (!i_rst_n) begin
      push_r <= 1'b0;
    end else begin
      push_r <= valid_r[6] && side_r[6].last && (target <= (SEGMENT_W + 1)'(side_r[6].pilot_blocks));
    end
  end

  // Count segment ends still on their way to the queue
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= '0;
    end else begin
      pending_r <= pending_r + 3'(i_valid && i_last) - 3'(valid_r[7] && side_r[7].last);
    end
  end

  assign o_room = (32'(fifo_count) + 32'(pending_r)) < FIFO_DEPTH - 1;

  pbd_fifo #(
      .WIDTH($bits(timing_update_t)),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_valid(push_r),
      .o_ready(fifo_ready),
      .i_data (update_r),
      .o_valid(fifo_valid),
      .i_ready(out_ready),
      .o_data (fifo_data),
      .o_count(fifo_count)
  );

  pbd_symdp_outreg #(
      .WIDTH($bits(timing_update_t))
  ) u_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(fifo_valid),
      .o_ready(out_ready),
      .i_data (fifo_data),
      .o_valid(o_timing_valid),
      .i_ready(i_timing_ready),
      .o_data (o_timing)
  );

`ifndef SYNTHESIS
  a_no_fifo_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push_r |-> fifo_ready);
`endif

endmodule

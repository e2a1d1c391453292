// Complex rotation by a table phase

module pbd_symdp_rotate
  import pbd_symdp_pkg::*;
#(
    parameter int IN_W = 12,
    parameter int TAG_W = 1,
    localparam int OUT_W = IN_W + 2,
    localparam int PRODUCT_W = IN_W + TRIG_W
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_flush,
    input  logic                      i_valid,
    input  logic signed [   IN_W-1:0] i_real,
    input  logic signed [   IN_W-1:0] i_imag,
    input  logic        [PHASE_W-1:0] i_phase,
    input  logic        [  TAG_W-1:0] i_tag,
    output logic                      o_valid,
    output logic signed [  OUT_W-1:0] o_real,
    output logic signed [  OUT_W-1:0] o_imag,
    output logic        [  TAG_W-1:0] o_tag
);

  localparam int LATENCY = 6;
  localparam int ROUND = 1 << (TRIG_SHIFT - 1);

  logic [LATENCY-1:0] valid_r;
  logic [TAG_W-1:0] tag_r[LATENCY];
  logic signed [IN_W-1:0] real_r[2];
  logic signed [IN_W-1:0] imag_r[2];
  logic [TRIG_INDEX_W-1:0] index_r;
  logic signed [TRIG_W-1:0] cos_r;
  logic signed [TRIG_W-1:0] sin_r;
  logic signed [PRODUCT_W-1:0] real_cos;
  logic signed [PRODUCT_W-1:0] imag_sin;
  logic signed [PRODUCT_W-1:0] imag_cos;
  logic signed [PRODUCT_W-1:0] real_sin;
  logic signed [PRODUCT_W:0] real_sum_r;
  logic signed [PRODUCT_W:0] imag_sum_r;
  logic signed [OUT_W-1:0] real_out_r;
  logic signed [OUT_W-1:0] imag_out_r;

  // Track valid through the stages
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[LATENCY-2:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    tag_r[0] <= i_tag;
    for (int stage = 1; stage < LATENCY; stage++) begin
      tag_r[stage] <= tag_r[stage-1];
    end
  end

  // Round the phase to a table index
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the top bits of the rounded phase and sums are kept
  always_ff @(posedge i_clk) begin
    logic [PHASE_W-1:0] rounded;
    rounded = i_phase + PHASE_W'(ROUND);
    index_r   <= rounded[PHASE_W-1-:TRIG_INDEX_W];
    real_r[0] <= i_real;
    imag_r[0] <= i_imag;
  end

  // Look up cosine and sine by quadrant
  always_ff @(posedge i_clk) begin
    logic [7:0] offset;
    logic signed [TRIG_W-1:0] near;
    logic signed [TRIG_W-1:0] far;
    offset = index_r[7:0];
    near = QUARTER_TABLE[{1'b0, offset}];
    far = QUARTER_TABLE[9'd256-{1'b0, offset}];
    case (index_r[TRIG_INDEX_W-1-:2])
      2'd0: begin
        cos_r <= near;
        sin_r <= far;
      end
      2'd1: begin
        cos_r <= -far;
        sin_r <= near;
      end
      2'd2: begin
        cos_r <= -near;
        sin_r <= -far;
      end
      default: begin
        cos_r <= far;
        sin_r <= -near;
      end
    endcase
    real_r[1] <= real_r[0];
    imag_r[1] <= imag_r[0];
  end

  // Multiply
  pbd_symdp_mult #(
      .A_W(IN_W),
      .B_W(TRIG_W)
  ) u_real_cos (
      .i_clk    (i_clk),
      .i_a      (real_r[1]),
      .i_b      (cos_r),
      .o_product(real_cos)
  );

  pbd_symdp_mult #(
      .A_W(IN_W),
      .B_W(TRIG_W)
  ) u_imag_sin (
      .i_clk    (i_clk),
      .i_a      (imag_r[1]),
      .i_b      (sin_r),
      .o_product(imag_sin)
  );

  pbd_symdp_mult #(
      .A_W(IN_W),
      .B_W(TRIG_W)
  ) u_imag_cos (
      .i_clk    (i_clk),
      .i_a      (imag_r[1]),
      .i_b      (cos_r),
      .o_product(imag_cos)
  );

  pbd_symdp_mult #(
      .A_W(IN_W),
      .B_W(TRIG_W)
  ) u_real_sin (
      .i_clk    (i_clk),
      .i_a      (real_r[1]),
      .i_b      (sin_r),
      .o_product(real_sin)
  );

  // Combine the products
  always_ff @(posedge i_clk) begin
    real_sum_r <= (PRODUCT_W + 1)'(real_cos) + (PRODUCT_W + 1)'(imag_sin);
    imag_sum_r <= (PRODUCT_W + 1)'(imag_cos) - (PRODUCT_W + 1)'(real_sin);
  end

  // Round back to sample units
  always_ff @(posedge i_clk) begin
    logic signed [PRODUCT_W:0] real_rounded;
    logic signed [PRODUCT_W:0] imag_rounded;
    real_rounded = (real_sum_r + (PRODUCT_W + 1)'(ROUND)) >>> TRIG_SHIFT;
    imag_rounded = (imag_sum_r + (PRODUCT_W + 1)'(ROUND)) >>> TRIG_SHIFT;
    real_out_r <= real_rounded[OUT_W-1:0];
    imag_out_r <= imag_rounded[OUT_W-1:0];
  end
  /* verilator lint_on UNUSEDSIGNAL */

  assign o_valid = valid_r[LATENCY-1];
  assign o_real  = real_out_r;
  assign o_imag  = imag_out_r;
  assign o_tag   = tag_r[LATENCY-1];

endmodule

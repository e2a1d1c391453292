// Frame start from an anchor

module pbd_ingest_frame_start
  import pbd_pkg::*;
#(
    parameter int STEP_W = FRAME_NUMBER_W + 1
) (
    input logic i_clk,

    input logic signed [STEP_W-1:0] i_step,
    input time_t                    i_base,
    input logic        [      31:0] i_period,

    output time_t o_start
);

  localparam int PARTIAL_W = STEP_W + 17;
  localparam int PRODUCT_W = STEP_W + 33;

  // Multiply the step by both halves of the period, two register stages
  logic signed [PARTIAL_W-1:0] low_r[2];
  logic signed [PARTIAL_W-1:0] high_r[2];
  time_t base_r[4];

  always_ff @(posedge i_clk) begin
    low_r[0]  <= i_step * $signed({1'b0, i_period[15:0]});
    high_r[0] <= i_step * $signed({1'b0, i_period[31:16]});
    low_r[1]  <= low_r[0];
    high_r[1] <= high_r[0];
    base_r[0] <= i_base;
    for (int s = 1; s < 4; s++) begin
      base_r[s] <= base_r[s-1];
    end
  end

  // Sum the partial products
  logic signed [PRODUCT_W-1:0] product_r;

  always_ff @(posedge i_clk) begin
    product_r[15:0] <= low_r[1][15:0];
    product_r[PRODUCT_W-1:16] <= (PRODUCT_W - 16)'(low_r[1] >>> 16) + (PRODUCT_W - 16)'(high_r[1]);
  end

  // Add the base in two halves
  logic [32:0] low_sum_r;
  logic signed [PRODUCT_W-33:0] product_high_r;
  time_t start_r;

  always_ff @(posedge i_clk) begin
    low_sum_r <= {1'b0, base_r[2][31:0]} + {1'b0, product_r[31:0]};
    product_high_r <= product_r[PRODUCT_W-1:32];
    start_r[31:0] <= low_sum_r[31:0];
    start_r[63:32] <= base_r[3][63:32] + 32'(product_high_r) + 32'(low_sum_r[32]);
  end

  assign o_start = start_r;

endmodule

// Two-stage split multiplier

module pbd_demap_multiply #(
    parameter  int A_W   = 16,
    parameter  int B_W   = 16,
    parameter  int LOW_W = B_W / 2,
    localparam int P_W   = A_W + B_W
) (
    input  logic                  i_clk,
    input  logic signed [A_W-1:0] i_a,
    input  logic signed [B_W-1:0] i_b,
    output logic signed [P_W-1:0] o_product
);

  localparam int HIGH_W = B_W - LOW_W;

  logic signed [A_W+LOW_W:0] low_r;
  logic signed [A_W+HIGH_W-1:0] high_r;
  logic signed [P_W-1:0] product_r;

  // Form the partial products of the low and high halves of b
  always_ff @(posedge i_clk) begin
    low_r  <= i_a * signed'({1'b0, i_b[LOW_W-1:0]});
    high_r <= i_a * signed'(i_b[B_W-1:LOW_W]);
  end

  // Add them in the second stage
  always_ff @(posedge i_clk) begin
    product_r <= (P_W'(high_r) <<< LOW_W) + P_W'(low_r);
  end

  assign o_product = product_r;

endmodule

// Three-stage signed multiplier

module pbd_coarse_mult #(
    parameter  int A_W = 16,
    parameter  int B_W = 16,
    localparam int P_W = A_W + B_W
) (
    input logic i_clk,

    input  logic signed [A_W-1:0] i_a,
    input  logic signed [B_W-1:0] i_b,
    output logic signed [P_W-1:0] o_p
);

  localparam int LOW_W = A_W / 2;
  localparam int HIGH_W = A_W - LOW_W;

  logic signed [HIGH_W+B_W-1:0] high_product;
  logic signed [LOW_W+B_W:0] low_product;
  logic signed [P_W-1:0] product_r;

  // Multiply each half of the first operand, which keeps the first stage's carry chain short
  pbd_detect_mult #(
      .A_W(HIGH_W),
      .B_W(B_W)
  ) u_high (
      .i_clk(i_clk),
      .i_a  ($signed(i_a[A_W-1:LOW_W])),
      .i_b  (i_b),
      .o_p  (high_product)
  );

  pbd_detect_mult #(
      .A_W(LOW_W + 1),
      .B_W(B_W)
  ) u_low (
      .i_clk(i_clk),
      .i_a  ($signed({1'b0, i_a[LOW_W-1:0]})),
      .i_b  (i_b),
      .o_p  (low_product)
  );

  // Add the shifted halves
  always_ff @(posedge i_clk) begin
    product_r <= (P_W'(high_product) <<< LOW_W) + P_W'(low_product);
  end

  assign o_p = product_r;

endmodule

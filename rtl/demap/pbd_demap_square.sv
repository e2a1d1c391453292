// Two-stage split square

module pbd_demap_square #(
    parameter  int A_W   = 16,
    parameter  int LOW_W = A_W / 2,
    localparam int P_W   = 2 * A_W
) (
    input  logic                  i_clk,
    input  logic signed [A_W-1:0] i_a,
    output logic signed [P_W-1:0] o_square
);

  localparam int HIGH_W = A_W - LOW_W;

  logic signed [2*HIGH_W-1:0] high_r;
  logic signed [HIGH_W+LOW_W:0] cross_r;
  logic [2*LOW_W-1:0] low_r;
  logic signed [P_W-1:0] square_r;

  // Square each half and multiply the halves
  // The operand is split as a = h 2^LOW_W + l with l unsigned, so every partial product is a
  // half-width multiply and a^2 = h^2 2^(2 LOW_W) + 2 h l 2^LOW_W + l^2.
  always_ff @(posedge i_clk) begin
    high_r  <= signed'(i_a[A_W-1:LOW_W]) * signed'(i_a[A_W-1:LOW_W]);
    cross_r <= signed'(i_a[A_W-1:LOW_W]) * signed'({1'b0, i_a[LOW_W-1:0]});
    low_r   <= i_a[LOW_W-1:0] * i_a[LOW_W-1:0];
  end

  // Place the squares side by side and add the doubled cross product
  // h^2 is never negative and l^2 stays below 2^(2 LOW_W), so the squares need no add.
  always_ff @(posedge i_clk) begin
    square_r <= P_W'({high_r, low_r}) + (P_W'(cross_r) <<< (LOW_W + 1));
  end

  assign o_square = square_r;

endmodule

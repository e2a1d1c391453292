// Two-stage signed multiply with a sum and a difference

module pbd_track_mac #(
    parameter int A_W = 16,
    parameter int B_W = 16,
    parameter int OUT_W = 32,
    localparam int LOW_W = B_W / 2,
    localparam int HIGH_W = B_W - LOW_W
) (
    input  logic                    i_clk,
    input  logic signed [  A_W-1:0] i_a,
    input  logic signed [  B_W-1:0] i_b,
    // Operands of the second stage, one cycle after a and b
    input  logic        [OUT_W-1:0] i_add,
    input  logic        [OUT_W-1:0] i_from,
    output logic        [OUT_W-1:0] o_sum,
    output logic        [OUT_W-1:0] o_difference
);

  // An output narrower than the product leaves the top partial-product bits unused
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [A_W+LOW_W:0] low_r;
  logic signed [A_W+HIGH_W-1:0] high_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [OUT_W-1:0] sum_r;
  logic [OUT_W-1:0] difference_r;

  // Form the partial products of the two halves of b
  always_ff @(posedge i_clk) begin
    low_r  <= i_a * $signed({1'b0, i_b[LOW_W-1:0]});
    high_r <= i_a * $signed(i_b[B_W-1:LOW_W]);
  end

  // Add the partial products to one operand and take them from the other. Each is one
  // carry-save level ahead of a single carry-propagate add.
  always_ff @(posedge i_clk) begin
    logic [OUT_W-1:0] high;
    logic [OUT_W-1:0] low;
    high = OUT_W'(high_r) << LOW_W;
    low  = OUT_W'(low_r);
    sum_r <= high + low + i_add;
    difference_r <= i_from - high - low;
  end

  assign o_sum = sum_r;
  assign o_difference = difference_r;

endmodule

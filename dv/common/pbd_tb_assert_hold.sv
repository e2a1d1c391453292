// Assertion hold at power-up

module pbd_tb_assert_hold #(
    parameter int EDGES = 1
) (
    input logic i_clk
);

  // Hold every assertion off for the first clock edges. Until the reset has reached them, the
  // design's control registers hold random power-up values, and the RAM wrappers would check
  // random enables against random addresses.
  initial begin
    $assertoff;
    repeat (EDGES) @(posedge i_clk);
    @(negedge i_clk);
    $asserton;
  end

endmodule

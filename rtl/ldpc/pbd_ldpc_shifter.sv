// Cyclic shifter for every lifting size

module pbd_ldpc_shifter
  import pbd_pkg::*;
  import pbd_ldpc_pkg::*;
#(
    parameter int LANES = pbd_pkg::LANES,
    parameter int WIDTH = APP_W
) (
    input  logic                   i_clk,
    input  logic [LANES*WIDTH-1:0] i_data,
    input  logic [    SHIFT_W-1:0] i_shift,
    input  logic [       ZC_W-1:0] i_boundary,
    input  logic [      LANES-1:0] i_lane_mask,
    output logic [LANES*WIDTH-1:0] o_data
);

  // Output lane l takes input lane (l + shift) mod Zc, split into a direct path for
  // l < Zc - shift and a wrapped path for the rest. The boundary input is Zc - shift.
  localparam int DATA_W = LANES * WIDTH;
  localparam int AMOUNT_W = $clog2(DATA_W + 1);
  localparam int COARSE_LANES = 16;
  localparam int FINE_W = $clog2(COARSE_LANES);

  logic [DATA_W-1:0] direct_r;
  logic [DATA_W-1:0] wrapped_r;
  logic [FINE_W-1:0] direct_fine_r;
  logic [FINE_W-1:0] wrapped_fine_r;
  logic [LANES-1:0] use_direct_r;
  logic [LANES-1:0] use_wrapped_r;
  logic [AMOUNT_W-1:0] direct_coarse;
  logic [AMOUNT_W-1:0] wrapped_coarse;
  logic [DATA_W-1:0] direct_fine;
  logic [DATA_W-1:0] wrapped_fine;

  // Shift by whole groups of 16 lanes
  assign direct_coarse  = AMOUNT_W'(i_shift[SHIFT_W-1:FINE_W]) * AMOUNT_W'(COARSE_LANES * WIDTH);
  assign wrapped_coarse = AMOUNT_W'(i_boundary[ZC_W-1:FINE_W]) * AMOUNT_W'(COARSE_LANES * WIDTH);

  always_ff @(posedge i_clk) begin
    direct_r       <= i_data >> direct_coarse;
    wrapped_r      <= i_data << wrapped_coarse;
    direct_fine_r  <= i_shift[FINE_W-1:0];
    wrapped_fine_r <= i_boundary[FINE_W-1:0];
    for (int lane = 0; lane < LANES; lane++) begin
      use_direct_r[lane]  <= (ZC_W'(lane) < i_boundary) && i_lane_mask[lane];
      use_wrapped_r[lane] <= (ZC_W'(lane) >= i_boundary) && i_lane_mask[lane];
    end
  end

  // Shift by the remaining lanes and merge the two paths
  assign direct_fine  = direct_r >> (AMOUNT_W'(direct_fine_r) * AMOUNT_W'(WIDTH));
  assign wrapped_fine = wrapped_r << (AMOUNT_W'(wrapped_fine_r) * AMOUNT_W'(WIDTH));

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (use_direct_r[lane]) begin
        o_data[lane*WIDTH+:WIDTH] <= direct_fine[lane*WIDTH+:WIDTH];
      end else if (use_wrapped_r[lane]) begin
        o_data[lane*WIDTH+:WIDTH] <= wrapped_fine[lane*WIDTH+:WIDTH];
      end else begin
        o_data[lane*WIDTH+:WIDTH] <= '0;
      end
    end
  end

endmodule

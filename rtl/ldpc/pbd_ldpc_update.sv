// APP update

module pbd_ldpc_update
  import pbd_pkg::*;
  import pbd_ldpc_pkg::*;
#(
    parameter int LANES = pbd_pkg::LANES
) (
    input  logic                          i_clk,
    input  check_state_t [     LANES-1:0] i_state,
    input  logic         [POSITION_W-1:0] i_position,
    input  app_t         [     LANES-1:0] i_q,
    input  logic         [     LANES-1:0] i_hard,
    input  logic         [     LANES-1:0] i_lane_mask,
    output app_t         [     LANES-1:0] o_app,
    output logic         [     LANES-1:0] o_flip
);

  app_t [LANES-1:0] app_nxt;
  logic [LANES-1:0] flip_nxt;

  // Add the new check message to Q
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic [MAG_W-1:0] magnitude;
      magnitude = message_magnitude(i_state[lane], i_position);
      app_nxt[lane] = add_message(i_q[lane], magnitude, i_state[lane].sign[i_position]);
      flip_nxt[lane] = (app_nxt[lane][APP_W-1] != i_hard[lane]) && i_lane_mask[lane];
    end
  end

  always_ff @(posedge i_clk) begin
    o_app  <= app_nxt;
    o_flip <= flip_nxt;
  end

endmodule

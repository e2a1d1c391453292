// Variable-to-check subtraction

module pbd_ldpc_subtract
  import pbd_pkg::*;
  import pbd_ldpc_pkg::*;
#(
    parameter int LANES = pbd_pkg::LANES
) (
    input  logic                          i_clk,
    input  app_t         [     LANES-1:0] i_app,
    input  check_state_t [     LANES-1:0] i_state,
    input  logic         [POSITION_W-1:0] i_position,
    input  logic                          i_first_iteration,
    output app_t         [     LANES-1:0] o_q,
    output logic         [     LANES-1:0] o_hard
);

  app_t [LANES-1:0] q_nxt;
  logic [LANES-1:0] hard_nxt;

  // Remove the old check message, which adds it with the opposite sign
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic [MAG_W-1:0] magnitude;
      magnitude = i_first_iteration ? '0 : message_magnitude(i_state[lane], i_position);
      q_nxt[lane] = add_message(i_app[lane], magnitude, !i_state[lane].sign[i_position]);
      hard_nxt[lane] = i_app[lane][APP_W-1];
    end
  end

  always_ff @(posedge i_clk) begin
    o_q    <= q_nxt;
    o_hard <= hard_nxt;
  end

endmodule

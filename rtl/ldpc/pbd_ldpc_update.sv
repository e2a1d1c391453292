// APP update

module pbd_ldpc_update
  import pbd_pkg::*;
  import pbd_ldpc_pkg::*;
(
    input  logic                         i_clk,
    input  check_word_t                  i_state,
    input  logic        [POSITION_W-1:0] i_position,
    input  qbuf_word_t                   i_qword,
    input  logic        [     LANES-1:0] i_lane_mask,
    output app_word_t                    o_app,
    output logic        [     LANES-1:0] o_flip
);

  app_word_t app_nxt;
  logic [LANES-1:0] flip_nxt;

  // Add the new check message to Q
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic [MAG_W-1:0] magnitude;
      magnitude = message_magnitude(i_state[lane], i_position);
      app_nxt[lane] = add_message(i_qword.q[lane], magnitude, i_state[lane].sign[i_position]);
      flip_nxt[lane] = (app_nxt[lane][APP_W-1] != i_qword.hard[lane]) && i_lane_mask[lane];
    end
  end

  always_ff @(posedge i_clk) begin
    o_app  <= app_nxt;
    o_flip <= flip_nxt;
  end

endmodule

// Variable-to-check subtraction

module pbd_ldpc_subtract
  import pbd_pkg::*;
  import pbd_ldpc_pkg::*;
(
    input  logic                         i_clk,
    input  app_word_t                    i_app,
    input  check_word_t                  i_state,
    input  logic        [POSITION_W-1:0] i_position,
    input  logic                         i_first_iteration,
    output app_word_t                    o_q,
    output logic        [     LANES-1:0] o_hard
);

  app_word_t q_nxt;
  logic [LANES-1:0] hard_nxt;

  // Remove the old check message and saturate
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic [MAG_W-1:0] magnitude;
      logic negative;
      logic signed [APP_W:0] wide_app;
      logic signed [APP_W:0] wide_magnitude;
      logic signed [APP_W:0] difference;
      magnitude = (i_position == i_state[lane].index) ? i_state[lane].min2 : i_state[lane].min1;
      negative  = i_state[lane].sign[i_position];
      if (i_first_iteration) begin
        magnitude = '0;
      end

      wide_app = (APP_W + 1)'($signed(i_app[lane]));
      wide_magnitude = $signed({(APP_W + 1 - MAG_W)'(0), magnitude});
      difference = negative ? wide_app + wide_magnitude : wide_app - wide_magnitude;

      if (difference > (APP_W + 1)'(APP_MAX)) begin
        q_nxt[lane] = APP_W'(APP_MAX);
      end else if (difference < -(APP_W + 1)'(APP_MAX)) begin
        q_nxt[lane] = -APP_W'(APP_MAX);
      end else begin
        q_nxt[lane] = APP_W'(difference);
      end

      hard_nxt[lane] = i_app[lane][APP_W-1];
    end
  end

  always_ff @(posedge i_clk) begin
    o_q    <= q_nxt;
    o_hard <= hard_nxt;
  end

endmodule

// Check-node minimum finder

module pbd_ldpc_cnu
  import pbd_pkg::*;
  import pbd_ldpc_pkg::*;
#(
    parameter int LANES = pbd_pkg::LANES
) (
    input  logic                          i_clk,
    input  logic                          i_valid,
    input  logic                          i_first,
    input  logic         [POSITION_W-1:0] i_position,
    input  app_t         [     LANES-1:0] i_q,
    output check_state_t [     LANES-1:0] o_final
);

  check_state_t [LANES-1:0] running_r;
  check_state_t [LANES-1:0] running_nxt;
  logic [LANES-1:0] parity_r;
  logic [LANES-1:0] parity_nxt;

  // Fold one circulant into the running two minima
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      check_state_t base;
      logic negative;
      logic [APP_W-1:0] absolute;
      logic [MAG_W-1:0] magnitude;
      logic parity_base;

      negative  = i_q[lane][APP_W-1];
      absolute  = negative ? APP_W'(-i_q[lane]) : APP_W'(i_q[lane]);
      magnitude = (absolute > APP_W'(MAG_MAX)) ? MAG_W'(MAG_MAX) : absolute[MAG_W-1:0];

      if (i_first) begin
        base.sign   = '0;
        base.index  = '0;
        base.min2   = MAG_W'(MAG_MAX);
        base.min1   = MAG_W'(MAG_MAX);
        parity_base = 1'b0;
      end else begin
        base = running_r[lane];
        parity_base = parity_r[lane];
      end

      running_nxt[lane] = base;
      if (magnitude < base.min1) begin
        running_nxt[lane].min2  = base.min1;
        running_nxt[lane].min1  = magnitude;
        running_nxt[lane].index = i_position;
      end else if (magnitude < base.min2) begin
        running_nxt[lane].min2 = magnitude;
      end
      running_nxt[lane].sign[i_position] = negative;
      parity_nxt[lane] = parity_base ^ negative;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      running_r <= running_nxt;
      parity_r  <= parity_nxt;
    end
  end

  // Turn edge signs into message signs, the product of all the other edges
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      o_final[lane] = running_nxt[lane];
      o_final[lane].sign = running_nxt[lane].sign ^ {MAX_DEGREE{parity_nxt[lane]}};
    end
  end

endmodule

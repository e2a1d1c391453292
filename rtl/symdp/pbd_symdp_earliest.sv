// Earliest end time among flagged contexts

module pbd_symdp_earliest
  import pbd_pkg::*;
(
    input logic i_clk,

    input logic   [NUM_CONTEXTS-1:0] i_valid,
    input stime_t                    i_time [NUM_CONTEXTS],

    output logic o_valid,
    output ctx_t o_ctx
);

  localparam int LEVELS = CTX_W;

  logic   valid_r[LEVELS+1][NUM_CONTEXTS];
  ctx_t   ctx_r  [LEVELS+1][NUM_CONTEXTS];
  stime_t time_r [LEVELS+1][NUM_CONTEXTS];

  // Compare pairs level by level, lower context on a tie
  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CONTEXTS; c++) begin
      valid_r[0][c] <= i_valid[c];
      ctx_r[0][c]   <= CTX_W'(c);
      time_r[0][c]  <= i_time[c];
    end
    for (int level = 0; level < LEVELS; level++) begin
      for (int k = 0; k < (NUM_CONTEXTS >> (level + 1)); k++) begin
        logic take_first;
        take_first = valid_r[level][2*k] &&
            (!valid_r[level][2*k+1] || $signed(time_r[level][2*k] - time_r[level][2*k+1]) <= 0);
        valid_r[level+1][k] <= valid_r[level][2*k] || valid_r[level][2*k+1];
        ctx_r[level+1][k]   <= take_first ? ctx_r[level][2*k] : ctx_r[level][2*k+1];
        time_r[level+1][k]  <= take_first ? time_r[level][2*k] : time_r[level][2*k+1];
      end
    end
  end

  assign o_valid = valid_r[LEVELS][0];
  assign o_ctx   = ctx_r[LEVELS][0];

endmodule

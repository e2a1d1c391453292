// Pipelined ceiling quotient

module pbd_timeplan_divide #(
    parameter int DIVIDEND_W = 14,
    parameter int DIVISOR_W  = 9,
    parameter int QUOTIENT_W = 8
) (
    input  logic                  i_clk,
    input  logic                  i_advance,
    input  logic [DIVIDEND_W-1:0] i_dividend,
    input  logic [ DIVISOR_W-1:0] i_divisor,
    output logic [QUOTIENT_W-1:0] o_quotient,
    output logic                  o_overflow
);

  localparam int REMAINDER_W = DIVIDEND_W + 1;
  localparam int SCALED_W = DIVISOR_W + QUOTIENT_W;

  logic [REMAINDER_W-1:0] remainder_r[QUOTIENT_W+1];
  logic [DIVISOR_W-1:0] divisor_r[QUOTIENT_W+1];
  logic [QUOTIENT_W-1:0] quotient_r[QUOTIENT_W+1];
  logic overflow_r[QUOTIENT_W+1];

  // Round the dividend up
  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      remainder_r[0] <= REMAINDER_W'(i_dividend) + REMAINDER_W'(i_divisor) - 1'b1;
      divisor_r[0]   <= i_divisor;
      quotient_r[0]  <= '0;
      overflow_r[0]  <= 1'b0;
    end
  end

  // Subtract one shifted divisor per stage, high quotient bit first
  for (genvar stage = 1; stage <= QUOTIENT_W; stage++) begin : g_stage
    localparam int BIT = QUOTIENT_W - stage;
    logic [SCALED_W:0] scaled;
    logic [SCALED_W:0] current;
    logic take;

    assign scaled  = (SCALED_W + 1)'(divisor_r[stage-1]) << BIT;
    assign current = (SCALED_W + 1)'(remainder_r[stage-1]);
    assign take    = current >= scaled;

    always_ff @(posedge i_clk) begin
      if (i_advance) begin
        remainder_r[stage] <= take ? REMAINDER_W'(current - scaled) : remainder_r[stage-1];
        divisor_r[stage]   <= divisor_r[stage-1];
        quotient_r[stage]  <= quotient_r[stage-1] | (QUOTIENT_W'(take) << BIT);
        if (stage == 1) begin
          overflow_r[stage] <= (current >> QUOTIENT_W) >= (SCALED_W + 1)'(divisor_r[stage-1]);
        end else begin
          overflow_r[stage] <= overflow_r[stage-1];
        end
      end
    end
  end

  assign o_quotient = quotient_r[QUOTIENT_W];
  assign o_overflow = overflow_r[QUOTIENT_W];

endmodule

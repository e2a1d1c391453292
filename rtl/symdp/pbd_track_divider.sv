// Reciprocal of a pilot distance, one quotient bit a cycle

module pbd_track_divider
  import pbd_symdp_pkg::*;
#(
    parameter  int DIVISOR_W  = 11,
    localparam int QUOTIENT_W = RECIPROCAL_BITS + 1
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_start,
    input  logic [ DIVISOR_W-1:0] i_divisor,
    output logic                  o_busy,
    output logic [QUOTIENT_W-1:0] o_quotient
);

  localparam int COUNT_W = $clog2(QUOTIENT_W + 1);

  logic [COUNT_W-1:0] count_r;
  logic [DIVISOR_W-1:0] divisor_r;
  logic [DIVISOR_W:0] remainder_r;
  logic [QUOTIENT_W-1:0] quotient_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else if (i_start) begin
      count_r <= COUNT_W'(QUOTIENT_W);
    end else if (count_r != '0) begin
      count_r <= count_r - 1'b1;
    end
  end

  // Shift in the dividend 2^RECIPROCAL_BITS, whose only set bit comes first
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      divisor_r   <= i_divisor;
      remainder_r <= '0;
      quotient_r  <= '0;
    end else if (count_r != '0) begin
      logic [DIVISOR_W+1:0] trial;
      trial = {remainder_r, (count_r == COUNT_W'(QUOTIENT_W))};
      if (trial >= (DIVISOR_W + 2)'(divisor_r)) begin
        remainder_r <= (DIVISOR_W + 1)'(trial - (DIVISOR_W + 2)'(divisor_r));
        quotient_r  <= {quotient_r[QUOTIENT_W-2:0], 1'b1};
      end else begin
        remainder_r <= trial[DIVISOR_W:0];
        quotient_r  <= {quotient_r[QUOTIENT_W-2:0], 1'b0};
      end
    end
  end

  assign o_busy     = count_r != '0;
  assign o_quotient = quotient_r;

endmodule

// Sequential divider for burst setup

module pbd_raterec_divider #(
    parameter int WIDTH = 16
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_start,
    input  logic [WIDTH-1:0] i_numerator,
    input  logic [WIDTH-1:0] i_divisor,
    output logic             o_busy,
    output logic             o_done,
    output logic [WIDTH-1:0] o_quotient,
    output logic [WIDTH-1:0] o_remainder
);

  localparam int STEP_W = $clog2(WIDTH + 1);

  logic [STEP_W-1:0] steps_r, steps_nxt;
  logic done_r, done_nxt;
  logic [WIDTH-1:0] quotient_r, quotient_nxt;
  logic [WIDTH-1:0] remainder_r, remainder_nxt;
  logic [WIDTH-1:0] divisor_r, divisor_nxt;
  logic [WIDTH:0] shifted;
  logic [WIDTH:0] difference;

  // Shift in one numerator bit a cycle and subtract when it fits
  always_comb begin
    steps_nxt = steps_r;
    done_nxt = 1'b0;
    quotient_nxt = quotient_r;
    remainder_nxt = remainder_r;
    divisor_nxt = divisor_r;
    shifted = {remainder_r, quotient_r[WIDTH-1]};
    difference = shifted - {1'b0, divisor_r};

    if (i_start) begin
      steps_nxt = STEP_W'(WIDTH);
      quotient_nxt = i_numerator;
      remainder_nxt = '0;
      divisor_nxt = i_divisor;
    end else if (steps_r != '0) begin
      steps_nxt = steps_r - 1'b1;
      done_nxt  = (steps_r == STEP_W'(1));
      if (!difference[WIDTH]) begin
        remainder_nxt = difference[WIDTH-1:0];
        quotient_nxt  = {quotient_r[WIDTH-2:0], 1'b1};
      end else begin
        remainder_nxt = shifted[WIDTH-1:0];
        quotient_nxt  = {quotient_r[WIDTH-2:0], 1'b0};
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      steps_r <= '0;
      done_r  <= 1'b0;
    end else begin
      steps_r <= steps_nxt;
      done_r  <= done_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    quotient_r  <= quotient_nxt;
    remainder_r <= remainder_nxt;
    divisor_r   <= divisor_nxt;
  end

  assign o_busy = (steps_r != '0);
  assign o_done = done_r;
  assign o_quotient = quotient_r;
  assign o_remainder = remainder_r;

`ifndef SYNTHESIS
  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !o_busy);

  a_divisor_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> i_divisor != '0);
`endif

endmodule

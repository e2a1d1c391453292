// LLR scale from the unique word

module pbd_demap_scale
  import pbd_pkg::*;
  import pbd_demap_pkg::*;
  import pbd_demap_tables_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_start,
    input  logic [UW_ERROR_W-1:0] i_error,
    input  logic [UW_COUNT_W-1:0] i_count,
    output logic                  o_done,
    output logic [   SCALE_W-1:0] o_scale,
    output logic [   SHIFT_W-1:0] o_shift
);

  localparam int STEPS = 7;
  localparam int MSB_W = $clog2(UW_ERROR_W);

  logic [STEPS-1:0] step_r;
  logic [UW_ERROR_W-1:0] error_r;
  logic [UW_COUNT_W-1:0] count_r;
  logic [MSB_W-1:0] msb_r;
  logic [MSB_W-1:0] msb;
  logic [7:0] mantissa_r;
  logic [SHIFT_W-1:0] exponent_r;
  logic [15:0] reciprocal_r;
  /* verilator lint_off UNUSEDSIGNAL */
  // The products of unsigned operands have no sign, and the scale keeps bits 31:15
  logic signed [17:0] gain_product;
  logic signed [33:0] product;
  /* verilator lint_on UNUSEDSIGNAL */

  // Find the leading one of the error sum
  assign msb = MSB_W'(leading_one(64'(error_r)));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_r <= '0;
    end else begin
      step_r <= {step_r[STEPS-2:0], i_start};
    end
  end

  // Clamp at the floor, normalise and look up
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      error_r <= (i_error < UW_ERROR_W'(ERROR_FLOOR)) ? UW_ERROR_W'(ERROR_FLOOR) : i_error;
      count_r <= i_count;
    end
    msb_r <= msb;
    mantissa_r <= 8'(error_r >> (msb_r - MSB_W'(8)));
    exponent_r <= SHIFT_W'(msb_r - MSB_W'(8));
    reciprocal_r <= reciprocal(mantissa_r);
  end

  // Scale the reciprocal by the UW length, two register stages each
  pbd_demap_multiply #(
      .A_W(UW_COUNT_W + 1),
      .B_W(9)
  ) u_gain (
      .i_clk    (i_clk),
      .i_a      ({1'b0, count_r}),
      .i_b      (9'(LLR_GAIN)),
      .o_product(gain_product)
  );

  pbd_demap_multiply #(
      .A_W(17),
      .B_W(17)
  ) u_product (
      .i_clk    (i_clk),
      .i_a      ({1'b0, gain_product[15:0]}),
      .i_b      ({1'b0, reciprocal_r}),
      .o_product(product)
  );

  assign o_done  = step_r[STEPS-1];
  assign o_scale = (product[31:15] > 17'hffff) ? '1 : product[30:15];
  assign o_shift = exponent_r + SHIFT_W'(8);

endmodule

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
  logic [15:0] gain_r[2];
  logic [31:0] product_r[2];

  // Find the leading one of the error sum
  always_comb begin
    msb = '0;
    for (int bit_index = 0; bit_index < UW_ERROR_W; bit_index++) begin
      if (error_r[bit_index]) msb = MSB_W'(bit_index);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_r <= '0;
    end else begin
      step_r <= {step_r[STEPS-2:0], i_start};
    end
  end

  // Clamp at the floor, normalise, look up and multiply
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      error_r <= (i_error < UW_ERROR_W'(ERROR_FLOOR)) ? UW_ERROR_W'(ERROR_FLOOR) : i_error;
      count_r <= i_count;
    end
    msb_r <= msb;
    mantissa_r <= 8'(error_r >> (msb_r - MSB_W'(8)));
    exponent_r <= SHIFT_W'(msb_r - MSB_W'(8));
    reciprocal_r <= reciprocal(mantissa_r);
    gain_r[0] <= 16'(count_r * LLR_GAIN);
    gain_r[1] <= gain_r[0];
    product_r[0] <= 32'(gain_r[1] * reciprocal_r);
    product_r[1] <= product_r[0];
  end

  assign o_done  = step_r[STEPS-1];
  assign o_scale = (product_r[1][31:15] > 17'hffff) ? '1 : product_r[1][30:15];
  assign o_shift = exponent_r + SHIFT_W'(8);

endmodule

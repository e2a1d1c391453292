// Segment refit of the decoder-aided ratio

module pbd_demap_refit
  import pbd_demap_pkg::*;
  import pbd_demap_tables_pkg::*;
#(
    parameter int DELTA_W = 64
) (
    input  logic                         i_clk,
    input  segment_t                     i_segment,
    input  logic     [      POWER_W-1:0] i_power,
    input  logic     [ DATA_COUNT_W-1:0] i_data_count,
    input  logic     [CORRELATION_W-1:0] i_correlation,
    input  logic     [      DELTA_W-1:0] i_delta,
    output refit_t                       o_refit
);

  localparam int RESIDUAL_W = FIT_W + 1;
  localparam int SQUARE_W = 2 * SEGMENT_W;
  localparam int PART_W = SQUARE_W - 20;
  localparam int SHORT_W = 24;
  localparam int COUNT_W = DATA_COUNT_W + 1;
  localparam int PRODUCT_W = COUNT_W + SHORT_W + 1;
  localparam int LAST_W = PART_W + 2 + 17;
  localparam int RELATIVE_W = 17;
  localparam int ONE = 1 << 16;
  localparam int SCALED_W = SHORT_W + 18 + 1;

  logic [COUNT_W-1:0] fits_r;
  logic [15:0] inverse_r;
  logic [4:0] msb_correlation_r;
  logic signed [RESIDUAL_W-1:0] partial_r;
  logic signed [SQUARE_W-1:0] square_real;
  logic signed [SQUARE_W-1:0] square_imag;
  logic [PART_W:0] square_r;
  logic [7:0] fraction_r;
  logic [RELATIVE_W-1:0] relative_r;
  logic [DATA_COUNT_W-1:0] remaining_r;
  logic [15:0] reciprocal_r;
  logic signed [LAST_W-1:0] last_product;
  logic signed [RELATIVE_W+17:0] share_product;
  logic [PART_W+13:0] last_r;
  logic [15:0] share_r;
  logic [RESIDUAL_W-1:0] residual_r;
  logic [16:0] kept_r;
  logic signed [35:0] kept_square;
  logic [5:0] msb_residual_r;
  logic [5:0] msb_power_r;
  logic [SHORT_W-1:0] residual_mantissa_r;
  logic [SHORT_W-1:0] power_mantissa_r;
  logic [5:0] shift_r;
  logic signed [PRODUCT_W-1:0] x_product;
  logic signed [PRODUCT_W-1:0] total_product;
  logic [16:0] factor_r;
  logic [PRODUCT_W-1:0] total_r;
  logic [PRODUCT_W-1:0] aligned_r;
  logic [PRODUCT_W-1:0] signal_r;
  logic [5:0] msb_signal_r;
  logic [5:0] msb_total_r;
  logic [SHORT_W-1:0] signal_mantissa_r;
  logic [MANTISSA_W-1:0] total_mantissa_r;
  logic signed [EXPONENT_W-1:0] signal_exponent_r[3];
  logic signed [EXPONENT_W-1:0] total_exponent_r[3];
  logic signed [SCALED_W-1:0] scaled;
  logic [5:0] msb_scaled_r;
  refit_t refit_r;

  // Mantissa with its leading one at the top of a given width
  function automatic logic [63:0] normalise(input logic [63:0] value, input logic [5:0] msb,
                                            input int width);
    if (32'(msb) >= width - 1) return value >> (32'(msb) - width + 1);
    return value << (width - 1 - 32'(msb));
  endfunction

  // Count the fits and remove the closed segments' fitted energy
  always_ff @(posedge i_clk) begin
    logic [CORRELATION_W-1:0] correlation;
    correlation = (i_correlation == '0) ? CORRELATION_W'(1) : i_correlation;
    fits_r <= (COUNT_W'(i_data_count) + COUNT_W'(15)) >> SEGMENT_BITS;
    inverse_r <= segment_inverse(i_segment.count);
    msb_correlation_r <= 5'(leading_one(64'(correlation)));
    partial_r <= RESIDUAL_W'(i_power) - RESIDUAL_W'(i_segment.fitted);
  end

  pbd_demap_multiply #(
      .A_W(SEGMENT_W),
      .B_W(SEGMENT_W)
  ) u_square_real (
      .i_clk    (i_clk),
      .i_a      (i_segment.real_sum),
      .i_b      (i_segment.real_sum),
      .o_product(square_real)
  );

  pbd_demap_multiply #(
      .A_W(SEGMENT_W),
      .B_W(SEGMENT_W)
  ) u_square_imag (
      .i_clk    (i_clk),
      .i_a      (i_segment.imag_sum),
      .i_b      (i_segment.imag_sum),
      .o_product(square_imag)
  );

  // Scale the disagreement to the correlation's leading one
  always_ff @(posedge i_clk) begin
    logic [DELTA_W+15:0] relative;
    logic [CORRELATION_W-1:0] correlation;
    correlation = (i_correlation == '0) ? CORRELATION_W'(1) : i_correlation;
    fraction_r <= 8'({correlation, 8'd0} >> msb_correlation_r);
    if (msb_correlation_r >= 5'd15)
      relative = (DELTA_W + 16)'(i_delta) >> (msb_correlation_r - 5'd15);
    else relative = (DELTA_W + 16)'(i_delta) << (5'd15 - msb_correlation_r);
    relative_r <= (relative > (DELTA_W + 16)'({RELATIVE_W{1'b1}})) ? '1 : RELATIVE_W'(relative);
    remaining_r <= DATA_COUNT_W'(COUNT_W'(i_data_count) - fits_r);
    square_r <= (PART_W + 1)'(unsigned'(square_real) >> 20)
        + (PART_W + 1)'(unsigned'(square_imag) >> 20);
    reciprocal_r <= reciprocal(fraction_r);
  end

  // Fitted energy of the open segment and the corrected share of the correlation
  pbd_demap_multiply #(
      .A_W(PART_W + 2),
      .B_W(17)
  ) u_last (
      .i_clk    (i_clk),
      .i_a      ({1'b0, square_r}),
      .i_b      ({1'b0, inverse_r}),
      .o_product(last_product)
  );

  pbd_demap_multiply #(
      .A_W(RELATIVE_W + 1),
      .B_W(17)
  ) u_share (
      .i_clk    (i_clk),
      .i_a      ({1'b0, relative_r}),
      .i_b      ({1'b0, reciprocal_r}),
      .o_product(share_product)
  );

  always_ff @(posedge i_clk) begin
    logic signed [RESIDUAL_W-1:0] residual;
    last_r <= (PART_W + 14)'(unsigned'(last_product) >> 4);
    share_r <= ((unsigned'(share_product) >> 14) > (RELATIVE_W + 18)'(16'hFFFF)) ? 16'hFFFF
        : 16'(unsigned'(share_product) >> 14);
    residual = partial_r - RESIDUAL_W'(last_r);
    residual_r <= (residual <= 0) ? RESIDUAL_W'(1) : unsigned'(residual);
    kept_r <= 17'(ONE) - 17'(share_r);
  end

  // Reduce the residual and the power to 24-bit mantissas
  always_ff @(posedge i_clk) begin
    logic [POWER_W-1:0] power;
    power = (i_power == '0) ? POWER_W'(1) : i_power;
    msb_residual_r <= leading_one(64'(residual_r));
    msb_power_r <= leading_one(64'(power));
    residual_mantissa_r <= SHORT_W'(normalise(64'(residual_r), msb_residual_r, SHORT_W));
    power_mantissa_r <= SHORT_W'(normalise(64'(power), msb_power_r, SHORT_W));
    shift_r <= msb_power_r - msb_residual_r;
  end

  pbd_demap_multiply #(
      .A_W(18),
      .B_W(18)
  ) u_kept (
      .i_clk    (i_clk),
      .i_a      ({1'b0, kept_r}),
      .i_b      ({1'b0, kept_r}),
      .o_product(kept_square)
  );

  pbd_demap_multiply #(
      .A_W(SHORT_W + 1),
      .B_W(COUNT_W)
  ) u_noise (
      .i_clk    (i_clk),
      .i_a      ({1'b0, residual_mantissa_r}),
      .i_b      (COUNT_W'(i_data_count)),
      .o_product(x_product)
  );

  pbd_demap_multiply #(
      .A_W(SHORT_W + 1),
      .B_W(COUNT_W)
  ) u_total (
      .i_clk    (i_clk),
      .i_a      ({1'b0, power_mantissa_r}),
      .i_b      (COUNT_W'(remaining_r)),
      .o_product(total_product)
  );

  // Subtract the noise of all data symbols from their total power
  always_ff @(posedge i_clk) begin
    logic [PRODUCT_W-1:0] noise;
    factor_r <= ((unsigned'(kept_square) >> 16) == '0) ? 17'd1 : 17'(unsigned'(kept_square) >> 16);
    total_r  <= (total_product == '0) ? PRODUCT_W'(1) : PRODUCT_W'(unsigned'(total_product));
    noise = PRODUCT_W'(unsigned'(x_product));
    aligned_r <= (shift_r >= 6'd40) ? '0 : noise >> shift_r;
    signal_r  <= (total_r > aligned_r) ? total_r - aligned_r : PRODUCT_W'(1);
  end

  // Normalise the signal and the total
  always_ff @(posedge i_clk) begin
    msb_signal_r <= leading_one(64'(signal_r));
    msb_total_r <= leading_one(64'(total_r));
    signal_mantissa_r <= SHORT_W'(normalise(64'(signal_r), msb_signal_r, SHORT_W));
    total_mantissa_r <= MANTISSA_W'(normalise(64'(total_r), msb_total_r, MANTISSA_W));
    signal_exponent_r[0] <= EXPONENT_W'(msb_signal_r) - EXPONENT_W'(SHORT_W - 1)
        + EXPONENT_W'(msb_power_r) - EXPONENT_W'(SHORT_W - 1) - EXPONENT_W'(16);
    total_exponent_r[0] <= EXPONENT_W'(msb_total_r) - EXPONENT_W'(MANTISSA_W - 1)
        + EXPONENT_W'(msb_power_r) - EXPONENT_W'(SHORT_W - 1);
    signal_exponent_r[1] <= signal_exponent_r[0];
    signal_exponent_r[2] <= signal_exponent_r[1];
    total_exponent_r[1] <= total_exponent_r[0];
    total_exponent_r[2] <= total_exponent_r[1];
  end

  // Scale the signal by the square of the kept share
  pbd_demap_multiply #(
      .A_W(SHORT_W + 1),
      .B_W(18)
  ) u_scaled (
      .i_clk    (i_clk),
      .i_a      ({1'b0, signal_mantissa_r}),
      .i_b      ({1'b0, factor_r}),
      .o_product(scaled)
  );

  always_ff @(posedge i_clk) begin
    msb_scaled_r <= leading_one(64'(unsigned'(scaled)));
    refit_r.signal <= MANTISSA_W'(normalise(64'(unsigned'(scaled)), msb_scaled_r, MANTISSA_W));
    refit_r.signal_exponent <= signal_exponent_r[2] + EXPONENT_W'(msb_scaled_r)
        - EXPONENT_W'(MANTISSA_W - 1);
    refit_r.total <= total_mantissa_r;
    refit_r.total_exponent <= total_exponent_r[2];
  end

  assign o_refit = refit_r;

endmodule

// Es/N0 of three sums

module pbd_demap_esn0
  import pbd_pkg::*;
  import pbd_demap_pkg::*;
  import pbd_demap_tables_pkg::*;
(
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_start,
    input  esn0_request_t        i_request,
    output logic                 o_done,
    output logic signed   [15:0] o_esn0_db
);

  localparam int STEPS = 13;
  localparam int WIDE_W = 34;
  localparam int LOG_W = 24;
  localparam int DB_PER_OCTAVE = 49321;
  localparam logic signed [LOG_W+16:0] AIDED_OFFSET = (LOG_W + 17)'(8) <<< 30;

  logic [STEPS-1:0] step_r;
  logic done_r;
  logic signed [15:0] esn0_db_r;
  esn0_request_t request_r;

  logic [5:0] msb_correlation_r;
  logic [5:0] msb_power_r;
  logic [5:0] msb_count_r;
  logic [15:0] correlation_norm_r;
  logic [15:0] power_norm_r;
  logic [15:0] count_norm_r;
  logic signed [EXPONENT_W-1:0] exponent_x_r;
  logic signed [EXPONENT_W-1:0] exponent_y_r;
  /* verilator lint_off UNUSEDSIGNAL */
  // The products of unsigned operands have no sign
  logic signed [33:0] square;
  logic signed [33:0] scaled;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [31:0] product_x;
  logic [31:0] product_y;
  logic signed [EXPONENT_W-1:0] offset_r;
  logic [WIDE_W-1:0] aligned_x_r;
  logic [WIDE_W-1:0] noise_r;
  logic signed [LOG_W-1:0] log_x_r;
  logic signed [LOG_W-1:0] log_noise_r;
  logic signed [LOG_W-1:0] log_ratio_r;
  logic signed [LOG_W+16:0] decibel;
  logic signed [LOG_W+16:0] decibel_r;
  logic [8:0] index_r;
  logic signed [15:0] apsk16_db;

  // Normalisation and log2 of a wide value
  function automatic logic [15:0] normalise(input logic [WIDE_W+5:0] value, input logic [5:0] msb);
    if (msb >= 6'd15) return 16'(value >> (msb - 6'd15));
    return 16'(value << (6'd15 - msb));
  endfunction

  function automatic logic signed [LOG_W-1:0] log2_of(input logic [WIDE_W-1:0] value);
    logic [5:0] msb;
    logic [7:0] fraction;
    msb = leading_one(64'(value));
    fraction = 8'((value << (6'(WIDE_W - 1) - msb)) >> (WIDE_W - 9));
    return LOG_W'({msb, 16'd0}) + LOG_W'(log2_fraction(fraction));
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_r <= '0;
      done_r <= 1'b0;
    end else begin
      step_r <= {step_r[STEPS-2:0], i_start};
      done_r <= step_r[STEPS-1];
    end
  end

  // Normalise the sums to 16-bit mantissas
  // The sums hold for the whole estimate, so each stage settles one cycle after the one before.
  always_ff @(posedge i_clk) begin
    if (i_start) request_r <= i_request;
    msb_correlation_r <= leading_one(64'(request_r.correlation));
    msb_power_r <= leading_one(64'(request_r.power));
    msb_count_r <= leading_one(64'(request_r.energy));
    correlation_norm_r <= normalise((WIDE_W + 6)'(request_r.correlation), msb_correlation_r);
    power_norm_r <= normalise((WIDE_W + 6)'(request_r.power), msb_power_r);
    count_norm_r <= normalise((WIDE_W + 6)'(request_r.energy), msb_count_r);
    exponent_x_r <= EXPONENT_W'({msb_correlation_r, 1'b0}) - EXPONENT_W'(30);
    exponent_y_r <= EXPONENT_W'(msb_power_r) + EXPONENT_W'(msb_count_r) - EXPONENT_W'(33);
    if (request_r.refit) begin
      exponent_x_r <= request_r.refit_ratio.signal_exponent;
      exponent_y_r <= request_r.refit_ratio.total_exponent;
    end
  end

  // Square the correlation and scale the power, two register stages each
  pbd_demap_multiply #(
      .A_W(17),
      .B_W(17)
  ) u_square (
      .i_clk    (i_clk),
      .i_a      ({1'b0, correlation_norm_r}),
      .i_b      ({1'b0, correlation_norm_r}),
      .o_product(square)
  );

  pbd_demap_multiply #(
      .A_W(17),
      .B_W(17)
  ) u_scale (
      .i_clk    (i_clk),
      .i_a      ({1'b0, count_norm_r}),
      .i_b      ({1'b0, power_norm_r}),
      .o_product(scaled)
  );

  // A refitted ratio arrives as mantissas and replaces both products. Its select is held for the
  // whole estimate.
  assign product_x = request_r.refit ? request_r.refit_ratio.signal : square[31:0];
  assign product_y = request_r.refit ? request_r.refit_ratio.total : scaled[31:0];

  always_ff @(posedge i_clk) begin
    offset_r <= exponent_y_r - exponent_x_r;
  end

  // Subtract the signal from the total power
  always_ff @(posedge i_clk) begin
    if (offset_r < 0) aligned_x_r <= (offset_r < -1) ? '1 : WIDE_W'(product_x) << 1;
    else if (offset_r > EXPONENT_W'(WIDE_W - 1)) aligned_x_r <= '0;
    else aligned_x_r <= WIDE_W'(product_x) >> offset_r;
    noise_r <= (WIDE_W'(product_y) > aligned_x_r) ? WIDE_W'(product_y) - aligned_x_r : WIDE_W'(1);
  end

  // Take the log ratio and convert it to decibels
  always_ff @(posedge i_clk) begin
    log_x_r <= log2_of(WIDE_W'(product_x));
    log_noise_r <= log2_of(noise_r);
    log_ratio_r <= log_x_r - log_noise_r - LOG_W'({offset_r, 16'd0});
  end

  pbd_demap_multiply #(
      .A_W(LOG_W),
      .B_W(17)
  ) u_decibel (
      .i_clk    (i_clk),
      .i_a      (log_ratio_r),
      .i_b      (17'(DB_PER_OCTAVE)),
      .o_product(decibel)
  );

  // Move a decoder-aided value onto its table, which starts at -8 dB
  always_ff @(posedge i_clk) begin
    decibel_r <= decibel + (request_r.aided ? AIDED_OFFSET : '0);
  end

  // Read the 16APSK table of the burst's ring ratio
  always_comb begin
    case (request_r.ring)
      4'd0: apsk16_db = apsk16_esn0_ring0(index_r);
      4'd1: apsk16_db = apsk16_esn0_ring1(index_r);
      4'd2: apsk16_db = apsk16_esn0_ring2(index_r);
      4'd3: apsk16_db = apsk16_esn0_ring3(index_r);
      4'd4: apsk16_db = apsk16_esn0_ring4(index_r);
      4'd5: apsk16_db = apsk16_esn0_ring5(index_r);
      4'd6: apsk16_db = apsk16_esn0_ring6(index_r);
      4'd7: apsk16_db = apsk16_esn0_ring7(index_r);
      default: apsk16_db = apsk16_esn0_ring8(index_r);
    endcase
  end

  // Remove the bias of the estimate
  always_ff @(posedge i_clk) begin
    if (decibel_r < 0) index_r <= '0;
    else if (decibel_r[LOG_W+16:35] != '0) index_r <= '1;
    else index_r <= decibel_r[34:26];
    if (step_r[STEPS-1]) begin
      case ({
        request_r.aided, request_r.modulation
      })
        {1'b1, MOD_8PSK} : esn0_db_r <= psk8_aided_esn0(index_r);
        {1'b1, MOD_16APSK} : esn0_db_r <= apsk16_aided_esn0(index_r);
        {1'b1, MOD_QPSK} : esn0_db_r <= qpsk_aided_esn0(index_r);
        {1'b0, MOD_8PSK} : esn0_db_r <= psk8_esn0(index_r);
        {1'b0, MOD_16APSK} : esn0_db_r <= apsk16_db;
        default: esn0_db_r <= qpsk_esn0(index_r);
      endcase
    end
  end

  assign o_done = done_r;
  assign o_esn0_db = esn0_db_r;

`ifndef SYNTHESIS
  a_one_at_a_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> (step_r == '0));
`endif

endmodule

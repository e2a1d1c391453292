// Gain fit over decoded symbols

module pbd_demap_fit
  import pbd_pkg::*;
  import pbd_demap_pkg::*;
(
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  logic                               i_clear,
    input  modulation_e                        i_modulation,
    input  logic           [             63:0] i_labels,
    input  logic                               i_pair_valid,
    input  logic                               i_odd_valid,
    input  logic                               i_flush,
    input  logic           [       QM_MAX-1:0] i_even_bits,
    input  logic           [       QM_MAX-1:0] i_odd_bits,
    input  logic           [FIT_SEGMENT_W-2:0] i_pair_offset,
    input  logic                               i_store_valid,
    input  stored_symbol_t                     i_store_even,
    input  stored_symbol_t                     i_store_odd,
    output logic                               o_done,
    output logic                               o_enough,
    output refit_t                             o_ratio
);

  localparam int HALVES = 2;
  localparam int GROUPS = 2;
  localparam int PRODUCT_W = STORE_SYMBOL_W + POINT_W;
  // A stored symbol's correlation with a point stays below 255 (11585 + 11585) < 2^23
  localparam int TERM_W = 24;
  localparam int PAIR_TERM_W = TERM_W + 1;
  localparam int SQUARE_W = 2 * STORE_SYMBOL_W;
  localparam int SYMBOL_POWER_W = SQUARE_W + 1;
  localparam int PAIR_POWER_W = SYMBOL_POWER_W + 1;
  localparam int SUM_W = TERM_W + FIT_SEGMENT_W;
  localparam int COUNT_W = FIT_SEGMENT_W + 1;
  localparam int ROUND_SHIFT = 8;
  localparam int ROUNDED_W = SUM_W - ROUND_SHIFT;
  localparam int ROUNDED_SQUARE_W = 2 * ROUNDED_W;
  localparam int ENERGY_W = ROUNDED_SQUARE_W - 1;
  localparam int INVERSE_W = 16;
  localparam int SCALED_W = ENERGY_W + 1 + INVERSE_W + 1;
  localparam int SCALE_SHIFT = 27;
  localparam int FITTED_W = 32;
  localparam int POWER_SUM_W = 30;
  localparam int SYMBOLS_W = STORE_INDEX_W + 1;
  localparam int FITS_W = STORE_INDEX_W - FIT_SEGMENT_W + 2;
  localparam int SIGNAL_PRODUCT_W = SYMBOLS_W + 1 + FITTED_W + 1;
  localparam int FIT_PRODUCT_W = FITS_W + 1 + POWER_SUM_W + 1;
  localparam int TOTAL_PRODUCT_W = SYMBOLS_W + 1 + POWER_SUM_W + 1;
  localparam int DIFFERENCE_W = SIGNAL_PRODUCT_W + 1;
  localparam int RATIO_STEPS = 8;
  localparam int ANSWER = STORE_READ_LATENCY;
  localparam int TAKEN = ANSWER + 1;
  localparam int TERMS = TAKEN + 3;
  localparam int SUM = TERMS + 1;

  typedef logic signed [POINT_W-1:0] coefficient_t;

  // Rounded cosines of the point angles in units of 16384
  localparam coefficient_t ONE = 16'sd16384;
  localparam coefficient_t COS_45 = 16'sd11585;
  localparam coefficient_t COS_15 = 16'sd15826;
  localparam coefficient_t SIN_15 = 16'sd4240;
  localparam coefficient_t ZERO = 16'sd0;

  typedef struct packed {
    coefficient_t c;
    coefficient_t s;
  } point_t;

  // Pair stages
  logic [SUM-1:0] valid_r;
  logic [SUM-1:0] close_r;
  logic [SUM-1:0] final_r;
  logic [ANSWER-1:0] odd_r;
  logic [QM_MAX-1:0] bits_r[HALVES];
  point_t point[HALVES];
  logic group[HALVES];
  point_t point_r[HALVES][2:TAKEN];
  logic group_r[HALVES][2:TERMS];
  logic counted_r[HALVES][TAKEN:TERMS];
  stored_symbol_t symbol_r[HALVES];
  /* verilator lint_off UNUSEDSIGNAL */
  // The top bit only repeats the sign, because no product of a point reaches 2^20
  logic signed [PRODUCT_W-1:0] product_ic[HALVES];
  logic signed [PRODUCT_W-1:0] product_qs[HALVES];
  logic signed [PRODUCT_W-1:0] product_qc[HALVES];
  logic signed [PRODUCT_W-1:0] product_is[HALVES];
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [SQUARE_W-1:0] square_i[HALVES];
  logic signed [SQUARE_W-1:0] square_q[HALVES];
  logic signed [TERM_W-1:0] real_term_r[HALVES];
  logic signed [TERM_W-1:0] imag_term_r[HALVES];
  logic [SYMBOL_POWER_W-1:0] power_term_r[HALVES];
  logic signed [PAIR_TERM_W-1:0] real_pair_r[GROUPS];
  logic signed [PAIR_TERM_W-1:0] imag_pair_r[GROUPS];
  logic [1:0] count_pair_r[GROUPS];
  logic [PAIR_POWER_W-1:0] power_pair_r;
  logic [1:0] symbols_pair_r;

  // Segment sums
  logic signed [SUM_W-1:0] real_sum_r[GROUPS];
  logic signed [SUM_W-1:0] imag_sum_r[GROUPS];
  logic [COUNT_W-1:0] count_r[GROUPS];
  logic signed [SUM_W-1:0] closed_real_r[GROUPS];
  logic signed [SUM_W-1:0] closed_imag_r[GROUPS];
  logic [COUNT_W-1:0] closed_count_r[GROUPS];
  logic [1:0] closing_r;
  logic [1:0] closing_final_r;

  // Fitted energy of a group
  logic [6:0] fit_valid_r;
  logic [6:0] fit_final_r;
  logic signed [ROUNDED_W-1:0] rounded_real_r;
  logic signed [ROUNDED_W-1:0] rounded_imag_r;
  logic [COUNT_W-1:0] fit_count_r[3];
  /* verilator lint_off UNUSEDSIGNAL */
  // A square has no sign
  logic signed [ROUNDED_SQUARE_W-1:0] square_real;
  logic signed [ROUNDED_SQUARE_W-1:0] square_imag;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ENERGY_W-1:0] energy_r;
  logic [INVERSE_W-1:0] inverse_r;
  logic signed [SCALED_W-1:0] scaled;
  logic [FITTED_W-1:0] term_r;

  // Burst sums
  logic [POWER_SUM_W-1:0] power_r;
  logic [SYMBOLS_W-1:0] symbols_r;
  logic [FITTED_W-1:0] fitted_r;
  logic [FITS_W-1:0] fits_r;

  // Ratio
  logic [RATIO_STEPS-1:0] ratio_step_r;
  logic [SYMBOLS_W-1:0] symbols_operand_r;
  logic [FITS_W-1:0] fits_operand_r;
  logic [SYMBOLS_W-1:0] remaining_operand_r;
  logic [FITTED_W-1:0] fitted_operand_r;
  logic [POWER_SUM_W-1:0] power_operand_r;
  logic signed [SIGNAL_PRODUCT_W-1:0] signal_product;
  logic signed [FIT_PRODUCT_W-1:0] fit_product;
  logic signed [TOTAL_PRODUCT_W-1:0] total_product;
  logic signed [DIFFERENCE_W-1:0] difference_r;
  logic [TOTAL_PRODUCT_W-1:0] total_r;
  logic [DIFFERENCE_W-1:0] signal_kept_r;
  logic [TOTAL_PRODUCT_W-1:0] total_kept_r;
  logic [5:0] msb_signal_r;
  logic [5:0] msb_total_r;
  refit_t ratio_r;

  // Point of a 16APSK index, inner ring first
  function automatic point_t apsk_point(input logic [APSK_BITS-1:0] index);
    case (index)
      4'd0: return '{c: COS_45, s: COS_45};
      4'd1: return '{c: -COS_45, s: COS_45};
      4'd2: return '{c: -COS_45, s: -COS_45};
      4'd3: return '{c: COS_45, s: -COS_45};
      4'd4: return '{c: COS_15, s: SIN_15};
      4'd5: return '{c: COS_45, s: COS_45};
      4'd6: return '{c: SIN_15, s: COS_15};
      4'd7: return '{c: -SIN_15, s: COS_15};
      4'd8: return '{c: -COS_45, s: COS_45};
      4'd9: return '{c: -COS_15, s: SIN_15};
      4'd10: return '{c: -COS_15, s: -SIN_15};
      4'd11: return '{c: -COS_45, s: -COS_45};
      4'd12: return '{c: -SIN_15, s: -COS_15};
      4'd13: return '{c: SIN_15, s: -COS_15};
      4'd14: return '{c: COS_45, s: -COS_45};
      default: return '{c: COS_15, s: -SIN_15};
    endcase
  endfunction

  // Point of an 8PSK bit value through the Gray table
  function automatic point_t psk8_point(input logic [2:0] value);
    case (value)
      3'd0: return '{c: ONE, s: ZERO};
      3'd1: return '{c: COS_45, s: COS_45};
      3'd2: return '{c: -COS_45, s: COS_45};
      3'd3: return '{c: ZERO, s: ONE};
      3'd4: return '{c: COS_45, s: -COS_45};
      3'd5: return '{c: ZERO, s: -ONE};
      3'd6: return '{c: -ONE, s: ZERO};
      default: return '{c: -COS_45, s: -COS_45};
    endcase
  endfunction

  // Share of one fit for a group of n symbols, round(2^15 / n)
  function automatic logic [INVERSE_W-1:0] fit_inverse(input logic [COUNT_W-1:0] count);
    case (count)
      6'd1: return 16'd32768;
      6'd2: return 16'd16384;
      6'd3: return 16'd10923;
      6'd4: return 16'd8192;
      6'd5: return 16'd6554;
      6'd6: return 16'd5461;
      6'd7: return 16'd4681;
      6'd8: return 16'd4096;
      6'd9: return 16'd3641;
      6'd10: return 16'd3277;
      6'd11: return 16'd2979;
      6'd12: return 16'd2731;
      6'd13: return 16'd2521;
      6'd14: return 16'd2341;
      6'd15: return 16'd2185;
      6'd16: return 16'd2048;
      6'd17: return 16'd1928;
      6'd18: return 16'd1820;
      6'd19: return 16'd1725;
      6'd20: return 16'd1638;
      6'd21: return 16'd1560;
      6'd22: return 16'd1489;
      6'd23: return 16'd1425;
      6'd24: return 16'd1365;
      6'd25: return 16'd1311;
      6'd26: return 16'd1260;
      6'd27: return 16'd1214;
      6'd28: return 16'd1170;
      6'd29: return 16'd1130;
      6'd30: return 16'd1092;
      6'd31: return 16'd1057;
      6'd32: return 16'd1024;
      default: return '0;
    endcase
  endfunction

  // Mantissa with its leading one at bit 31
  function automatic logic [MANTISSA_W-1:0] normalise(input logic [63:0] value,
                                                      input logic [5:0] msb);
    if (msb >= 6'(MANTISSA_W - 1)) return MANTISSA_W'(value >> (msb - 6'(MANTISSA_W - 1)));
    return MANTISSA_W'(value << (6'(MANTISSA_W - 1) - msb));
  endfunction

  // Pass the pair flags down the pipeline
  // Bit k - 1 of each flag register holds the pair k cycles after its step. The store answers at
  // ANSWER, the symbols meet their points in the multipliers at TAKEN, their terms are summed by
  // group at TERMS and the segment sums take the pair at SUM. A flush entry carries no symbol and
  // closes the open segment.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      final_r <= '0;
    end else begin
      valid_r <= {valid_r[SUM-2:0], i_pair_valid || i_flush};
      final_r <= {final_r[SUM-2:0], i_flush};
    end
  end

  always_ff @(posedge i_clk) begin
    close_r <= {close_r[SUM-2:0], i_flush || (i_pair_offset == '1)};
    odd_r <= ANSWER'({odd_r, i_odd_valid && !i_flush});
    bits_r[0] <= i_even_bits;
    bits_r[1] <= i_odd_bits;
  end

  // Map the decoded bits of both symbols to their sent points and groups
  always_comb begin
    for (int half = 0; half < HALVES; half++) begin
      logic [APSK_BITS-1:0] label;
      logic [APSK_BITS-1:0] value;
      value = {bits_r[half][0], bits_r[half][1], bits_r[half][2], bits_r[half][3]};
      label = i_labels[4*value+:4];
      group[half] = 1'b0;
      case (i_modulation)
        MOD_8PSK: point[half] = psk8_point(value[3:1]);
        MOD_16APSK: begin
          point[half] = apsk_point(label);
          group[half] = (label >= 4'd4);
        end
        default: begin
          point[half].c = bits_r[half][0] ? -COS_45 : COS_45;
          point[half].s = bits_r[half][1] ? -COS_45 : COS_45;
        end
      endcase
    end
  end

  // Take the stored pair, without the odd symbol past the end of the walk
  always_ff @(posedge i_clk) begin
    for (int half = 0; half < HALVES; half++) begin
      logic counted;
      counted = valid_r[ANSWER-1] && !final_r[ANSWER-1] && (half == 0 || odd_r[ANSWER-1]);
      point_r[half][2] <= point[half];
      for (int stage = 3; stage <= TAKEN; stage++) point_r[half][stage] <= point_r[half][stage-1];
      group_r[half][2] <= group[half];
      for (int stage = 3; stage <= TERMS; stage++) group_r[half][stage] <= group_r[half][stage-1];
      counted_r[half][TAKEN] <= counted;
      for (int stage = TAKEN + 1; stage <= TERMS; stage++) begin
        counted_r[half][stage] <= counted_r[half][stage-1];
      end
    end
    symbol_r[0] <= (valid_r[ANSWER-1] && !final_r[ANSWER-1]) ? i_store_even : '0;
    symbol_r[1] <= (valid_r[ANSWER-1] && !final_r[ANSWER-1] && odd_r[ANSWER-1]) ? i_store_odd : '0;
  end

  // Multiply by the conjugate of the point and square the components
  for (genvar half = 0; half < HALVES; half++) begin : g_half
    pbd_demap_multiply #(
        .A_W(STORE_SYMBOL_W),
        .B_W(POINT_W)
    ) u_product_ic (
        .i_clk    (i_clk),
        .i_a      (symbol_r[half].i),
        .i_b      (point_r[half][TAKEN].c),
        .o_product(product_ic[half])
    );

    pbd_demap_multiply #(
        .A_W(STORE_SYMBOL_W),
        .B_W(POINT_W)
    ) u_product_qs (
        .i_clk    (i_clk),
        .i_a      (symbol_r[half].q),
        .i_b      (point_r[half][TAKEN].s),
        .o_product(product_qs[half])
    );

    pbd_demap_multiply #(
        .A_W(STORE_SYMBOL_W),
        .B_W(POINT_W)
    ) u_product_qc (
        .i_clk    (i_clk),
        .i_a      (symbol_r[half].q),
        .i_b      (point_r[half][TAKEN].c),
        .o_product(product_qc[half])
    );

    pbd_demap_multiply #(
        .A_W(STORE_SYMBOL_W),
        .B_W(POINT_W)
    ) u_product_is (
        .i_clk    (i_clk),
        .i_a      (symbol_r[half].i),
        .i_b      (point_r[half][TAKEN].s),
        .o_product(product_is[half])
    );

    pbd_demap_multiply #(
        .A_W(STORE_SYMBOL_W),
        .B_W(STORE_SYMBOL_W)
    ) u_square_i (
        .i_clk    (i_clk),
        .i_a      (symbol_r[half].i),
        .i_b      (symbol_r[half].i),
        .o_product(square_i[half])
    );

    pbd_demap_multiply #(
        .A_W(STORE_SYMBOL_W),
        .B_W(STORE_SYMBOL_W)
    ) u_square_q (
        .i_clk    (i_clk),
        .i_a      (symbol_r[half].q),
        .i_b      (symbol_r[half].q),
        .o_product(square_q[half])
    );
  end

  // Add the products of each symbol
  always_ff @(posedge i_clk) begin
    for (int half = 0; half < HALVES; half++) begin
      real_term_r[half] <= TERM_W'(product_ic[half]) + TERM_W'(product_qs[half]);
      imag_term_r[half] <= TERM_W'(product_qc[half]) - TERM_W'(product_is[half]);
      power_term_r[half] <= SYMBOL_POWER_W'(unsigned'(square_i[half]))
          + SYMBOL_POWER_W'(unsigned'(square_q[half]));
    end
  end

  // Sum the pair's terms by group
  always_ff @(posedge i_clk) begin
    for (int index = 0; index < GROUPS; index++) begin
      logic [1:0] member;
      for (int half = 0; half < HALVES; half++) begin
        member[half] = counted_r[half][TERMS] && (group_r[half][TERMS] == 1'(index));
      end
      real_pair_r[index] <= (member[0] ? PAIR_TERM_W'(real_term_r[0]) : '0)
          + (member[1] ? PAIR_TERM_W'(real_term_r[1]) : '0);
      imag_pair_r[index] <= (member[0] ? PAIR_TERM_W'(imag_term_r[0]) : '0)
          + (member[1] ? PAIR_TERM_W'(imag_term_r[1]) : '0);
      count_pair_r[index] <= 2'(member[0]) + 2'(member[1]);
    end
    power_pair_r   <= PAIR_POWER_W'(power_term_r[0]) + PAIR_POWER_W'(power_term_r[1]);
    symbols_pair_r <= 2'(counted_r[0][TERMS]) + 2'(counted_r[1][TERMS]);
  end

  // Accumulate the segment of each group and close it after its last pair
  always_ff @(posedge i_clk) begin
    for (int index = 0; index < GROUPS; index++) begin
      logic signed [SUM_W-1:0] real_sum;
      logic signed [SUM_W-1:0] imag_sum;
      logic [COUNT_W-1:0] count;
      real_sum = real_sum_r[index] + SUM_W'(real_pair_r[index]);
      imag_sum = imag_sum_r[index] + SUM_W'(imag_pair_r[index]);
      count = count_r[index] + COUNT_W'(count_pair_r[index]);
      if (i_clear || (valid_r[SUM-1] && close_r[SUM-1])) begin
        real_sum_r[index] <= '0;
        imag_sum_r[index] <= '0;
        count_r[index] <= '0;
      end else if (valid_r[SUM-1]) begin
        real_sum_r[index] <= real_sum;
        imag_sum_r[index] <= imag_sum;
        count_r[index] <= count;
      end
      if (valid_r[SUM-1] && close_r[SUM-1]) begin
        closed_real_r[index]  <= real_sum;
        closed_imag_r[index]  <= imag_sum;
        closed_count_r[index] <= count;
      end
    end
    if (i_clear) begin
      power_r   <= '0;
      symbols_r <= '0;
    end else if (valid_r[SUM-1]) begin
      power_r   <= power_r + POWER_SUM_W'(power_pair_r);
      symbols_r <= symbols_r + SYMBOLS_W'(symbols_pair_r);
    end
  end

  // Fit the two groups of a closed segment in consecutive cycles
  // Segments close at most every other cycle, because the flush entry follows the last symbol
  // after a gap, so the closed sums stay put until both groups are taken.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      closing_r <= '0;
      closing_final_r <= '0;
    end else begin
      closing_r <= {closing_r[0], valid_r[SUM-1] && close_r[SUM-1]};
      closing_final_r <= {closing_final_r[0], valid_r[SUM-1] && final_r[SUM-1]};
    end
  end

  always_ff @(posedge i_clk) begin
    logic second;
    logic signed [SUM_W-1:0] real_sum;
    logic signed [SUM_W-1:0] imag_sum;
    second   = !closing_r[0];
    real_sum = closed_real_r[second];
    imag_sum = closed_imag_r[second];
    rounded_real_r <= ROUNDED_W'((real_sum + SUM_W'(1 << (ROUND_SHIFT - 1))) >>> ROUND_SHIFT);
    rounded_imag_r <= ROUNDED_W'((imag_sum + SUM_W'(1 << (ROUND_SHIFT - 1))) >>> ROUND_SHIFT);
    fit_count_r[0] <= closed_count_r[second];
    fit_count_r[1] <= fit_count_r[0];
    fit_count_r[2] <= fit_count_r[1];
    energy_r <= ENERGY_W'(unsigned'(square_real)) + ENERGY_W'(unsigned'(square_imag));
    inverse_r <= fit_inverse(fit_count_r[2]);
    term_r <= FITTED_W'(unsigned'(scaled) >> SCALE_SHIFT) + FITTED_W'(scaled[SCALE_SHIFT-1]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fit_valid_r <= '0;
      fit_final_r <= '0;
    end else begin
      fit_valid_r <= {fit_valid_r[5:0], closing_r != '0 && closed_count_r[!closing_r[0]] != '0};
      fit_final_r <= {fit_final_r[5:0], closing_r[1] && closing_final_r[1]};
    end
  end

  pbd_demap_multiply #(
      .A_W(ROUNDED_W),
      .B_W(ROUNDED_W)
  ) u_square_real (
      .i_clk    (i_clk),
      .i_a      (rounded_real_r),
      .i_b      (rounded_real_r),
      .o_product(square_real)
  );

  pbd_demap_multiply #(
      .A_W(ROUNDED_W),
      .B_W(ROUNDED_W)
  ) u_square_imag (
      .i_clk    (i_clk),
      .i_a      (rounded_imag_r),
      .i_b      (rounded_imag_r),
      .o_product(square_imag)
  );

  pbd_demap_multiply #(
      .A_W(ENERGY_W + 1),
      .B_W(INVERSE_W + 1)
  ) u_scaled (
      .i_clk    (i_clk),
      .i_a      ({1'b0, energy_r}),
      .i_b      ({1'b0, inverse_r}),
      .o_product(scaled)
  );

  // Add every fit to the fitted energy and count it
  always_ff @(posedge i_clk) begin
    if (i_clear) begin
      fitted_r <= '0;
      fits_r   <= '0;
    end else if (fit_valid_r[6]) begin
      fitted_r <= fitted_r + term_r;
      fits_r   <= fits_r + 1'b1;
    end
  end

  // Form the signal and the total once the last fit is in
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ratio_step_r <= '0;
    end else begin
      ratio_step_r <= {ratio_step_r[RATIO_STEPS-2:0], fit_final_r[6]};
    end
  end

  always_ff @(posedge i_clk) begin
    symbols_operand_r <= symbols_r;
    fits_operand_r <= fits_r;
    remaining_operand_r <= symbols_r - SYMBOLS_W'(fits_r);
    fitted_operand_r <= fitted_r;
    power_operand_r <= power_r;
  end

  pbd_demap_multiply #(
      .A_W(FITTED_W + 1),
      .B_W(SYMBOLS_W + 1)
  ) u_signal (
      .i_clk    (i_clk),
      .i_a      ({1'b0, fitted_operand_r}),
      .i_b      ({1'b0, symbols_operand_r}),
      .o_product(signal_product)
  );

  pbd_demap_multiply #(
      .A_W(POWER_SUM_W + 1),
      .B_W(FITS_W + 1)
  ) u_fit (
      .i_clk    (i_clk),
      .i_a      ({1'b0, power_operand_r}),
      .i_b      ({1'b0, fits_operand_r}),
      .o_product(fit_product)
  );

  pbd_demap_multiply #(
      .A_W(POWER_SUM_W + 1),
      .B_W(SYMBOLS_W + 1)
  ) u_total (
      .i_clk    (i_clk),
      .i_a      ({1'b0, power_operand_r}),
      .i_b      ({1'b0, remaining_operand_r}),
      .o_product(total_product)
  );

  // Subtract in a stage of its own, then clamp, find the leading ones and normalise
  // The total is 0 only when every stored symbol rounded to 0, and it is then taken as 1.
  always_ff @(posedge i_clk) begin
    difference_r <= DIFFERENCE_W'(signal_product) - DIFFERENCE_W'(fit_product);
    total_r <= TOTAL_PRODUCT_W'(unsigned'(total_product));
    signal_kept_r <= (difference_r > 0) ? unsigned'(difference_r) : DIFFERENCE_W'(1);
    total_kept_r <= (total_r != '0) ? total_r : TOTAL_PRODUCT_W'(1);
    msb_signal_r <= leading_one(64'(signal_kept_r));
    msb_total_r <= leading_one(64'(total_kept_r));
    if (ratio_step_r[RATIO_STEPS-2]) begin
      ratio_r.signal <= normalise(64'(signal_kept_r), msb_signal_r);
      ratio_r.signal_exponent <= EXPONENT_W'(msb_signal_r) - EXPONENT_W'(MANTISSA_W - 1);
      ratio_r.total <= normalise(64'(total_kept_r), msb_total_r);
      ratio_r.total_exponent <= EXPONENT_W'(msb_total_r) - EXPONENT_W'(MANTISSA_W - 1);
    end
  end

  assign o_done   = ratio_step_r[RATIO_STEPS-1];
  assign o_enough = (symbols_r >= SYMBOLS_W'(FIT_MINIMUM));
  assign o_ratio  = ratio_r;

`ifndef SYNTHESIS
  a_store_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_r[ANSWER-1] && !final_r[ANSWER-1] |-> i_store_valid);

  a_closes_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    closing_r[0] |-> !(valid_r[SUM-1] && close_r[SUM-1]));

  a_group_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    closing_r != '0 |-> closed_count_r[!closing_r[0]] <= COUNT_W'(1 << FIT_SEGMENT_W));

  a_clear_when_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_clear |-> valid_r == '0 && fit_valid_r == '0 && ratio_step_r == '0);
`endif

endmodule

// Gain fit over decoded symbols

module pbd_demap_fit
  import pbd_pkg::*;
  import pbd_demap_pkg::*;
(
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  logic                              i_clear,
    input  modulation_e                       i_modulation,
    input  logic            [           63:0] i_labels,
    input  logic                              i_segment_valid,
    input  segment_bits_t                     i_segment_bits,
    input  stored_segment_t                   i_segment_symbols,
    input  logic            [FIT_SEGMENT_W:0] i_segment_count,
    input  logic                              i_segment_last,
    output logic                              o_done,
    output logic                              o_enough,
    output refit_t                            o_ratio
);

  localparam int GROUPS = 2;
  localparam int LEVELS = FIT_SEGMENT_W - 1;
  localparam int PRODUCT_W = STORE_SYMBOL_W + POINT_W;
  // A stored symbol's correlation with a point stays below 255 (11585 + 11585) < 2^23
  localparam int TERM_W = 24;
  localparam int SQUARE_W = 2 * STORE_SYMBOL_W;
  localparam int SYMBOL_POWER_W = SQUARE_W + 1;
  localparam int SEGMENT_POWER_W = SYMBOL_POWER_W + FIT_SEGMENT_W;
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
  localparam int RATIO_STEPS = 6;

  // Segment stages, counted in cycles after the segment was taken
  localparam int TAKEN = 1;
  localparam int TERMS = TAKEN + 3;
  localparam int SUM = TERMS + LEVELS + 1;
  localparam int ENERGY = SUM + 3;
  localparam int SCALED = ENERGY + 2;
  localparam int TERM = SCALED + 1;
  localparam int STAGES = TERM;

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

  // Segment flags
  logic [STAGES:1] valid_r;
  logic [STAGES:1] last_r;

  // Symbol lanes
  point_t point[FIT_SEGMENT];
  logic group[FIT_SEGMENT];
  point_t point_r[FIT_SEGMENT];
  stored_symbol_t symbol_r[FIT_SEGMENT];
  logic [GROUPS-1:0] member_r[FIT_SEGMENT][TAKEN:TERMS];
  /* verilator lint_off UNUSEDSIGNAL */
  // The top bit only repeats the sign, because no product of a point reaches 2^20
  logic signed [PRODUCT_W-1:0] product_ic[FIT_SEGMENT];
  logic signed [PRODUCT_W-1:0] product_qs[FIT_SEGMENT];
  logic signed [PRODUCT_W-1:0] product_qc[FIT_SEGMENT];
  logic signed [PRODUCT_W-1:0] product_is[FIT_SEGMENT];
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [SQUARE_W-1:0] square_i[FIT_SEGMENT];
  logic signed [SQUARE_W-1:0] square_q[FIT_SEGMENT];
  logic signed [TERM_W-1:0] real_term_r[GROUPS][FIT_SEGMENT];
  logic signed [TERM_W-1:0] imag_term_r[GROUPS][FIT_SEGMENT];
  logic [SYMBOL_POWER_W-1:0] power_term_r[FIT_SEGMENT];

  // Adder trees
  logic signed [SUM_W-1:0] real_level_r[GROUPS][1:LEVELS][FIT_SEGMENT/2];
  logic signed [SUM_W-1:0] imag_level_r[GROUPS][1:LEVELS][FIT_SEGMENT/2];
  logic [COUNT_W-1:0] count_level_r[GROUPS][1:LEVELS][FIT_SEGMENT/2];
  logic [SEGMENT_POWER_W-1:0] power_level_r[1:LEVELS][FIT_SEGMENT/2];
  logic [COUNT_W-1:0] count_sum_r[GROUPS];
  logic [SEGMENT_POWER_W-1:0] power_sum_r;

  // Fitted energy of each group
  logic signed [ROUNDED_W-1:0] rounded_real_r[GROUPS];
  logic signed [ROUNDED_W-1:0] rounded_imag_r[GROUPS];
  logic [COUNT_W-1:0] fit_count_r[GROUPS][SUM+1:ENERGY-1];
  /* verilator lint_off UNUSEDSIGNAL */
  // A square has no sign
  logic signed [ROUNDED_SQUARE_W-1:0] square_real[GROUPS];
  logic signed [ROUNDED_SQUARE_W-1:0] square_imag[GROUPS];
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ENERGY_W-1:0] energy_r[GROUPS];
  logic [INVERSE_W-1:0] inverse_r[GROUPS];
  logic fitted_group_r[GROUPS][ENERGY:SCALED];
  logic signed [SCALED_W-1:0] scaled[GROUPS];
  logic [FITTED_W-1:0] group_fitted_r[GROUPS];

  // Burst sums
  logic [POWER_SUM_W-1:0] power_r;
  logic [SYMBOLS_W-1:0] symbols_r;
  logic [FITTED_W-1:0] fitted_r;
  logic [FITS_W-1:0] fits_r;

  // Ratio
  logic [RATIO_STEPS-1:0] ratio_step_r;
  logic [SYMBOLS_W-1:0] remaining_r;
  logic signed [SIGNAL_PRODUCT_W-1:0] signal_product;
  logic signed [FIT_PRODUCT_W-1:0] fit_product;
  logic signed [TOTAL_PRODUCT_W-1:0] total_product;
  logic signed [DIFFERENCE_W-1:0] difference;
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

  // Pass the segment flags down the pipeline
  // Bit k of each flag register holds the segment taken k cycles before. The symbols meet their
  // points at TAKEN, the lane terms are ready at TERMS, the rounded gains at SUM, the scaled
  // energies at SCALED, and the fits of the segment are in the group sums at TERM.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      last_r  <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-1:1], i_segment_valid};
      last_r  <= {last_r[STAGES-1:1], i_segment_valid && i_segment_last};
    end
  end

  // Map the decoded bits of every lane to its sent point and group
  always_comb begin
    for (int lane = 0; lane < FIT_SEGMENT; lane++) begin
      logic [APSK_BITS-1:0] label;
      logic [APSK_BITS-1:0] value;
      value = {
        i_segment_bits[0][lane],
        i_segment_bits[1][lane],
        i_segment_bits[2][lane],
        i_segment_bits[3][lane]
      };
      label = i_labels[4*value+:4];
      group[lane] = 1'b0;
      case (i_modulation)
        MOD_8PSK: point[lane] = psk8_point(value[3:1]);
        MOD_16APSK: begin
          point[lane] = apsk_point(label);
          group[lane] = (label >= 4'd4);
        end
        default: begin
          point[lane].c = i_segment_bits[0][lane] ? -COS_45 : COS_45;
          point[lane].s = i_segment_bits[1][lane] ? -COS_45 : COS_45;
        end
      endcase
    end
  end

  // Take the stored segment, without the lanes past the end of the walk
  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < FIT_SEGMENT; lane++) begin
      logic counted;
      counted = i_segment_valid && (COUNT_W'(lane) < i_segment_count);
      point_r[lane] <= point[lane];
      symbol_r[lane] <= counted ? i_segment_symbols[lane] : '0;
      member_r[lane][TAKEN] <= {counted && group[lane], counted && !group[lane]};
      for (int stage = TAKEN + 1; stage <= TERMS; stage++) begin
        member_r[lane][stage] <= member_r[lane][stage-1];
      end
    end
  end

  // Multiply by the conjugate of the point and square the components
  for (genvar lane = 0; lane < FIT_SEGMENT; lane++) begin : g_lane
    pbd_demap_multiply #(
        .A_W(STORE_SYMBOL_W),
        .B_W(POINT_W)
    ) u_product_ic (
        .i_clk    (i_clk),
        .i_a      (symbol_r[lane].i),
        .i_b      (point_r[lane].c),
        .o_product(product_ic[lane])
    );

    pbd_demap_multiply #(
        .A_W(STORE_SYMBOL_W),
        .B_W(POINT_W)
    ) u_product_qs (
        .i_clk    (i_clk),
        .i_a      (symbol_r[lane].q),
        .i_b      (point_r[lane].s),
        .o_product(product_qs[lane])
    );

    pbd_demap_multiply #(
        .A_W(STORE_SYMBOL_W),
        .B_W(POINT_W)
    ) u_product_qc (
        .i_clk    (i_clk),
        .i_a      (symbol_r[lane].q),
        .i_b      (point_r[lane].c),
        .o_product(product_qc[lane])
    );

    pbd_demap_multiply #(
        .A_W(STORE_SYMBOL_W),
        .B_W(POINT_W)
    ) u_product_is (
        .i_clk    (i_clk),
        .i_a      (symbol_r[lane].i),
        .i_b      (point_r[lane].s),
        .o_product(product_is[lane])
    );

    pbd_demap_multiply #(
        .A_W(STORE_SYMBOL_W),
        .B_W(STORE_SYMBOL_W)
    ) u_square_i (
        .i_clk    (i_clk),
        .i_a      (symbol_r[lane].i),
        .i_b      (symbol_r[lane].i),
        .o_product(square_i[lane])
    );

    pbd_demap_multiply #(
        .A_W(STORE_SYMBOL_W),
        .B_W(STORE_SYMBOL_W)
    ) u_square_q (
        .i_clk    (i_clk),
        .i_a      (symbol_r[lane].q),
        .i_b      (symbol_r[lane].q),
        .o_product(square_q[lane])
    );
  end

  // Add the products of each lane and place them in the lane's group
  // The group split is made here, so that the first tree stage is a bare four-operand add.
  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < FIT_SEGMENT; lane++) begin
      logic signed [TERM_W-1:0] real_term;
      logic signed [TERM_W-1:0] imag_term;
      real_term = TERM_W'(product_ic[lane]) + TERM_W'(product_qs[lane]);
      imag_term = TERM_W'(product_qc[lane]) - TERM_W'(product_is[lane]);
      for (int index = 0; index < GROUPS; index++) begin
        real_term_r[index][lane] <= member_r[lane][TERMS-1][index] ? real_term : '0;
        imag_term_r[index][lane] <= member_r[lane][TERMS-1][index] ? imag_term : '0;
      end
      power_term_r[lane] <= SYMBOL_POWER_W'(unsigned'(square_i[lane]))
          + SYMBOL_POWER_W'(unsigned'(square_q[lane]));
    end
  end

  // Sum the lanes by group, two to one in each stage
  // A lane outside the walk holds a zero symbol, so only the counts need its flags. Every level
  // is kept at the width of the whole sum, and each stage holds one two-operand add.
  always_ff @(posedge i_clk) begin
    for (int index = 0; index < GROUPS; index++) begin
      for (int node = 0; node < FIT_SEGMENT / 2; node++) begin
        real_level_r[index][1][node] <= SUM_W'(real_term_r[index][2*node])
            + SUM_W'(real_term_r[index][2*node+1]);
        imag_level_r[index][1][node] <= SUM_W'(imag_term_r[index][2*node])
            + SUM_W'(imag_term_r[index][2*node+1]);
        count_level_r[index][1][node] <= COUNT_W'(member_r[2*node][TERMS][index])
            + COUNT_W'(member_r[2*node+1][TERMS][index]);
      end
      for (int level = 2; level <= LEVELS; level++) begin
        for (int node = 0; node < (FIT_SEGMENT >> level); node++) begin
          real_level_r[index][level][node] <= real_level_r[index][level-1][2*node]
              + real_level_r[index][level-1][2*node+1];
          imag_level_r[index][level][node] <= imag_level_r[index][level-1][2*node]
              + imag_level_r[index][level-1][2*node+1];
          count_level_r[index][level][node] <= count_level_r[index][level-1][2*node]
              + count_level_r[index][level-1][2*node+1];
        end
      end
    end
    for (int node = 0; node < FIT_SEGMENT / 2; node++) begin
      power_level_r[1][node] <= SEGMENT_POWER_W'(power_term_r[2*node])
          + SEGMENT_POWER_W'(power_term_r[2*node+1]);
    end
    for (int level = 2; level <= LEVELS; level++) begin
      for (int node = 0; node < (FIT_SEGMENT >> level); node++) begin
        power_level_r[level][node] <= power_level_r[level-1][2*node]
            + power_level_r[level-1][2*node+1];
      end
    end
  end

  // Close the segment and round the gain of each group
  always_ff @(posedge i_clk) begin
    for (int index = 0; index < GROUPS; index++) begin
      rounded_real_r[index] <= ROUNDED_W'((real_level_r[index][LEVELS][0]
          + real_level_r[index][LEVELS][1] + SUM_W'(1 << (ROUND_SHIFT - 1))) >>> ROUND_SHIFT);
      rounded_imag_r[index] <= ROUNDED_W'((imag_level_r[index][LEVELS][0]
          + imag_level_r[index][LEVELS][1] + SUM_W'(1 << (ROUND_SHIFT - 1))) >>> ROUND_SHIFT);
      count_sum_r[index] <= count_level_r[index][LEVELS][0] + count_level_r[index][LEVELS][1];
      fit_count_r[index][SUM+1] <= count_sum_r[index];
      for (int stage = SUM + 2; stage < ENERGY; stage++) begin
        fit_count_r[index][stage] <= fit_count_r[index][stage-1];
      end
    end
    power_sum_r <= power_level_r[LEVELS][0] + power_level_r[LEVELS][1];
  end

  always_ff @(posedge i_clk) begin
    if (i_clear) begin
      power_r   <= '0;
      symbols_r <= '0;
    end else if (valid_r[SUM]) begin
      power_r   <= power_r + POWER_SUM_W'(power_sum_r);
      symbols_r <= symbols_r + SYMBOLS_W'(count_sum_r[0]) + SYMBOLS_W'(count_sum_r[1]);
    end
  end

  // Fit one gain to each group of the segment
  for (genvar index = 0; index < GROUPS; index++) begin : g_group
    pbd_demap_square #(
        .A_W(ROUNDED_W)
    ) u_square_real (
        .i_clk   (i_clk),
        .i_a     (rounded_real_r[index]),
        .o_square(square_real[index])
    );

    pbd_demap_square #(
        .A_W(ROUNDED_W)
    ) u_square_imag (
        .i_clk   (i_clk),
        .i_a     (rounded_imag_r[index]),
        .o_square(square_imag[index])
    );

    always_ff @(posedge i_clk) begin
      energy_r[index] <= ENERGY_W'(unsigned'(square_real[index]))
          + ENERGY_W'(unsigned'(square_imag[index]));
      inverse_r[index] <= fit_inverse(fit_count_r[index][ENERGY-1]);
      fitted_group_r[index][ENERGY] <= (fit_count_r[index][ENERGY-1] != '0);
      for (int stage = ENERGY + 1; stage <= SCALED; stage++) begin
        fitted_group_r[index][stage] <= fitted_group_r[index][stage-1];
      end
    end

    pbd_demap_multiply #(
        .A_W(ENERGY_W + 1),
        .B_W(INVERSE_W + 1)
    ) u_scaled (
        .i_clk    (i_clk),
        .i_a      ({1'b0, energy_r[index]}),
        .i_b      ({1'b0, inverse_r[index]}),
        .o_product(scaled[index])
    );
  end

  // Round the fit of each group into its own sum and count the fits
  // The rounding bit enters the add as its carry, so each group sum takes one add a stage, and the
  // two sums meet in fitted_r a cycle later, when the ratio steps begin.
  always_ff @(posedge i_clk) begin
    if (i_clear) begin
      for (int index = 0; index < GROUPS; index++) group_fitted_r[index] <= '0;
      fits_r <= '0;
    end else if (valid_r[SCALED]) begin
      for (int index = 0; index < GROUPS; index++) begin
        group_fitted_r[index] <= group_fitted_r[index]
            + FITTED_W'(unsigned'(scaled[index]) >> SCALE_SHIFT)
            + FITTED_W'(scaled[index][SCALE_SHIFT-1]);
      end
      fits_r <= fits_r + FITS_W'(fitted_group_r[0][SCALED]) + FITS_W'(fitted_group_r[1][SCALED]);
    end
  end

  // Add the group sums into the fitted energy
  always_ff @(posedge i_clk) begin
    fitted_r <= group_fitted_r[0] + group_fitted_r[1];
  end

  // Form the signal and the total once the last fit is in
  // The products take the burst sums straight from their registers, which hold still from the
  // last fit to the next walk.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ratio_step_r <= '0;
    end else begin
      ratio_step_r <= {ratio_step_r[RATIO_STEPS-2:0], last_r[TERM]};
    end
  end

  // Register the symbols left after the fits, which hold still before the ratio steps begin
  always_ff @(posedge i_clk) begin
    remaining_r <= symbols_r - SYMBOLS_W'(fits_r);
  end

  pbd_demap_multiply #(
      .A_W(FITTED_W + 1),
      .B_W(SYMBOLS_W + 1)
  ) u_signal (
      .i_clk    (i_clk),
      .i_a      ({1'b0, fitted_r}),
      .i_b      ({1'b0, symbols_r}),
      .o_product(signal_product)
  );

  pbd_demap_multiply #(
      .A_W(POWER_SUM_W + 1),
      .B_W(FITS_W + 1)
  ) u_fit (
      .i_clk    (i_clk),
      .i_a      ({1'b0, power_r}),
      .i_b      ({1'b0, fits_r}),
      .o_product(fit_product)
  );

  pbd_demap_multiply #(
      .A_W(POWER_SUM_W + 1),
      .B_W(SYMBOLS_W + 1)
  ) u_total (
      .i_clk    (i_clk),
      .i_a      ({1'b0, power_r}),
      .i_b      ({1'b0, remaining_r}),
      .o_product(total_product)
  );

  // Subtract and clamp, then find the leading ones and normalise
  // The total is 0 only when every stored symbol rounded to 0, and it is then taken as 1.
  assign difference = DIFFERENCE_W'(signal_product) - DIFFERENCE_W'(fit_product);

  always_ff @(posedge i_clk) begin
    signal_kept_r <= (difference > 0) ? unsigned'(difference) : DIFFERENCE_W'(1);
    total_kept_r <= (total_product != '0) ? TOTAL_PRODUCT_W'(unsigned'(total_product))
        : TOTAL_PRODUCT_W'(1);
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
  assign o_enough = (symbols_r > SYMBOLS_W'(fits_r));
  assign o_ratio  = ratio_r;

`ifndef SYNTHESIS
  a_segment_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_segment_valid |-> i_segment_count != '0 && i_segment_count <= COUNT_W'(FIT_SEGMENT));

  a_group_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_r[SUM] |-> 32'(count_sum_r[0]) + 32'(count_sum_r[1]) <= FIT_SEGMENT);

  a_clear_when_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_clear |-> valid_r == '0 && ratio_step_r == '0);
`endif

endmodule

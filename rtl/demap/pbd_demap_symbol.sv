// Max-log LLRs and estimator terms

module pbd_demap_symbol
  import pbd_pkg::*;
  import pbd_demap_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_valid,
    input  symbol_beat_t                    i_symbol,
    input  modulation_e                     i_modulation,
    input  logic         [     SCALE_W-1:0] i_scale,
    input  logic         [     SHIFT_W-1:0] i_shift,
    input  apsk_shape_t                     i_apsk,
    input  logic         [ APSK_POINTS-1:0] i_apsk_zero  [APSK_BITS],
    input  logic         [ APSK_POINTS-1:0] i_apsk_one   [APSK_BITS],
    output logic                            o_valid,
    output symbol_beat_t                    o_symbol,
    output llr_t         [      QM_MAX-1:0] o_llr,
    output logic         [            17:0] o_correlation,
    output logic signed  [QUADRATURE_W-1:0] o_quadrature,
    output logic         [            23:0] o_power,
    output logic         [            15:0] o_error,
    output logic         [    RADIUS_W-1:0] o_energy,
    output logic                            o_busy
);

  localparam int STAGES = 12;
  localparam int PROJECTION_W = SYMBOL_W + 1;
  localparam int METRIC_W = 21;
  localparam int WIDE_W = PROJECTION_W + RADIUS_W + 1;
  localparam int PRODUCT_W = METRIC_W + SCALE_W + 1;
  localparam int PSK8_BITS = 3;
  localparam int PSK8_POINTS = 8;
  localparam int OUTER_ANGLES = 6;

  typedef logic signed [PROJECTION_W-1:0] projection_t;
  typedef logic signed [METRIC_W-1:0] metric_t;
  typedef logic signed [WIDE_W-1:0] wide_t;

  typedef struct packed {
    symbol_beat_t symbol;
    modulation_e modulation;
    logic [SCALE_W-1:0] scale;
    logic [SHIFT_W-1:0] shift;
  } carry_t;

  // 8PSK points of each bit value, as indices into the projection list
  localparam logic [PSK8_POINTS-1:0] PSK8_ZERO[PSK8_BITS] = '{
      8'b0000_1111,
      8'b1100_0011,
      8'b1001_1001
  };
  localparam metric_t METRIC_FLOOR = {1'b1, {(METRIC_W - 1) {1'b0}}};

  logic [STAGES-1:0] valid_r;
  carry_t carry_r[STAGES];

  logic signed [SYMBOL_W-1:0] in_phase_r[5];
  logic signed [SYMBOL_W-1:0] quadrature_r[5];
  logic [SYMBOL_W:0] magnitude_i_r;
  logic [SYMBOL_W:0] magnitude_q_r;
  logic signed [SYMBOL_W:0] distance_i;
  logic signed [SYMBOL_W:0] distance_q;
  projection_t sum_r;
  projection_t difference_r;
  projection_t sum_half_r[3];
  projection_t difference_half_r[3];

  logic signed [SYMBOL_W+12:0] diagonal_i;
  logic signed [SYMBOL_W+12:0] diagonal_q;
  wide_t inner_sum;
  wide_t inner_difference;
  wide_t outer_sum;
  wide_t outer_difference;
  logic signed [WIDE_W-2:0] i_cos;
  logic signed [WIDE_W-2:0] i_sin;
  logic signed [WIDE_W-2:0] q_cos;
  logic signed [WIDE_W-2:0] q_sin;
  logic signed [2*SYMBOL_W-1:0] square_i;
  logic signed [2*SYMBOL_W-1:0] square_q;
  logic signed [2*SYMBOL_W+1:0] error_i;
  logic signed [2*SYMBOL_W+1:0] error_q;
  logic [SYMBOL_W+1:0] qpsk_correlation_r[3];

  projection_t projection[PSK8_POINTS];
  projection_t pair_r[PSK8_BITS][2][2];
  projection_t best_r[PSK8_BITS][2];
  metric_t inner_term_r[2];
  metric_t outer_term_r[OUTER_ANGLES];
  metric_t apsk_metric_r[APSK_POINTS];
  metric_t apsk_group_r[APSK_BITS][2][4];
  metric_t apsk_best_r[APSK_BITS][2];
  metric_t inner_best_r;
  metric_t outer_group_r[3];
  metric_t outer_best_r;
  metric_t inner_total_r[2];
  metric_t outer_total_r;
  metric_t ring_best;
  metric_t inner_delay_r;
  logic inner_wins_r;
  logic [RADIUS_W-1:0] energy_r[4];
  logic [23:0] power_r[9];
  logic [15:0] error_r[9];
  logic [2*SYMBOL_W-6:0] error_scaled;

  metric_t psk_metric_r[3][QM_MAX];
  metric_t metric_r[QM_MAX];
  logic [17:0] correlation_r[8];
  logic signed [QUADRATURE_W-1:0] qpsk_quadrature_r[6];
  projection_t psk8_winner_r[4];
  logic [2:0] psk8_index_r[4];
  projection_t psk8_final_r[2];
  logic [2:0] psk8_final_index_r[2];
  logic [2:0] psk8_decided_r;
  projection_t psk8_base_r[3][4];
  logic signed [QUADRATURE_W-1:0] psk8_quadrature_r;
  logic signed [QUADRATURE_W-1:0] quadrature_out_r[5];
  logic signed [PRODUCT_W-1:0] product[QM_MAX];
  logic signed [PRODUCT_W-1:0] rounded_r[QM_MAX];
  llr_t llr_r[QM_MAX];
  logic [PRODUCT_W-1:0] half;

  function automatic projection_t larger(input projection_t a, input projection_t b);
    return (a > b) ? a : b;
  endfunction

  function automatic metric_t largest(input metric_t a, input metric_t b);
    return (a > b) ? a : b;
  endfunction

  function automatic metric_t shifted(input wide_t value);
    return metric_t'(value >>> 12);
  endfunction

  function automatic llr_t saturate(input logic signed [PRODUCT_W-1:0] value);
    if (value > PRODUCT_W'(signed'(LLR_MAX))) return llr_t'(LLR_MAX);
    if (value < -PRODUCT_W'(signed'(LLR_MAX))) return llr_t'(-LLR_MAX);
    return value[LLR_W-1:0];
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-2:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    carry_r[0].symbol <= i_symbol;
    carry_r[0].modulation <= i_modulation;
    carry_r[0].scale <= i_scale;
    carry_r[0].shift <= i_shift;
    for (int stage = 1; stage < STAGES; stage++) begin
      carry_r[stage] <= carry_r[stage-1];
    end
  end

  // Register the symbol, its magnitudes and its diagonals
  always_ff @(posedge i_clk) begin
    in_phase_r[0]   <= i_symbol.symbol.i;
    quadrature_r[0] <= i_symbol.symbol.q;
    for (int stage = 1; stage < 5; stage++) begin
      in_phase_r[stage]   <= in_phase_r[stage-1];
      quadrature_r[stage] <= quadrature_r[stage-1];
    end
    magnitude_i_r <= i_symbol.symbol.i[SYMBOL_W-1] ? -(SYMBOL_W + 1)'(signed'(i_symbol.symbol.i))
        : (SYMBOL_W + 1)'(i_symbol.symbol.i);
    magnitude_q_r <= i_symbol.symbol.q[SYMBOL_W-1] ? -(SYMBOL_W + 1)'(signed'(i_symbol.symbol.q))
        : (SYMBOL_W + 1)'(i_symbol.symbol.q);
    sum_r <= PROJECTION_W'(i_symbol.symbol.i) + PROJECTION_W'(i_symbol.symbol.q);
    difference_r <= PROJECTION_W'(i_symbol.symbol.q) - PROJECTION_W'(i_symbol.symbol.i);
    sum_half_r[0] <= projection_t'((PROJECTION_W'(i_symbol.symbol.i) + PROJECTION_W'(i_symbol.symbol.q)) >>> 1);
    difference_half_r[0] <= projection_t'((PROJECTION_W'(i_symbol.symbol.q) - PROJECTION_W'(i_symbol.symbol.i)) >>> 1);
    sum_half_r[1] <= sum_half_r[0];
    sum_half_r[2] <= sum_half_r[1];
    difference_half_r[1] <= difference_half_r[0];
    difference_half_r[2] <= difference_half_r[1];
  end

  assign distance_i = signed'(magnitude_i_r) - (SYMBOL_W + 1)'(QPSK_AMPLITUDE);
  assign distance_q = signed'(magnitude_q_r) - (SYMBOL_W + 1)'(QPSK_AMPLITUDE);

  // Multiply in two register stages
  pbd_demap_multiply #(
      .A_W(SYMBOL_W),
      .B_W(13)
  ) u_diagonal_i (
      .i_clk    (i_clk),
      .i_a      (in_phase_r[0]),
      .i_b      (13'(QPSK_AMPLITUDE)),
      .o_product(diagonal_i)
  );

  pbd_demap_multiply #(
      .A_W(SYMBOL_W),
      .B_W(13)
  ) u_diagonal_q (
      .i_clk    (i_clk),
      .i_a      (quadrature_r[0]),
      .i_b      (13'(QPSK_AMPLITUDE)),
      .o_product(diagonal_q)
  );

  pbd_demap_multiply #(
      .A_W(PROJECTION_W),
      .B_W(RADIUS_W + 1)
  ) u_inner_sum (
      .i_clk    (i_clk),
      .i_a      (sum_r),
      .i_b      ({1'b0, i_apsk.inner_half}),
      .o_product(inner_sum)
  );

  pbd_demap_multiply #(
      .A_W(PROJECTION_W),
      .B_W(RADIUS_W + 1)
  ) u_inner_difference (
      .i_clk    (i_clk),
      .i_a      (difference_r),
      .i_b      ({1'b0, i_apsk.inner_half}),
      .o_product(inner_difference)
  );

  pbd_demap_multiply #(
      .A_W(PROJECTION_W),
      .B_W(RADIUS_W + 1)
  ) u_outer_sum (
      .i_clk    (i_clk),
      .i_a      (sum_r),
      .i_b      ({1'b0, i_apsk.outer_half}),
      .o_product(outer_sum)
  );

  pbd_demap_multiply #(
      .A_W(PROJECTION_W),
      .B_W(RADIUS_W + 1)
  ) u_outer_difference (
      .i_clk    (i_clk),
      .i_a      (difference_r),
      .i_b      ({1'b0, i_apsk.outer_half}),
      .o_product(outer_difference)
  );

  pbd_demap_multiply #(
      .A_W(SYMBOL_W),
      .B_W(RADIUS_W + 1)
  ) u_i_cos (
      .i_clk    (i_clk),
      .i_a      (in_phase_r[0]),
      .i_b      ({1'b0, i_apsk.outer_cos}),
      .o_product(i_cos)
  );

  pbd_demap_multiply #(
      .A_W(SYMBOL_W),
      .B_W(RADIUS_W + 1)
  ) u_i_sin (
      .i_clk    (i_clk),
      .i_a      (in_phase_r[0]),
      .i_b      ({1'b0, i_apsk.outer_sin}),
      .o_product(i_sin)
  );

  pbd_demap_multiply #(
      .A_W(SYMBOL_W),
      .B_W(RADIUS_W + 1)
  ) u_q_cos (
      .i_clk    (i_clk),
      .i_a      (quadrature_r[0]),
      .i_b      ({1'b0, i_apsk.outer_cos}),
      .o_product(q_cos)
  );

  pbd_demap_multiply #(
      .A_W(SYMBOL_W),
      .B_W(RADIUS_W + 1)
  ) u_q_sin (
      .i_clk    (i_clk),
      .i_a      (quadrature_r[0]),
      .i_b      ({1'b0, i_apsk.outer_sin}),
      .o_product(q_sin)
  );

  pbd_demap_multiply #(
      .A_W(SYMBOL_W),
      .B_W(SYMBOL_W)
  ) u_square_i (
      .i_clk    (i_clk),
      .i_a      (in_phase_r[0]),
      .i_b      (in_phase_r[0]),
      .o_product(square_i)
  );

  pbd_demap_multiply #(
      .A_W(SYMBOL_W),
      .B_W(SYMBOL_W)
  ) u_square_q (
      .i_clk    (i_clk),
      .i_a      (quadrature_r[0]),
      .i_b      (quadrature_r[0]),
      .o_product(square_q)
  );

  pbd_demap_multiply #(
      .A_W(SYMBOL_W + 1),
      .B_W(SYMBOL_W + 1)
  ) u_error_i (
      .i_clk    (i_clk),
      .i_a      (distance_i),
      .i_b      (distance_i),
      .o_product(error_i)
  );

  pbd_demap_multiply #(
      .A_W(SYMBOL_W + 1),
      .B_W(SYMBOL_W + 1)
  ) u_error_q (
      .i_clk    (i_clk),
      .i_a      (distance_q),
      .i_b      (distance_q),
      .o_product(error_q)
  );

  always_ff @(posedge i_clk) begin
    qpsk_correlation_r[0] <= (SYMBOL_W + 2)'(magnitude_i_r) + (SYMBOL_W + 2)'(magnitude_q_r);
    qpsk_correlation_r[1] <= qpsk_correlation_r[0];
  end

  // Project onto the 8PSK points, scaled by one over root two
  always_comb begin
    projection[0] = projection_t'(diagonal_i >>> 12);
    projection[1] = sum_half_r[2];
    projection[2] = projection_t'(diagonal_q >>> 12);
    projection[3] = difference_half_r[2];
    projection[4] = -projection[0];
    projection[5] = -projection[1];
    projection[6] = -projection[2];
    projection[7] = -projection[3];
  end

  assign error_scaled = (2 * SYMBOL_W - 5)'(((2 * SYMBOL_W + 3)'(unsigned'(error_i))
      + (2 * SYMBOL_W + 3)'(unsigned'(error_q))) >> 8);

  // Correlate with the QPSK point a quarter turn ahead of the decided one
  always_ff @(posedge i_clk) begin
    logic signed [QUADRATURE_W-1:0] in_phase;
    logic signed [QUADRATURE_W-1:0] quadrature;
    in_phase   = QUADRATURE_W'(in_phase_r[0]);
    quadrature = QUADRATURE_W'(quadrature_r[0]);
    qpsk_quadrature_r[0] <= (in_phase_r[0][SYMBOL_W-1] ? -quadrature : quadrature)
        - (quadrature_r[0][SYMBOL_W-1] ? -in_phase : in_phase);
    for (int stage = 1; stage < 6; stage++) begin
      qpsk_quadrature_r[stage] <= qpsk_quadrature_r[stage-1];
    end
  end

  // Find the decided 8PSK point, the lowest index on a tie
  always_ff @(posedge i_clk) begin
    for (int pair = 0; pair < 4; pair++) begin
      if (projection[2*pair] >= projection[2*pair+1]) begin
        psk8_winner_r[pair] <= projection[2*pair];
        psk8_index_r[pair]  <= 3'(2 * pair);
      end else begin
        psk8_winner_r[pair] <= projection[2*pair+1];
        psk8_index_r[pair]  <= 3'(2 * pair + 1);
      end
    end
    for (int side = 0; side < 2; side++) begin
      if (psk8_winner_r[2*side] >= psk8_winner_r[2*side+1]) begin
        psk8_final_r[side] <= psk8_winner_r[2*side];
        psk8_final_index_r[side] <= psk8_index_r[2*side];
      end else begin
        psk8_final_r[side] <= psk8_winner_r[2*side+1];
        psk8_final_index_r[side] <= psk8_index_r[2*side+1];
      end
    end
    psk8_decided_r <= (psk8_final_r[0] >= psk8_final_r[1]) ? psk8_final_index_r[0]
        : psk8_final_index_r[1];
    for (int point = 0; point < 4; point++) psk8_base_r[0][point] <= projection[point];
    psk8_base_r[1] <= psk8_base_r[0];
    psk8_base_r[2] <= psk8_base_r[1];
  end

  // Take the projection onto the point a quarter turn ahead
  always_ff @(posedge i_clk) begin
    logic [2:0] ahead;
    projection_t value;
    ahead = psk8_decided_r + 3'd2;
    value = ahead[2] ? -psk8_base_r[2][ahead[1:0]] : psk8_base_r[2][ahead[1:0]];
    psk8_quadrature_r <= QUADRATURE_W'(value) <<< 1;
  end

  // Keep the quadrature term of the burst's modulation
  always_ff @(posedge i_clk) begin
    case (carry_r[6].modulation)
      MOD_QPSK: quadrature_out_r[0] <= qpsk_quadrature_r[5];
      MOD_8PSK: quadrature_out_r[0] <= psk8_quadrature_r;
      default:  quadrature_out_r[0] <= '0;
    endcase
    for (int stage = 1; stage < 5; stage++) begin
      quadrature_out_r[stage] <= quadrature_out_r[stage-1];
    end
  end

  // Compare 8PSK pairs and form the 16APSK ring projections
  always_ff @(posedge i_clk) begin
    for (int bit_index = 0; bit_index < PSK8_BITS; bit_index++) begin
      for (int value = 0; value < 2; value++) begin
        projection_t members[4];
        int count;
        count   = 0;
        members = '{default: '0};
        for (int point = 0; point < PSK8_POINTS; point++) begin
          if (PSK8_ZERO[bit_index][point] == (value == 0)) begin
            members[count] = projection[point];
            count++;
          end
        end
        pair_r[bit_index][value][0] <= larger(members[0], members[1]);
        pair_r[bit_index][value][1] <= larger(members[2], members[3]);
      end
    end
    inner_term_r[0] <= shifted(inner_sum);
    inner_term_r[1] <= shifted(inner_difference);
    outer_term_r[0] <= shifted(wide_t'(i_cos) + wide_t'(q_sin));
    outer_term_r[1] <= shifted(outer_sum);
    outer_term_r[2] <= shifted(wide_t'(i_sin) + wide_t'(q_cos));
    outer_term_r[3] <= shifted(wide_t'(q_cos) - wide_t'(i_sin));
    outer_term_r[4] <= shifted(outer_difference);
    outer_term_r[5] <= shifted(wide_t'(q_sin) - wide_t'(i_cos));
    power_r[0] <= 24'(((2 * SYMBOL_W + 1)'(unsigned'(square_i))
        + (2 * SYMBOL_W + 1)'(unsigned'(square_q))) >> 8);
    error_r[0] <= (error_scaled > 27'hffff) ? 16'hffff : error_scaled[15:0];
    qpsk_correlation_r[2] <= qpsk_correlation_r[1];
  end

  // Finish the 8PSK maxima and remove the ring energies
  always_ff @(posedge i_clk) begin
    for (int bit_index = 0; bit_index < PSK8_BITS; bit_index++) begin
      for (int value = 0; value < 2; value++) begin
        best_r[bit_index][value] <=
            larger(pair_r[bit_index][value][0], pair_r[bit_index][value][1]);
      end
    end
    apsk_metric_r[0] <= inner_term_r[0] - METRIC_W'(i_apsk.inner_offset);
    apsk_metric_r[1] <= inner_term_r[1] - METRIC_W'(i_apsk.inner_offset);
    apsk_metric_r[2] <= -inner_term_r[0] - METRIC_W'(i_apsk.inner_offset);
    apsk_metric_r[3] <= -inner_term_r[1] - METRIC_W'(i_apsk.inner_offset);
    for (int angle = 0; angle < OUTER_ANGLES; angle++) begin
      apsk_metric_r[4+angle]  <= outer_term_r[angle] - METRIC_W'(i_apsk.outer_offset);
      apsk_metric_r[10+angle] <= -outer_term_r[angle] - METRIC_W'(i_apsk.outer_offset);
    end
    correlation_r[0] <= 18'(qpsk_correlation_r[2]);
  end

  // Form the 8PSK metric differences and take the 16APSK maxima of four
  always_ff @(posedge i_clk) begin
    psk_metric_r[0]  <= '{default: '0};
    correlation_r[1] <= correlation_r[0];
    if (carry_r[4].modulation == MOD_8PSK && carry_r[4].symbol.kind == SYM_DATA) begin
      for (int bit_index = 0; bit_index < PSK8_BITS; bit_index++) begin
        psk_metric_r[0][bit_index] <= METRIC_W'(best_r[bit_index][0]) - METRIC_W'(best_r[bit_index][1]);
      end
      correlation_r[1] <= 18'({larger(best_r[0][0], best_r[0][1]), 1'b0});
    end else begin
      psk_metric_r[0][0] <= METRIC_W'(in_phase_r[4]);
      psk_metric_r[0][1] <= METRIC_W'(quadrature_r[4]);
    end
    for (int bit_index = 0; bit_index < APSK_BITS; bit_index++) begin
      for (int group = 0; group < 4; group++) begin
        metric_t zero_member[4];
        metric_t one_member [4];
        for (int member = 0; member < 4; member++) begin
          zero_member[member] = i_apsk_zero[bit_index][4*group+member]
              ? apsk_metric_r[4*group+member] : METRIC_FLOOR;
          one_member[member] = i_apsk_one[bit_index][4*group+member]
              ? apsk_metric_r[4*group+member] : METRIC_FLOOR;
        end
        apsk_group_r[bit_index][0][group] <= largest(
            largest(zero_member[0], zero_member[1]), largest(zero_member[2], zero_member[3])
        );
        apsk_group_r[bit_index][1][group] <= largest(
            largest(one_member[0], one_member[1]), largest(one_member[2], one_member[3])
        );
      end
    end
  end

  // Find the decided 16APSK point's correlation, ring by ring
  always_ff @(posedge i_clk) begin
    inner_best_r <= largest(
        largest(apsk_metric_r[0], apsk_metric_r[1]), largest(apsk_metric_r[2], apsk_metric_r[3])
    );
    for (int group = 0; group < 3; group++) begin
      outer_group_r[group] <= largest(
          largest(
              apsk_metric_r[4+4*group], apsk_metric_r[5+4*group]
          ),
          largest(
              apsk_metric_r[6+4*group], apsk_metric_r[7+4*group])
      );
    end
    outer_best_r <= largest(largest(outer_group_r[0], outer_group_r[1]), outer_group_r[2]);
    inner_delay_r <= inner_best_r;
    inner_wins_r <= (inner_delay_r >= outer_best_r);
    inner_total_r[0] <= inner_best_r + METRIC_W'(i_apsk.inner_offset);
    inner_total_r[1] <= inner_total_r[0];
    outer_total_r <= outer_best_r + METRIC_W'(i_apsk.outer_offset);
  end

  // The nearest point decides the ring, and its correlation is the metric plus the ring energy
  assign ring_best = inner_wins_r ? inner_total_r[1] : outer_total_r;

  always_ff @(posedge i_clk) begin
    for (int bit_index = 0; bit_index < APSK_BITS; bit_index++) begin
      for (int value = 0; value < 2; value++) begin
        apsk_best_r[bit_index][value] <= largest(
            largest(
                apsk_group_r[bit_index][value][0], apsk_group_r[bit_index][value][1]
            ),
            largest(
                apsk_group_r[bit_index][value][2], apsk_group_r[bit_index][value][3])
        );
      end
    end
    psk_metric_r[1]  <= psk_metric_r[0];
    correlation_r[2] <= correlation_r[1];
  end

  // Pick the metric of the burst's modulation
  always_ff @(posedge i_clk) begin
    metric_r <= psk_metric_r[1];
    if (carry_r[6].modulation == MOD_16APSK && carry_r[6].symbol.kind == SYM_DATA) begin
      for (int bit_index = 0; bit_index < APSK_BITS; bit_index++) begin
        metric_r[bit_index] <= apsk_best_r[bit_index][0] - apsk_best_r[bit_index][1];
      end
    end
    correlation_r[3] <= correlation_r[2];
  end

  // Scale the metrics in two register stages, then round, shift and saturate
  for (genvar lane = 0; lane < QM_MAX; lane++) begin : g_scale
    pbd_demap_multiply #(
        .A_W(METRIC_W),
        .B_W(SCALE_W + 1)
    ) u_scale (
        .i_clk    (i_clk),
        .i_a      (metric_r[lane]),
        .i_b      ({1'b0, carry_r[7].scale}),
        .o_product(product[lane])
    );
  end

  assign half = PRODUCT_W'(1) << (carry_r[9].shift - 1'b1);

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < QM_MAX; lane++) begin
      rounded_r[lane] <= product[lane] + signed'(half);
      llr_r[lane] <= saturate(rounded_r[lane] >>> carry_r[10].shift);
    end
    for (int stage = 4; stage < 8; stage++) begin
      correlation_r[stage] <= correlation_r[stage-1];
    end
    energy_r[0] <= RADIUS_W'(UNIT_ENERGY);
    for (int stage = 1; stage < 4; stage++) begin
      energy_r[stage] <= energy_r[stage-1];
    end
    if (carry_r[7].modulation == MOD_16APSK && carry_r[7].symbol.kind == SYM_DATA) begin
      energy_r[0] <= inner_wins_r ? i_apsk.inner_energy : i_apsk.outer_energy;
      if (ring_best < 0) correlation_r[4] <= '0;
      else if (ring_best >= METRIC_W'(1 << 17)) correlation_r[4] <= '1;
      else correlation_r[4] <= {ring_best[16:0], 1'b0};
    end
    for (int stage = 1; stage < 9; stage++) begin
      power_r[stage] <= power_r[stage-1];
      error_r[stage] <= error_r[stage-1];
    end
  end

  // Lanes beyond the modulation order stay zero
  always_comb begin
    o_llr = '0;
    for (int lane = 0; lane < QM_MAX; lane++) begin
      if (3'(lane) < bits_per_symbol(carry_r[STAGES-1].modulation)) o_llr[lane] = llr_r[lane];
    end
  end

  assign o_valid = valid_r[STAGES-1];
  assign o_symbol = carry_r[STAGES-1].symbol;
  assign o_correlation = correlation_r[7];
  assign o_quadrature = quadrature_out_r[4];
  assign o_power = power_r[8];
  assign o_error = error_r[8];
  assign o_energy = energy_r[3];
  assign o_busy = |valid_r;

endmodule

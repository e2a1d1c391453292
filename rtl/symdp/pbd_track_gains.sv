// Phase smoother gains from the burst layout

module pbd_track_gains
  import pbd_pkg::*;
  import pbd_symdp_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Sums and gains of a burst between chunks
    input logic                            i_load,
    input layout_sums_t                    i_load_sums,
    input logic         [PHASE_GAIN_W-1:0] i_load_phase_gain,
    input logic         [SLOPE_GAIN_W-1:0] i_load_slope_gain,

    // Next block
    input  logic                  i_start,
    input  logic [DISTANCE_W-1:0] i_distance,
    input  logic [           3:0] i_weight,
    output logic                  o_busy,

    output logic         [PHASE_GAIN_W-1:0] o_phase_gain,
    output logic         [SLOPE_GAIN_W-1:0] o_slope_gain,
    output layout_sums_t                    o_sums
);

  localparam int COUNTER_W = 6;
  localparam int HALF_SECOND_W = SECOND_W / 2;
  localparam int HALF_DETERMINANT_W = DETERMINANT_W / 2;
  localparam int WEIGHTED_SECOND_W = SECOND_W + 4;
  localparam int WEIGHTED_FIRST_W = FIRST_W + 4;
  localparam int DIVISOR_W = NORM_W + 1;

  // Cycle of each step after the start
  localparam int AT_FIRST = 2;
  localparam int AT_MOVE_HIGH = 3;
  localparam int AT_SQUARE_LOW = 4;
  localparam int AT_SQUARE_HIGH = 5;
  localparam int AT_WEIGHT_LOW = 8;
  localparam int AT_WEIGHT_HIGH = 9;
  localparam int AT_SHIFT = 10;
  localparam int AT_TRIPLE = 11;
  localparam int AT_DIVIDE = 12;
  localparam int AT_QUOTIENT = AT_DIVIDE + GAIN_RECIPROCAL_W / 2;
  localparam int AT_ROUND = AT_QUOTIENT + 2;
  localparam int AT_DONE = AT_ROUND + 1;

  logic busy_r;
  logic [COUNTER_W-1:0] step_r;
  layout_sums_t sums_r;
  logic [DISTANCE_W-1:0] distance_r;
  logic [3:0] weight_r;

  // Products
  /* verilator lint_off UNUSEDSIGNAL */
  // Each product keeps only the bits of its own scale
  logic signed [WEIGHT_W+DISTANCE_W+1:0] weight_distance;
  logic signed [2*DISTANCE_W+1:0] distance_square;
  logic signed [FIRST_W+DISTANCE_W+1:0] first_distance;
  logic signed [WEIGHT_W+2*DISTANCE_W+1:0] weight_square;
  logic signed [SECOND_W+5:0] weighted_second;
  logic signed [FIRST_W+5:0] weighted_first;
  logic signed [DIVISOR_W+GAIN_RECIPROCAL_W:0] phase_product;
  logic signed [DIVISOR_W+GAIN_RECIPROCAL_W:0] slope_product;
  /* verilator lint_on UNUSEDSIGNAL */

  // Sums about the new block
  logic [FIRST_W-1:0] first_r;
  logic [SECOND_W-1:0] moved_r;
  logic [SECOND_W-1:0] second_r;
  logic [DETERMINANT_W-1:0] determinant_r;
  logic [HALF_SECOND_W-1:0] low_r;
  logic carry_r;
  logic [HALF_DETERMINANT_W-1:0] determinant_low_r;
  logic weight_carry_r;
  logic [WEIGHTED_SECOND_W-1:0] weighted_second_r;
  logic [WEIGHTED_FIRST_W-1:0] weighted_first_r;

  // Normalization and reciprocal
  logic [NORM_W-1:0] divisor_r;
  logic [NORM_W-1:0] phase_numerator_r;
  logic [NORM_W-1:0] slope_numerator_r;
  logic [DIVISOR_W-1:0] remainder_r;
  logic [DIVISOR_W+1:0] triple_r;
  logic [GAIN_RECIPROCAL_W-1:0] quotient_r;
  logic [PHASE_GAIN_W-1:0] phase_gain_r;
  logic [SLOPE_GAIN_W-1:0] slope_gain_r;

  // Normalised determinant and numerators, of which only the top bits are kept
  /* verilator lint_off UNUSEDSIGNAL */
  logic [DETERMINANT_W-1:0] divisor_shifted;
  logic [DETERMINANT_W-1:0] phase_shifted;
  logic [DETERMINANT_W-1:0] slope_shifted;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      step_r <= '0;
    end else if (i_start) begin
      busy_r <= 1'b1;
      step_r <= '0;
    end else if (busy_r) begin
      step_r <= step_r + 1'b1;
      if (32'(step_r) == AT_DONE) begin
        busy_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      distance_r <= i_distance;
      weight_r   <= i_weight;
    end
  end

  // Form the layout products
  pbd_symdp_mult #(
      .A_W(WEIGHT_W + 1),
      .B_W(DISTANCE_W + 1)
  ) u_weight_distance (
      .i_clk    (i_clk),
      .i_a      ($signed({1'b0, sums_r.weight})),
      .i_b      ($signed({1'b0, distance_r})),
      .o_product(weight_distance)
  );

  pbd_symdp_mult #(
      .A_W(DISTANCE_W + 1),
      .B_W(DISTANCE_W + 1)
  ) u_distance_square (
      .i_clk    (i_clk),
      .i_a      ($signed({1'b0, distance_r})),
      .i_b      ($signed({1'b0, distance_r})),
      .o_product(distance_square)
  );

  pbd_symdp_mult #(
      .A_W(FIRST_W + 1),
      .B_W(DISTANCE_W + 1)
  ) u_first_distance (
      .i_clk    (i_clk),
      .i_a      ($signed({1'b0, sums_r.first})),
      .i_b      ($signed({1'b0, distance_r})),
      .o_product(first_distance)
  );

  pbd_symdp_mult #(
      .A_W(WEIGHT_W + 1),
      .B_W(2 * DISTANCE_W + 1)
  ) u_weight_square (
      .i_clk    (i_clk),
      .i_a      ($signed({1'b0, sums_r.weight})),
      .i_b      ($signed({1'b0, distance_square[2*DISTANCE_W-1:0]})),
      .o_product(weight_square)
  );

  // Move the sums to the new centre, each wide add split into two halves
  always_ff @(posedge i_clk) begin
    logic [SECOND_W-1:0] twice_first;
    logic [SECOND_W-1:0] square;
    logic [HALF_SECOND_W:0] move_low;
    logic [HALF_SECOND_W:0] square_low;
    twice_first = SECOND_W'(first_distance) << 1;
    square = SECOND_W'(weight_square);
    move_low = {1'b0, sums_r.second[HALF_SECOND_W-1:0]} + {1'b0, twice_first[HALF_SECOND_W-1:0]};
    square_low = {1'b0, moved_r[HALF_SECOND_W-1:0]} + {1'b0, square[HALF_SECOND_W-1:0]};
    case (32'(step_r))
      AT_FIRST: begin
        first_r <= sums_r.first + FIRST_W'(weight_distance);
        low_r   <= move_low[HALF_SECOND_W-1:0];
        carry_r <= move_low[HALF_SECOND_W];
      end
      AT_MOVE_HIGH: begin
        moved_r <= {
          sums_r.second[SECOND_W-1:HALF_SECOND_W] + twice_first[SECOND_W-1:HALF_SECOND_W]
              + HALF_SECOND_W'(carry_r),
          low_r
        };
      end
      AT_SQUARE_LOW: begin
        low_r   <= square_low[HALF_SECOND_W-1:0];
        carry_r <= square_low[HALF_SECOND_W];
      end
      AT_SQUARE_HIGH: begin
        second_r <= {
          moved_r[SECOND_W-1:HALF_SECOND_W] + square[SECOND_W-1:HALF_SECOND_W]
              + HALF_SECOND_W'(carry_r),
          low_r
        };
      end
      default: ;
    endcase
  end

  // Weight the new sums by the block length
  pbd_symdp_mult #(
      .A_W(SECOND_W + 1),
      .B_W(5)
  ) u_weighted_second (
      .i_clk    (i_clk),
      .i_a      ($signed({1'b0, second_r})),
      .i_b      ($signed({1'b0, weight_r})),
      .o_product(weighted_second)
  );

  pbd_symdp_mult #(
      .A_W(FIRST_W + 1),
      .B_W(5)
  ) u_weighted_first (
      .i_clk    (i_clk),
      .i_a      ($signed({1'b0, first_r})),
      .i_b      ($signed({1'b0, weight_r})),
      .o_product(weighted_first)
  );

  // Add the new block to the determinant
  always_ff @(posedge i_clk) begin
    logic [DETERMINANT_W-1:0] addend;
    logic [HALF_DETERMINANT_W:0] low;
    addend = DETERMINANT_W'(weighted_second[WEIGHTED_SECOND_W-1:0]);
    low = {1'b0, sums_r.determinant[HALF_DETERMINANT_W-1:0]} + {1'b0, addend[HALF_DETERMINANT_W-1:0]};
    case (32'(step_r))
      AT_WEIGHT_LOW: begin
        weighted_second_r <= weighted_second[WEIGHTED_SECOND_W-1:0];
        weighted_first_r  <= weighted_first[WEIGHTED_FIRST_W-1:0];
        determinant_low_r <= low[HALF_DETERMINANT_W-1:0];
        weight_carry_r    <= low[HALF_DETERMINANT_W];
      end
      AT_WEIGHT_HIGH: begin
        determinant_r <= {
          sums_r.determinant[DETERMINANT_W-1:HALF_DETERMINANT_W]
              + addend[DETERMINANT_W-1:HALF_DETERMINANT_W] + HALF_DETERMINANT_W'(weight_carry_r),
          determinant_low_r
        };
      end
      default: ;
    endcase
  end

  // Shift the determinant left until its top bit is set, in steps of 32, 16, 8, 4, 2 and 1, and
  // the numerators with it. The determinant is never zero.
  always_comb begin
    divisor_shifted = determinant_r;
    phase_shifted   = DETERMINANT_W'(weighted_second_r);
    slope_shifted   = DETERMINANT_W'(weighted_first_r);
    for (int level = 5; level >= 0; level--) begin
      if ((divisor_shifted >> (DETERMINANT_W - (1 << level))) == '0) begin
        divisor_shifted = divisor_shifted << (1 << level);
        phase_shifted   = phase_shifted << (1 << level);
        slope_shifted   = slope_shifted << (1 << level);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (32'(step_r) == AT_SHIFT) begin
      divisor_r         <= divisor_shifted[DETERMINANT_W-1-:NORM_W];
      phase_numerator_r <= phase_shifted[DETERMINANT_W-1-:NORM_W];
      slope_numerator_r <= slope_shifted[DETERMINANT_W-1-:NORM_W];
    end
  end

  // Divide 2^47 by the divisor, two quotient bits a cycle from bit 25 down. The three trial
  // subtractions run side by side, and the remainder stays below the divisor, so the digit is the
  // largest multiple that fits, as two steps of one bit would give.
  always_ff @(posedge i_clk) begin
    logic [DIVISOR_W+1:0] trial;
    logic [DIVISOR_W+1:0] single;
    logic [DIVISOR_W+1:0] double;
    logic [DIVISOR_W+2:0] less_single;
    logic [DIVISOR_W+2:0] less_double;
    logic [DIVISOR_W+2:0] less_triple;
    trial       = (DIVISOR_W + 2)'(remainder_r) << 2;
    single      = (DIVISOR_W + 2)'(divisor_r);
    double      = (DIVISOR_W + 2)'(divisor_r) << 1;
    less_single = {1'b0, trial} - {1'b0, single};
    less_double = {1'b0, trial} - {1'b0, double};
    less_triple = {1'b0, trial} - {1'b0, triple_r};
    if (32'(step_r) == AT_TRIPLE - 1) begin
      remainder_r <= DIVISOR_W'(1 << (NORM_W - 2));
      quotient_r  <= '0;
    end else if (32'(step_r) == AT_TRIPLE) begin
      triple_r <= (DIVISOR_W + 2)'(divisor_r) + ((DIVISOR_W + 2)'(divisor_r) << 1);
    end else if (32'(step_r) >= AT_DIVIDE && 32'(step_r) < AT_QUOTIENT) begin
      if (!less_triple[DIVISOR_W+2]) begin
        remainder_r <= less_triple[DIVISOR_W-1:0];
        quotient_r  <= {quotient_r[GAIN_RECIPROCAL_W-3:0], 2'd3};
      end else if (!less_double[DIVISOR_W+2]) begin
        remainder_r <= less_double[DIVISOR_W-1:0];
        quotient_r  <= {quotient_r[GAIN_RECIPROCAL_W-3:0], 2'd2};
      end else if (!less_single[DIVISOR_W+2]) begin
        remainder_r <= less_single[DIVISOR_W-1:0];
        quotient_r  <= {quotient_r[GAIN_RECIPROCAL_W-3:0], 2'd1};
      end else begin
        remainder_r <= trial[DIVISOR_W-1:0];
        quotient_r  <= {quotient_r[GAIN_RECIPROCAL_W-3:0], 2'd0};
      end
    end
  end

  // Scale the numerators by the reciprocal
  pbd_symdp_mult #(
      .A_W(DIVISOR_W),
      .B_W(GAIN_RECIPROCAL_W + 1)
  ) u_phase_gain (
      .i_clk    (i_clk),
      .i_a      ($signed({1'b0, phase_numerator_r})),
      .i_b      ($signed({1'b0, quotient_r})),
      .o_product(phase_product)
  );

  pbd_symdp_mult #(
      .A_W(DIVISOR_W),
      .B_W(GAIN_RECIPROCAL_W + 1)
  ) u_slope_gain (
      .i_clk    (i_clk),
      .i_a      ($signed({1'b0, slope_numerator_r})),
      .i_b      ($signed({1'b0, quotient_r})),
      .o_product(slope_product)
  );

  /* verilator lint_off UNUSEDSIGNAL */
  // Only the bits of the gain field are kept from each rounded product
  always_ff @(posedge i_clk) begin
    logic [DIVISOR_W+GAIN_RECIPROCAL_W:0] phase_rounded;
    logic [DIVISOR_W+GAIN_RECIPROCAL_W:0] slope_rounded;
    phase_rounded = phase_product + (DIVISOR_W + GAIN_RECIPROCAL_W + 1)'(1 << (PHASE_GAIN_SHIFT - 1));
    slope_rounded = slope_product + (DIVISOR_W + GAIN_RECIPROCAL_W + 1)'(1 << (SLOPE_GAIN_SHIFT - 1));
    if (i_load) begin
      phase_gain_r <= i_load_phase_gain;
      slope_gain_r <= i_load_slope_gain;
    end else if (32'(step_r) == AT_ROUND) begin
      phase_gain_r <= phase_rounded[PHASE_GAIN_SHIFT+:PHASE_GAIN_W];
      slope_gain_r <= slope_rounded[SLOPE_GAIN_SHIFT+:SLOPE_GAIN_W];
    end
  end
  /* verilator lint_on UNUSEDSIGNAL */

  // Keep the sums about the newest block
  always_ff @(posedge i_clk) begin
    if (i_load) begin
      sums_r <= i_load_sums;
    end else if (busy_r && 32'(step_r) == AT_DONE) begin
      sums_r.weight      <= sums_r.weight + WEIGHT_W'(weight_r);
      sums_r.first       <= first_r;
      sums_r.second      <= second_r;
      sums_r.determinant <= determinant_r;
    end
  end

  assign o_busy       = busy_r;
  assign o_phase_gain = phase_gain_r;
  assign o_slope_gain = slope_gain_r;
  assign o_sums       = sums_r;

`ifndef SYNTHESIS
  a_no_start_while_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !busy_r);

  a_no_load_while_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load |-> !busy_r && !i_start);

  a_determinant_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    busy_r && 32'(step_r) == AT_SHIFT |-> determinant_r != '0);

  a_gains_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    busy_r && 32'(step_r) == AT_DONE |-> phase_gain_r <= PHASE_GAIN_W'(1 << 24)
        && slope_gain_r <= SLOPE_GAIN_W'(1 << 30));
`endif

endmodule
